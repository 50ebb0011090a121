// Lane history window

module ppk_history
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job start, forgets the entry's mapping
    input logic start_valid,
    input logic start_entry,

    // Writes from the decode stage
    input  logic                       write_valid,
    input  logic                       write_entry,
    input  logic                       write_first,
    input  logic                       write_replay,
    input  logic                       write_last,
    input  logic [           2:0]      write_count,
    input  logic [LANE_BYTES-1:0][7:0] write_bytes,
    input  logic [LANE_BYTES-1:0][7:0] write_folded,
    input  logic [    MARK_W-1:0]      write_scan_from,
    input  logic [           7:0]      write_tail_len,
    input  logic [TAIL_BYTES-1:0][7:0] write_tail_bytes,
    input  logic [TAIL_BYTES-1:0][7:0] write_tail_folded,
    output logic                       write_allowed,

    // Tail of each entry at its last byte, for the context save
    output logic [1:0][TAIL_BYTES-1:0][7:0] save_tail,
    output logic [1:0][           7:0]      save_tail_len,

    // Verifier reads, in the positions of the verify entry
    input  logic                    verify_entry,
    input  logic                    hist_valid,
    input  logic [       POS_W-1:0] hist_pos,
    output logic [TAIL_BYTES*8-1:0] hist_data,
    output logic [TAIL_BYTES*8-1:0] hist_folded,
    output logic [   LIT_LEN_W-1:0] hist_len,
    input  logic                    hold_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection works on window indices, the low position bits are enough
    input  logic [       POS_W-1:0] hold_pos,
    input  logic [      MARK_W-1:0] mark_pos
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned INDEX_W = 12;
  localparam int unsigned BYTE_W = $clog2(HISTORY_BYTES);
  localparam int unsigned WORD_BYTES_H = 8;
  localparam int unsigned WORDS = HISTORY_BYTES / WORD_BYTES_H;
  localparam int unsigned WORD_SEL_W = $clog2(WORDS);
  localparam int unsigned SHIFT_W = $clog2(WORD_BYTES_H);
  localparam int unsigned READ_WORDS = TAIL_BYTES / WORD_BYTES_H + 1;
  localparam int unsigned BLOCK_BYTES = TAIL_BYTES / 2;
  localparam int unsigned COUNT_W = $clog2(TAIL_BYTES + 1);

  logic [HISTORY_BYTES*8-1:0]                     raw_q;
  logic [HISTORY_BYTES*8-1:0]                     folded_q;
  logic [        INDEX_W-1:0]                     verify_delta;
  logic [         MARK_W-1:0]                     verify_restart;
  logic [        INDEX_W-1:0]                     write_index_q;
  logic [                1:0]                     entry_active_q;
  logic [                1:0][       INDEX_W-1:0] delta_q;
  logic [                1:0][        MARK_W-1:0] restart_pos_q;
  logic [        INDEX_W-1:0]                     keep_from_q;

  logic                                           tail_write;
  logic [        INDEX_W-1:0]                     tail_index;
  logic [        INDEX_W-1:0]                     write_end;
  logic [        INDEX_W-1:0]                     next_write_index;
  logic [        INDEX_W-1:0]                     first_delta;
  logic [         MARK_W-1:0]                     first_restart;
  logic                                           scan_write;

  logic [     TAIL_BYTES-1:0][               7:0] capture_q;
  logic [        COUNT_W-1:0]                     capture_len_q;
  logic [     TAIL_BYTES-1:0][               7:0] capture_base;
  logic [        COUNT_W-1:0]                     capture_base_len;
  logic [     TAIL_BYTES-1:0][               7:0] capture_next;
  logic [        COUNT_W-1:0]                     capture_next_len;

  logic [         BYTE_W-1:0]                     read_end;
  logic [         BYTE_W-1:0]                     read_start;
  logic [     READ_WORDS-1:0][WORD_BYTES_H*8-1:0] read_raw_q;
  logic [     READ_WORDS-1:0][WORD_BYTES_H*8-1:0] read_folded_q;
  logic [        SHIFT_W-1:0]                     read_shift_q;
  logic [        COUNT_W-1:0]                     read_count_q;
  logic [        COUNT_W-1:0]                     read_count;
  logic [         MARK_W-1:0]                     read_span;

  logic [        INDEX_W-1:0]                     hold_index;
  logic [        INDEX_W-1:0]                     mark_index;
  logic [        INDEX_W-1:0]                     oldest_index;

  // Place the tail of a new job on the next 32-byte block
  assign tail_write = write_valid && write_first && (write_tail_len != '0);
  assign tail_index = (write_index_q + INDEX_W'(BLOCK_BYTES - 1)) & ~INDEX_W'(BLOCK_BYTES - 1);
  assign scan_write = write_valid && !write_replay && (write_count != '0);

  always_comb begin
    write_end = write_index_q + INDEX_W'(write_count);
    if (write_replay) begin
      write_end = write_index_q;
    end
    if (write_first && (write_tail_len != '0)) begin
      write_end = tail_index + INDEX_W'(TAIL_BYTES);
    end
  end

  // Hold back a write that would reach a byte the verifier still needs
  assign write_allowed = ((write_end - keep_from_q) <= INDEX_W'(HISTORY_BYTES));

  // Map the entry's positions at its first beat
  always_comb begin
    if (write_tail_len != '0) begin
      first_delta   = tail_index + INDEX_W'(TAIL_BYTES) - write_scan_from[INDEX_W-1:0];
      first_restart = write_scan_from - MARK_W'(write_tail_len);
    end else begin
      first_delta   = write_index_q - write_scan_from[INDEX_W-1:0];
      first_restart = write_scan_from;
    end
  end

  always_comb begin
    next_write_index = write_index_q;
    if (tail_write) begin
      next_write_index = tail_index + INDEX_W'(TAIL_BYTES);
    end else if (scan_write) begin
      next_write_index = write_index_q + INDEX_W'(write_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      entry_active_q <= '0;
      delta_q <= '0;
      restart_pos_q <= '0;
    end else begin
      write_index_q <= next_write_index;
      if (start_valid) begin
        entry_active_q[start_entry] <= 1'b0;
      end
      if (write_valid && write_first) begin
        entry_active_q[write_entry] <= 1'b1;
        delta_q[write_entry] <= first_delta;
        restart_pos_q[write_entry] <= first_restart;
      end
    end
  end

  // Store bytes, with the window index wrapped before it is scaled
  always_ff @(posedge clk) begin
    if (tail_write) begin
      for (int offset = 0; offset < TAIL_BYTES; offset++) begin
        logic [BYTE_W-1:0] byte_index;
        byte_index = tail_index[BYTE_W-1:0] + BYTE_W'(offset);
        raw_q[8*byte_index+:8] <= write_tail_bytes[offset];
        folded_q[8*byte_index+:8] <= write_tail_folded[offset];
      end
    end
    if (scan_write) begin
      for (int offset = 0; offset < LANE_BYTES; offset++) begin
        logic [BYTE_W-1:0] byte_index;
        byte_index = write_index_q[BYTE_W-1:0] + BYTE_W'(offset);
        if (3'(offset) < write_count) begin
          raw_q[8*byte_index+:8] <= write_bytes[offset];
          folded_q[8*byte_index+:8] <= write_folded[offset];
        end
      end
    end
  end

  // Track the last 64 bytes of the job for its save
  always_comb begin
    capture_base = capture_q;
    capture_base_len = capture_len_q;
    if (write_first) begin
      capture_base = '0;
      capture_base_len = COUNT_W'(write_tail_len);
      for (int offset = 0; offset < TAIL_BYTES; offset++) begin
        if (COUNT_W'(TAIL_BYTES - 1 - offset) < COUNT_W'(write_tail_len)) begin
          capture_base[offset] = write_tail_bytes[offset];
        end
      end
    end
    capture_next = capture_base;
    capture_next_len = capture_base_len;
    if (!write_replay) begin
      for (int step = 0; step < LANE_BYTES; step++) begin
        if (3'(step) < write_count) begin
          capture_next = {write_bytes[step], capture_next[TAIL_BYTES-1:1]};
        end
      end
      if ((capture_base_len + COUNT_W'(write_count)) > COUNT_W'(TAIL_BYTES)) begin
        capture_next_len = COUNT_W'(TAIL_BYTES);
      end else begin
        capture_next_len = capture_base_len + COUNT_W'(write_count);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
      capture_len_q <= '0;
      save_tail <= '0;
      save_tail_len <= '0;
    end else if (write_valid) begin
      capture_q <= capture_next;
      capture_len_q <= capture_next_len;
      if (write_last) begin
        save_tail[write_entry] <= capture_next;
        save_tail_len[write_entry] <= 8'(capture_next_len);
      end
    end
  end

  // Protect from the older of the hold and the lane's own watermark
  assign verify_delta = delta_q[verify_entry];
  assign verify_restart = restart_pos_q[verify_entry];
  assign hold_index = hold_pos[INDEX_W-1:0] + verify_delta;
  assign mark_index = mark_pos[INDEX_W-1:0] + verify_delta;

  always_comb begin
    oldest_index = mark_index;
    if (hold_valid && ((write_index_q - hold_index) > (write_index_q - mark_index))) begin
      oldest_index = hold_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_from_q <= '0;
    end else if (entry_active_q[verify_entry]) begin
      keep_from_q <= oldest_index - INDEX_W'(TAIL_BYTES - 1);
    end else begin
      keep_from_q <= next_write_index;
    end
  end

  // Read the words under the window
  assign read_end   = hist_pos[BYTE_W-1:0] + verify_delta[BYTE_W-1:0];
  assign read_start = read_end - BYTE_W'(TAIL_BYTES - 1);
  assign read_span  = {1'b0, hist_pos} - verify_restart;

  always_comb begin
    if ({1'b0, hist_pos} < verify_restart) begin
      read_count = '0;
    end else if (read_span >= MARK_W'(TAIL_BYTES - 1)) begin
      read_count = COUNT_W'(TAIL_BYTES);
    end else begin
      read_count = COUNT_W'(read_span) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_valid) begin
      for (int word = 0; word < READ_WORDS; word++) begin
        logic [WORD_SEL_W-1:0] word_index;
        word_index = read_start[BYTE_W-1:SHIFT_W] + WORD_SEL_W'(word);
        read_raw_q[word] <= raw_q[64*word_index+:64];
        read_folded_q[word] <= folded_q[64*word_index+:64];
      end
      read_shift_q <= read_start[SHIFT_W-1:0];
      read_count_q <= read_count;
    end
  end

  // Tell the verifier how many bytes end at the read position since the restart point
  assign hist_len = LIT_LEN_W'(read_count_q);

  // Align the window and clear bytes before the restart point
  always_comb begin
    logic [READ_WORDS*WORD_BYTES_H-1:0][7:0] raw_bytes;
    logic [READ_WORDS*WORD_BYTES_H-1:0][7:0] folded_bytes;
    raw_bytes = read_raw_q;
    folded_bytes = read_folded_q;
    for (int offset = 0; offset < TAIL_BYTES; offset++) begin
      if (COUNT_W'(TAIL_BYTES - 1 - offset) < read_count_q) begin
        hist_data[8*offset+:8]   = raw_bytes[offset+int'(read_shift_q)];
        hist_folded[8*offset+:8] = folded_bytes[offset+int'(read_shift_q)];
      end else begin
        hist_data[8*offset+:8]   = 8'd0;
        hist_folded[8*offset+:8] = 8'd0;
      end
    end
  end

endmodule
