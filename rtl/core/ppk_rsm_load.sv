// Ruleset image loader

module ppk_rsm_load
  import ppk_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 64,
    localparam int unsigned TABLE_WORDS = IMG_DECODE_BEATS + IMG_PREFILTER_BEATS +
                                        APPROX_LITS * IMG_APPROX_BEATS_PER_LIT,
    localparam int unsigned TABLE_ADDR_W = $clog2(SLOTS * TABLE_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Load start from the command queue
    input  logic                  rsm_load_start_valid,
    output logic                  load_rsm_start_ready,
    input  logic [    SLOT_W-1:0] rsm_load_start_slot,
    input  logic [AXI_ADDR_W-1:0] rsm_load_start_addr,
    input  logic [          31:0] rsm_load_start_len,

    // Regions of every slot
    input logic [SLOTS-1:0][31:0] rsm_load_lit_region,
    input logic [SLOTS-1:0][31:0] rsm_load_rule_region,
    input logic [SLOTS-1:0]       rsm_load_slot_used,

    // Image reads
    output logic         rsm_axi_rd_req_valid,
    input  logic         axi_rsm_rd_req_ready,
    output ppk_rd_req_t  rsm_axi_rd_req,
    input  logic         axi_rsm_rd_resp_valid,
    output logic         rsm_axi_rd_resp_ready,
    // One tag in order, so the tag and last flag carry nothing new
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_rd_resp_t axi_rsm_rd_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Literal and rule store words
    output logic          rsm_verify_store_wr_valid,
    input  logic          verify_rsm_store_wr_ready,
    output ppk_store_wr_t rsm_verify_store_wr,

    // Resident table words
    output logic                    load_table_wr_valid,
    input  logic                    table_load_wr_ready,
    output logic [TABLE_ADDR_W-1:0] load_table_wr_addr,
    output logic [      WORD_W-1:0] load_table_wr_data,

    // Load result
    output logic                               load_rsm_done_valid,
    output logic             [     SLOT_W-1:0] load_rsm_done_slot,
    output ppk_load_error_e                    load_rsm_done_error,
    output logic             [           31:0] load_rsm_done_key,
    output ppk_index_class_t [LEN_CLASSES-1:0] load_rsm_done_index_class,
    output logic                               load_rsm_read_error,
    output logic             [ AXI_ADDR_W-1:0] load_rsm_error_addr,
    output logic                               load_rsm_busy
);

  localparam int unsigned BURST_BEATS = 8;
  localparam int unsigned TABLE_FIXED = IMG_DECODE_BEATS + IMG_PREFILTER_BEATS;
  // The shortest image has one rule word and no literal words
  localparam int unsigned IMAGE_MIN_BEATS = 1 + TABLE_FIXED + 1;
  localparam int unsigned IMAGE_MAX_BEATS = 1 + TABLE_WORDS + LIT_STORE_WORDS + RULE_STORE_WORDS;
  localparam int unsigned BEATS_W = $clog2(IMAGE_MAX_BEATS + 1);
  localparam int unsigned BUFFER_W = $clog2(BUFFER_BEATS);
  localparam int unsigned CREDIT_W = $clog2(BUFFER_BEATS + 1);
  // The approximate table's end can equal TABLE_WORDS (256 in the reduced build), so the offset
  // has room for it
  localparam int unsigned OFFSET_W = $clog2(TABLE_WORDS + 1);
  localparam int unsigned REGION_W = 17;
  localparam int unsigned COLUMN_W = STORE_BANK_W + 3;
  localparam int unsigned LINE_WORDS = STORE_BANKS;

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_HEADER = 3'd1,
    PHASE_CHECK  = 3'd2,
    PHASE_DECIDE = 3'd3,
    PHASE_TABLE  = 3'd4,
    PHASE_STORE  = 3'd5,
    PHASE_FINISH = 3'd6,
    PHASE_DRAIN  = 3'd7
  } phase_e;

  typedef struct packed {
    logic [15:0] words;
    logic [15:0] base;
  } region_t;

  typedef logic [BUCKET_FIRST_W-1:0] bucket_bound_t;

  phase_e                                  phase_q;
  logic                 [      SLOT_W-1:0] slot_q;
  logic                 [            26:0] image_beats_q;
  region_t                                 lit_region_q;
  region_t                                 rule_region_q;
  ppk_load_error_e                         error_q;

  // Issue state
  logic                                    issuing_q;
  logic                 [  AXI_ADDR_W-1:0] issue_addr_q;
  logic                 [     BEATS_W-1:0] issue_left_q;
  logic                 [    CREDIT_W-1:0] credit_q;
  logic                 [     BEATS_W-1:0] pending_q;
  logic                                    req_valid_q;
  ppk_rd_req_t                             req_q;
  logic                 [             3:0] burst_room;
  logic                 [             3:0] burst_beats;
  logic                                    launch;
  logic                 [  AXI_ADDR_W-9:0] page_next_q;
  logic                                    page_ready_q;
  logic                 [             8:0] page_offset_next;
  logic                                    req_accept;

  // Receive state
  logic                                    resp_accept;
  logic                 [  AXI_ADDR_W-1:0] receive_addr_q;
  logic                                    read_error_q;
  logic                                    read_error_pulse_q;
  logic                 [  AXI_ADDR_W-1:0] error_addr_q;

  // Beat buffer
  logic                 [    BUFFER_W-1:0] buffer_write_ptr_q;
  logic                 [    BUFFER_W-1:0] buffer_read_ptr_q;
  logic                 [    CREDIT_W-1:0] buffer_count_q;
  logic                                    buffer_read;
  logic                                    buffer_read_q;
  logic                 [      WORD_W-1:0] buffer_read_data;
  logic                                    head_valid;
  logic                                    head_pop;
  logic                 [      WORD_W-1:0] head_data;
  logic                 [             1:0] head_count;
  // Reads are issued only with room counted, so the head never refuses
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    head_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header checks
  // The reserved header fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_image_hdr_t                          header_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    magic_bad_q;
  logic                                    count_bad_q;
  logic                                    length_bad_q;
  logic                                    fit_bad_q;
  logic                                    overlap_bad_q;
  logic                                    magic_bad;
  logic                                    count_bad;
  logic                                    length_bad;
  logic                                    fit_bad;
  logic                                    overlap_bad;
  logic                                    words_bad;
  logic                                    layout_bad;
  ppk_index_class_hdr_t [ LEN_CLASSES-1:0] header_class;
  bucket_bound_t        [   LEN_CLASSES:0] bucket_bound;
  logic                 [    REGION_W+1:0] image_total;
  logic                                    start_length_ok;

  // Section writers
  logic                 [    OFFSET_W-1:0] table_offset_q;
  logic                 [TABLE_ADDR_W-1:0] table_addr_q;
  logic                 [    OFFSET_W-1:0] approx_end_q;
  logic                                    table_need_beat;
  logic                                    table_write;
  logic                                    store_valid_q;
  ppk_store_wr_t                           store_q;
  logic                                    store_load;
  logic                                    store_rule_q;
  logic                 [ RULE_ADDR_W-1:0] store_offset_q;
  logic                 [ RULE_ADDR_W-1:0] store_base;
  logic                 [            15:0] store_left_q;
  logic                                    drained;

  logic                                    done_valid_q;
  ppk_load_error_e                         done_error_q;

  assign load_rsm_start_ready = (phase_q == PHASE_IDLE);
  assign load_rsm_busy = (phase_q != PHASE_IDLE);

  // Check the length before any read
  assign start_length_ok = (rsm_load_start_len[4:0] == '0) &&
                           (rsm_load_start_len[31:5] >= 27'(IMAGE_MIN_BEATS)) &&
                           (rsm_load_start_len[31:5] <= 27'(IMAGE_MAX_BEATS));

  // Issue bursts within the buffer credit, never across 256 bytes
  assign burst_room = 4'(BURST_BEATS) - {1'b0, issue_addr_q[7:5]};
  assign burst_beats = (issue_left_q < BEATS_W'(burst_room)) ? issue_left_q[3:0] : burst_room;
  assign launch = issuing_q && !req_valid_q && page_ready_q && (issue_left_q != '0) &&
                  (credit_q >= CREDIT_W'(burst_beats));
  assign req_accept = req_valid_q && axi_rsm_rd_req_ready;

  assign rsm_axi_rd_req_valid = req_valid_q;
  assign rsm_axi_rd_req = req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (launch) begin
      req_valid_q <= 1'b1;
    end else if (req_accept) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      req_q.addr <= issue_addr_q;
      req_q.len  <= 8'(burst_beats - 1'b1);
      req_q.tag  <= '0;
    end
  end

  // Step the address inside its 256-byte page; the next page is counted a cycle ahead
  // A burst ends at most at the page end, so only the low byte needs an adder on the launch
  // path. The page increment is registered, and a launch waits a cycle after any address
  // change so that it is current.
  assign page_offset_next = {1'b0, issue_addr_q[7:0]} + {burst_beats, 5'd0};

  always_ff @(posedge clk) begin
    page_next_q <= issue_addr_q[AXI_ADDR_W-1:8] + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_ready_q <= 1'b0;
    end else begin
      page_ready_q <= !(rsm_load_start_valid && load_rsm_start_ready) && !launch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      issue_addr_q <= '0;
      issue_left_q <= '0;
    end else if (rsm_load_start_valid && load_rsm_start_ready) begin
      issuing_q <= start_length_ok;
      issue_addr_q <= rsm_load_start_addr;
      issue_left_q <= BEATS_W'(rsm_load_start_len[31:5]);
    end else if ((phase_q == PHASE_DECIDE && (magic_bad_q || count_bad_q || length_bad_q ||
                                              fit_bad_q || overlap_bad_q)) || read_error_q) begin
      issuing_q <= 1'b0;
    end else if (launch) begin
      issue_addr_q <= {
        page_offset_next[8] ? page_next_q : issue_addr_q[AXI_ADDR_W-1:8], page_offset_next[7:0]
      };
      issue_left_q <= issue_left_q - BEATS_W'(burst_beats);
    end
  end

  // Track buffer credit and beats owed by memory
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q  <= CREDIT_W'(BUFFER_BEATS);
      pending_q <= '0;
    end else begin
      credit_q  <= credit_q - (launch ? CREDIT_W'(burst_beats) : '0) + CREDIT_W'(buffer_read);
      pending_q <= pending_q + (launch ? BEATS_W'(burst_beats) : '0) - BEATS_W'(resp_accept);
    end
  end

  // Receive beats; credit guarantees room
  assign rsm_axi_rd_resp_ready = 1'b1;
  assign resp_accept = axi_rsm_rd_resp_valid && (pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_addr_q <= '0;
      read_error_q <= 1'b0;
      read_error_pulse_q <= 1'b0;
      error_addr_q <= '0;
    end else begin
      read_error_pulse_q <= 1'b0;
      if (rsm_load_start_valid && load_rsm_start_ready) begin
        receive_addr_q <= rsm_load_start_addr;
        read_error_q   <= 1'b0;
      end else if (resp_accept) begin
        receive_addr_q <= receive_addr_q + AXI_ADDR_W'(WORD_BYTES);
        if ((axi_rsm_rd_resp.resp != AXI_RESP_OKAY) && !read_error_q) begin
          read_error_q <= 1'b1;
          read_error_pulse_q <= 1'b1;
          error_addr_q <= receive_addr_q;
        end
      end
    end
  end

  assign load_rsm_read_error = read_error_pulse_q;
  assign load_rsm_error_addr = error_addr_q;

  // Beat buffer in RAM
  ppk_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk       (clk),
      .read      (buffer_read),
      .read_addr (buffer_read_ptr_q),
      .read_data (buffer_read_data),
      .write     (resp_accept),
      .write_addr(buffer_write_ptr_q),
      .write_data(axi_rsm_rd_resp.data)
  );

  assign buffer_read = (buffer_count_q != '0) && ((2'(buffer_read_q) + head_count) < 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_write_ptr_q <= '0;
      buffer_read_ptr_q <= '0;
      buffer_count_q <= '0;
      buffer_read_q <= 1'b0;
    end else begin
      buffer_read_q <= buffer_read;
      if (resp_accept) begin
        buffer_write_ptr_q <= buffer_write_ptr_q + 1'b1;
      end
      if (buffer_read) begin
        buffer_read_ptr_q <= buffer_read_ptr_q + 1'b1;
      end
      buffer_count_q <= buffer_count_q + CREDIT_W'(resp_accept) - CREDIT_W'(buffer_read);
    end
  end

  // Two beats after the RAM hide its read latency
  ppk_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(2)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buffer_read_q),
      .in_ready (head_in_ready),
      .in_data  (buffer_read_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_data),
      .count    (head_count)
  );

  // Check the header
  always_comb begin
    logic [REGION_W-1:0] lit_end;
    logic [REGION_W-1:0] rule_end;
    magic_bad = (header_q.magic != IMAGE_MAGIC) || (header_q.version != 32'(IMAGE_VERSION));
    words_bad = !((header_q.lit_words < 16'(LINE_WORDS)) ||
                  ((header_q.lit_words[STORE_BANK_W-1:0] == '0) &&
                   (header_q.lit_words <= 16'(LIT_STORE_WORDS)))) ||
                !((header_q.rule_words < 16'(LINE_WORDS)) ||
                  ((header_q.rule_words[STORE_BANK_W-1:0] == '0) &&
                   (header_q.rule_words <= 16'(RULE_STORE_WORDS))));
    count_bad = (header_q.literal_count > 16'd8192) ||
                (header_q.rule_count == '0) || (header_q.rule_count > 16'd4096) ||
                (header_q.approx_count > 16'(APPROX_LITS)) || (header_q.rule_words == '0) ||
                words_bad || layout_bad;
    image_total = (REGION_W + 2)'(1 + TABLE_FIXED) + (REGION_W + 2)'({header_q.approx_count, 1'b0}) +
                  (REGION_W + 2)'(header_q.lit_words) + (REGION_W + 2)'(header_q.rule_words);
    length_bad = (27'(image_total) != image_beats_q);
    lit_end = REGION_W'(lit_region_q.base) + REGION_W'(lit_region_q.words);
    rule_end = REGION_W'(rule_region_q.base) + REGION_W'(rule_region_q.words);
    fit_bad = (lit_end > REGION_W'(LIT_STORE_WORDS)) || (rule_end > REGION_W'(RULE_STORE_WORDS)) ||
              (header_q.lit_words > lit_region_q.words) ||
              (header_q.rule_words > rule_region_q.words);
    overlap_bad = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      region_t other_lit;
      region_t other_rule;
      logic    lit_hit;
      logic    rule_hit;
      other_lit = rsm_load_lit_region[slot];
      other_rule = rsm_load_rule_region[slot];
      lit_hit = (other_lit.words != '0) && (lit_region_q.words != '0) &&
                (REGION_W'(lit_region_q.base) < (REGION_W'(other_lit.base) +
                                                  REGION_W'(other_lit.words))) &&
                (REGION_W'(other_lit.base) < lit_end);
      rule_hit = (other_rule.words != '0) && (rule_region_q.words != '0) &&
                 (REGION_W'(rule_region_q.base) < (REGION_W'(other_rule.base) +
                                                    REGION_W'(other_rule.words))) &&
                 (REGION_W'(other_rule.base) < rule_end);
      if (rsm_load_slot_used[slot] && (slot_q != SLOT_W'(slot)) && (lit_hit || rule_hit)) begin
        overlap_bad = 1'b1;
      end
    end
  end

  // Check the index layout of every present length class
  assign header_class = header_q.index_class;

  always_comb begin
    logic [LEN_CLASSES-1:0][COLUMN_W-1:0] share_end;
    logic [LEN_CLASSES-1:0]               present;
    layout_bad = 1'b0;
    for (int cls = 0; cls < LEN_CLASSES; cls++) begin
      // The reserved bits of a layout are ignored
      /* verilator lint_off UNUSEDSIGNAL */
      ppk_index_class_hdr_t                layout;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                 [COLUMN_W-1:0] share_width;
      logic                 [COLUMN_W-1:0] share_mask;
      logic                 [         3:0] lines_log2;
      logic                 [  REGION_W:0] last_row_word;
      layout = header_class[cls];
      present[cls] = layout.present;
      share_width = COLUMN_W'(1) << layout.columns_log2;
      share_mask = share_width - 1'b1;
      share_end[cls] = COLUMN_W'(layout.first_column) + share_width;
      lines_log2 = layout.rows_log2 - 4'(layout.columns_log2);
      last_row_word = (((REGION_W + 1)'(1) << lines_log2) - 1'b1) << STORE_BANK_W;
      last_row_word = last_row_word + (REGION_W + 1)'(share_end[cls]) - 1'b1;
      // A zero row count fails the column checks, so it needs no compare of its own
      if (layout.present &&
          ((layout.rows_log2 > 4'(INDEX_ROWS_LOG2_MAX)) ||
           (layout.columns_log2 == '0) || (4'(layout.columns_log2) > layout.rows_log2) ||
           ((COLUMN_W'(layout.first_column) & share_mask) != '0) ||
           (share_end[cls] > COLUMN_W'(STORE_BANKS)) ||
           (last_row_word >= (REGION_W + 1)'(header_q.lit_words)))) begin
        layout_bad = 1'b1;
      end
    end

    // Refuse overlapping shares
    for (int first = 0; first < LEN_CLASSES; first++) begin
      for (int second = 0; second < LEN_CLASSES; second++) begin
        if ((second > first) && present[first] && present[second] &&
            (COLUMN_W'(header_class[first].first_column) < share_end[second]) &&
            (COLUMN_W'(header_class[second].first_column) < share_end[first])) begin
          layout_bad = 1'b1;
        end
      end
    end

    // Refuse a bucket split out of order or past 16, or a present class without a bucket
    for (int cls = 0; cls < LEN_CLASSES; cls++) begin
      if ((bucket_bound[cls] > bucket_bound[cls+1]) ||
          (present[cls] && (bucket_bound[cls] == bucket_bound[cls+1]))) begin
        layout_bad = 1'b1;
      end
    end
  end

  assign bucket_bound = {bucket_bound_t'(BUCKETS), header_q.first_bucket, bucket_bound_t'(0)};

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_CHECK) begin
      magic_bad_q <= magic_bad;
      count_bad_q <= count_bad;
      length_bad_q <= length_bad;
      fit_bad_q <= fit_bad;
      overlap_bad_q <= overlap_bad;
    end
    if ((phase_q == PHASE_HEADER) && head_valid) begin
      header_q <= ppk_image_hdr_t'(head_data);
    end
  end

  // Write the resident tables, then stream the store words
  assign table_need_beat = (table_offset_q < approx_end_q);
  assign load_table_wr_valid = (phase_q == PHASE_TABLE) && !read_error_q &&
                               (!table_need_beat || head_valid);
  assign load_table_wr_addr = table_addr_q;
  assign load_table_wr_data = table_need_beat ? head_data : '0;
  assign table_write = load_table_wr_valid && table_load_wr_ready;

  assign store_load = (phase_q == PHASE_STORE) && !read_error_q && head_valid &&
                      (!store_valid_q || verify_rsm_store_wr_ready);

  always_comb begin
    head_pop = 1'b0;
    unique case (phase_q)
      PHASE_HEADER: head_pop = head_valid && !read_error_q;
      PHASE_TABLE: head_pop = table_write && table_need_beat;
      PHASE_STORE: head_pop = store_load;
      PHASE_DRAIN: head_pop = head_valid;
      default: head_pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
    end else if (store_load) begin
      store_valid_q <= 1'b1;
    end else if (verify_rsm_store_wr_ready) begin
      store_valid_q <= 1'b0;
    end
  end

  // Write image word w at region word w
  assign store_base = RULE_ADDR_W'(store_rule_q ? rule_region_q.base : lit_region_q.base);

  always_ff @(posedge clk) begin
    if (store_load) begin
      store_q.store <= ppk_store_e'(store_rule_q ? STORE_RULE : STORE_LIT);
      store_q.addr  <= store_base + store_offset_q;
      store_q.data  <= head_data;
    end
  end

  assign rsm_verify_store_wr_valid = store_valid_q;
  assign rsm_verify_store_wr = store_q;

  assign drained = !req_valid_q && (pending_q == '0) && (buffer_count_q == '0) && !buffer_read_q &&
                   !head_valid && !store_valid_q;

  // Sequence the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      slot_q <= '0;
      image_beats_q <= '0;
      lit_region_q <= '0;
      rule_region_q <= '0;
      error_q <= LOAD_OK;
      table_offset_q <= '0;
      table_addr_q <= '0;
      approx_end_q <= '0;
      store_rule_q <= 1'b0;
      store_offset_q <= '0;
      store_left_q <= '0;
      done_valid_q <= 1'b0;
      done_error_q <= LOAD_OK;
    end else begin
      done_valid_q <= 1'b0;
      unique case (phase_q)
        PHASE_IDLE: begin
          if (rsm_load_start_valid) begin
            slot_q <= rsm_load_start_slot;
            image_beats_q <= rsm_load_start_len[31:5];
            lit_region_q <= rsm_load_lit_region[rsm_load_start_slot];
            rule_region_q <= rsm_load_rule_region[rsm_load_start_slot];
            error_q <= ppk_load_error_e'(start_length_ok ? LOAD_OK : LOAD_BAD_LENGTH);
            phase_q <= phase_e'(start_length_ok ? PHASE_HEADER : PHASE_DRAIN);
          end
        end
        PHASE_HEADER: begin
          if (read_error_q) begin
            error_q <= LOAD_READ_ERROR;
            phase_q <= PHASE_DRAIN;
          end else if (head_valid) begin
            phase_q <= PHASE_CHECK;
          end
        end
        PHASE_CHECK: begin
          phase_q <= PHASE_DECIDE;
        end
        PHASE_DECIDE: begin
          table_offset_q <= '0;
          table_addr_q <= TABLE_ADDR_W'(slot_q) * TABLE_ADDR_W'(TABLE_WORDS);
          approx_end_q <= OFFSET_W'(TABLE_FIXED) + OFFSET_W'({header_q.approx_count[6:0], 1'b0});
          phase_q <= PHASE_DRAIN;
          if (read_error_q) begin
            error_q <= LOAD_READ_ERROR;
          end else if (magic_bad_q) begin
            error_q <= LOAD_BAD_MAGIC;
          end else if (count_bad_q) begin
            error_q <= LOAD_BAD_COUNT;
          end else if (length_bad_q) begin
            error_q <= LOAD_BAD_LENGTH;
          end else if (fit_bad_q) begin
            error_q <= LOAD_REGION_FIT;
          end else if (overlap_bad_q) begin
            error_q <= LOAD_REGION_OVERLAP;
          end else begin
            phase_q <= PHASE_TABLE;
          end
        end
        PHASE_TABLE: begin
          if (read_error_q) begin
            error_q <= LOAD_READ_ERROR;
            phase_q <= PHASE_DRAIN;
          end else if (table_write) begin
            table_offset_q <= table_offset_q + 1'b1;
            table_addr_q   <= table_addr_q + 1'b1;
            // Go straight to the rule words when the image has no literal words
            if (table_offset_q == OFFSET_W'(TABLE_WORDS - 1)) begin
              store_rule_q <= (header_q.lit_words == '0);
              store_offset_q <= '0;
              store_left_q <= (header_q.lit_words == '0) ? header_q.rule_words : header_q.lit_words;
              phase_q <= PHASE_STORE;
            end
          end
        end
        PHASE_STORE: begin
          if (read_error_q) begin
            error_q <= LOAD_READ_ERROR;
            phase_q <= PHASE_DRAIN;
          end else if (store_load) begin
            if (store_left_q == 16'd1) begin
              store_rule_q   <= 1'b1;
              store_offset_q <= '0;
              store_left_q   <= header_q.rule_words;
              if (store_rule_q) begin
                phase_q <= PHASE_FINISH;
              end
            end else begin
              store_offset_q <= store_offset_q + 1'b1;
              store_left_q   <= store_left_q - 1'b1;
            end
          end
        end
        PHASE_FINISH: begin
          if (read_error_q) begin
            error_q <= LOAD_READ_ERROR;
            phase_q <= PHASE_DRAIN;
          end else if (!store_valid_q) begin
            done_valid_q <= 1'b1;
            done_error_q <= LOAD_OK;
            phase_q <= PHASE_IDLE;
          end
        end
        PHASE_DRAIN: begin
          if (read_error_q && (error_q == LOAD_OK)) begin
            error_q <= LOAD_READ_ERROR;
          end
          if (drained) begin
            done_valid_q <= 1'b1;
            done_error_q <= ppk_load_error_e'((read_error_q && (error_q == LOAD_OK)) ?
                                              LOAD_READ_ERROR : error_q);
            phase_q <= PHASE_IDLE;
          end
        end
        default: begin
          phase_q <= PHASE_IDLE;
        end
      endcase
    end
  end

  assign load_rsm_done_valid = done_valid_q;
  assign load_rsm_done_slot  = slot_q;
  assign load_rsm_done_error = done_error_q;
  assign load_rsm_done_key   = header_q.key;

  // Pass the class layouts and bucket masks on in the slot's form
  // The masks are decoded here once per load because the verifier's hash stage has no room for
  // the bound compares.
  for (genvar cls = 0; cls < LEN_CLASSES; cls++) begin : g_class
    logic [BUCKETS-1:0] buckets;

    always_comb begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        buckets[bucket] = (bucket_bound_t'(bucket) >= bucket_bound[cls]) &&
                          (bucket_bound_t'(bucket) < bucket_bound[cls+1]);
      end
    end

    assign load_rsm_done_index_class[cls].present = header_class[cls].present;
    assign load_rsm_done_index_class[cls].buckets = buckets;
    assign load_rsm_done_index_class[cls].first_column = header_class[cls].first_column;
    assign load_rsm_done_index_class[cls].columns_log2 = header_class[cls].columns_log2;
    assign load_rsm_done_index_class[cls].rows_log2 = header_class[cls].rows_log2;
  end

endmodule
