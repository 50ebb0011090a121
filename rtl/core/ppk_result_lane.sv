// Result packer of one lane

module ppk_result_lane
  import ppk_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 8,
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned RECORDS = WORD_W / 64,
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 5
) (
    input logic clk,
    input logic rst_n,

    // Matches and job ends from the lane
    input  logic           track_result_match_valid,
    output logic           result_track_match_ready,
    input  ppk_match_group_t track_result_match,
    input  logic           lane_result_done_valid,
    output logic           result_lane_done_ready,
    input  ppk_lane_done_t lane_result_done,

    // Job details by tag
    input logic [JOB_TAGS-1:0][63:0] table_pack_result_addr,
    input logic [JOB_TAGS-1:0][31:0] table_pack_limit,
    input logic [JOB_TAGS-1:0][31:0] table_pack_match_count,
    input logic [JOB_TAGS-1:0][31:0] table_pack_written,
    input logic [JOB_TAGS-1:0]       table_pack_limit_hit,

    // Counts of a job the packer has left
    output logic             pack_table_final_valid,
    output logic [TAG_W-1:0] pack_table_final_tag,
    output logic [     31:0] pack_table_final_match_count,
    output logic [     31:0] pack_table_final_written,
    output logic             pack_table_final_limit_hit,

    // Bursts and completions in order
    output logic                   pack_writer_head_valid,
    input  logic                   writer_pack_head_pop,
    output logic                   pack_writer_head_cpl,
    output logic [      TAG_W-1:0] pack_writer_head_tag,
    output logic [BEAT_ADDR_W-1:0] pack_writer_head_beat_addr,
    output logic [            2:0] pack_writer_head_len,
    output logic [   STATUS_W-1:0] pack_writer_head_status,
    output logic [           31:0] pack_writer_head_bytes,
    output logic [           15:0] pack_writer_head_overlap,
    output logic [           31:0] pack_writer_head_match_count,
    output logic [           31:0] pack_writer_head_written,
    output logic                   pack_writer_head_limit_hit,

    // Beats of the oldest burst
    output logic [ WORD_W-1:0] pack_writer_beat_data,
    output logic [RECORDS-1:0] pack_writer_beat_mask,
    input  logic               writer_pack_beat_pop,

    output logic [2:0] pack_csr_records
);

  localparam int unsigned PTR_W = $clog2(BUFFER_BEATS) + 1;

  typedef struct packed {
    logic                   cpl;
    logic [TAG_W-1:0]       tag;
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [2:0]             len;
    logic [STATUS_W-1:0]    status;
    logic [31:0]            bytes;
    logic [15:0]            overlap;
    logic [31:0]            match_count;
    logic [31:0]            written;
    logic                   limit_hit;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Input registers
  logic                                                          match_valid_q;
  // The group's mask is followed in left_q
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_match_group_t                                              group_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [         EVENTS_PER_CYCLE-1:0]                left_q;
  logic           [         EVENTS_PER_CYCLE-1:0][          2:0] rank;
  logic           [                      2:0]                    left_count;
  logic           [                      2:0]                    write_count;
  logic           [         EVENTS_PER_CYCLE-1:0]                taken;
  logic           [                      2:0]                    taken_count;
  logic           [              RECORDS-1:0]                    record_write;
  logic           [              RECORDS-1:0][   RULE_W-1:0]     record_rule;
  logic                                                          group_last;
  // Only the tag and end position of the group are read from it
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_match_t                                                    match_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [                     63:0]                    match_addr_q;
  logic           [                     31:0]                    match_limit_q;
  logic                                                          match_take;
  logic                                                          done_valid_q;
  ppk_lane_done_t                                                done_q;

  // Packer state
  logic                                                          active_q;
  logic           [                TAG_W-1:0]                    tag_q;
  logic           [                     63:0]                    addr_q;
  logic           [                     31:0]                    room_q;
  logic           [                     31:0]                    count_q;
  logic           [                     31:0]                    written_q;
  logic                                                          limit_hit_q;
  logic                                                          beat_open_q;
  logic           [                      3:0]                    burst_beats_q;
  logic           [          BEAT_ADDR_W-1:0]                    burst_addr_q;

  // Beat buffer
  logic           [         BUFFER_BEATS-1:0][RECORDS-1:0][63:0] records_q;
  logic           [         BUFFER_BEATS-1:0][RECORDS-1:0]       mask_q;
  logic           [                PTR_W-1:0]                    write_ptr_q;
  logic           [                PTR_W-1:0]                    read_ptr_q;
  logic           [                PTR_W-1:0]                    closed_beats;

  // Queue
  entry_t                                                        push_entry;
  logic                                                          push_valid;
  logic                                                          queue_in_ready;
  entry_t                                                        head_entry;
  // Occupancy is not needed beyond the ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(QUEUE_DEPTH+1)-1:0]                    queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Actions of this cycle
  logic                                                          done_blocked;
  logic                                                          done_leave;
  logic                                                          done_post;
  logic                                                          match_leave;
  logic                                                          leave;
  logic                                                          record_step;
  logic                                                          buffer_room;

  // Values of the job a record joins
  logic           [                     63:0]                    join_addr;
  logic           [                     31:0]                    join_room;
  logic           [                      2:0]                    room_cap;
  logic           [                      2:0]                    beat_fit;
  logic           [                     31:0]                    join_count;
  logic           [                     31:0]                    join_written;
  logic                                                          join_open;
  logic           [                      3:0]                    join_beats;
  logic           [          BEAT_ADDR_W-1:0]                    join_burst_addr;
  logic                                                          keep;
  logic           [                      1:0]                    record_index;
  logic                                                          beat_full;
  logic                                                          burst_full;
  logic           [                      3:0]                    leave_beats;

  assign closed_beats = write_ptr_q - read_ptr_q;
  assign buffer_room = (closed_beats < PTR_W'(BUFFER_BEATS));

  // Take a group of matches and look up its job
  assign result_track_match_ready = !match_valid_q || match_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid_q <= 1'b0;
    end else if (result_track_match_ready) begin
      match_valid_q <= track_result_match_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_track_match_ready && track_result_match_valid) begin
      group_q <= track_result_match;
      match_addr_q <= table_pack_result_addr[track_result_match.tag];
      match_limit_q <= table_pack_limit[track_result_match.tag];
    end
  end

  // Keep the matches of the group not yet taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
    end else if (result_track_match_ready) begin
      left_q <= track_result_match_valid ? track_result_match.valid : '0;
    end else if (record_step) begin
      left_q <= left_q & ~taken;
    end
  end

  // Write as many of the group's matches as fit in the open beat and under the limit, lowest
  // slot first. Past the limit every match left is dropped at once, because none of them can
  // be written.
  always_comb begin
    match_q = '0;
    match_q.tag = group_q.tag;
    match_q.end_pos = group_q.end_pos;
  end

  always_comb begin
    left_count = '0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      rank[slot] = left_count;
      left_count = left_count + 3'(left_q[slot]);
    end
    room_cap = (join_room[31:2] != '0) ? 3'd4 : join_room[2:0];
    beat_fit = 3'(RECORDS) - 3'(record_index);
    write_count = left_count;
    if (beat_fit < write_count) begin
      write_count = beat_fit;
    end
    if (room_cap < write_count) begin
      write_count = room_cap;
    end
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      taken[slot] = left_q[slot] && (!keep || (rank[slot] < write_count));
    end
    taken_count = keep ? write_count : left_count;
  end

  // Route each written match to its record of the beat
  always_comb begin
    logic [EVENTS_PER_CYCLE-1:0][RULE_W-1:0] rules;
    rules = group_q.rule;
    record_write = '0;
    record_rule = '0;
    for (int index = 0; index < RECORDS; index++) begin
      for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
        if (keep && taken[slot] && ((3'(record_index) + rank[slot]) == 3'(index))) begin
          record_write[index] = 1'b1;
          record_rule[index] = rules[slot];
        end
      end
    end
  end

  assign group_last = (left_q == taken);

  // Hold one job end
  assign result_lane_done_ready = !done_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (lane_result_done_valid && result_lane_done_ready) begin
      done_valid_q <= 1'b1;
    end else if (done_post) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_result_done_valid && result_lane_done_ready) begin
      done_q <= lane_result_done;
    end
  end

  // Choose the action; a job end waits for its last match
  assign done_blocked = match_valid_q && (match_q.tag == done_q.tag);
  assign done_leave = done_valid_q && !done_blocked && active_q && (tag_q == done_q.tag) &&
                      queue_in_ready;
  assign done_post = done_valid_q && !done_blocked && !(active_q && (tag_q == done_q.tag)) &&
                     queue_in_ready;
  assign match_leave = !done_leave && !done_post && match_valid_q && active_q &&
                       (tag_q != match_q.tag) && queue_in_ready;
  assign leave = done_leave || match_leave;
  assign record_step = !done_leave && !done_post && match_valid_q &&
                       !(active_q && (tag_q != match_q.tag)) && queue_in_ready && buffer_room;
  assign match_take = record_step && group_last;

  // Start a job at its first record
  always_comb begin
    if (active_q) begin
      join_addr = addr_q;
      join_room = room_q;
      join_count = count_q;
      join_written = written_q;
      join_open = beat_open_q;
      join_beats = burst_beats_q;
    end else begin
      join_addr = match_addr_q;
      join_room = match_limit_q;
      join_count = '0;
      join_written = '0;
      join_open = 1'b0;
      join_beats = '0;
    end
    join_burst_addr = (!join_open && (join_beats == '0)) ? join_addr[63:5] : burst_addr_q;
    keep = (join_room != '0);
    record_index = join_addr[4:3];
    beat_full = (write_count == beat_fit);
    burst_full = beat_full && (join_addr[7:5] == 3'd7);
  end

  assign leave_beats = burst_beats_q + 4'(beat_open_q);

  // Build the queue entry
  always_comb begin
    push_valid = 1'b0;
    push_entry = '0;
    if (done_post) begin
      push_valid = 1'b1;
      push_entry.cpl = 1'b1;
      push_entry.tag = done_q.tag;
      push_entry.status = done_q.status;
      push_entry.bytes = done_q.bytes_scanned;
      push_entry.overlap = done_q.overlap_mismatch;
      push_entry.match_count = table_pack_match_count[done_q.tag];
      push_entry.written = table_pack_written[done_q.tag];
      push_entry.limit_hit = table_pack_limit_hit[done_q.tag];
    end else if (leave) begin
      push_valid = (leave_beats != '0);
      push_entry.tag = tag_q;
      push_entry.beat_addr = burst_addr_q;
      push_entry.len = 3'(leave_beats - 1'b1);
    end else if (record_step && keep && burst_full) begin
      push_valid = 1'b1;
      push_entry.tag = match_q.tag;
      push_entry.beat_addr = join_burst_addr;
      push_entry.len = 3'(join_beats);
    end
  end

  ppk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (queue_in_ready),
      .in_data  (push_entry),
      .out_valid(pack_writer_head_valid),
      .out_ready(writer_pack_head_pop),
      .out_data (head_entry),
      .count    (queue_count)
  );

  assign pack_writer_head_cpl = head_entry.cpl;
  assign pack_writer_head_tag = head_entry.tag;
  assign pack_writer_head_beat_addr = head_entry.beat_addr;
  assign pack_writer_head_len = head_entry.len;
  assign pack_writer_head_status = head_entry.status;
  assign pack_writer_head_bytes = head_entry.bytes;
  assign pack_writer_head_overlap = head_entry.overlap;
  assign pack_writer_head_match_count = head_entry.match_count;
  assign pack_writer_head_written = head_entry.written;
  assign pack_writer_head_limit_hit = head_entry.limit_hit;

  // Leave a job: close its beat and burst and save its counts
  assign pack_table_final_valid = leave;
  assign pack_table_final_tag = tag_q;
  assign pack_table_final_match_count = count_q;
  assign pack_table_final_written = written_q;
  assign pack_table_final_limit_hit = limit_hit_q;

  // Advance the packer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      tag_q <= '0;
      addr_q <= '0;
      room_q <= '0;
      count_q <= '0;
      written_q <= '0;
      limit_hit_q <= 1'b0;
      beat_open_q <= 1'b0;
      burst_beats_q <= '0;
      burst_addr_q <= '0;
      write_ptr_q <= '0;
    end else if (leave) begin
      active_q <= 1'b0;
      beat_open_q <= 1'b0;
      burst_beats_q <= '0;
      if (beat_open_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end else if (record_step) begin
      active_q <= 1'b1;
      tag_q <= match_q.tag;
      room_q <= join_room - 32'(write_count);
      count_q <= join_count + 32'(taken_count);
      if (!active_q) begin
        limit_hit_q <= 1'b0;
      end
      if (keep) begin
        addr_q <= join_addr + {58'd0, write_count, 3'd0};
        written_q <= join_written + 32'(write_count);
        burst_addr_q <= join_burst_addr;
        if (beat_full) begin
          write_ptr_q   <= write_ptr_q + 1'b1;
          beat_open_q   <= 1'b0;
          burst_beats_q <= burst_full ? '0 : join_beats + 1'b1;
        end else begin
          beat_open_q   <= 1'b1;
          burst_beats_q <= join_beats;
        end
      end else begin
        addr_q <= join_addr;
        written_q <= join_written;
        limit_hit_q <= 1'b1;
        beat_open_q <= join_open;
        burst_beats_q <= join_beats;
      end
    end
  end

  // Place the record in the open beat
  for (genvar entry = 0; entry < BUFFER_BEATS; entry++) begin : g_entry
    logic entry_write;

    assign entry_write = record_step && keep && (write_ptr_q[PTR_W-2:0] == (PTR_W - 1)'(entry));

    for (genvar index = 0; index < RECORDS; index++) begin : g_record
      always_ff @(posedge clk) begin
        if (entry_write && record_write[index]) begin
          records_q[entry][index] <= {16'd0, 16'(record_rule[index]), match_q.end_pos};
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q[entry][index] <= 1'b0;
        end else if (entry_write) begin
          if (record_write[index]) begin
            mask_q[entry][index] <= 1'b1;
          end else if (!join_open) begin
            mask_q[entry][index] <= 1'b0;
          end
        end
      end
    end
  end

  // Hand beats to the writer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (writer_pack_beat_pop) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  assign pack_writer_beat_data = records_q[read_ptr_q[PTR_W-2:0]];
  assign pack_writer_beat_mask = mask_q[read_ptr_q[PTR_W-2:0]];
  assign pack_csr_records = (record_step && keep) ? write_count : 3'd0;

endmodule
