// Tracker entry table

module ppk_track_table
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic             [           TAG_W-1:0]                  cur_tag,
    input  logic             [          POSM_W-1:0]                  cur_pos,
    input  logic                                                     step,
    input  logic             [                 2:0]                  step_delta,
    input  logic             [         CLASSES-1:0]                  cross_valid,
    input  logic             [         CLASSES-1:0][            1:0] cross_offset,
    input  logic             [   TRACK_ENTRIES-1:0][EVENTS_PER_CYCLE-1:0] write_hit,
    input  logic             [EVENTS_PER_CYCLE-1:0]                  write_alloc,
    input  ppk_track_key_t   [EVENTS_PER_CYCLE-1:0]                  write_key,
    input  logic             [EVENTS_PER_CYCLE-1:0][          POSM_W-1:0] write_newest,
    input  logic             [EVENTS_PER_CYCLE-1:0][          BODY_W-1:0] write_body,
    input  logic             [   TRACK_ENTRIES-1:0]                  load_valid,
    // A restored entry is valid by its row
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_track_entry_t                                         load_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                     clear_valid,
    input  logic             [           TAG_W-1:0]                  clear_tag,
    input  logic             [   TRACK_ENTRIES-1:0]                  release_valid,
    output ppk_track_entry_t [   TRACK_ENTRIES-1:0]                  entries
);

  localparam int unsigned EVENTS = EVENTS_PER_CYCLE;

  logic           [TRACK_ENTRIES-1:0]             valid_q;
  logic           [TRACK_ENTRIES-1:0][ TAG_W-1:0] tag_q;
  ppk_track_key_t [TRACK_ENTRIES-1:0]             key_q;
  logic           [TRACK_ENTRIES-1:0][POSM_W-1:0] newest_q;
  logic           [TRACK_ENTRIES-1:0][BODY_W-1:0] body_q;

  for (genvar index = 0; index < TRACK_ENTRIES; index++) begin : g_entry
    logic                    written;
    logic                    allocated;
    ppk_track_key_t          key_in;
    logic [    POSM_W-1:0]   newest_in;
    logic [    BODY_W-1:0]   body_in;
    logic [    POSM_W-1:0]   newest_age;
    logic                    past;
    logic                    expired;
    logic                    cleared;
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_key_t          key;
    /* verilator lint_on UNUSEDSIGNAL */

    assign key = key_q[index];

    // Take the write of the slot aimed at this entry
    always_comb begin
      logic [EVENTS-1:0] hit;
      hit = write_hit[index];
      written = |hit;
      allocated = |(hit & write_alloc);
      key_in = '0;
      newest_in = '0;
      body_in = '0;
      for (int slot = 0; slot < EVENTS; slot++) begin
        if (hit[slot]) begin
          key_in    = key_in | write_key[slot];
          newest_in = newest_in | write_newest[slot];
          body_in   = body_in | write_body[slot];
        end
      end
    end

    // Free the entry at an advance once its newest end can serve no event in flight: past the
    // horizon, past the last bit of a bitmap after the advance, or after a failing byte of its
    // class that has just become too old for any start
    assign newest_age = cur_pos - newest_q[index];
    always_comb begin
      past = newest_age > POSM_W'(key.horizon) + POSM_W'(SLACK);
      if (key.form == FORM_BITMAP) begin
        past = past || ((newest_age + POSM_W'(step_delta)) >= POSM_W'(BITMAP_W));
      end else begin
        past = past || (key.class_en && cross_valid[key.class_id] &&
            (newest_age > POSM_W'(REACH + SLACK + 1) + POSM_W'(cross_offset[key.class_id])));
      end
    end
    assign expired = step && valid_q[index] && (tag_q[index] == cur_tag) && past;
    assign cleared = release_valid[index] ||
        (clear_valid && valid_q[index] && (tag_q[index] == clear_tag));

    // Hold entry state; a restore goes first, then a release, then a write, then the free
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[index] <= 1'b0;
      end else if (load_valid[index]) begin
        valid_q[index] <= 1'b1;
      end else if (cleared) begin
        valid_q[index] <= 1'b0;
      end else if (written) begin
        valid_q[index] <= 1'b1;
      end else if (expired) begin
        valid_q[index] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load_valid[index]) begin
        tag_q[index] <= load_entry.tag;
        key_q[index] <= load_entry.key;
        newest_q[index] <= load_entry.newest;
        body_q[index] <= load_entry.body;
      end else if (!cleared && written) begin
        if (allocated) begin
          tag_q[index] <= cur_tag;
          key_q[index] <= key_in;
        end
        newest_q[index] <= newest_in;
        body_q[index] <= body_in;
      end
    end

    always_comb begin
      entries[index].valid = valid_q[index];
      entries[index].tag = tag_q[index];
      entries[index].key = key_q[index];
      entries[index].newest = newest_q[index];
      entries[index].body = body_q[index];
    end
  end

endmodule
