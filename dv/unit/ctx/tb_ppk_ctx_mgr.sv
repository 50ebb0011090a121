// Context manager unit testbench

module tb_ppk_ctx_mgr;
  import ppk_pkg::*;

  localparam int FLOWS = 256;
  localparam int TRAFFIC_FLOWS = 244;
  localparam int FLOW_INVALIDATE_BUSY = 244;
  localparam int FLOW_INVALIDATE_COLD = 245;
  localparam int FLOW_REFS = 246;
  localparam int FLOW_WRITE_ERROR = 247;
  localparam int FLOW_READ_ERROR = 248;
  localparam int FLOW_READ_ERROR_LATE = 249;
  localparam int LATE_ERROR_BEAT = 20;
  localparam int CTX_BURSTS = CTX_BEATS / CTX_BURST_BEATS;
  localparam int REPORT_CYCLES = 4;
  localparam int FLOW_GENERATION = 250;
  localparam int FLOW_READ_ERROR_STALE = 253;
  localparam int RX_DEPTH = 64;
  localparam int JOB_DEPTH = 8;
  localparam int IDLE_TIMEOUT = 50000;
  localparam logic [AXI_ADDR_W-1:0] CTX_BASE = 64'h0000_0001_0000_0000;
  localparam logic [31:0] GENERATION = 32'h5a5a_0003;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [7:0] flow;
    logic             flow_start;
    logic             drop;
    logic [15:0]      hold;
    logic             slot_forced;
    logic [2:0]       slot;
  } tb_job_t;

  logic                           clk;
  logic                           rst_n;
  ppk_cfg_t                       cfg;
  ppk_ctx_cmd_t                   cmd;
  logic                           cmd_busy;
  logic                           load_valid;
  logic                           load_ready;
  ppk_job_t                       job;

  logic                           rd_req_valid;
  logic                           rd_req_ready;
  ppk_rd_req_t                    rd_req;
  logic                           rd_resp_valid;
  logic                           rd_resp_ready;
  ppk_rd_resp_t                   rd_resp;
  logic                           wr_req_valid;
  logic                           wr_req_ready;
  ppk_wr_req_t                    wr_req;
  logic                           wr_data_valid;
  logic                           wr_data_ready;
  ppk_wr_data_t                   wr_data;
  logic                           wr_resp_valid;
  logic                           wr_resp_ready;
  ppk_wr_resp_t                   wr_resp;

  logic          [     LANES-1:0] ctx_lane_load_valid;
  logic          [     LANES-1:0] lane_ctx_load_ready;
  ppk_ctx_beat_t [     LANES-1:0] ctx_lane_load;
  logic          [     LANES-1:0] lane_ctx_save_req_valid;
  logic          [     LANES-1:0] ctx_lane_save_req_ready;
  ppk_save_req_t [     LANES-1:0] lane_ctx_save_req;
  logic          [     LANES-1:0] lane_ctx_save_valid;
  logic          [     LANES-1:0] ctx_lane_save_ready;
  ppk_ctx_beat_t [     LANES-1:0] lane_ctx_save;
  logic          [     LANES-1:0] ctx_lane_save_done;
  logic          [     LANES-1:0] ctx_lane_known_valid;
  logic          [     TAG_W-1:0] ctx_lane_known_tag;
  ppk_slot_ref_t                  ref_inc;
  ppk_slot_ref_t                  ref_dec;
  logic                           read_error;
  logic                           write_error;
  logic          [AXI_ADDR_W-1:0] error_addr;
  logic                           hit;
  logic                           miss;
  logic                           idle;

  // Scoreboard state
  logic          [    WORD_W-1:0] model_ctx               [   FLOWS] [CTX_BEATS];
  int                             initial_refs            [   SLOTS];
  int                             inc_count               [   SLOTS];
  int                             dec_count               [   SLOTS];
  bit                             flow_busy               [   FLOWS];
  bit                             flow_blocked            [   FLOWS];
  bit                             flow_touched            [   FLOWS];
  bit                             tag_busy                [JOB_TAGS];
  tb_job_t                        lane_jobs               [   LANES] [JOB_DEPTH];
  int                             lane_head               [   LANES];
  int                             lane_tail               [   LANES];
  ppk_ctx_beat_t                  rx_beats                [   LANES] [ RX_DEPTH];
  int                             rx_write                [   LANES];
  int                             rx_read                 [   LANES];
  int                             done_count              [   LANES];
  ppk_ctx_beat_t                  got_beats               [   LANES] [CTX_BEATS];
  logic          [    WORD_W-1:0] new_ctx                 [   LANES] [CTX_BEATS];
  int                             passed;
  int                             failed;
  int                             jobs_done;
  int                             read_error_pulses;
  int                             write_error_pulses;
  int                             last_error_flow;
  logic          [AXI_ADDR_W-1:0] last_error_addr;
  int                             save_entries;
  int                             hits;
  int                             misses;
  int                             loads_alone;
  int                             loads_full;
  int                             loads_late_error;
  logic          [    WORD_W-1:0] snapshot_ctx            [   FLOWS] [CTX_BEATS];
  bit                             refusal_allowed;
  int                             refusals;

  ppk_ctx_mgr u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_all_cfg            (cfg),
      .csr_ctx_cmd            (cmd),
      .ctx_csr_cmd_busy       (cmd_busy),
      .dispatch_ctx_load_valid(load_valid),
      .ctx_dispatch_load_ready(load_ready),
      .dispatch_all_job       (job),
      .ctx_axi_rd_req_valid   (rd_req_valid),
      .axi_ctx_rd_req_ready   (rd_req_ready),
      .ctx_axi_rd_req         (rd_req),
      .axi_ctx_rd_resp_valid  (rd_resp_valid),
      .ctx_axi_rd_resp_ready  (rd_resp_ready),
      .axi_ctx_rd_resp        (rd_resp),
      .ctx_axi_wr_req_valid   (wr_req_valid),
      .axi_ctx_wr_req_ready   (wr_req_ready),
      .ctx_axi_wr_req         (wr_req),
      .ctx_axi_wr_data_valid  (wr_data_valid),
      .axi_ctx_wr_data_ready  (wr_data_ready),
      .ctx_axi_wr_data        (wr_data),
      .axi_ctx_wr_resp_valid  (wr_resp_valid),
      .ctx_axi_wr_resp_ready  (wr_resp_ready),
      .axi_ctx_wr_resp        (wr_resp),
      .ctx_lane_load_valid    (ctx_lane_load_valid),
      .lane_ctx_load_ready    (lane_ctx_load_ready),
      .ctx_lane_load          (ctx_lane_load),
      .lane_ctx_save_req_valid(lane_ctx_save_req_valid),
      .ctx_lane_save_req_ready(ctx_lane_save_req_ready),
      .lane_ctx_save_req      (lane_ctx_save_req),
      .lane_ctx_save_valid    (lane_ctx_save_valid),
      .ctx_lane_save_ready    (ctx_lane_save_ready),
      .lane_ctx_save          (lane_ctx_save),
      .ctx_lane_save_done     (ctx_lane_save_done),
      .ctx_lane_known_valid   (ctx_lane_known_valid),
      .ctx_lane_known_tag     (ctx_lane_known_tag),
      .ctx_rsm_ref_inc        (ref_inc),
      .ctx_rsm_ref_dec        (ref_dec),
      .ctx_csr_read_error     (read_error),
      .ctx_csr_write_error    (write_error),
      .ctx_csr_error_addr     (error_addr),
      .ctx_csr_hit            (hit),
      .ctx_csr_miss           (miss),
      .ctx_csr_idle           (idle)
  );

  ctx_memory #(
      .BASE (CTX_BASE),
      .FLOWS(FLOWS)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_resp_valid(rd_resp_valid),
      .rd_resp_ready(rd_resp_ready),
      .rd_resp      (rd_resp),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp_ready(wr_resp_ready),
      .wr_resp      (wr_resp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int late_releases = 0;

  // Record what the manager hands out
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (ctx_lane_load_valid[lane] && lane_ctx_load_ready[lane]) begin
          rx_beats[lane][rx_write[lane]%RX_DEPTH] = ctx_lane_load[lane];
          rx_write[lane]++;
        end
        if (ctx_lane_save_done[lane]) begin
          done_count[lane]++;
        end
      end
      if (ref_inc.valid) begin
        inc_count[ref_inc.slot]++;
      end
      if (ref_dec.valid) begin
        dec_count[ref_dec.slot]++;
      end
      if (u_dut.release_valid) begin
        late_releases++;
      end
      if (read_error) begin
        read_error_pulses++;
        last_error_flow = int'((error_addr - CTX_BASE) >> 10);
        last_error_addr = error_addr;
      end
      if (write_error) begin
        write_error_pulses++;
        last_error_flow = int'((error_addr - CTX_BASE) >> 10);
        last_error_addr = error_addr;
      end
      if (hit) begin
        hits++;
      end
      if (miss) begin
        misses++;
      end
    end
  end

  // Stall the lanes' load streams at random
  always @(negedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ctx_load_ready[lane] <= (($urandom % 100) < 75);
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) begin
        $display("FAIL at %0t: %s", $time, what);
      end
    end
  endtask

  function automatic logic [WORD_W-1:0] random_word();
    logic [WORD_W-1:0] word;
    for (int part = 0; part < WORD_W / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] make_header(input int flow, input bit valid, input int slot,
                                                    input int entries, input logic [31:0] gen);
    ppk_ctx_hdr_t header;
    header = random_word();
    header.valid = valid;
    header.loss_valid = 1'b0;
    header.reserved_flags = '0;
    header.slot = 3'(slot);
    header.reserved_slot = '0;
    header.entry_count = 8'(entries);
    header.generation = gen;
    header.flow_id = 32'(flow);
    header.tail_len = 8'd64;
    return header;
  endfunction

  function automatic int used_beats(input logic [WORD_W-1:0] header);
    int entries;
    entries = int'(header[31:24]);
    if (entries > CTX_MAX_ENTRIES) begin
      entries = CTX_MAX_ENTRIES;
    end
    return CTX_ENTRY_BEAT + entries;
  endfunction

  function automatic bit header_live(input logic [WORD_W-1:0] header);
    return header[0] && (header[63:32] == GENERATION);
  endfunction

  function automatic int expected_refs(input int slot);
    int count;
    count = 0;
    for (int flow = 0; flow < FLOWS; flow ++) begin
      if (header_live(model_ctx[flow][0]) && (int'(model_ctx[flow][0][10:8]) == slot)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Fill memory with valid, stale-generation and empty contexts
  task automatic preload();
    int kind;
    for (int flow = 0; flow < FLOWS; flow ++) begin
      kind = $urandom % 10;
      if ((flow == FLOW_READ_ERROR) || (flow == FLOW_READ_ERROR_LATE) ||
          (flow == FLOW_INVALIDATE_COLD)) begin
        kind = 0;
      end else if (flow >= FLOW_GENERATION) begin
        kind = 5;
      end else if (flow == FLOW_REFS) begin
        kind = 9;
      end
      for (int beat = 0; beat < CTX_BEATS; beat++) begin
        model_ctx[flow][beat] = random_word();
      end
      if (kind < 4) begin
        model_ctx[flow][0] = make_header(flow, 1'b1, $urandom % SLOTS, $urandom % 26, GENERATION);
      end else if (kind < 6) begin
        model_ctx[flow][0] =
            make_header(flow, 1'b1, $urandom % SLOTS, $urandom % 26, GENERATION - 1);
      end else begin
        model_ctx[flow][0] = '0;
      end
      if (flow == FLOW_READ_ERROR_LATE) begin
        model_ctx[flow][0] = make_header(flow, 1'b1, $urandom % SLOTS, CTX_MAX_ENTRIES, GENERATION);
      end

      // Give the stale copy every entry, so that its header names the failing beat
      if (flow == FLOW_READ_ERROR_STALE) begin
        model_ctx[flow][0][31:24] = 8'(CTX_MAX_ENTRIES);
      end
      for (int beat = 0; beat < CTX_BEATS; beat++) begin
        u_mem.mem[flow*CTX_BEATS+beat] = model_ctx[flow][beat];
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      initial_refs[slot] = expected_refs(slot);
    end
  endtask

  // Compare one lane's load stream with the last saved context
  task automatic check_load(input int lane, input tb_job_t job_item, input int count,
                            input bit error_expected);
    logic          [WORD_W-1:0] header;
    ppk_ctx_beat_t              first;
    ppk_ctx_beat_t              current;
    int                         flow;
    bit                         ok;
    flow = int'(job_item.flow);
    header = model_ctx[flow][0];
    first = got_beats[lane][0];
    ok = 1'b1;

    // Expect no error from a beat that the job does not use
    if (error_expected && !first.error && (job_item.flow_start || !header_live(header) ||
        (u_mem.read_error_beat[flow] >= used_beats(header)))) begin
      error_expected = 1'b0;
    end
    if (error_expected && (u_mem.read_error_beat[flow] == CTX_HDR_BEAT) || first.error) begin
      ok = (count == 1) && first.error && first.last && (first.tag == job_item.tag);
      check(ok, $sformatf("flow %0d: read error must give the header alone with error", flow));
    end else if (error_expected) begin
      // An error after the header reaches the lane on the last beat at the latest. Copy the
      // beat out first, since Icarus cannot take a field of an indexed array element here.
      current = got_beats[lane][count-1];
      ok = (count == used_beats(header)) && current.error;
      for (int beat = 0; ok && (beat < count); beat++) begin
        current = got_beats[lane][beat];
        ok = (current.index == CTX_BEAT_W'(beat)) && (current.tag == job_item.tag) &&
             (current.last == (beat == count - 1)) &&
             (current.error || (beat < u_mem.read_error_beat[flow]));
        if (!current.error) begin
          ok = ok && (current.data == model_ctx[flow][beat]);
        end
      end
      check(ok, $sformatf("flow %0d: late read error must end the stream with error", flow));
      loads_late_error++;
    end else if (job_item.flow_start) begin
      ok = (count == 1) && !first.error && first.last && (first.index == '0) &&
           (first.data == '0) && (first.tag == job_item.tag);
      check(ok, $sformatf("flow %0d: expected a header of zeros for FLOW_START (%0d beats)", flow,
                          count));
      loads_alone++;
    end else if (!header_live(header)) begin
      ok = (count == 1) && !first.error && first.last && (first.index == '0) && !first.data[0] &&
           (first.data[WORD_W-1:1] == header[WORD_W-1:1]) && (first.tag == job_item.tag);
      check(ok, $sformatf(
            "flow %0d: expected the header alone with valid cleared (%0d beats)", flow, count));
      loads_alone++;
    end else begin
      ok = (count == used_beats(header));
      for (int beat = 0; ok && (beat < count); beat++) begin
        current = got_beats[lane][beat];
        ok = (current.index == CTX_BEAT_W'(beat)) && (current.data == model_ctx[flow][beat]) &&
             (current.last == (beat == count - 1)) && !current.error &&
             (current.tag == job_item.tag);
      end
      check(ok, $sformatf(
            "flow %0d: load differs from the last save (%0d beats, %0d expected)",
            flow,
            count,
            used_beats(
                header
            )
            ));
      loads_full++;
    end
  endtask

  // Compare the memory copy of a flow with the model
  function automatic bit memory_matches(input int flow, input bit use_snapshot);
    logic [WORD_W-1:0] expected[CTX_BEATS];
    logic [WORD_W-1:0] actual;
    for (int beat = 0; beat < CTX_BEATS; beat++) begin
      expected[beat] = use_snapshot ? snapshot_ctx[flow][beat] : model_ctx[flow][beat];
    end
    actual = u_mem.mem[flow*CTX_BEATS];
    if (!expected[0][0]) begin
      return !actual[0] && (actual[WORD_W-1:1] == expected[0][WORD_W-1:1]);
    end
    for (int beat = 0; beat < used_beats(expected[0]); beat++) begin
      if (u_mem.mem[flow*CTX_BEATS+beat] != expected[beat]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_refs(input string when);
    int observed;
    bit ok;
    ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      observed = initial_refs[slot] + inc_count[slot] - dec_count[slot];
      if (observed != expected_refs(slot)) begin
        ok = 1'b0;
        $display("  slot %0d: %0d references counted, %0d expected", slot, observed, expected_refs(
                 slot));
      end
    end
    check(ok, $sformatf("slot references after %s", when));
  endtask

  // Dispatch one load on a lane
  task automatic start_job(input int lane, input tb_job_t job_item);
    int tag;
    tag = -1;
    while (tag < 0) begin
      for (int candidate = 0; candidate < JOB_TAGS; candidate++) begin
        if ((tag < 0) && !tag_busy[candidate]) begin
          tag = candidate;
        end
      end
      if (tag < 0) begin
        @(negedge clk);
      end
    end
    tag_busy[tag] = 1'b1;
    flow_busy[job_item.flow] = 1'b1;
    flow_touched[job_item.flow] = 1'b1;
    job_item.tag = TAG_W'(tag);
    @(negedge clk);
    load_valid = 1'b1;
    job = '0;
    job.tag = TAG_W'(tag);
    job.lane = LANE_W'(lane);
    job.flow_id = FLOW_W'(job_item.flow);
    job.flow_start = job_item.flow_start;
    while (!load_ready) begin
      @(negedge clk);
    end
    lane_jobs[lane][lane_tail[lane]%JOB_DEPTH] = job_item;
    lane_tail[lane]++;
    @(negedge clk);
    load_valid = 1'b0;
  endtask

  function automatic tb_job_t plain_job(input int flow);
    tb_job_t job_item;
    job_item = '0;
    job_item.flow = 8'(flow);
    job_item.flow_start = (($urandom % 10) == 0);
    job_item.drop = (($urandom % 12) == 0);
    job_item.hold = 16'($urandom % 40);
    return job_item;
  endfunction

  function automatic bit lanes_empty();
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_head[lane] != lane_tail[lane]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Random jobs over a range of flows
  task automatic run_traffic(input int jobs, input int first_flow, input int flows);
    int lane;
    int flow;
    int tries;
    for (int index = 0; index < jobs; index++) begin
      lane = -1;
      while (lane < 0) begin
        lane = $urandom % LANES;
        if ((lane_tail[lane] - lane_head[lane]) >= LANE_QUEUE) begin
          lane = -1;
          @(negedge clk);
        end
      end
      flow  = -1;
      tries = 0;
      while (flow < 0) begin
        flow = first_flow + ($urandom % flows);
        if (flow_busy[flow] || flow_blocked[flow]) begin
          flow = -1;
          tries++;
          if (tries > 8) begin
            @(negedge clk);
            tries = 0;
          end
        end
      end
      start_job(lane, plain_job(flow));
    end
  endtask

  // Flows in a fixed cycle, a little larger than the cache
  task automatic run_cycle(input int jobs, input int first_flow, input int flows);
    int lane;
    int flow;
    flow = 0;
    for (int index = 0; index < jobs; index++) begin
      lane = -1;
      while (lane < 0) begin
        lane = $urandom % LANES;
        if ((lane_tail[lane] - lane_head[lane]) >= LANE_QUEUE) begin
          lane = -1;
          @(negedge clk);
        end
      end
      while (flow_busy[first_flow+flow]) begin
        @(negedge clk);
      end
      start_job(lane, plain_job(first_flow + flow));
      flow = (flow + 1) % flows;
    end
  endtask

  task automatic wait_idle(input string when);
    int cycles;
    cycles = 0;
    while (!lanes_empty() && (cycles < IDLE_TIMEOUT)) begin
      @(negedge clk);
      cycles++;
    end
    while (!idle && (cycles < IDLE_TIMEOUT)) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < IDLE_TIMEOUT, $sformatf("manager idle after %s", when));
  endtask

  // Wait for every burst of a flow's context read to return and for the error report after it
  task automatic wait_fill(input int flow, input int bursts_before);
    int cycles;
    cycles = 0;
    while ((u_mem.read_bursts_sent[flow] < bursts_before + CTX_BURSTS) && (cycles < IDLE_TIMEOUT))
    begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < IDLE_TIMEOUT, $sformatf("context fill of flow %0d ends", flow));
    wait_idle($sformatf("context fill of flow %0d", flow));

    // Give the registered report time to land, since it can follow the manager's idle by a cycle
    repeat (REPORT_CYCLES) @(negedge clk);
  endtask

  task automatic run_command(input ppk_ctx_cmd_e kind, input int flow);
    int cycles;
    @(negedge clk);
    cmd.valid = 1'b1;
    cmd.cmd = kind;
    cmd.flow_id = FLOW_W'(flow);
    @(negedge clk);
    cmd = '0;
    check(cmd_busy, "command busy once taken");
    cycles = 0;
    while (cmd_busy && (cycles < IDLE_TIMEOUT)) begin
      @(negedge clk);
      cycles++;
    end
    check(!cmd_busy, $sformatf("command %0d finishes", kind));
  endtask

  task automatic run_one(input int flow, input bit flow_start, input bit drop, input bit forced,
                         input int slot);
    tb_job_t job_item;
    job_item = '0;
    job_item.flow = 8'(flow);
    job_item.flow_start = flow_start;
    job_item.drop = drop;
    job_item.slot_forced = forced;
    job_item.slot = 3'(slot);
    start_job(0, job_item);
    wait_idle($sformatf("job on flow %0d", flow));
  endtask

  // Lane models: take each load, check it, save after a while
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic          request_valid;
    ppk_save_req_t request;
    logic          beat_valid;
    ppk_ctx_beat_t beat;

    assign lane_ctx_save_req_valid[lane] = request_valid;
    assign lane_ctx_save_req[lane] = request;
    assign lane_ctx_save_valid[lane] = beat_valid;
    assign lane_ctx_save[lane] = beat;

    initial begin
      tb_job_t        job_item;
      ppk_ctx_beat_t  received;
      ppk_save_kind_e kind;
      int             count;
      int             used;
      int             done_before;
      int             order          [CTX_BEATS];
      int             swap;
      int             pick;
      bit             error_expected;
      request_valid = 1'b0;
      request = '0;
      beat_valid = 1'b0;
      beat = '0;
      forever begin
        wait (lane_head[lane] != lane_tail[lane]);
        job_item = lane_jobs[lane][lane_head[lane]%JOB_DEPTH];

        // Collect the load stream
        count = 0;
        received = '0;
        while (!received.last) begin
          wait (rx_write[lane] != rx_read[lane]);
          received = rx_beats[lane][rx_read[lane]%RX_DEPTH];
          rx_read[lane]++;
          if (count < CTX_BEATS) begin
            got_beats[lane][count] = received;
          end
          count++;
        end

        // Check the load against the last save
        // Read the header beat through a plain variable, because Icarus 13 stops on an internal
        // assertion at a member select of an unpacked array element.
        received = got_beats[lane][0];
        error_expected = u_mem.read_error_seen[job_item.flow];
        u_mem.read_error_seen[job_item.flow] = 1'b0;
        if (refusal_allowed && received.error && !error_expected) begin
          error_expected = 1'b1;
          refusals++;
        end
        check_load(lane, job_item, count, error_expected);

        // Build the saved state
        received = got_beats[lane][(count > CTX_BEATS) ? CTX_BEATS - 1 : count - 1];
        if (received.error) begin
          kind = SAVE_DISCARD;
        end else if (job_item.drop) begin
          kind = SAVE_DROP;
        end else begin
          kind = SAVE_WRITE;
        end
        used = 1;
        if (kind == SAVE_WRITE) begin
          for (int index = 0; index < CTX_BEATS; index++) begin
            new_ctx[lane][index] = random_word();
          end
          new_ctx[lane][0] = make_header(
              int'(job_item.flow),
              1'b1,
              job_item.slot_forced ? int'(job_item.slot) : int'($urandom % SLOTS),
              (save_entries >= 0) ? save_entries : int'($urandom % 26),
              GENERATION
          );
          used = used_beats(new_ctx[lane][0]);
        end
        repeat (int'(job_item.hold)) @(negedge clk);

        // Send the request, then the beats with the header last
        @(negedge clk);
        done_before = done_count[lane];
        request_valid = 1'b1;
        request.tag = job_item.tag;
        request.flow_id = FLOW_W'(job_item.flow);
        request.kind = kind;
        while (!ctx_lane_save_req_ready[lane]) begin
          @(negedge clk);
        end
        @(negedge clk);
        request_valid = 1'b0;
        if (kind == SAVE_WRITE) begin
          for (int index = 0; index < used - 1; index++) begin
            order[index] = index + 1;
          end
          for (int index = used - 2; index > 0; index--) begin
            pick = $urandom % (index + 1);
            swap = order[index];
            order[index] = order[pick];
            order[pick] = swap;
          end
          order[used-1] = 0;
          for (int index = 0; index < used; index++) begin
            beat_valid = 1'b1;
            beat.tag   = job_item.tag;
            beat.index = CTX_BEAT_W'(order[index]);
            beat.data  = new_ctx[lane][order[index]];
            beat.last  = (index == used - 1);
            beat.error = 1'b0;
            while (!ctx_lane_save_ready[lane]) begin
              @(negedge clk);
            end
            @(negedge clk);
            beat_valid = 1'b0;
            if (($urandom % 4) == 0) begin
              @(negedge clk);
            end
          end
        end
        wait (done_count[lane] > done_before);

        // Take the save into the model and free the flow
        if (kind == SAVE_WRITE) begin
          for (int index = 0; index < CTX_BEATS; index++) begin
            model_ctx[job_item.flow][index] = new_ctx[lane][index];
          end
        end else if (kind == SAVE_DROP) begin
          model_ctx[job_item.flow][0][0] = 1'b0;
        end
        @(negedge clk);
        flow_busy[job_item.flow] = 1'b0;
        tag_busy[job_item.tag]   = 1'b0;
        jobs_done++;
        lane_head[lane]++;
      end
    end
  end

  task automatic report(input string name);
    $display("[%0t] %s: %0d passed, %0d failed so far (%0d jobs, %0d hits, %0d misses)", $time,
             name, passed, failed, jobs_done, hits, misses);
  endtask

  // Flush and compare every flow's memory copy
  task automatic flush_and_compare(input string when);
    int mismatches;
    int errors_before;
    int rounds;
    rounds = 0;
    do begin
      errors_before = u_mem.write_errors_sent;
      run_command(CTX_CMD_FLUSH, 0);
      wait_idle($sformatf("flush %s", when));
      rounds++;
    end while ((u_mem.write_errors_sent != errors_before) && (rounds < 4));
    mismatches = 0;
    for (int flow = 0; flow < FLOWS; flow ++) begin
      if (!memory_matches(flow, 1'b0)) begin
        mismatches++;
        if (mismatches < 6) begin
          $display("  flow %0d memory differs from its last save", flow);
        end
      end
    end
    check(mismatches == 0, $sformatf("memory holds every flow's last save %s", when));
  endtask

  initial begin
    int errors_before;
    int bursts_before;
    int events_before;
    int inc_before    [SLOTS];
    int dec_before    [SLOTS];
    bit untouched     [FLOWS];
    bit ok;

    passed = 0;
    failed = 0;
    refusals = 0;
    refusal_allowed = 1'b0;
    jobs_done = 0;
    read_error_pulses = 0;
    write_error_pulses = 0;
    last_error_addr = '0;
    save_entries = -1;
    hits = 0;
    misses = 0;
    loads_alone = 0;
    loads_full = 0;
    loads_late_error = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      inc_count[slot] = 0;
      dec_count[slot] = 0;
    end
    for (int flow = 0; flow < FLOWS; flow ++) begin
      flow_busy[flow] = 1'b0;
      flow_blocked[flow] = 1'b0;
      flow_touched[flow] = 1'b0;
    end
    for (int tag = 0; tag < JOB_TAGS; tag++) begin
      tag_busy[tag] = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_head[lane] = 0;
      lane_tail[lane] = 0;
      rx_write[lane] = 0;
      rx_read[lane] = 0;
      done_count[lane] = 0;
    end
    cfg = '0;
    cfg.generation = GENERATION;
    cfg.ctx_base = CTX_BASE;
    cfg.run_ahead = RUN_AHEAD_RESET;
    cmd = '0;
    load_valid = 1'b0;
    job = '0;
    rst_n = 1'b0;

    // Preload after time 0 so the memory model has cleared itself first
    repeat (2) @(negedge clk);
    preload();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(idle, "idle out of reset");
    check(load_ready, "load ready in the first cycles after reset");

    // Many flows over the cache with late, reordered write responses
    $display("test: traffic over %0d flows", TRAFFIC_FLOWS);
    run_traffic(700, 0, TRAFFIC_FLOWS);
    wait_idle("traffic");
    check_refs("traffic");
    check(misses > 100, "traffic evicts and refills contexts");
    check(hits > 100, "traffic hits cached contexts");
    check(u_mem.protocol_errors == 0, "memory saw legal bursts");
    report("traffic");

    // Reload flows while their write-backs wait for slow responses
    $display("test: eviction under slow write responses");
    u_mem.write_latency_min = 300;
    u_mem.write_latency_max = 1500;
    run_cycle(400, 0, 72);
    wait_idle("slow write responses");
    u_mem.write_latency_min = 10;
    u_mem.write_latency_max = 200;
    check_refs("slow write responses");
    report("slow writes");

    // A stale generation starts empty
    $display("test: generation mismatch");
    loads_alone = 0;
    for (int flow = FLOW_GENERATION; flow < FLOW_GENERATION + 3; flow ++) begin
      check(!header_live(model_ctx[flow][0]) && model_ctx[flow][0][0],
            "stale-generation context is valid in memory");
      run_one(flow, 1'b0, 1'b0, 1'b0, 0);
    end
    check(loads_alone == 3, "stale-generation contexts load as empty");
    check_refs("generation mismatch");
    report("generation");

    // Read error leaves the memory copy and its reference alone
    $display("test: context read error");
    for (int beat = 0; beat < CTX_BEATS; beat++) begin
      snapshot_ctx[FLOW_READ_ERROR][beat] = model_ctx[FLOW_READ_ERROR][beat];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      inc_before[slot] = inc_count[slot];
      dec_before[slot] = dec_count[slot];
    end
    errors_before = read_error_pulses;
    u_mem.read_error[FLOW_READ_ERROR] = 1'b1;
    u_mem.read_error_beat[FLOW_READ_ERROR] = 5;
    run_one(FLOW_READ_ERROR, 1'b0, 1'b0, 1'b0, 0);
    u_mem.read_error[FLOW_READ_ERROR] = 1'b0;
    check(read_error_pulses == errors_before + 1, "read error reported once");
    check(last_error_flow == FLOW_READ_ERROR, "read error address names the flow");
    $display("  read error on beat 5 reported at 0x%016h", last_error_addr);
    check(last_error_addr == CTX_BASE + 64'(1024 * FLOW_READ_ERROR + 160),
          "read error address is the failed beat's");
    ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      ok = ok && (inc_count[slot] == inc_before[slot]) && (dec_count[slot] == dec_before[slot]);
    end
    check(ok, "no slot reference change after a read error");
    check(memory_matches(FLOW_READ_ERROR, 1'b1), "memory copy unchanged after a read error");
    loads_full = 0;
    run_one(FLOW_READ_ERROR, 1'b0, 1'b0, 1'b0, 0);
    check(loads_full == 1, "next job sees the old context after a read error");
    check_refs("read error");
    report("read error");

    // A read error in a later burst ends the stream with error, and the job's discard
    // drops the entry so that the next job reads memory again
    $display("test: context read error after the first burst");
    for (int beat = 0; beat < CTX_BEATS; beat++) begin
      snapshot_ctx[FLOW_READ_ERROR_LATE][beat] = model_ctx[FLOW_READ_ERROR_LATE][beat];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      inc_before[slot] = inc_count[slot];
      dec_before[slot] = dec_count[slot];
    end

    // An error on the header itself gives the header alone
    loads_late_error = 0;
    u_mem.read_error[FLOW_READ_ERROR_LATE] = 1'b1;
    u_mem.read_error_beat[FLOW_READ_ERROR_LATE] = CTX_HDR_BEAT;
    run_one(FLOW_READ_ERROR_LATE, 1'b0, 1'b0, 1'b0, 0);
    u_mem.read_error[FLOW_READ_ERROR_LATE] = 1'b0;
    check(loads_late_error == 0, "header read error gives the header alone");
    check(memory_matches(FLOW_READ_ERROR_LATE, 1'b1), "memory copy unchanged after a header read error");

    // Then an error in the third burst
    errors_before = read_error_pulses;
    misses = 0;
    u_mem.read_error[FLOW_READ_ERROR_LATE] = 1'b1;
    u_mem.read_error_beat[FLOW_READ_ERROR_LATE] = LATE_ERROR_BEAT;
    run_one(FLOW_READ_ERROR_LATE, 1'b0, 1'b0, 1'b0, 0);
    u_mem.read_error[FLOW_READ_ERROR_LATE] = 1'b0;
    check(loads_late_error == 1, "late read error gives the whole stream ending with error");
    check(read_error_pulses == errors_before + 1, "late read error reported once");
    check(last_error_addr == CTX_BASE + 64'(1024 * FLOW_READ_ERROR_LATE + 32 * LATE_ERROR_BEAT),
          "late read error address is the failed beat's");
    ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      ok = ok && (inc_count[slot] == inc_before[slot]) && (dec_count[slot] == dec_before[slot]);
    end
    check(ok, "no slot reference change after a late read error");
    check(memory_matches(FLOW_READ_ERROR_LATE, 1'b1), "memory copy unchanged after a late read error");
    check(misses == 1, "the entry of a header read error is dropped, so the next job misses");
    loads_full = 0;
    misses = 0;
    run_one(FLOW_READ_ERROR_LATE, 1'b0, 1'b0, 1'b0, 0);
    check(loads_full == 1, "next job reads the old context again after a late read error");
    check(misses == 1, "the entry of a late read error is dropped, so the next job misses");
    check_refs("late read error");
    report("late read error");

    // A job on a copy of an old generation starts empty and uses the header alone, while its
    // fill still reads all four bursts. An error in the third burst is reported but reaches
    // neither the job nor its save. The save fills every beat, so the next job reads the
    // failed beat back from the entry.
    $display("test: read error in a burst that a job on an old-generation context does not use");
    check(!header_live(model_ctx[FLOW_READ_ERROR_STALE][0]) &&
          model_ctx[FLOW_READ_ERROR_STALE][0][0] &&
          (used_beats(model_ctx[FLOW_READ_ERROR_STALE][0]) > LATE_ERROR_BEAT),
          "old-generation context is valid in memory and names the failing beat");
    errors_before = read_error_pulses;
    bursts_before = u_mem.read_bursts_sent[FLOW_READ_ERROR_STALE];
    loads_alone = 0;
    misses = 0;
    u_mem.read_error_beat[FLOW_READ_ERROR_STALE] = LATE_ERROR_BEAT;
    u_mem.read_error[FLOW_READ_ERROR_STALE] = 1'b1;
    save_entries = CTX_MAX_ENTRIES;
    run_one(FLOW_READ_ERROR_STALE, 1'b0, 1'b0, 1'b0, 0);
    save_entries = -1;
    check(loads_alone == 1, "job starting empty loads its header alone without the error");
    check(misses == 1, "job starting empty missed in the cache");

    // Check the report only once the fill has ended, since the job can save before that
    wait_fill(FLOW_READ_ERROR_STALE, bursts_before);
    u_mem.read_error[FLOW_READ_ERROR_STALE] = 1'b0;
    u_mem.read_error_seen[FLOW_READ_ERROR_STALE] = 1'b0;
    check(read_error_pulses == errors_before + 1, "unused burst's read error reported once");
    $display("  read error on beat %0d reported at 0x%016h", LATE_ERROR_BEAT, last_error_addr);
    check(last_error_addr == CTX_BASE + 64'(1024 * FLOW_READ_ERROR_STALE + 32 * LATE_ERROR_BEAT),
          "unused burst's read error address is the failed beat's");

    // Restore the saved state, failed beat included
    check(used_beats(model_ctx[FLOW_READ_ERROR_STALE][0]) == CTX_BEATS, "save fills every beat");
    loads_full = 0;
    hits = 0;
    run_one(FLOW_READ_ERROR_STALE, 1'b0, 1'b0, 1'b0, 0);
    check(loads_full == 1, "next job restores the state saved over the failed fill");
    check(hits == 1, "entry kept after a save over a failed burst");
    check_refs("unused burst error");
    report("unused burst error");

    // Write-back error: the saved data must survive in the cache
    $display("test: write-back error");
    run_one(FLOW_WRITE_ERROR, 1'b0, 1'b0, 1'b0, 0);
    u_mem.write_error_count[FLOW_WRITE_ERROR] = 2;
    errors_before = write_error_pulses;
    run_traffic(300, 0, TRAFFIC_FLOWS);
    wait_idle("write-back error traffic");
    check(write_error_pulses > errors_before, "write-back error reported");
    loads_full = 0;
    run_one(FLOW_WRITE_ERROR, 1'b0, 1'b0, 1'b0, 0);
    check(loads_full == 1, "saved context survives a write-back error");
    u_mem.write_error_count[FLOW_WRITE_ERROR] = 0;
    check_refs("write-back error");
    report("write-back error");

    // Fail the third of four bursts of one write-back
    $display("test: write-back error on the third burst");
    save_entries = CTX_MAX_ENTRIES;
    run_one(FLOW_WRITE_ERROR, 1'b0, 1'b0, 1'b0, 0);
    save_entries = -1;
    check(used_beats(model_ctx[FLOW_WRITE_ERROR][0]) == CTX_BEATS,
          "saved context fills four bursts");
    u_mem.write_error_burst[FLOW_WRITE_ERROR] = 2;
    u_mem.write_error_count[FLOW_WRITE_ERROR] = 1;
    errors_before = write_error_pulses;
    run_command(CTX_CMD_FLUSH, 0);
    wait_idle("flush with a failing third burst");
    check(u_mem.write_error_count[FLOW_WRITE_ERROR] == 0, "third burst answered with an error");
    check(write_error_pulses == errors_before + 1, "write-back error reported once");
    $display("  write error on burst 2 reported at 0x%016h", last_error_addr);
    check(last_error_addr == CTX_BASE + 64'(1024 * FLOW_WRITE_ERROR + 512),
          "write error address is the failed burst's");
    u_mem.write_error_burst[FLOW_WRITE_ERROR] = 0;
    run_command(CTX_CMD_FLUSH, 0);
    wait_idle("flush after the failed burst");
    check(memory_matches(FLOW_WRITE_ERROR, 1'b0), "context lands on the next flush");
    check_refs("write-back burst error");
    report("write-back burst error");

    // A miss with every entry dirty and failing its write-back completes with an error
    $display("test: miss with no victim");
    refusals = 0;
    refusal_allowed = 1'b1;
    u_mem.fail_all_writes = 1'b1;
    for (int flow = 0; (flow < TRAFFIC_FLOWS) && (refusals == 0); flow++) begin
      tb_job_t job_item;
      int      cycles;
      job_item = '0;
      job_item.flow = 8'(flow);
      start_job(flow % LANES, job_item);
      cycles = 0;
      while (!lanes_empty() && (cycles < IDLE_TIMEOUT)) begin
        @(negedge clk);
        cycles++;
      end
      check(cycles < IDLE_TIMEOUT, $sformatf("job on flow %0d ends while write-backs fail", flow));
    end
    check(refusals == 1, "a miss with no victim ends with the context error");
    refusal_allowed = 1'b0;
    u_mem.fail_all_writes = 1'b0;
    wait_idle("no victim");
    check_refs("no victim");
    report("no victim");

    // Slot references at saves
    $display("test: slot references");
    for (int slot = 0; slot < SLOTS; slot++) begin
      inc_before[slot] = inc_count[slot];
      dec_before[slot] = dec_count[slot];
    end
    run_one(FLOW_REFS, 1'b0, 1'b0, 1'b1, 2);
    check((inc_count[2] == inc_before[2] + 1) && (dec_count[2] == dec_before[2]),
          "first save takes a reference on slot 2");
    run_one(FLOW_REFS, 1'b0, 1'b0, 1'b1, 5);
    check((dec_count[2] == dec_before[2] + 1) && (inc_count[5] == inc_before[5] + 1),
          "slot change moves the reference from 2 to 5");
    run_one(FLOW_REFS, 1'b1, 1'b0, 1'b1, 5);
    check((inc_count[5] == inc_before[5] + 1) && (dec_count[5] == dec_before[5]),
          "FLOW_START on the same slot keeps one reference");
    run_one(FLOW_REFS, 1'b0, 1'b1, 1'b0, 0);
    check(dec_count[5] == dec_before[5] + 1, "FLOW_END drop releases the reference");
    check_refs("reference sequence");
    report("references");

    // FLUSH while jobs run
    $display("test: flush during traffic");
    fork
      run_traffic(300, 0, TRAFFIC_FLOWS);
      begin
        repeat (3000) @(negedge clk);
        for (int flow = 0; flow < FLOWS; flow ++) begin
          flow_touched[flow] = 1'b0;
          untouched[flow] = !flow_busy[flow];
          for (int beat = 0; beat < CTX_BEATS; beat++) begin
            snapshot_ctx[flow][beat] = model_ctx[flow][beat];
          end
        end
        run_command(CTX_CMD_FLUSH, 0);
        ok = 1'b1;
        events_before = 0;
        for (int flow = 0; flow < FLOWS; flow ++) begin
          if (untouched[flow] && !flow_touched[flow]) begin
            events_before++;
            if (!memory_matches(flow, 1'b1)) begin
              ok = 1'b0;
              $display("  flow %0d not written back by the flush", flow);
            end
          end
        end
        check(ok, $sformatf(
              "flush wrote back every context dirty at its start (%0d flows)", events_before));
      end
    join
    wait_idle("flush traffic");
    check_refs("flush during traffic");
    report("flush");

    // INVALIDATE of a flow with a job in flight, and of a flow not cached
    $display("test: invalidate during traffic");
    begin
      tb_job_t job_item;
      job_item = '0;
      job_item.flow = 8'(FLOW_INVALIDATE_BUSY);
      job_item.hold = 16'd800;
      flow_blocked[FLOW_INVALIDATE_BUSY] = 1'b1;
      start_job(1, job_item);
    end
    fork
      run_traffic(200, 0, TRAFFIC_FLOWS);
      begin
        repeat (100) @(negedge clk);
        check(flow_busy[FLOW_INVALIDATE_BUSY], "invalidated flow still has its job");
        run_command(CTX_CMD_INVALIDATE, FLOW_INVALIDATE_BUSY);
        check(!flow_busy[FLOW_INVALIDATE_BUSY], "invalidate waited for the job's save");
        model_ctx[FLOW_INVALIDATE_BUSY][0][0] = 1'b0;
        check(!u_mem.mem[FLOW_INVALIDATE_BUSY*CTX_BEATS][0],
              "invalid header in memory after invalidate");
        check(
            u_mem.mem[FLOW_INVALIDATE_BUSY*CTX_BEATS][WORD_W-1:1] ==
              model_ctx[FLOW_INVALIDATE_BUSY][0][WORD_W-1:1],
            "invalidate keeps the rest of the saved header");
        check(header_live(model_ctx[FLOW_INVALIDATE_COLD][0]), "cold flow is valid in memory");
        run_command(CTX_CMD_INVALIDATE, FLOW_INVALIDATE_COLD);
        model_ctx[FLOW_INVALIDATE_COLD][0][0] = 1'b0;
        check(!u_mem.mem[FLOW_INVALIDATE_COLD*CTX_BEATS][0],
              "invalid header in memory for a flow that was not cached");
      end
    join
    wait_idle("invalidate traffic");
    flow_blocked[FLOW_INVALIDATE_BUSY] = 1'b0;
    check_refs("invalidate");
    loads_alone = 0;
    run_one(FLOW_INVALIDATE_BUSY, 1'b0, 1'b0, 1'b0, 0);
    run_one(FLOW_INVALIDATE_COLD, 1'b0, 1'b0, 1'b0, 0);
    check(loads_alone == 2, "invalidated flows start empty");
    check_refs("after invalidate");
    report("invalidate");

    // Everything lands in memory
    $display("test: final flush");
    flush_and_compare("at the end");
    check_refs("the end");
    check(u_mem.protocol_errors == 0, "memory saw legal bursts throughout");
    check(idle, "idle at the end");
    $display("  %0d slot references released when a header landed after its entry's commit",
             late_releases);
    check(late_releases > 0, "a save committed ahead of its header released the old copy later");
    report("final");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "context manager unit test failed");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd80_000_000);
    $display("FAIL: simulation timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
