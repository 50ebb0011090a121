// Tracker free entry picks

module ppk_track_alloc
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic [TRACK_ENTRIES-1:0]                       entry_valid,
    input  logic [TRACK_ENTRIES-1:0]                       entry_held,
    input  logic                                           load_held,
    output logic [EVENTS_PER_CYCLE-1:0]                    cand_valid,
    output logic [EVENTS_PER_CYCLE-1:0][TRACK_ENTRIES-1:0] cand_row,
    output logic                                           load_cand_valid,
    output logic [TRACK_ENTRIES-1:0]                       load_cand_row,
    output logic [ENTRY_CNT_W-1:0]                         held_entries
);

  localparam int unsigned EVENTS = EVENTS_PER_CYCLE;

  logic [       EVENTS-1:0]                    cand_valid_q;
  logic [       EVENTS-1:0][TRACK_ENTRIES-1:0] cand_row_q;
  logic                                        load_cand_valid_q;
  logic [TRACK_ENTRIES-1:0]                    load_cand_row_q;
  logic [TRACK_ENTRIES-1:0]                    cand_mask_q;
  logic [TRACK_ENTRIES-1:0]                    pick_mask;
  logic [       EVENTS-1:0]                    pick_found;
  logic [       EVENTS-1:0][TRACK_ENTRIES-1:0] pick_row;
  logic                                        load_pick_found;
  logic [TRACK_ENTRIES-1:0]                    load_pick_row;
  logic [  ENTRY_CNT_W-1:0]                    held_count_q;
  logic                                        load_held_q;

  // Pick free entries for the next cycle, skipping this cycle's picks: the highest for a
  // restore and the four lowest of the rest for allocations, found in log steps. A restore
  // goes first, because the jobs that allocate leave the reserved entries free anyway.
  always_comb begin
    logic [TRACK_ENTRIES-1:0]      avail;
    logic [TRACK_ENTRIES-1:0][2:0] below;
    logic [TRACK_ENTRIES-1:0][2:0] prior;
    logic [TRACK_ENTRIES-1:0]      spare;
    logic [TRACK_ENTRIES-1:0]      above;
    logic [TRACK_ENTRIES-1:0]      onehot;
    logic [              3:0]      sum;
    avail = ~entry_valid & ~cand_mask_q;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      below[index] = 3'(avail[index]);
    end
    for (int shift = 1; shift < TRACK_ENTRIES; shift = shift * 2) begin
      prior = below;
      for (int index = shift; index < TRACK_ENTRIES; index++) begin
        sum = 4'(prior[index]) + 4'(prior[index-shift]);
        below[index] = (sum > 4'(EVENTS + 1)) ? 3'(EVENTS + 1) : 3'(sum);
      end
    end
    above = avail >> 1;
    for (int shift = 1; shift < TRACK_ENTRIES; shift = shift * 2) begin
      above = above | (above >> shift);
    end
    spare = avail & ~above;
    load_pick_found = (spare != '0);
    load_pick_row = spare;
    pick_mask = spare;
    for (int slot = 0; slot < EVENTS; slot++) begin
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        onehot[index] = avail[index] && !spare[index] && (below[index] == 3'(slot + 1));
      end
      pick_found[slot] = (onehot != '0);
      pick_row[slot] = onehot;
      pick_mask = pick_mask | onehot;
    end
  end

  // Count the entries of the current job and the job before it, and a restore into them,
  // which the count of the next cycle does not hold yet
  always_ff @(posedge clk or negedge rst_n) begin
    logic [ENTRY_CNT_W-1:0] held_count;
    if (!rst_n) begin
      held_count_q <= '0;
      load_held_q <= 1'b0;
    end else begin
      held_count = '0;
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        held_count = held_count + ENTRY_CNT_W'(entry_held[index]);
      end
      held_count_q <= held_count;
      load_held_q <= load_held;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
      cand_row_q <= '0;
      load_cand_valid_q <= 1'b0;
      load_cand_row_q <= '0;
      cand_mask_q <= '0;
    end else begin
      cand_mask_q  <= pick_mask;
      for (int slot = 0; slot < EVENTS; slot++) begin
        cand_valid_q[slot] <= 1'b0;
        if (pick_found[slot]) begin
          cand_valid_q[slot] <= 1'b1;
          cand_row_q[slot]   <= pick_row[slot];
        end
      end
      load_cand_valid_q <= load_pick_found;
      if (load_pick_found) begin
        load_cand_row_q <= load_pick_row;
      end
    end
  end

  assign cand_valid = cand_valid_q;
  assign cand_row = cand_row_q;
  assign load_cand_valid = load_cand_valid_q;
  assign load_cand_row = load_cand_row_q;
  assign held_entries = held_count_q + ENTRY_CNT_W'(load_held_q);

endmodule
