// Look-ahead window of one job ring

module ppk_dispatch_window
  import ppk_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(WINDOW),
    localparam int unsigned HASH_W  = FLOW_W / 2
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               insert_valid,
    input  logic [ FLOW_W-1:0] insert_flow,
    input  logic               insert_malformed,
    input  logic               insert_busy,
    output logic [INDEX_W-1:0] insert_index,
    output logic               window_full,
    output logic               window_empty,
    input  logic               pick_valid,
    input  logic               pick_any,
    input  logic [ HASH_W-1:0] pick_hash,
    input  logic               taken_valid,
    input  logic [ FLOW_W-1:0] taken_flow,
    input  logic               freed_valid,
    input  logic [ FLOW_W-1:0] freed_flow,
    input  logic               cring_free,
    input  logic               cring_free_two,
    input  logic               lane_ready,
    output logic               candidate_valid,
    output logic [INDEX_W-1:0] candidate_index,
    output logic [ FLOW_W-1:0] candidate_flow,
    output logic [ HASH_W-1:0] candidate_hash,
    output logic               candidate_conflict
);

  function automatic logic [HASH_W-1:0] fold_flow(input logic [FLOW_W-1:0] flow);
    return flow[HASH_W-1:0] ^ flow[FLOW_W-1:HASH_W];
  endfunction

  // Entries
  logic [ WINDOW-1:0]             valid_q;
  logic [ WINDOW-1:0][FLOW_W-1:0] flow_q;
  logic [ WINDOW-1:0]             malformed_q;
  logic [ WINDOW-1:0]             busy_q;
  logic [ WINDOW-1:0][WINDOW-1:0] older_q;
  logic [ WINDOW-1:0][WINDOW-1:0] same_flow_q;

  // Compares and selection
  logic [ WINDOW-1:0]             insert_match;
  logic [ WINDOW-1:0]             taken_match;
  logic [ WINDOW-1:0]             freed_match;
  logic [ WINDOW-1:0]             ready;
  logic [ WINDOW-1:0]             keep_eligible;
  logic [ WINDOW-1:0]             picked_eligible;
  logic [ WINDOW-1:0]             keep_oldest;
  logic [ WINDOW-1:0]             picked_oldest;
  logic [INDEX_W-1:0]             keep_index;
  logic [INDEX_W-1:0]             picked_index;
  logic [ FLOW_W-1:0]             keep_flow;
  logic [ FLOW_W-1:0]             picked_flow;
  logic [ WINDOW-1:0]             insert_onehot;
  logic [ WINDOW-1:0]             candidate_onehot;
  logic [ WINDOW-1:0]             pick_onehot;

  // Candidate
  logic                           candidate_valid_q;
  logic [INDEX_W-1:0]             candidate_index_q;
  logic [ FLOW_W-1:0]             candidate_flow_q;
  logic [ HASH_W-1:0]             candidate_hash_q;
  logic                           conflict_q;
  logic                           next_valid;
  logic [INDEX_W-1:0]             next_index;
  logic [ FLOW_W-1:0]             next_flow;
  logic [ HASH_W-1:0]             next_hash;

  // Find a free entry
  always_comb begin
    insert_index = '0;
    for (int entry = WINDOW - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        insert_index = INDEX_W'(entry);
      end
    end
  end

  assign window_full = (valid_q == '1);
  assign window_empty = (valid_q == '0);
  assign insert_onehot = insert_valid ? (WINDOW'(1) << insert_index) : '0;
  assign candidate_onehot = WINDOW'(1) << candidate_index_q;
  assign pick_onehot = pick_valid ? candidate_onehot : '0;

  // Compare every entry with the new, the taken and the freed flow
  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_compare
    assign insert_match[entry] = valid_q[entry] && (flow_q[entry] == insert_flow);
    assign taken_match[entry] = taken_valid && valid_q[entry] && (flow_q[entry] == taken_flow);
    assign freed_match[entry] = freed_valid && valid_q[entry] && (flow_q[entry] == freed_flow);

    // An entry waits for its flow's job in flight and for every older entry of its flow
    assign ready[entry] = valid_q[entry] && !busy_q[entry] && !taken_match[entry] &&
        ((same_flow_q[entry] & valid_q) == '0) && (malformed_q[entry] || lane_ready);
  end

  // Find the next candidate both without and with a pick of this window in this cycle, so that
  // the grant only selects between them. A pick takes the candidate's place and one more
  // completion entry.
  assign keep_eligible   = cring_free ? ready : '0;
  assign picked_eligible = cring_free_two ? (ready & ~candidate_onehot) : '0;

  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_oldest
    assign keep_oldest[entry] = keep_eligible[entry] && ((older_q[entry] & keep_eligible) == '0);
    assign picked_oldest[entry] = picked_eligible[entry] &&
        ((older_q[entry] & picked_eligible) == '0);
  end

  always_comb begin
    keep_index   = '0;
    picked_index = '0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      if (keep_oldest[entry]) begin
        keep_index = INDEX_W'(entry);
      end
      if (picked_oldest[entry]) begin
        picked_index = INDEX_W'(entry);
      end
    end
  end

  assign keep_flow   = flow_q[keep_index];
  assign picked_flow = flow_q[picked_index];

  // Update entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      malformed_q <= '0;
      busy_q <= '0;
      older_q <= '0;
      same_flow_q <= '0;
    end else begin
      valid_q <= (valid_q & ~pick_onehot) | insert_onehot;
      for (int entry = 0; entry < WINDOW; entry++) begin
        if (insert_onehot[entry]) begin
          malformed_q[entry] <= insert_malformed;
          busy_q[entry] <= insert_busy;
          older_q[entry] <= valid_q;
          same_flow_q[entry] <= insert_match;
        end else begin
          busy_q[entry] <= taken_match[entry] || (busy_q[entry] && !freed_match[entry]);
          older_q[entry] <= older_q[entry] & ~insert_onehot;
          same_flow_q[entry] <= same_flow_q[entry] & ~insert_onehot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      if (insert_onehot[entry]) begin
        flow_q[entry] <= insert_flow;
      end
    end
  end

  // Register the oldest eligible entry
  assign next_valid = pick_valid ? (picked_eligible != '0) : (keep_eligible != '0);
  assign next_index = pick_valid ? picked_index : keep_index;
  assign next_flow  = pick_valid ? picked_flow : keep_flow;
  assign next_hash  = pick_valid ? fold_flow(picked_flow) : fold_flow(keep_flow);

  // Compare the next candidate with the flow picked in this cycle, which it has not seen. The
  // folded compare can match falsely, and then holds the ring back for one cycle only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
      candidate_index_q <= '0;
      candidate_flow_q  <= '0;
      candidate_hash_q  <= '0;
      conflict_q        <= 1'b0;
    end else begin
      candidate_valid_q <= next_valid;
      candidate_index_q <= next_index;
      candidate_flow_q  <= next_flow;
      candidate_hash_q  <= next_hash;
      conflict_q        <= pick_any && (next_hash == pick_hash);
    end
  end

  assign candidate_valid    = candidate_valid_q;
  assign candidate_index    = candidate_index_q;
  assign candidate_flow     = candidate_flow_q;
  assign candidate_hash     = candidate_hash_q;
  assign candidate_conflict = conflict_q;

endmodule
