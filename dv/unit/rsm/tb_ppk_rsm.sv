// Ruleset manager unit test

`timescale 1ns / 1ps

module tb_ppk_rsm;
  import ppk_pkg::*;

  localparam longint unsigned MEM_BASE = 64'h0000_0040_0000_0000;
  localparam int unsigned MEM_BEATS = 4096;
  localparam int unsigned LATENCY = 12;
  localparam int unsigned REQ_SLOTS = 64;
  localparam int unsigned LOG_DEPTH = 1024;
  localparam int unsigned TABLE_WORDS = IMG_DECODE_BEATS + IMG_PREFILTER_BEATS +
                                        APPROX_LITS * IMG_APPROX_BEATS_PER_LIT;

  typedef logic [LEN_CLASSES-2:0][BUCKET_FIRST_W-1:0] split_t;

  logic                              clk;
  logic                              rst_n;

  ppk_slot_cmd_t                     csr_rsm_slot_cmd;
  ppk_slot_status_t [     SLOTS-1:0] rsm_all_slot_status;
  logic                              rsm_axi_rd_req_valid;
  logic                              axi_rsm_rd_req_ready;
  ppk_rd_req_t                       rsm_axi_rd_req;
  logic                              axi_rsm_rd_resp_valid;
  logic                              rsm_axi_rd_resp_ready;
  ppk_rd_resp_t                      axi_rsm_rd_resp;
  logic                              rsm_verify_store_wr_valid;
  logic                              verify_rsm_store_wr_ready;
  ppk_store_wr_t                     rsm_verify_store_wr;
  ppk_slot_layout_t [     SLOTS-1:0] rsm_verify_layout;
  logic             [     LANES-1:0] lane_rsm_fill_req_valid;
  logic             [     LANES-1:0] rsm_lane_fill_req_ready;
  ppk_fill_req_t    [     LANES-1:0] lane_rsm_fill_req;
  logic             [     LANES-1:0] rsm_lane_table_wr_valid;
  ppk_table_wr_t                     rsm_lane_table_wr;
  ppk_slot_ref_t                     ring_rsm_ref_inc;
  ppk_slot_ref_t                     result_rsm_ref_dec;
  ppk_slot_ref_t                     ctx_rsm_ref_inc;
  ppk_slot_ref_t                     ctx_rsm_ref_dec;
  logic                              rsm_csr_load_error;
  logic             [AXI_ADDR_W-1:0] rsm_csr_error_addr;
  logic                              rsm_csr_idle;

  // Memory image and read model state
  logic             [    WORD_W-1:0] memory                    [MEM_BEATS];
  logic             [AXI_ADDR_W-1:0] error_addr;
  logic             [AXI_ADDR_W-1:0] req_addr                  [REQ_SLOTS];
  logic             [           8:0] req_beats                 [REQ_SLOTS];
  int unsigned                       req_due                   [REQ_SLOTS];
  int unsigned                       req_head;
  int unsigned                       req_tail = 0;
  int unsigned                       beat_index;
  int unsigned                       cycle = 0;
  int unsigned                       issued_beats = 0;
  int unsigned                       returned_beats;
  int unsigned                       outstanding_max = 0;

  // Logs of store writes and table beats
  ppk_store_wr_t                     store_log                 [LOG_DEPTH];
  int unsigned                       store_count = 0;
  ppk_table_wr_t                     table_log                 [LOG_DEPTH];
  int unsigned                       table_lane                [LOG_DEPTH];
  int unsigned                       table_count = 0;
  int unsigned                       error_pulses = 0;
  logic             [AXI_ADDR_W-1:0] error_seen = '0;

  int unsigned                       passed;
  int unsigned                       failed;

  ppk_rsm u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_rsm_slot_cmd         (csr_rsm_slot_cmd),
      .rsm_all_slot_status      (rsm_all_slot_status),
      .rsm_axi_rd_req_valid     (rsm_axi_rd_req_valid),
      .axi_rsm_rd_req_ready     (axi_rsm_rd_req_ready),
      .rsm_axi_rd_req           (rsm_axi_rd_req),
      .axi_rsm_rd_resp_valid    (axi_rsm_rd_resp_valid),
      .rsm_axi_rd_resp_ready    (rsm_axi_rd_resp_ready),
      .axi_rsm_rd_resp          (axi_rsm_rd_resp),
      .rsm_verify_store_wr_valid(rsm_verify_store_wr_valid),
      .verify_rsm_store_wr_ready(verify_rsm_store_wr_ready),
      .rsm_verify_store_wr      (rsm_verify_store_wr),
      .rsm_verify_layout        (rsm_verify_layout),
      .lane_rsm_fill_req_valid  (lane_rsm_fill_req_valid),
      .rsm_lane_fill_req_ready  (rsm_lane_fill_req_ready),
      .lane_rsm_fill_req        (lane_rsm_fill_req),
      .rsm_lane_table_wr_valid  (rsm_lane_table_wr_valid),
      .rsm_lane_table_wr        (rsm_lane_table_wr),
      .ring_rsm_ref_inc         (ring_rsm_ref_inc),
      .result_rsm_ref_dec       (result_rsm_ref_dec),
      .ctx_rsm_ref_inc          (ctx_rsm_ref_inc),
      .ctx_rsm_ref_dec          (ctx_rsm_ref_dec),
      .rsm_csr_load_error       (rsm_csr_load_error),
      .rsm_csr_error_addr       (rsm_csr_error_addr),
      .rsm_csr_idle             (rsm_csr_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Accept read requests with random stalls
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rsm_axi_rd_req_valid && axi_rsm_rd_req_ready) begin
      req_addr[req_tail%REQ_SLOTS] <= rsm_axi_rd_req.addr;
      req_beats[req_tail%REQ_SLOTS] <= 9'(rsm_axi_rd_req.len) + 9'd1;
      req_due[req_tail%REQ_SLOTS] <= cycle + LATENCY + ($urandom % 8);
      req_tail <= req_tail + 1;
      issued_beats <= issued_beats + rsm_axi_rd_req.len + 1;
      if (issued_beats + rsm_axi_rd_req.len + 1 - returned_beats > outstanding_max) begin
        outstanding_max <= issued_beats + rsm_axi_rd_req.len + 1 - returned_beats;
      end
    end
  end

  always @(negedge clk) begin
    axi_rsm_rd_req_ready <= rst_n && (($urandom % 4) != 0);
    verify_rsm_store_wr_ready <= rst_n && (($urandom % 3) != 0);
  end

  // Return beats in order, one burst after another, with gaps
  always @(negedge clk) begin
    logic        [AXI_ADDR_W-1:0] addr;
    int unsigned                  index;
    if (axi_rsm_rd_resp_valid && rsm_axi_rd_resp_ready) begin
      axi_rsm_rd_resp_valid = 1'b0;
      returned_beats = returned_beats + 1;
      beat_index = beat_index + 1;
      if (beat_index == req_beats[req_head%REQ_SLOTS]) begin
        beat_index = 0;
        req_head   = req_head + 1;
      end
    end
    if (!axi_rsm_rd_resp_valid && (req_head != req_tail) &&
        (cycle >= req_due[req_head % REQ_SLOTS]) && (($urandom % 5) != 0)) begin
      addr = req_addr[req_head%REQ_SLOTS] + AXI_ADDR_W'(beat_index * WORD_BYTES);
      index = int'((addr - MEM_BASE) >> 5);
      axi_rsm_rd_resp_valid = 1'b1;
      axi_rsm_rd_resp.data = (index < MEM_BEATS) ? memory[index] : '0;
      axi_rsm_rd_resp.resp = (addr == error_addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      axi_rsm_rd_resp.last = (beat_index + 1 == req_beats[req_head%REQ_SLOTS]);
      axi_rsm_rd_resp.tag = '0;
    end
  end

  // Log what leaves toward the verifier and the lanes
  always @(posedge clk) begin
    if (rsm_verify_store_wr_valid && verify_rsm_store_wr_ready) begin
      store_log[store_count%LOG_DEPTH] <= rsm_verify_store_wr;
      store_count <= store_count + 1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (rsm_lane_table_wr_valid[lane]) begin
        table_log[table_count%LOG_DEPTH] <= rsm_lane_table_wr;
        table_lane[table_count%LOG_DEPTH] <= lane;
        table_count <= table_count + 1;
      end
    end
    if (rsm_csr_load_error) begin
      error_pulses <= error_pulses + 1;
      error_seen   <= rsm_csr_error_addr;
    end
  end

  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  task automatic idle_inputs();
    csr_rsm_slot_cmd = '0;
    ring_rsm_ref_inc = '0;
    ctx_rsm_ref_inc = '0;
    ctx_rsm_ref_dec = '0;
    result_rsm_ref_dec = '0;
    lane_rsm_fill_req_valid = '0;
    lane_rsm_fill_req = '0;
  endtask

  // Issue one slot command
  task automatic command(input int slot, input ppk_slot_cmd_e kind,
                         input logic [AXI_ADDR_W-1:0] image_addr, input logic [31:0] image_len,
                         input logic [31:0] lit_region, input logic [31:0] rule_region);
    @(negedge clk);
    csr_rsm_slot_cmd.valid = 1'b1;
    csr_rsm_slot_cmd.cmd = kind;
    csr_rsm_slot_cmd.slot = SLOT_W'(slot);
    csr_rsm_slot_cmd.image_addr = image_addr;
    csr_rsm_slot_cmd.image_len = image_len;
    csr_rsm_slot_cmd.lit_region = lit_region;
    csr_rsm_slot_cmd.rule_region = rule_region;
    @(negedge clk);
    csr_rsm_slot_cmd = '0;
  endtask

  // Pulse reference changes for one cycle. A ring increment reaches the count one cycle
  // after its pulse, so the task returns once it has landed.
  task automatic refs(input int ring_inc, input int ctx_inc, input int ctx_dec,
                      input int result_dec);
    @(negedge clk);
    ring_rsm_ref_inc.valid = (ring_inc >= 0);
    ring_rsm_ref_inc.slot = SLOT_W'(ring_inc);
    ctx_rsm_ref_inc.valid = (ctx_inc >= 0);
    ctx_rsm_ref_inc.slot = SLOT_W'(ctx_inc);
    ctx_rsm_ref_dec.valid = (ctx_dec >= 0);
    ctx_rsm_ref_dec.slot = SLOT_W'(ctx_dec);
    result_rsm_ref_dec.valid = (result_dec >= 0);
    result_rsm_ref_dec.slot = SLOT_W'(result_dec);
    @(negedge clk);
    ring_rsm_ref_inc = '0;
    ctx_rsm_ref_inc = '0;
    ctx_rsm_ref_dec = '0;
    result_rsm_ref_dec = '0;
    @(negedge clk);
  endtask

  // Retire a slot in the cycle a descriptor check takes a reference on it, then release the
  // slot's other reference in the next cycle
  task automatic retire_with_ref(input int slot);
    @(negedge clk);
    csr_rsm_slot_cmd = '0;
    csr_rsm_slot_cmd.valid = 1'b1;
    csr_rsm_slot_cmd.cmd = SLOT_CMD_RETIRE;
    csr_rsm_slot_cmd.slot = SLOT_W'(slot);
    ring_rsm_ref_inc.valid = 1'b1;
    ring_rsm_ref_inc.slot = SLOT_W'(slot);
    @(negedge clk);
    csr_rsm_slot_cmd = '0;
    ring_rsm_ref_inc = '0;
    result_rsm_ref_dec.valid = 1'b1;
    result_rsm_ref_dec.slot = SLOT_W'(slot);
    @(negedge clk);
    result_rsm_ref_dec = '0;
    @(negedge clk);
  endtask

  task automatic wait_settled(input int slot);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (((rsm_all_slot_status[slot].state == SLOT_LOADING) || !rsm_csr_idle) &&
           (waited < 20000)) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 20000, $sformatf("slot %0d load finishes", slot));
  endtask

  // Wait for a load to leave LOADING, which it must do only after its last image read
  task automatic wait_loaded(input int slot, input int unsigned first_beat,
                             input int unsigned beats);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while ((rsm_all_slot_status[slot].state == SLOT_LOADING) && (waited < 20000)) begin
      @(negedge clk);
      waited++;
    end
    #1;
    check(returned_beats - first_beat == beats,
          $sformatf("slot %0d left loading after %0d of %0d image beats", slot,
                    returned_beats - first_beat, beats));
  endtask

  function automatic logic [WORD_W-1:0] pattern(input int unsigned image, input int unsigned beat);
    return {8{image[7:0], 8'h5A, 16'(beat)}};
  endfunction

  function automatic ppk_index_class_hdr_t class_layout(
      input logic present, input int unsigned rows_log2, input int unsigned columns_log2,
      input int unsigned first_column);
    ppk_index_class_hdr_t layout;
    layout = '0;
    layout.present = present;
    layout.rows_log2 = 4'(rows_log2);
    layout.columns_log2 = 3'(columns_log2);
    layout.first_column = 6'(first_column);
    return layout;
  endfunction

  // Place two-byte rows in columns 0 and 1 and four-to-seven-byte rows in columns 4 to 7, inside
  // a partial line of 8 words
  function automatic ppk_index_class_hdr_t [LEN_CLASSES-1:0] small_layout();
    ppk_index_class_hdr_t [LEN_CLASSES-1:0] layout;
    layout = '0;
    layout[LEN_CLASS_2] = class_layout(1'b1, 1, 1, 0);
    layout[LEN_CLASS_MID] = class_layout(1'b1, 2, 2, 4);
    return layout;
  endfunction

  function automatic split_t bucket_split(input int unsigned first_1, input int unsigned first_2,
                                          input int unsigned first_3);
    return {BUCKET_FIRST_W'(first_3), BUCKET_FIRST_W'(first_2), BUCKET_FIRST_W'(first_1)};
  endfunction

  // Expected bucket mask of a length class under a split
  function automatic logic [BUCKETS-1:0] class_buckets(input split_t split, input int cls);
    int unsigned               low;
    int unsigned               high;
    logic        [BUCKETS-1:0] mask;
    low  = 0;
    high = BUCKETS;
    if (cls > 0) low = int'(split[cls-1]);
    if (cls < LEN_CLASSES - 1) high = int'(split[cls]);
    for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
      mask[bucket] = (bucket >= low) && (bucket < high);
    end
    return mask;
  endfunction

  function automatic ppk_image_hdr_t image_header(
      input logic [31:0] key, input int unsigned approx, input int unsigned lit_words,
      input int unsigned rule_words, input ppk_index_class_hdr_t [LEN_CLASSES-1:0] layout);
    ppk_image_hdr_t header;
    header = '0;
    header.magic = IMAGE_MAGIC;
    header.version = 32'(IMAGE_VERSION);
    header.key = key;
    header.literal_count = 16'd12;
    header.rule_count = 16'd5;
    header.approx_count = 16'(approx);
    header.lit_words = 16'(lit_words);
    header.rule_words = 16'(rule_words);
    header.index_class = layout;
    header.first_bucket = bucket_split(4, 8, 12);
    return header;
  endfunction

  // Write a header and the pattern beats that follow it into memory at a beat index
  task automatic write_image(input int unsigned first, input int unsigned image,
                             input ppk_image_hdr_t header, input int unsigned beats);
    memory[first] = header;
    for (int unsigned beat = 1; beat < beats; beat++) begin
      memory[first+beat] = pattern(image, beat);
    end
  endtask

  task automatic build_image(input int unsigned first, input int unsigned image,
                             input logic [31:0] key, input int unsigned approx,
                             input int unsigned lit_words, input int unsigned rule_words,
                             input logic [31:0] magic);
    ppk_image_hdr_t header;
    header = image_header(key, approx, lit_words, rule_words, small_layout());
    header.magic = magic;
    write_image(first, image, header, 1 + 192 + 2 * approx + lit_words + rule_words);
  endtask

  function automatic logic [31:0] region(input int unsigned base, input int unsigned words);
    return {16'(words), 16'(base)};
  endfunction

  function automatic logic [31:0] image_bytes(
      input int unsigned approx, input int unsigned lit_words, input int unsigned rule_words);
    return 32'((1 + 192 + 2 * approx + lit_words + rule_words) * WORD_BYTES);
  endfunction

  // Check the store words a load sent, image word w at region base plus w
  task automatic check_stores(input int unsigned first_log, input int unsigned image,
                              input int unsigned approx, input int unsigned lit_base,
                              input int unsigned lit_words, input int unsigned rule_base,
                              input int unsigned rule_words);
    int unsigned   bad;
    ppk_store_wr_t entry;
    bad = 0;
    for (int unsigned word = 0; word < lit_words + rule_words; word++) begin
      entry = store_log[(first_log+word)%LOG_DEPTH];
      if (word < lit_words) begin
        if ((entry.store != STORE_LIT) || (entry.addr != RULE_ADDR_W'(lit_base + word)) ||
            (entry.data != pattern(
                image, 193 + 2 * approx + word
            ))) begin
          bad++;
        end
      end else begin
        if ((entry.store != STORE_RULE) ||
            (entry.addr != RULE_ADDR_W'(rule_base + word - lit_words)) ||
            (entry.data != pattern(
                image, 193 + 2 * approx + word
            ))) begin
          bad++;
        end
      end
    end
    if (bad != 0) begin
      entry = store_log[first_log%LOG_DEPTH];
      $display("  first store word: store %0d addr %0d data %h", entry.store, entry.addr,
               entry.data[31:0]);
    end
    check(bad == 0, $sformatf("store words of image %0d (%0d wrong)", image, bad));
  endtask

  // Compare a slot's layout and bucket masks with the header it was loaded from
  function automatic logic layout_matches(input int slot, input logic [31:0] key,
                                          input int unsigned lit_base, input int unsigned rule_base,
                                          input ppk_index_class_hdr_t [LEN_CLASSES-1:0] layout,
                                          input split_t split);
    logic                               same;
    ppk_index_class_t [LEN_CLASSES-1:0] loaded;
    loaded = rsm_verify_layout[slot].index_class;
    same = rsm_verify_layout[slot].active && (rsm_verify_layout[slot].key == key) &&
        (rsm_verify_layout[slot].lit_base == LIT_ADDR_W'(lit_base)) &&
        (rsm_verify_layout[slot].rule_base == RULE_ADDR_W'(rule_base));
    for (int cls = 0; cls < LEN_CLASSES; cls++) begin
      if ((loaded[cls].present != layout[cls].present) ||
          (loaded[cls].rows_log2 != layout[cls].rows_log2) ||
          (loaded[cls].columns_log2 != layout[cls].columns_log2) ||
          (loaded[cls].first_column != layout[cls].first_column) ||
          (loaded[cls].buckets != class_buckets(split, cls))) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction

  // Load a header that must fail with BAD_COUNT before any store write
  task automatic count_case(input ppk_image_hdr_t header, input string what);
    int unsigned first_log;
    write_image(800, 3, header, 1 + 192 + 8 + 4);
    first_log = store_count;
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd800 * WORD_BYTES, image_bytes(0, 8, 4), region(300, 16
            ), region(100, 8));
    wait_settled(2);
    check(
        (rsm_all_slot_status[2].state == SLOT_FREE) &&
          (rsm_all_slot_status[2].error == LOAD_BAD_COUNT) && (store_count == first_log),
        $sformatf("%s refused with BAD_COUNT (error %0d)", what, rsm_all_slot_status[2].error));
  endtask

  // Fill a lane bank and compare it with the image
  task automatic fill_and_check(input int lane, input int slot, input logic bank,
                                input int unsigned image, input int unsigned approx);
    int unsigned first;
    int unsigned bad;
    int unsigned waited;
    ppk_table_wr_t beat;
    ppk_fill_req_t request;
    logic [WORD_W-1:0] expected;
    first = table_count;
    @(negedge clk);
    lane_rsm_fill_req_valid[lane] = 1'b1;
    request.bank = bank;
    request.slot = SLOT_W'(slot);
    lane_rsm_fill_req[lane] = request;
    waited = 0;
    while (!rsm_lane_fill_req_ready[lane] && (waited < 100)) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    lane_rsm_fill_req_valid[lane] = 1'b0;
    waited = 0;
    while ((table_count - first < TABLE_WORDS) && (waited < 1000)) begin
      @(negedge clk);
      waited++;
    end
    check(table_count - first == TABLE_WORDS,
          $sformatf("fill of slot %0d sends %0d beats", slot, TABLE_WORDS));
    bad = 0;
    for (int unsigned offset = 0; offset < TABLE_WORDS; offset++) begin
      beat = table_log[(first+offset)%LOG_DEPTH];
      expected = ((offset < 192) || (offset - 192 < 2 * approx)) ? pattern(image, offset + 1) : '0;
      if ((table_lane[(first + offset) % LOG_DEPTH] != lane) || (beat.bank != bank) ||
          (beat.data != expected) || (beat.last != (offset == TABLE_WORDS - 1))) begin
        bad++;
      end else if (offset < 64) begin
        if ((beat.table_id != TABLE_DECODE) || (beat.addr != 8'(offset))) bad++;
      end else if (offset < 192) begin
        if ((beat.table_id != TABLE_PREFILTER) || (beat.addr != 8'(offset - 64))) bad++;
      end else begin
        if ((beat.table_id != TABLE_APPROX) || (beat.addr != 8'(offset - 192))) bad++;
      end
    end
    check(bad == 0, $sformatf("fill beats of slot %0d (%0d wrong)", slot, bad));
  endtask

  initial begin
    int unsigned                            first_log;
    int unsigned                            first_beat;
    ppk_image_hdr_t                         header;
    ppk_index_class_hdr_t [LEN_CLASSES-1:0] layout;
    passed = 0;
    failed = 0;
    req_head = 0;
    beat_index = 0;
    returned_beats = 0;
    error_addr = '1;
    axi_rsm_rd_resp_valid = 1'b0;
    axi_rsm_rd_resp = '0;
    axi_rsm_rd_req_ready = 1'b0;
    verify_rsm_store_wr_ready = 1'b0;
    for (int unsigned beat = 0; beat < MEM_BEATS; beat++) begin
      memory[beat] = '0;
    end
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    $display("reset state");
    for (int slot = 0; slot < SLOTS; slot++) begin
      check(
          (rsm_all_slot_status[slot].state == SLOT_FREE) &&
            (rsm_all_slot_status[slot].epoch == '0) && (rsm_all_slot_status[slot].count == '0),
          $sformatf("slot %0d free after reset", slot));
    end
    check(rsm_csr_idle, "idle after reset");

    $display("commands in the wrong state");
    command(3, SLOT_CMD_RETIRE, '0, '0, '0, '0);
    check(rsm_all_slot_status[3].error == LOAD_BUSY, "retire of a free slot is busy");
    command(3, SLOT_CMD_LOAD, MEM_BASE, 32'd100, region(0, 16), region(0, 16));
    check(rsm_all_slot_status[3].state == SLOT_LOADING, "load moves a free slot to loading");
    wait_settled(3);
    check(
        (rsm_all_slot_status[3].state == SLOT_FREE) &&
          (rsm_all_slot_status[3].error == LOAD_BAD_LENGTH) &&
          (rsm_all_slot_status[3].epoch == '0),
        "unaligned length refused");

    $display("load slot 0");
    build_image(0, 1, 32'hC0FFEE01, 3, 8, 4, IMAGE_MAGIC);
    first_log = store_count;
    command(0, SLOT_CMD_LOAD, MEM_BASE, image_bytes(3, 8, 4), region(100, 16), region(40, 8));
    wait_settled(0);
    check(
        (rsm_all_slot_status[0].state == SLOT_ACTIVE) &&
          (rsm_all_slot_status[0].error == LOAD_OK) && (rsm_all_slot_status[0].epoch == 8'd1),
        "slot 0 active with epoch 1");
    check(store_count - first_log == 12, "slot 0 sent 12 store words");
    check_stores(first_log, 1, 3, 100, 8, 40, 4);
    check(layout_matches(0, 32'hC0FFEE01, 100, 40, small_layout(), bucket_split(4, 8, 12)),
          "slot 0 layout");
    check(outstanding_max > 8, $sformatf("several bursts in flight (%0d beats)", outstanding_max));
    command(0, SLOT_CMD_LOAD, MEM_BASE, image_bytes(3, 8, 4), region(100, 16), region(40, 8));
    check(
        (rsm_all_slot_status[0].error == LOAD_BUSY) &&
          (rsm_all_slot_status[0].state == SLOT_ACTIVE),
        "load of an active slot is busy");

    $display("lane fill");
    fill_and_check(0, 0, 1'b1, 1, 3);

    $display("reference counts");
    refs(0, -1, -1, -1);
    refs(0, 0, -1, -1);
    check(rsm_all_slot_status[0].count == 32'd3, "three references");
    refs(0, 0, 0, 0);
    check(rsm_all_slot_status[0].count == 32'd3, "two in and two out in one cycle");
    refs(-1, -1, 0, 0);
    check(rsm_all_slot_status[0].count == 32'd1, "two out in one cycle");
    retire_with_ref(0);
    check(
        (rsm_all_slot_status[0].state == SLOT_DRAINING) && (rsm_all_slot_status[0].count == 32'd1),
        "reference taken with the retire holds off the last release");
    check(rsm_all_slot_status[0].error == LOAD_OK, "retire reports ok");
    command(0, SLOT_CMD_RETIRE, '0, '0, '0, '0);
    check(rsm_all_slot_status[0].error == LOAD_BUSY, "retire of a draining slot is busy");
    refs(-1, 0, 0, -1);
    check(rsm_all_slot_status[0].count == 32'd1, "one in, one out while draining");
    refs(-1, -1, -1, 0);
    @(negedge clk);
    check((rsm_all_slot_status[0].state == SLOT_FREE) && (rsm_all_slot_status[0].count == '0),
          "last release frees the slot");
    check(!rsm_verify_layout[0].active, "free slot layout inactive");

    $display("region checks");
    build_image(400, 2, 32'h00000002, 0, 8, 4, IMAGE_MAGIC);
    command(1, SLOT_CMD_LOAD, MEM_BASE + 64'd400 * WORD_BYTES, image_bytes(0, 8, 4), region(200, 16
            ), region(0, 8));
    wait_settled(1);
    check((rsm_all_slot_status[1].state == SLOT_ACTIVE) && (rsm_all_slot_status[1].epoch == 8'd1),
          $sformatf(
          "slot 1 loaded (state %0d error %0d)",
          rsm_all_slot_status[1].state,
          rsm_all_slot_status[1].error
          ));
    first_log = store_count;
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd400 * WORD_BYTES, image_bytes(0, 8, 4), region(210, 16
            ), region(100, 8));
    wait_settled(2);
    check(
        (rsm_all_slot_status[2].state == SLOT_FREE) &&
          (rsm_all_slot_status[2].error == LOAD_REGION_OVERLAP),
        "overlapping literal region refused");
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd400 * WORD_BYTES, image_bytes(0, 8, 4), region(4090, 16
            ), region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_REGION_FIT, "region past the store refused");
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd400 * WORD_BYTES, image_bytes(0, 8, 4), region(300, 4),
            region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_REGION_FIT, "region smaller than the image refused");
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd400 * WORD_BYTES, image_bytes(0, 8, 5), region(300, 16
            ), region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_BAD_LENGTH, "length unlike the header refused");
    check(store_count == first_log, "refused loads write no store word");

    $display("image checks");
    build_image(800, 3, 32'h00000003, 0, 8, 4, 32'hDEADBEEF);
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd800 * WORD_BYTES, image_bytes(0, 8, 4), region(300, 16
            ), region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_BAD_MAGIC, "bad magic refused");
    header = image_header(32'h00000003, 0, 8, 4, small_layout());
    header.version = 32'd1;
    write_image(800, 3, header, 1 + 192 + 8 + 4);
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd800 * WORD_BYTES, image_bytes(0, 8, 4), region(300, 16
            ), region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_BAD_MAGIC, "version 1 image refused with BAD_MAGIC");
    header.version = 32'd2;
    write_image(800, 3, header, 1 + 192 + 8 + 4);
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd800 * WORD_BYTES, image_bytes(0, 8, 4), region(300, 16
            ), region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_BAD_MAGIC && rsm_all_slot_status[2].state == SLOT_FREE,
          "version 2 image refused with BAD_MAGIC");
    header.version = 32'd3;
    write_image(800, 3, header, 1 + 192 + 8 + 4);
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd800 * WORD_BYTES, image_bytes(0, 8, 4), region(300, 16
            ), region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_BAD_MAGIC && rsm_all_slot_status[2].state == SLOT_FREE,
          "version 3 image refused with BAD_MAGIC");

    $display("word counts and class layouts");
    build_image(800, 3, 32'h00000003, 0, 2, 4, IMAGE_MAGIC);
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd800 * WORD_BYTES, image_bytes(0, 2, 4), region(300, 16
            ), region(100, 8));
    wait_settled(2);
    check(rsm_all_slot_status[2].error == LOAD_BAD_COUNT,
          "index rows past the literal words refused");
    count_case(image_header(32'h3, 0, 100, 4, small_layout()),
               "literal words neither below 64 nor whole lines");
    count_case(image_header(32'h3, 0, 65 * 64, 4, small_layout()), "65 literal lines");
    count_case(image_header(32'h3, 0, 8, 100, small_layout()),
               "rule words neither below 64 nor whole lines");
    count_case(image_header(32'h3, 0, 8, 257 * 64, small_layout()), "257 rule lines");
    count_case(image_header(32'h3, 0, 8, 0, small_layout()), "no rule words");
    layout = small_layout();
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 0, 0, 2);
    count_case(image_header(32'h3, 0, 8, 4, layout), "a class of one row");
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 1, 0, 2);
    count_case(image_header(32'h3, 0, 128, 4, layout), "a class in one column");
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 1, 2, 8);
    count_case(image_header(32'h3, 0, 64, 4, layout), "more columns than rows");
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 2, 2, 10);
    count_case(image_header(32'h3, 0, 64, 4, layout), "a first column off its alignment");
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 1, 1, 4);
    count_case(image_header(32'h3, 0, 64, 4, layout), "two overlapping shares");
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 3, 1, 8);
    count_case(image_header(32'h3, 0, 128, 4, layout), "a last row on the third of two lines");
    layout = '0;
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 12, 6, 0);
    count_case(image_header(32'h3, 0, 4096, 4, layout), "a class of 2^12 rows");
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 8, 7, 0);
    count_case(image_header(32'h3, 0, 4096, 4, layout), "a share past column 63");
    layout = small_layout();
    count_case(image_header(32'h3, 0, 7, 4, layout), "a last row on the eighth of seven words");
    count_case(image_header(32'h3, APPROX_LITS + 1, 8, 4, layout),
               "one approximate literal more than the build holds");

    $display("bucket splits");
    header = image_header(32'h3, 0, 8, 4, small_layout());
    header.first_bucket = bucket_split(8, 4, 12);
    count_case(header, "a split out of order");
    header.first_bucket = bucket_split(4, 8, 17);
    count_case(header, "class 3 from bucket 17");
    header.first_bucket = bucket_split(4, 31, 16);
    count_case(header, "class 2 from bucket 31");
    header.first_bucket = bucket_split(0, 8, 12);
    count_case(header, "present class 0 without a bucket");
    header.first_bucket = bucket_split(4, 8, 8);
    count_case(header, "present class 2 without a bucket");
    layout = small_layout();
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 1, 1, 2);
    header = image_header(32'h3, 0, 8, 4, layout);
    header.first_bucket = bucket_split(4, 8, 16);
    count_case(header, "present class 3 without a bucket");

    $display("read error");
    build_image(1200, 4, 32'h00000004, 1, 8, 4, IMAGE_MAGIC);
    error_addr = MEM_BASE + 64'(1200 + 100) * WORD_BYTES;
    command(4, SLOT_CMD_LOAD, MEM_BASE + 64'd1200 * WORD_BYTES, image_bytes(1, 8, 4), region(300, 16
            ), region(100, 8));
    wait_settled(4);
    check(
        (rsm_all_slot_status[4].state == SLOT_FREE) &&
          (rsm_all_slot_status[4].error == LOAD_READ_ERROR),
        "read error returns the slot to free");
    check((error_pulses == 1) && (error_seen == error_addr),
          "read error reported with its address");
    error_addr = '1;

    $display("two loads queued");
    command(4, SLOT_CMD_LOAD, MEM_BASE + 64'd1200 * WORD_BYTES, image_bytes(1, 8, 4), region(300, 16
            ), region(100, 8));
    command(5, SLOT_CMD_LOAD, MEM_BASE + 64'd400 * WORD_BYTES, image_bytes(0, 8, 4), region(400, 16
            ), region(200, 8));
    check(
        (rsm_all_slot_status[4].state == SLOT_LOADING) &&
          (rsm_all_slot_status[5].state == SLOT_LOADING),
        "both slots loading");
    wait_settled(4);
    wait_settled(5);
    check(
        (rsm_all_slot_status[4].state == SLOT_ACTIVE) &&
          (rsm_all_slot_status[5].state == SLOT_ACTIVE),
        "both queued loads finish");
    fill_and_check(LANES - 1, 4, 1'b0, 4, 1);

    $display("reload bumps the epoch");
    command(1, SLOT_CMD_RETIRE, '0, '0, '0, '0);
    repeat (2) @(negedge clk);
    check(rsm_all_slot_status[1].state == SLOT_FREE, "retire with no reference frees the slot");
    command(1, SLOT_CMD_LOAD, MEM_BASE + 64'd400 * WORD_BYTES, image_bytes(0, 8, 4), region(200, 16
            ), region(0, 8));
    wait_settled(1);
    check((rsm_all_slot_status[1].state == SLOT_ACTIVE) && (rsm_all_slot_status[1].epoch == 8'd2),
          "second load of slot 1 has epoch 2");

    $display("whole lines at bases off the bank grid");
    layout = '0;
    layout[LEN_CLASS_LONG] = class_layout(1'b1, 2, 1, 62);
    layout[LEN_CLASS_LONG].reserved = 2'b11;
    layout[LEN_CLASS_3] = class_layout(1'b1, 1, 1, 0);
    layout[LEN_CLASS_MID] = class_layout(1'b0, 15, 7, 63);
    header = image_header(32'h5EED0006, 0, 128, 64, layout);
    header.reserved = 1'b1;
    header.first_bucket = bucket_split(0, 5, 5);
    write_image(2000, 6, header, 1 + 192 + 128 + 64);
    first_log = store_count;
    command(6, SLOT_CMD_LOAD, MEM_BASE + 64'd2000 * WORD_BYTES, image_bytes(0, 128, 64), region(
            1000, 128), region(3001, 64));
    wait_settled(6);
    check(
        (rsm_all_slot_status[6].state == SLOT_ACTIVE) && (rsm_all_slot_status[6].error == LOAD_OK),
        $sformatf(
        "two-line image with its last row in the last word loaded (error %0d)",
        rsm_all_slot_status[6].error
        ));
    check(store_count - first_log == 192, "slot 6 sent 192 store words");
    check_stores(first_log, 6, 0, 1000, 128, 3001, 64);
    check(layout_matches(6, 32'h5EED0006, 1000, 3001, layout, header.first_bucket),
          "slot 6 layout, absent classes 0 and 2 without a bucket");
    fill_and_check(1 % LANES, 6, 1'b0, 6, 0);

    $display("image without literal words");
    layout = '0;
    header = image_header(32'h5EED0007, 2, 0, 4, layout);
    header.first_bucket = bucket_split(16, 16, 16);
    write_image(2400, 7, header, 1 + 192 + 4 + 4);
    first_log = store_count;
    command(7, SLOT_CMD_LOAD, MEM_BASE + 64'd2400 * WORD_BYTES, image_bytes(2, 0, 4), region(0, 0),
            region(3100, 4));
    wait_settled(7);
    check(
        (rsm_all_slot_status[7].state == SLOT_ACTIVE) && (rsm_all_slot_status[7].error == LOAD_OK),
        $sformatf(
        "image of one-byte and approximate literals only loaded (state %0d error %0d)",
        rsm_all_slot_status[7].state,
        rsm_all_slot_status[7].error
        ));
    check(store_count - first_log == 4, "slot 7 sent 4 store words");
    check_stores(first_log, 7, 2, 0, 0, 3100, 4);
    check(layout_matches(7, 32'h5EED0007, 0, 3100, layout, header.first_bucket),
          "slot 7 layout, every bucket in class 0");
    header = image_header(32'h5EED0008, 0, 0, 1, layout);
    write_image(2500, 8, header, 1 + 192 + 1);
    first_log = store_count;
    command(2, SLOT_CMD_LOAD, MEM_BASE + 64'd2500 * WORD_BYTES, image_bytes(0, 0, 1), region(0, 0),
            region(3110, 1));
    wait_settled(2);
    check(
        (rsm_all_slot_status[2].state == SLOT_ACTIVE) && (rsm_all_slot_status[2].error == LOAD_OK),
        $sformatf(
        "shortest image, one rule word, loaded (state %0d error %0d)",
        rsm_all_slot_status[2].state,
        rsm_all_slot_status[2].error
        ));
    check_stores(first_log, 8, 0, 0, 0, 3110, 1);

    $display("full approximate table, %0d literals", APPROX_LITS);
    build_image(2600, 9, 32'h5EED0009, APPROX_LITS, 8, 4, IMAGE_MAGIC);
    first_log = store_count;
    first_beat = returned_beats;
    command(3, SLOT_CMD_LOAD, MEM_BASE + 64'd2600 * WORD_BYTES, image_bytes(APPROX_LITS, 8, 4),
            region(500, 16), region(300, 8));
    wait_loaded(3, first_beat, 1 + TABLE_WORDS + 8 + 4);
    wait_settled(3);
    check(
        (rsm_all_slot_status[3].state == SLOT_ACTIVE) && (rsm_all_slot_status[3].error == LOAD_OK),
        $sformatf(
        "image with every approximate literal loaded (state %0d error %0d)",
        rsm_all_slot_status[3].state,
        rsm_all_slot_status[3].error
        ));
    check(store_count - first_log == 12, "slot 3 sent 12 store words");
    check_stores(first_log, 9, APPROX_LITS, 500, 8, 300, 4);
    check(layout_matches(3, 32'h5EED0009, 500, 300, small_layout(), bucket_split(4, 8, 12)),
          "slot 3 layout");
    fill_and_check(0, 3, 1'b1, 9, APPROX_LITS);

    repeat (10) @(negedge clk);
    check(rsm_csr_idle, "idle at the end");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ruleset manager unit test failed");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #5ms;
    $fatal(1, "ruleset manager unit test timed out");
  end

endmodule
