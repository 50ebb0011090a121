// Result writer

module ppk_result
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and completion rings
    // Only the match limit is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_cfg_t                      csr_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ppk_cring_cfg_t    [RINGS-1:0] csr_all_cring_cfg,
    input  logic              [RINGS-1:0] csr_all_cring_clear,
    output ppk_cring_status_t [RINGS-1:0] result_csr_cring_status,

    // Dispatched jobs
    input  logic     dispatch_result_job_valid,
    output logic     result_dispatch_job_ready,
    // Payload and flow fields belong to the lane and the DMA
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_job_t dispatch_all_job,
    /* verilator lint_on UNUSEDSIGNAL */

    // Matches and job ends per lane
    input  logic           [LANES-1:0] track_result_match_valid,
    output logic           [LANES-1:0] result_track_match_ready,
    input  ppk_match_group_t [LANES-1:0] track_result_match,
    input  logic           [LANES-1:0] lane_result_done_valid,
    output logic           [LANES-1:0] result_lane_done_ready,
    input  ppk_lane_done_t [LANES-1:0] lane_result_done,

    // Context saves taken, per lane
    input logic [LANES-1:0]            lane_result_saved_valid,
    input logic [LANES-1:0][TAG_W-1:0] lane_result_saved_tag,

    // Memory writes
    output logic         result_axi_wr_req_valid,
    input  logic         axi_result_wr_req_ready,
    output ppk_wr_req_t  result_axi_wr_req,
    output logic         result_axi_wr_data_valid,
    input  logic         axi_result_wr_data_ready,
    output ppk_wr_data_t result_axi_wr_data,
    input  logic         axi_result_wr_resp_valid,
    output logic         result_axi_wr_resp_ready,
    input  ppk_wr_resp_t axi_result_wr_resp,

    // Releases and events
    output logic                           result_dispatch_release_valid,
    output logic          [     TAG_W-1:0] result_dispatch_release_tag,
    output ppk_slot_ref_t                  result_rsm_ref_dec,
    output logic                           result_irq_cpl_valid,
    output logic          [    RING_W-1:0] result_irq_cpl_ring,
    output logic                           result_csr_cpl_error,
    output logic                           result_csr_result_error,
    output logic          [AXI_ADDR_W-1:0] result_csr_error_addr,
    output logic                           result_csr_job_done,
    output logic                           result_csr_malformed,
    output logic          [           7:0] result_csr_matches,
    output logic                           result_csr_idle
);

  localparam int unsigned RECORDS = WORD_W / 64;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int unsigned SOURCES = LANES + 1;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned MALFORMED_SOURCE = LANES;
  localparam int unsigned WRITE_ENTRIES = 2 * JOB_TAGS;
  localparam int unsigned ENTRY_W = $clog2(WRITE_ENTRIES);
  localparam int unsigned OUTSTANDING_W = $clog2(WRITE_ENTRIES + 1);

  typedef struct packed {
    logic                   cpl;
    logic [SOURCE_W-1:0]    source;
    logic [TAG_W-1:0]       tag;
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [2:0]             len;
    logic [STATUS_W-1:0]    status;
    logic [31:0]            bytes;
    logic [15:0]            overlap;
    logic [31:0]            match_count;
    logic [31:0]            written;
    logic                   limit_hit;
  } issue_t;

  typedef struct packed {
    logic                cpl;
    logic [SOURCE_W-1:0] source;
    logic [2:0]          len;
    ppk_cpl_t            record;
  } data_job_t;

  localparam int unsigned DATA_JOB_W = $bits(data_job_t);

  // Job table
  logic         [          JOB_TAGS-1:0]                    job_valid_q;
  logic         [          JOB_TAGS-1:0]                    job_malformed_q;
  ppk_reason_e  [          JOB_TAGS-1:0]                    job_reason_q;
  logic         [          JOB_TAGS-1:0][       RING_W-1:0] job_ring_q;
  logic         [          JOB_TAGS-1:0][             63:0] job_cookie_q;
  logic         [          JOB_TAGS-1:0][       FLOW_W-1:0] job_flow_q;
  logic         [          JOB_TAGS-1:0][       SLOT_W-1:0] job_slot_q;
  logic         [          JOB_TAGS-1:0][             63:0] job_result_addr_q;
  logic         [          JOB_TAGS-1:0][             31:0] job_limit_q;
  logic         [          JOB_TAGS-1:0][             31:0] job_match_count_q;
  logic         [          JOB_TAGS-1:0][             31:0] job_written_q;
  logic         [          JOB_TAGS-1:0]                    job_limit_hit_q;
  logic         [          JOB_TAGS-1:0]                    job_result_error_q;
  logic                                                     job_ready_q;
  logic                                                     job_accept;
  logic         [                  31:0]                    job_limit;

  // Malformed jobs
  // Each tag is held once, so the queue never refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     malformed_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                     malformed_valid;
  logic         [             TAG_W-1:0]                    malformed_tag;
  logic                                                     malformed_pop;
  // Occupancy is not needed beyond the valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(JOB_TAGS+1)-1:0]                    malformed_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane packers
  logic         [             LANES-1:0]                    final_valid;
  logic         [             LANES-1:0][        TAG_W-1:0] final_tag;
  logic         [             LANES-1:0][             31:0] final_match_count;
  logic         [             LANES-1:0][             31:0] final_written;
  logic         [             LANES-1:0]                    final_limit_hit;
  logic         [             LANES-1:0]                    head_valid;
  logic         [             LANES-1:0]                    head_pop;
  logic         [             LANES-1:0]                    head_cpl;
  logic         [             LANES-1:0][        TAG_W-1:0] head_tag;
  logic         [             LANES-1:0][  BEAT_ADDR_W-1:0] head_beat_addr;
  logic         [             LANES-1:0][              2:0] head_len;
  logic         [             LANES-1:0][     STATUS_W-1:0] head_status;
  logic         [             LANES-1:0][             31:0] head_bytes;
  logic         [             LANES-1:0][             15:0] head_overlap;
  logic         [             LANES-1:0][             31:0] head_match_count;
  logic         [             LANES-1:0][             31:0] head_written;
  logic         [             LANES-1:0]                    head_limit_hit;
  logic         [             LANES-1:0][       WORD_W-1:0] beat_data;
  logic         [             LANES-1:0][      RECORDS-1:0] beat_mask;
  logic         [             LANES-1:0]                    beat_pop;
  logic         [             LANES-1:0][              2:0] lane_records;

  // Completion rings
  logic         [             RINGS-1:0][             15:0] ring_tail_q;
  logic         [             RINGS-1:0]                    ring_phase_q;

  // Issue pipeline
  logic         [           SOURCES-1:0]                    eligible;
  logic         [           SOURCES-1:0]                    grant;
  logic                                                     grant_any;
  issue_t                                                   grant_entry;
  logic                                                     ring_valid_q;
  issue_t                                                   ring_entry_q;
  logic                                                     ring_move;
  logic                                                     build_valid_q;
  issue_t                                                   build_entry_q;
  logic         [        AXI_ADDR_W-1:0]                    build_base_q;
  logic         [                  15:0]                    build_tail_q;
  logic                                                     build_phase_q;
  logic                                                     build_move;
  logic         [            RING_W-1:0]                    ring_select;
  logic         [                  15:0]                    ring_mask;
  ppk_cpl_t                                                 build_record;
  logic         [        AXI_ADDR_W-1:0]                    build_addr;

  // Write request
  logic                                                     req_valid_q;
  ppk_wr_req_t                                              req_q;
  logic                                                     req_cpl_q;
  logic                                                     req_accept;
  logic                                                     req_free;

  // Write data
  logic                                                     data_job_in_ready;
  logic                                                     data_job_valid;
  data_job_t                                                data_job_push;
  data_job_t                                                data_job_head;
  logic                                                     data_job_pop;
  // Occupancy is not needed beyond the ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [                   1:0]                    data_job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [                   1:0]                    reqs_ahead_q;
  logic                                                     burst_running_q;
  logic         [                   2:0]                    beat_index_q;
  logic                                                     data_valid_q;
  ppk_wr_data_t                                             data_q;
  logic                                                     data_load;
  logic         [            WORD_W-1:0]                    source_data;
  logic         [           RECORDS-1:0]                    source_mask;
  logic         [        AXI_STRB_W-1:0]                    source_strb;
  logic                                                     data_last;

  // Write responses
  logic         [          JOB_TAGS-1:0][OUTSTANDING_W-1:0] results_old_q;
  logic         [          JOB_TAGS-1:0][OUTSTANDING_W-1:0] results_new_q;
  logic         [          JOB_TAGS-1:0]                    cpl_out_q;
  logic         [          JOB_TAGS-1:0]                    cpl_formed_q;
  logic         [          JOB_TAGS-1:0][       RING_W-1:0] cpl_ring_q;
  logic         [          JOB_TAGS-1:0][  BEAT_ADDR_W-1:0] cpl_addr_q;
  logic                                                     resp_valid_q;
  ppk_wr_resp_t                                             resp_q;
  logic                                                     resp_error;
  logic                                                     resp_record;
  logic                                                     resp_result;
  logic                                                     irq_valid_q;
  logic         [            RING_W-1:0]                    irq_ring_q;
  logic                                                     cpl_error_q;
  logic                                                     result_error_q;
  logic         [        AXI_ADDR_W-1:0]                    error_addr_q;

  // Addresses of outstanding result bursts, matched to responses by tag and sequence number
  logic         [     WRITE_ENTRIES-1:0]                    entry_valid_q;
  logic         [     WRITE_ENTRIES-1:0][        TAG_W-1:0] entry_tag_q;
  logic         [     WRITE_ENTRIES-1:0][      ENTRY_W-1:0] entry_seq_q;
  logic         [     WRITE_ENTRIES-1:0][  BEAT_ADDR_W-1:0] entry_addr_q;
  logic         [          JOB_TAGS-1:0][      ENTRY_W-1:0] issue_seq_q;
  logic         [          JOB_TAGS-1:0][      ENTRY_W-1:0] answer_seq_q;
  logic         [     OUTSTANDING_W-1:0]                    entries_held_q;
  logic                                                     entry_room;
  logic                                                     entry_take;
  logic         [           ENTRY_W-1:0]                    entry_free;
  logic                                                     entry_fill_q;
  logic         [           ENTRY_W-1:0]                    entry_fill_index_q;
  logic         [     WRITE_ENTRIES-1:0]                    entry_hit;
  logic         [       BEAT_ADDR_W-1:0]                    entry_hit_addr;

  // Releases, once the record is issued and the context save taken
  logic         [          JOB_TAGS-1:0]                    record_done_q;
  logic         [          JOB_TAGS-1:0]                    saved_q;
  logic         [          JOB_TAGS-1:0]                    release_pending;
  logic         [             TAG_W-1:0]                    release_next;
  logic                                                     release_valid_q;
  logic         [             TAG_W-1:0]                    release_tag_q;
  logic         [             TAG_W-1:0]                    release_start_q;

  // Accept jobs; the dispatcher owns the tags, so there is always room
  assign result_dispatch_job_ready = job_ready_q;
  assign job_accept = dispatch_result_job_valid && job_ready_q;
  assign job_limit = (dispatch_all_job.result_capacity < csr_all_cfg.match_limit) ?
                     dispatch_all_job.result_capacity : csr_all_cfg.match_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ready_q <= 1'b0;
    end else begin
      job_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
      job_malformed_q <= '0;
      job_reason_q <= '0;
      job_ring_q <= '0;
      job_slot_q <= '0;
      job_limit_q <= '0;
    end else begin
      if (req_accept && req_cpl_q) begin
        job_valid_q[req_q.tag] <= 1'b0;
      end
      if (job_accept) begin
        job_valid_q[dispatch_all_job.tag] <= 1'b1;
        job_malformed_q[dispatch_all_job.tag] <= dispatch_all_job.malformed;
        job_reason_q[dispatch_all_job.tag] <= dispatch_all_job.reason;
        job_ring_q[dispatch_all_job.tag] <= dispatch_all_job.ring;
        job_slot_q[dispatch_all_job.tag] <= dispatch_all_job.slot;
        job_limit_q[dispatch_all_job.tag] <= job_limit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_cookie_q[dispatch_all_job.tag] <= dispatch_all_job.cookie;
      job_flow_q[dispatch_all_job.tag] <= dispatch_all_job.flow_id;
      job_result_addr_q[dispatch_all_job.tag] <= dispatch_all_job.result_addr;
    end
  end

  // Keep counts of jobs a packer has left, zero until then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_match_count_q <= '0;
      job_written_q <= '0;
      job_limit_hit_q <= '0;
    end else begin
      if (job_accept) begin
        job_match_count_q[dispatch_all_job.tag] <= '0;
        job_written_q[dispatch_all_job.tag] <= '0;
        job_limit_hit_q[dispatch_all_job.tag] <= 1'b0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (final_valid[lane]) begin
          job_match_count_q[final_tag[lane]] <= final_match_count[lane];
          job_written_q[final_tag[lane]] <= final_written[lane];
          job_limit_hit_q[final_tag[lane]] <= final_limit_hit[lane];
        end
      end
    end
  end

  ppk_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(JOB_TAGS)
  ) u_malformed (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_accept && dispatch_all_job.malformed),
      .in_ready (malformed_in_ready),
      .in_data  (dispatch_all_job.tag),
      .out_valid(malformed_valid),
      .out_ready(malformed_pop),
      .out_data (malformed_tag),
      .count    (malformed_count)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ppk_result_lane u_lane (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .track_result_match_valid    (track_result_match_valid[lane]),
        .result_track_match_ready    (result_track_match_ready[lane]),
        .track_result_match          (track_result_match[lane]),
        .lane_result_done_valid      (lane_result_done_valid[lane]),
        .result_lane_done_ready      (result_lane_done_ready[lane]),
        .lane_result_done            (lane_result_done[lane]),
        .table_pack_result_addr      (job_result_addr_q),
        .table_pack_limit            (job_limit_q),
        .table_pack_match_count      (job_match_count_q),
        .table_pack_written          (job_written_q),
        .table_pack_limit_hit        (job_limit_hit_q),
        .pack_table_final_valid      (final_valid[lane]),
        .pack_table_final_tag        (final_tag[lane]),
        .pack_table_final_match_count(final_match_count[lane]),
        .pack_table_final_written    (final_written[lane]),
        .pack_table_final_limit_hit  (final_limit_hit[lane]),
        .pack_writer_head_valid      (head_valid[lane]),
        .writer_pack_head_pop        (head_pop[lane]),
        .pack_writer_head_cpl        (head_cpl[lane]),
        .pack_writer_head_tag        (head_tag[lane]),
        .pack_writer_head_beat_addr  (head_beat_addr[lane]),
        .pack_writer_head_len        (head_len[lane]),
        .pack_writer_head_status     (head_status[lane]),
        .pack_writer_head_bytes      (head_bytes[lane]),
        .pack_writer_head_overlap    (head_overlap[lane]),
        .pack_writer_head_match_count(head_match_count[lane]),
        .pack_writer_head_written    (head_written[lane]),
        .pack_writer_head_limit_hit  (head_limit_hit[lane]),
        .pack_writer_beat_data       (beat_data[lane]),
        .pack_writer_beat_mask       (beat_mask[lane]),
        .writer_pack_beat_pop        (beat_pop[lane]),
        .pack_csr_records            (lane_records[lane])
    );
  end

  // Grant a burst or a completion; a tag has one completion in flight at most. A burst is
  // granted only with an address entry held for it, so a record never waits behind one.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      eligible[lane] = head_valid[lane] &&
                       (head_cpl[lane] ? !cpl_out_q[head_tag[lane]] : entry_room);
    end
    eligible[MALFORMED_SOURCE] = malformed_valid && !cpl_out_q[malformed_tag];
  end

  assign grant_any = (!ring_valid_q || ring_move) && (eligible != '0);

  ppk_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible),
      .advance(grant_any),
      .grant  (grant)
  );

  always_comb begin
    grant_entry = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      head_pop[lane] = grant_any && grant[lane];
      if (grant[lane]) begin
        grant_entry.cpl = head_cpl[lane];
        grant_entry.source = SOURCE_W'(lane);
        grant_entry.tag = head_tag[lane];
        grant_entry.beat_addr = head_beat_addr[lane];
        grant_entry.len = head_len[lane];
        grant_entry.status = head_status[lane];
        grant_entry.bytes = head_bytes[lane];
        grant_entry.overlap = head_overlap[lane];
        grant_entry.match_count = head_match_count[lane];
        grant_entry.written = head_written[lane];
        grant_entry.limit_hit = head_limit_hit[lane];
      end
    end
    malformed_pop = grant_any && grant[MALFORMED_SOURCE];
    if (grant[MALFORMED_SOURCE]) begin
      grant_entry.cpl = 1'b1;
      grant_entry.source = SOURCE_W'(MALFORMED_SOURCE);
      grant_entry.tag = malformed_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= 1'b0;
    end else if (!ring_valid_q || ring_move) begin
      ring_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      ring_entry_q <= grant_entry;
    end
  end

  // Reserve the completion ring entry
  assign ring_move   = ring_valid_q && (!build_valid_q || build_move);
  assign ring_select = job_ring_q[ring_entry_q.tag];
  assign ring_mask   = 16'((17'(1) << csr_all_cring_cfg[ring_select].size_log2) - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tail_q  <= '0;
      ring_phase_q <= '1;
    end else begin
      if (ring_move && ring_entry_q.cpl) begin
        if ((ring_tail_q[ring_select] & ring_mask) == ring_mask) begin
          ring_tail_q[ring_select]  <= '0;
          ring_phase_q[ring_select] <= !ring_phase_q[ring_select];
        end else begin
          ring_tail_q[ring_select] <= ring_tail_q[ring_select] + 1'b1;
        end
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (csr_all_cring_clear[ring]) begin
          ring_tail_q[ring]  <= '0;
          ring_phase_q[ring] <= 1'b1;
        end
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    assign result_csr_cring_status[ring].phase = ring_phase_q[ring];
    assign result_csr_cring_status[ring].tail  = ring_tail_q[ring];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_q <= 1'b0;
    end else if (!build_valid_q || build_move) begin
      build_valid_q <= ring_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_move) begin
      build_entry_q <= ring_entry_q;
      build_base_q  <= csr_all_cring_cfg[ring_select].base;
      build_tail_q  <= ring_tail_q[ring_select];
      build_phase_q <= ring_phase_q[ring_select];
    end
  end

  // Build the request and the completion record; the ring base was taken in the ring stage
  // to keep its read mux off the address adder
  assign build_move = build_valid_q && req_free && data_job_in_ready;
  assign build_addr = build_entry_q.cpl ? (build_base_q + AXI_ADDR_W'({build_tail_q, 5'd0})) :
                      {build_entry_q.beat_addr, 5'd0};

  always_comb begin
    build_record = '0;
    build_record.phase = build_phase_q;
    build_record.cookie = job_cookie_q[build_entry_q.tag];
    build_record.flow_id = 32'(job_flow_q[build_entry_q.tag]);
    if (job_malformed_q[build_entry_q.tag]) begin
      build_record.reason = 8'(job_reason_q[build_entry_q.tag]);
      build_record.status[ST_MALFORMED] = 1'b1;
    end else begin
      build_record.status = build_entry_q.status;
      build_record.status[ST_MATCH_LIMIT] = build_entry_q.status[ST_MATCH_LIMIT] ||
                                            build_entry_q.limit_hit;
      // Take an error response registered this cycle directly, because it reaches the
      // job's error flag only after the record has been formed
      build_record.status[ST_RESULT_ERROR] = build_entry_q.status[ST_RESULT_ERROR] ||
                                             job_result_error_q[build_entry_q.tag] ||
                                             (resp_error &&
                                              (resp_q.tag[TAG_W-1:0] == build_entry_q.tag));
      build_record.match_count = build_entry_q.match_count;
      build_record.written = build_entry_q.written;
      build_record.bytes_scanned = build_entry_q.bytes;
      build_record.overlap_mismatch = build_entry_q.overlap;
    end
  end

  assign req_free   = !req_valid_q || axi_result_wr_req_ready;
  assign req_accept = req_valid_q && axi_result_wr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= build_move;
    end
  end

  always_ff @(posedge clk) begin
    if (build_move) begin
      req_q.addr <= build_addr;
      req_q.len  <= build_entry_q.cpl ? 8'd0 : 8'(build_entry_q.len);
      req_q.tag  <= CLIENT_TAG_W'(build_entry_q.tag);
      req_cpl_q  <= build_entry_q.cpl;
    end
  end

  assign result_axi_wr_req_valid = req_valid_q;
  assign result_axi_wr_req = req_q;

  assign data_job_push.cpl = build_entry_q.cpl;
  assign data_job_push.source = build_entry_q.source;
  assign data_job_push.len = build_entry_q.len;
  assign data_job_push.record = build_record;

  ppk_fifo #(
      .WIDTH(DATA_JOB_W),
      .DEPTH(2)
  ) u_data_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_move),
      .in_ready (data_job_in_ready),
      .in_data  (data_job_push),
      .out_valid(data_job_valid),
      .out_ready(data_job_pop),
      .out_data (data_job_head),
      .count    (data_job_count)
  );

  // Join the record and the save per tag. Several joins can close in one cycle, so one pending
  // tag is released each cycle, taken round robin from the tag after the last one released. A
  // fixed priority would let a stream of malformed jobs on the low tags hold a high tag for ever.
  assign release_pending = record_done_q & saved_q;

  always_comb begin
    logic [TAG_W-1:0] tag;
    release_next = '0;
    for (int offset = JOB_TAGS - 1; offset >= 0; offset--) begin
      tag = release_start_q + TAG_W'(offset);
      if (release_pending[tag]) begin
        release_next = tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done_q <= '0;
      saved_q <= '0;
      release_valid_q <= 1'b0;
      release_tag_q <= '0;
      release_start_q <= '0;
    end else begin
      release_valid_q <= (release_pending != '0);
      if (release_pending != '0) begin
        release_tag_q <= release_next;
        release_start_q <= release_next + TAG_W'(1);
        record_done_q[release_next] <= 1'b0;
        saved_q[release_next] <= 1'b0;
      end
      if (req_accept && req_cpl_q) begin
        record_done_q[req_q.tag] <= 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_result_saved_valid[lane]) begin
          saved_q[lane_result_saved_tag[lane]] <= 1'b1;
        end
      end
      if (job_accept && dispatch_all_job.malformed) begin
        saved_q[dispatch_all_job.tag] <= 1'b1;
      end
    end
  end

  // Release the tag, the flow and the slot together
  assign result_dispatch_release_valid = release_valid_q;
  assign result_dispatch_release_tag = release_tag_q;
  assign result_rsm_ref_dec.valid = release_valid_q && !job_malformed_q[release_tag_q];
  assign result_rsm_ref_dec.slot = job_slot_q[release_tag_q];
  assign result_csr_job_done = req_accept && req_cpl_q;
  assign result_csr_malformed = req_accept && req_cpl_q && job_malformed_q[req_q.tag];

  // Send data only for bursts whose request has been taken
  assign data_load = data_job_valid && (burst_running_q || (reqs_ahead_q != '0)) &&
                     (!data_valid_q || axi_result_wr_data_ready);
  assign data_last = data_job_head.cpl || (beat_index_q == data_job_head.len);
  assign data_job_pop = data_load && data_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reqs_ahead_q <= '0;
      burst_running_q <= 1'b0;
      beat_index_q <= '0;
    end else begin
      reqs_ahead_q <= reqs_ahead_q + 2'(req_accept) - 2'(data_load && !burst_running_q);
      if (data_load) begin
        burst_running_q <= !data_last;
        beat_index_q <= data_last ? '0 : beat_index_q + 1'b1;
      end
    end
  end

  always_comb begin
    beat_pop = '0;
    source_data = '0;
    source_mask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (data_job_head.source == SOURCE_W'(lane)) begin
        beat_pop[lane] = data_load && !data_job_head.cpl;
        source_data = beat_data[lane];
        source_mask = beat_mask[lane];
      end
    end
    for (int index = 0; index < RECORDS; index++) begin
      source_strb[index*8+:8] = {8{source_mask[index]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else if (!data_valid_q || axi_result_wr_data_ready) begin
      data_valid_q <= data_load;
    end
  end

  always_ff @(posedge clk) begin
    if (data_load) begin
      data_q.last <= data_last;
      if (data_job_head.cpl) begin
        data_q.data <= data_job_head.record;
        data_q.strb <= '1;
      end else begin
        data_q.data <= source_data;
        data_q.strb <= source_strb;
      end
    end
  end

  assign result_axi_wr_data_valid = data_valid_q;
  assign result_axi_wr_data = data_q;

  // Classify the response; a tag's responses return in issue order, so the record's comes
  // once no result burst ahead of it is outstanding
  assign resp_error  = resp_valid_q && (resp_q.resp != AXI_RESP_OKAY);
  assign resp_record = resp_valid_q && (results_old_q[resp_q.tag[TAG_W-1:0]] == '0);
  assign resp_result = resp_valid_q && !resp_record;

  // Hold an entry from the grant of a burst to its response
  assign entry_take = grant_any && !grant_entry.cpl;
  assign entry_room = (entries_held_q != OUTSTANDING_W'(WRITE_ENTRIES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_held_q <= '0;
    end else if (entry_take != resp_result) begin
      entries_held_q <= entry_take ? entries_held_q + 1'b1 : entries_held_q - 1'b1;
    end
  end

  // Pick a free entry for a burst at the build stage
  always_comb begin
    entry_free = '0;
    for (int entry = WRITE_ENTRIES - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        entry_free = ENTRY_W'(entry);
      end
    end
  end

  // Find the entry of a result response, the oldest one of its tag
  always_comb begin
    entry_hit_addr = '0;
    for (int entry = 0; entry < WRITE_ENTRIES; entry++) begin
      entry_hit[entry] = resp_result && entry_valid_q[entry] &&
                         (entry_tag_q[entry] == resp_q.tag[TAG_W-1:0]) &&
                         (entry_seq_q[entry] == answer_seq_q[resp_q.tag[TAG_W-1:0]]);
      entry_hit_addr = entry_hit_addr | (entry_hit[entry] ? entry_addr_q[entry] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      issue_seq_q <= '0;
      answer_seq_q <= '0;
      entry_fill_q <= 1'b0;
      entry_fill_index_q <= '0;
    end else begin
      for (int entry = 0; entry < WRITE_ENTRIES; entry++) begin
        if (entry_hit[entry]) begin
          entry_valid_q[entry] <= 1'b0;
        end
        if (build_move && !build_entry_q.cpl && (entry_free == ENTRY_W'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
        end
      end
      if (build_move && !build_entry_q.cpl) begin
        issue_seq_q[build_entry_q.tag] <= issue_seq_q[build_entry_q.tag] + 1'b1;
        entry_fill_index_q <= entry_free;
      end
      if (resp_result) begin
        answer_seq_q[resp_q.tag[TAG_W-1:0]] <= answer_seq_q[resp_q.tag[TAG_W-1:0]] + 1'b1;
      end
      entry_fill_q <= build_move && !build_entry_q.cpl;
    end
  end

  // Write the address from the request register a cycle later, off the address adder. The
  // response cannot return before the request is taken, which is no earlier than that cycle.
  always_ff @(posedge clk) begin
    if (build_move && !build_entry_q.cpl) begin
      entry_tag_q[entry_free] <= build_entry_q.tag;
      entry_seq_q[entry_free] <= issue_seq_q[build_entry_q.tag];
    end
    if (entry_fill_q) begin
      entry_addr_q[entry_fill_index_q] <= req_q.addr[AXI_ADDR_W-1:5];
    end
  end

  // Keep each tag's record address; a tag has one record in flight
  always_ff @(posedge clk) begin
    if (req_accept && req_cpl_q) begin
      cpl_addr_q[req_q.tag] <= req_q.addr[AXI_ADDR_W-1:5];
    end
  end

  // Count outstanding writes per tag; a reused tag's results queue behind the old record
  assign result_axi_wr_resp_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
      resp_q <= '0;
    end else begin
      resp_valid_q <= axi_result_wr_resp_valid;
      if (axi_result_wr_resp_valid) begin
        resp_q <= axi_result_wr_resp;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_old_q <= '0;
      results_new_q <= '0;
      cpl_out_q <= '0;
      cpl_formed_q <= '0;
      cpl_ring_q <= '0;
      job_result_error_q <= '0;
      irq_valid_q <= 1'b0;
      irq_ring_q <= '0;
      cpl_error_q <= 1'b0;
      result_error_q <= 1'b0;
      error_addr_q <= '0;
    end else begin
      irq_valid_q <= 1'b0;
      cpl_error_q <= 1'b0;
      result_error_q <= 1'b0;
      if (job_accept) begin
        job_result_error_q[dispatch_all_job.tag] <= 1'b0;
      end
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        logic issued;
        logic answered;
        logic record_answered;
        issued = req_accept && !req_cpl_q && (req_q.tag == CLIENT_TAG_W'(tag));
        answered = resp_valid_q && (resp_q.tag == CLIENT_TAG_W'(tag));
        record_answered = answered && (results_old_q[tag] == '0);
        if (record_answered) begin
          results_old_q[tag] <= results_new_q[tag] + OUTSTANDING_W'(issued);
          results_new_q[tag] <= '0;
          cpl_out_q[tag] <= 1'b0;
          cpl_formed_q[tag] <= 1'b0;
        end else begin
          if (issued && cpl_out_q[tag]) begin
            results_new_q[tag] <= results_new_q[tag] + 1'b1;
          end
          results_old_q[tag] <= results_old_q[tag] + OUTSTANDING_W'(issued && !cpl_out_q[tag]) -
                                OUTSTANDING_W'(answered);
        end
        if (req_accept && req_cpl_q && (req_q.tag == CLIENT_TAG_W'(tag))) begin
          cpl_out_q[tag] <= 1'b1;
          cpl_ring_q[tag] <= job_ring_q[tag];
        end
        if (build_move && build_entry_q.cpl && (build_entry_q.tag == TAG_W'(tag))) begin
          cpl_formed_q[tag] <= 1'b1;
        end
        if (answered && !record_answered && resp_error && !cpl_formed_q[tag]) begin
          job_result_error_q[tag] <= 1'b1;
        end
      end
      if (resp_record) begin
        irq_valid_q <= 1'b1;
        irq_ring_q  <= cpl_ring_q[resp_q.tag[TAG_W-1:0]];
        if (resp_error) begin
          cpl_error_q  <= 1'b1;
          error_addr_q <= {cpl_addr_q[resp_q.tag[TAG_W-1:0]], 5'd0};
        end
      end else if (resp_error) begin
        result_error_q <= 1'b1;
        error_addr_q <= {entry_hit_addr, 5'd0};
      end
    end
  end

  assign result_irq_cpl_valid = irq_valid_q;
  assign result_irq_cpl_ring = irq_ring_q;
  assign result_csr_cpl_error = cpl_error_q;
  assign result_csr_result_error = result_error_q;
  assign result_csr_error_addr = error_addr_q;

  // Count records written this cycle
  always_comb begin
    result_csr_matches = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      result_csr_matches = result_csr_matches + 8'(lane_records[lane]);
    end
  end

  assign result_csr_idle = (job_valid_q == '0) && (cpl_out_q == '0) && !resp_valid_q &&
                           (results_old_q == '0) && (record_done_q == '0) && (saved_q == '0) &&
                           !release_valid_q;

endmodule
