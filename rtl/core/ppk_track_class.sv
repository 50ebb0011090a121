// Tracker class failure history

module ppk_track_class
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               advance_valid,
    input  logic [        2:0]                 advance_delta,
    input  logic [CLASSES-1:0][LANE_BYTES-1:0] advance_fail,
    input  logic                               start_valid,
    input  logic [  TAG_W-1:0]                 start_tag,
    input  logic [        2:0]                 last_delta,
    input  logic                               capture_valid,
    input  logic [  TAG_W-1:0]                 capture_tag,
    input  logic [ POSM_W-1:0]                 capture_pos,
    input  logic                               restore_valid,
    input  logic                               restore_current,
    input  logic [  TAG_W-1:0]                 restore_tag,
    input  logic [        1:0]                 restore_beat,
    input  logic [ WORD_W-1:0]                 restore_data,
    input  logic                               save_set,
    input  logic [        1:0]                 save_beat,
    output logic [ WORD_W-1:0]                 save_data,
    output logic [        1:0][       TAG_W-1:0] saved_tag,
    output logic                               saved_newest,
    output logic [CLASSES-1:0][  CAP_AGES-1:0] saved_rows,
    output logic [ POSM_W-1:0]                 saved_pos,
    output logic [CLASSES-1:0]                 cross_valid,
    output logic [CLASSES-1:0][         1:0]   cross_offset,
    output logic [CLASSES-1:0][    HIST_W-1:0] hist
);

  localparam int unsigned CLASSES_PER_BEAT = WORD_W / SAVE_HIST_W;
  localparam int unsigned SHIFT_W = $clog2(HIST_W + 1);

  logic [CLASSES-1:0][     HIST_W-1:0] hist_q;
  logic [CLASSES-1:0][     HIST_W-1:0] hist_d;
  logic [CLASSES-1:0][SAVE_HIST_W-1:0] next_q;
  logic [CLASSES-1:0][SAVE_HIST_W-1:0] next_d;
  logic                                next_valid_q;
  logic [  TAG_W-1:0]                  next_tag_q;
  logic                                next_use;
  logic [        1:0][CLASSES-1:0][CAP_AGES-1:0] saved_q;
  logic [        1:0][      TAG_W-1:0]          saved_tag_q;
  logic [        1:0][     POSM_W-1:0]          saved_pos_q;
  logic                                         capture_set_q;
  logic [CLASSES-1:0][SAVE_HIST_W-1:0] restore_word;
  logic [CLASSES-1:0]                  restore_mask;
  logic [CLASSES-1:0][     HIST_W-1:0] restore_placed;
  logic                                restore_start;
  logic [  SHIFT_W-1:0]                shift_q;
  logic [  SHIFT_W-1:0]                shift_d;
  logic [  SHIFT_W-1:0]                restore_shift;

  // Context order runs oldest first, the history newest first
  function automatic logic [SAVE_HIST_W-1:0] flip(input logic [SAVE_HIST_W-1:0] value);
    logic [SAVE_HIST_W-1:0] result;
    for (int bit_index = 0; bit_index < SAVE_HIST_W; bit_index++) begin
      result[bit_index] = value[SAVE_HIST_W-1-bit_index];
    end
    return result;
  endfunction

  assign hist = hist_q;
  assign next_use = next_valid_q && (next_tag_q == start_tag);
  assign restore_start = start_valid && restore_valid && (restore_tag == start_tag);

  // Spread a restored beat over its four classes
  always_comb begin
    restore_word = '0;
    restore_mask = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if ((class_index / CLASSES_PER_BEAT) == int'(restore_beat)) begin
        restore_word[class_index] =
            restore_data[(class_index%CLASSES_PER_BEAT)*SAVE_HIST_W+:SAVE_HIST_W];
        restore_mask[class_index] = 1'b1;
      end
    end
  end

  // Count the positions applied since the job start, up to the whole history
  always_comb begin
    logic [SHIFT_W:0] sum;
    sum = (SHIFT_W + 1)'(shift_q) + (SHIFT_W + 1)'(advance_delta);
    shift_d = (sum > (SHIFT_W + 1)'(HIST_W)) ? SHIFT_W'(HIST_W) : SHIFT_W'(sum);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (start_valid) begin
      shift_q <= '0;
    end else if (advance_valid) begin
      shift_q <= shift_d;
    end
  end

  // Place a beat of the current job at its ages, behind the positions applied since the start,
  // so that a beat that meets or follows an advance keeps its place. One shifter serves each
  // class of a beat.
  assign restore_shift = advance_valid ? shift_d : shift_q;

  always_comb begin
    logic [CLASSES_PER_BEAT-1:0][HIST_W-1:0] lane_placed;
    for (int lane = 0; lane < CLASSES_PER_BEAT; lane++) begin
      lane_placed[lane] = (restore_shift >= SHIFT_W'(HIST_W)) ? '0 :
          (HIST_W'(flip(restore_data[lane*SAVE_HIST_W+:SAVE_HIST_W])) << restore_shift);
    end
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      restore_placed[class_index] = restore_mask[class_index] ?
          lane_placed[class_index%CLASSES_PER_BEAT] : '0;
    end
  end

  // Shift in new failures, or load a flow at its job start with a beat of its own that arrives
  // in that cycle, and add a beat of the current job
  always_comb begin
    hist_d = hist_q;
    if (start_valid) begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        if (restore_start && restore_mask[class_index]) begin
          hist_d[class_index] = HIST_W'(flip(restore_word[class_index]));
        end else begin
          hist_d[class_index] = next_use ? HIST_W'(flip(next_q[class_index])) : '0;
        end
      end
    end else begin
      if (advance_valid) begin
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          hist_d[class_index] = (hist_q[class_index] << advance_delta) |
              HIST_W'(advance_fail[class_index]);
        end
      end
      if (restore_valid && restore_current) begin
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          hist_d[class_index] = hist_d[class_index] | restore_placed[class_index];
        end
      end
    end
  end

  // Collect the next flow's failures; a beat of the job starting in this cycle goes to its
  // history instead
  always_comb begin
    next_d = next_q;
    if (restore_valid && !restore_current && !restore_start) begin
      if (!next_valid_q || (next_tag_q != restore_tag)) begin
        next_d = '0;
      end
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        if (restore_mask[class_index]) begin
          next_d[class_index] = restore_word[class_index];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_tag_q   <= '0;
    end else if (restore_valid && !restore_current && !restore_start) begin
      next_valid_q <= 1'b1;
      next_tag_q   <= restore_tag;
    end else if (start_valid && next_use) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else if (start_valid || advance_valid || (restore_valid && restore_current)) begin
      hist_q <= hist_d;
    end
  end

  always_ff @(posedge clk) begin
    if (restore_valid && !restore_current && !restore_start) begin
      next_q <= next_d;
    end
  end

  // Find the newest failing byte of each class that this advance takes past REACH + SLACK
  // from the position of the advance before, which frees the entries whose newest end is older
  always_comb begin
    logic [HIST_W-1:0] row;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      row = hist_q[class_index];
      cross_valid[class_index] = 1'b0;
      cross_offset[class_index] = '0;
      for (int offset = LANE_BYTES - 1; offset >= 0; offset--) begin
        if (row[REACH+SLACK+1+offset] && (3'(offset) < last_delta)) begin
          cross_valid[class_index] = 1'b1;
          cross_offset[class_index] = 2'(offset);
        end
      end
    end
  end

  // Keep the finished job's history, with a beat restored in the same cycle, its position and
  // tag for its save, in two sets used in turn, because the next job can finish while the save
  // still streams
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_set_q <= 1'b0;
      saved_tag_q <= '0;
    end else if (capture_valid) begin
      capture_set_q <= !capture_set_q;
      if (capture_set_q) begin
        saved_tag_q[1] <= capture_tag;
      end else begin
        saved_tag_q[0] <= capture_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid && capture_set_q) begin
      saved_pos_q[1] <= capture_pos;
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        saved_q[1][class_index] <= CAP_AGES'(hist_d[class_index]);
      end
    end
    if (capture_valid && !capture_set_q) begin
      saved_pos_q[0] <= capture_pos;
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        saved_q[0][class_index] <= CAP_AGES'(hist_d[class_index]);
      end
    end
  end

  assign saved_tag = saved_tag_q;
  assign saved_newest = !capture_set_q;
  assign saved_rows = save_set ? saved_q[1] : saved_q[0];
  assign saved_pos = save_set ? saved_pos_q[1] : saved_pos_q[0];

  // Read one save beat, the last 64 positions oldest first
  always_comb begin
    // The context holds 64 positions
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CAP_AGES-1:0] row;
    /* verilator lint_on UNUSEDSIGNAL */
    save_data = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      row = saved_rows[class_index];
      if ((class_index / CLASSES_PER_BEAT) == int'(save_beat)) begin
        save_data[(class_index%CLASSES_PER_BEAT)*SAVE_HIST_W+:SAVE_HIST_W] =
            flip(row[SAVE_HIST_W-1:0]);
      end
    end
  end

endmodule
