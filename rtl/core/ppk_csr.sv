// Register block

module ppk_csr
  import ppk_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       s_axil_awvalid,
    output logic                                       s_axil_awready,
    input  logic              [  AXIL_ADDR_W-1:0]      s_axil_awaddr,
    input  logic              [              2:0]      s_axil_awprot,
    input  logic                                       s_axil_wvalid,
    output logic                                       s_axil_wready,
    input  logic              [  AXIL_DATA_W-1:0]      s_axil_wdata,
    input  logic              [AXIL_DATA_W/8-1:0]      s_axil_wstrb,
    output logic                                       s_axil_bvalid,
    input  logic                                       s_axil_bready,
    output logic              [              1:0]      s_axil_bresp,
    input  logic                                       s_axil_arvalid,
    output logic                                       s_axil_arready,
    input  logic              [  AXIL_ADDR_W-1:0]      s_axil_araddr,
    input  logic              [              2:0]      s_axil_arprot,
    output logic                                       s_axil_rvalid,
    input  logic                                       s_axil_rready,
    output logic              [  AXIL_DATA_W-1:0]      s_axil_rdata,
    output logic              [              1:0]      s_axil_rresp,
    output ppk_cfg_t                                   csr_all_cfg,
    output ppk_jring_cfg_t    [        RINGS-1:0]      csr_ring_jring_cfg,
    input  ppk_jring_status_t [        RINGS-1:0]      ring_csr_jring_status,
    output ppk_cring_cfg_t    [        RINGS-1:0]      csr_all_cring_cfg,
    output logic              [        RINGS-1:0]      csr_all_cring_clear,
    input  ppk_cring_status_t [        RINGS-1:0]      result_csr_cring_status,
    output ppk_slot_cmd_t                              csr_rsm_slot_cmd,
    input  ppk_slot_status_t  [        SLOTS-1:0]      rsm_all_slot_status,
    output ppk_ctx_cmd_t                               csr_ctx_cmd,
    input  logic                                       ctx_csr_cmd_busy,
    output logic              [        RINGS-1:0]      csr_irq_cring_clear,
    output logic              [        RINGS-1:0]      csr_irq_cring_mask,
    input  logic              [        RINGS-1:0]      irq_csr_cring_pending,
    output logic                                       csr_irq_err_active,
    output logic              [              2:0]      csr_irq_err_line,
    input  logic              [     ERR_BITS-1:0]      all_csr_err_set,
    input  logic              [   AXI_ADDR_W-1:0]      all_csr_err_addr,
    input  logic              [PERF_COUNTERS-1:0][7:0] all_csr_perf_add,
    input  logic                                       lane_csr_switch_valid,
    input  logic              [             15:0]      lane_csr_switch_cycles,
    input  ppk_lane_state_e   [        LANES-1:0]      lane_csr_state,
    input  ppk_chan_beat_t                             axi_csr_chan_beat,
    input  logic                                       all_csr_idle
);

  localparam int unsigned DATA_W = AXIL_DATA_W;
  localparam int unsigned INDEX_W = RING_W;
  localparam int unsigned PERF_SWITCH = PERF_COUNTERS - 1;
  localparam logic [3:0] GROUP_GLOBAL = 4'h0;
  localparam logic [3:0] GROUP_JRING = 4'h1;
  localparam logic [3:0] GROUP_CRING = 4'h2;
  localparam logic [3:0] GROUP_SLOT = 4'h3;
  localparam logic [31:0] RUN_AHEAD_MIN = 32'd256;

  // Write channel state
  logic                                                       aw_held_q;
  logic            [  AXIL_ADDR_W-1:0]                        aw_addr_q;
  logic                                                       w_held_q;
  logic            [       DATA_W-1:0]                        w_data_q;
  logic                                                       b_valid_q;
  logic                                                       write_fire;

  // Read channel state
  logic                                                       ar_held_q;
  logic            [  AXIL_ADDR_W-1:0]                        ar_addr_q;
  logic                                                       r_valid_q;
  logic            [       DATA_W-1:0]                        r_data_q;
  logic            [       DATA_W-1:0]                        read_data;

  // Write decode
  logic            [              3:0]                        write_group;
  logic            [      INDEX_W-1:0]                        write_index;
  logic            [              5:0]                        write_offset;
  logic            [              7:0]                        write_global_offset;
  logic                                                       write_global;
  logic            [        RINGS-1:0]                        write_jring;
  logic            [        RINGS-1:0]                        write_cring;
  logic            [        SLOTS-1:0]                        write_slot;

  // Global registers
  logic                                                       stop_q;
  logic                                                       enabled_q;
  logic            [             31:0]                        generation_q;
  logic            [            31:10]                        ctx_base_lo_q;
  logic            [             31:0]                        ctx_base_hi_q;
  logic            [             31:0]                        match_limit_q;
  logic            [             31:0]                        cycle_budget_q;
  logic            [             31:0]                        run_ahead_q;
  logic            [        RINGS-1:0]                        cring_irq_mask_q;
  logic            [     ERR_BITS-1:0]                        err_status_q;
  logic            [     ERR_BITS-1:0]                        err_mask_q;
  logic            [              2:0]                        err_line_q;
  logic            [   AXI_ADDR_W-1:0]                        err_addr_q;
  logic            [     ERR_BITS-1:0]                        err_clear;
  logic            [     ERR_BITS-1:0]                        err_kept;
  ppk_ctx_cmd_t                                               ctx_cmd_q;
  logic                                                       ctx_busy;
  logic            [             31:0]                        run_ahead_floor;

  // Performance counters
  logic            [PERF_COUNTERS-1:0][           31:0]       perf_q;
  logic            [PERF_COUNTERS-1:0][            7:0]       perf_add_q;
  logic                                                       switch_valid_q;
  logic            [             15:0]                        switch_cycles_q;

  // Lane state and manager port counters
  logic            [        LANES-1:0][LANE_STATES-1:0][31:0] lane_perf_q;
  logic            [LANES*LANE_STATES-1:0][31:0]               lane_perf_flat;
  ppk_lane_state_e [        LANES-1:0]                        lane_state_q;
  logic            [CHAN_COUNTERS-1:0][           31:0]       chan_perf_q;
  ppk_chan_beat_t                                             chan_beat_q;
  logic                                                       write_lane_perf;
  logic                                                       write_chan_perf;

  // Job ring registers
  logic            [        RINGS-1:0][           31:6]       jr_base_lo_q;
  logic            [        RINGS-1:0][           31:0]       jr_base_hi_q;
  logic            [        RINGS-1:0][            4:0]       jr_size_q;
  logic            [        RINGS-1:0][           15:0]       jr_tail_q;
  logic            [        RINGS-1:0]                        jr_enable_q;
  logic            [        RINGS-1:0][            7:0]       jr_weight_q;
  logic            [        RINGS-1:0]                        jr_clear_q;
  logic            [        RINGS-1:0]                        jr_resume_q;

  // Completion ring registers
  logic            [        RINGS-1:0][           31:5]       cr_base_lo_q;
  logic            [        RINGS-1:0][           31:0]       cr_base_hi_q;
  logic            [        RINGS-1:0][            4:0]       cr_size_q;
  logic            [        RINGS-1:0][           15:0]       cr_head_q;
  logic            [        RINGS-1:0][           31:0]       cr_ctrl_q;
  logic            [        RINGS-1:0]                        cr_clear_q;
  logic            [        RINGS-1:0]                        cring_irq_clear_q;

  // Slot registers
  logic            [        SLOTS-1:0][           31:5]       sl_image_lo_q;
  logic            [        SLOTS-1:0][           31:0]       sl_image_hi_q;
  logic            [        SLOTS-1:0][           31:0]       sl_image_len_q;
  logic            [        SLOTS-1:0][           31:0]       sl_lit_region_q;
  logic            [        SLOTS-1:0][           31:0]       sl_rule_region_q;
  ppk_slot_cmd_t                                              slot_cmd_q;

  // Protection bits, strobes and the low address bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                       unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, aw_addr_q[1:0],
                           ar_addr_q[1:0], perf_add_q[PERF_SWITCH]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Gate the readies with the synchronized reset so that none is high in reset and all are
  // high in the first cycle after it
  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready = rst_n && !w_held_q;
  assign s_axil_arready = rst_n && !ar_held_q && !r_valid_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = AXI_RESP_OKAY;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = AXI_RESP_OKAY;

  assign write_fire = aw_held_q && w_held_q && !b_valid_q;

  // Hold write address and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      b_valid_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end else if (write_fire) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
      end else if (write_fire) begin
        w_held_q <= 1'b0;
      end
      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Decode the held write address
  assign write_group = aw_addr_q[15:12];
  assign write_index = aw_addr_q[6+:INDEX_W];
  assign write_offset = {aw_addr_q[5:2], 2'b00};
  assign write_global_offset = {aw_addr_q[7:2], 2'b00};
  assign write_global = write_fire && (write_group == GROUP_GLOBAL) && (aw_addr_q[11:8] == '0);
  assign write_lane_perf = write_fire && (write_group == GROUP_GLOBAL) &&
      (aw_addr_q[11:8] == REG_LANE_PERF_BASE[11:8]);
  assign write_chan_perf = write_fire && (write_group == GROUP_GLOBAL) &&
      (aw_addr_q[11:8] == REG_CHAN_PERF_BASE[11:8]) && (aw_addr_q[7:5] == '0);

  always_comb begin
    write_jring = '0;
    write_cring = '0;
    write_slot  = '0;
    if (write_fire && (aw_addr_q[11:10] == '0)) begin
      if (write_group == GROUP_JRING) begin
        write_jring[write_index] = 1'b1;
      end
      if (write_group == GROUP_CRING) begin
        write_cring[write_index] = 1'b1;
      end
    end
    if (write_fire && (write_group == GROUP_SLOT) && (aw_addr_q[11:9] == '0)) begin
      write_slot[write_index[SLOT_W-1:0]] = 1'b1;
    end
  end

  // Error status, an event wins over a clear
  assign err_clear = (write_global && (write_global_offset == REG_ERR_STATUS[7:0])) ?
      w_data_q[ERR_BITS-1:0] : '0;
  assign err_kept = err_status_q & ~err_clear;
  assign ctx_busy = ctx_csr_cmd_busy || ctx_cmd_q.valid;

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
      enabled_q <= 1'b0;
      generation_q <= '0;
      ctx_base_lo_q <= '0;
      ctx_base_hi_q <= '0;
      match_limit_q <= '1;
      cycle_budget_q <= '0;
      run_ahead_q <= RUN_AHEAD_RESET;
      cring_irq_mask_q <= '0;
      err_status_q <= '0;
      err_mask_q <= '0;
      err_line_q <= 3'd7;
      err_addr_q <= '0;
      ctx_cmd_q <= '0;
      cring_irq_clear_q <= '0;
    end else begin
      ctx_cmd_q <= '0;
      cring_irq_clear_q <= '0;
      if (write_global) begin
        case (write_global_offset)
          REG_CTRL[7:0]: stop_q <= w_data_q[0];
          REG_GENERATION[7:0]: begin
            generation_q <= w_data_q;
            enabled_q <= 1'b1;
          end
          REG_CTX_BASE_LO[7:0]: ctx_base_lo_q <= w_data_q[31:10];
          REG_CTX_BASE_HI[7:0]: ctx_base_hi_q <= w_data_q;
          REG_MATCH_LIMIT[7:0]: match_limit_q <= w_data_q;
          REG_CYCLE_BUDGET[7:0]: cycle_budget_q <= w_data_q;
          REG_RUN_AHEAD[7:0]: run_ahead_q <= w_data_q;
          REG_CTX_CMD[7:0]: begin
            if (!ctx_busy && ((w_data_q[1:0] == CTX_CMD_FLUSH) ||
                              (w_data_q[1:0] == CTX_CMD_INVALIDATE))) begin
              ctx_cmd_q.valid <= 1'b1;
              ctx_cmd_q.cmd <= ppk_ctx_cmd_e'(w_data_q[1:0]);
              ctx_cmd_q.flow_id <= w_data_q[8+:FLOW_W];
            end
          end
          REG_CRING_IRQ_STATUS[7:0]: cring_irq_clear_q <= w_data_q[RINGS-1:0];
          REG_CRING_IRQ_MASK[7:0]: cring_irq_mask_q <= w_data_q[RINGS-1:0];
          REG_ERR_MASK[7:0]: err_mask_q <= w_data_q[ERR_BITS-1:0];
          REG_ERR_LINE[7:0]: err_line_q <= w_data_q[2:0];
          default: ;
        endcase
      end
      err_status_q <= err_kept | all_csr_err_set;
      if ((err_kept == '0) && (all_csr_err_set != '0)) begin
        err_addr_q <= all_csr_err_addr;
      end
    end
  end

  // Stage performance inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_add_q <= '0;
      switch_valid_q <= 1'b0;
      switch_cycles_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_state_q[lane] <= LANE_IDLE;
      end
      chan_beat_q <= '0;
    end else begin
      perf_add_q <= all_csr_perf_add;
      switch_valid_q <= lane_csr_switch_valid;
      switch_cycles_q <= lane_csr_switch_cycles;
      lane_state_q <= lane_csr_state;
      chan_beat_q <= axi_csr_chan_beat;
    end
  end

  // Count events, saturating
  for (genvar counter = 0; counter < PERF_COUNTERS; counter++) begin : g_perf
    logic write_counter;

    assign write_counter = write_global &&
        (write_global_offset == 8'(REG_PERF_BASE[7:0] + 8'(4 * counter)));

    if (counter == PERF_SWITCH) begin : g_maximum
      // Keep the largest switch time
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          perf_q[counter] <= '0;
        end else if (write_counter) begin
          perf_q[counter] <= '0;
        end else if (switch_valid_q && (32'(switch_cycles_q) > perf_q[counter])) begin
          perf_q[counter] <= 32'(switch_cycles_q);
        end
      end
    end else begin : g_sum
      logic [32:0] sum;
      logic [ 7:0] increment;

      // Count cycles only while enabled
      assign increment = ((counter == PERF_CYCLES) && !enabled_q) ? 8'd0 : perf_add_q[counter];
      assign sum = {1'b0, perf_q[counter]} + 33'(increment);

      // Select the clear after the adder, so that the write decode stays off the carry chain
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          perf_q[counter] <= '0;
        end else if (write_counter) begin
          perf_q[counter] <= 32'(increment);
        end else if (increment != '0) begin
          perf_q[counter] <= sum[32] ? '1 : sum[31:0];
        end
      end
    end
  end

  // Count lane state cycles while enabled, as counter 0 does, so that a lane's nine
  // counters add up to it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_perf
    for (genvar state = 0; state < LANE_STATES; state++) begin : g_state
      logic write_counter;
      logic count;

      assign write_counter = write_lane_perf && (aw_addr_q[7:6] == 2'(lane)) &&
          (aw_addr_q[5:2] == 4'(state));
      assign count = enabled_q && (lane_state_q[lane] == ppk_lane_state_e'(state)) &&
          (lane_perf_q[lane][state] != '1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_perf_q[lane][state] <= '0;
        end else if (write_counter) begin
          lane_perf_q[lane][state] <= 32'(count);
        end else if (count) begin
          lane_perf_q[lane][state] <= lane_perf_q[lane][state] + 1'b1;
        end
      end
    end
  end

  // Count manager port beats by client
  for (genvar chan = 0; chan < CHAN_COUNTERS; chan++) begin : g_chan_perf
    logic write_counter;
    logic count;

    assign write_counter = write_chan_perf && (aw_addr_q[4:2] == 3'(chan));
    assign count = chan_beat_q[chan] && (chan_perf_q[chan] != '1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_perf_q[chan] <= '0;
      end else if (write_counter) begin
        chan_perf_q[chan] <= 32'(count);
      end else if (count) begin
        chan_perf_q[chan] <= chan_perf_q[chan] + 1'b1;
      end
    end
  end

  // Job ring registers
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_jring
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jr_base_lo_q[ring] <= '0;
        jr_base_hi_q[ring] <= '0;
        jr_size_q[ring] <= '0;
        jr_tail_q[ring] <= '0;
        jr_enable_q[ring] <= 1'b0;
        jr_weight_q[ring] <= 8'd1;
        jr_clear_q[ring] <= 1'b0;
        jr_resume_q[ring] <= 1'b0;
      end else begin
        jr_clear_q[ring]  <= 1'b0;
        jr_resume_q[ring] <= 1'b0;
        if (write_jring[ring]) begin
          case (write_offset)
            JR_BASE_LO: begin
              jr_base_lo_q[ring] <= w_data_q[31:6];
              jr_tail_q[ring] <= '0;
              jr_clear_q[ring] <= 1'b1;
            end
            JR_BASE_HI: begin
              jr_base_hi_q[ring] <= w_data_q;
              jr_tail_q[ring] <= '0;
              jr_clear_q[ring] <= 1'b1;
            end
            JR_SIZE: begin
              jr_size_q[ring]  <= w_data_q[4:0];
              jr_tail_q[ring]  <= '0;
              jr_clear_q[ring] <= 1'b1;
            end
            JR_TAIL:  jr_tail_q[ring] <= w_data_q[15:0];
            JR_CTRL: begin
              jr_enable_q[ring] <= w_data_q[0];
              jr_weight_q[ring] <= w_data_q[15:8];
            end
            JR_ERROR: jr_resume_q[ring] <= w_data_q[0];
            default:  ;
          endcase
        end
      end
    end

    assign csr_ring_jring_cfg[ring].base = {jr_base_hi_q[ring], jr_base_lo_q[ring], 6'd0};
    assign csr_ring_jring_cfg[ring].size_log2 = jr_size_q[ring];
    assign csr_ring_jring_cfg[ring].tail = jr_tail_q[ring];
    assign csr_ring_jring_cfg[ring].enable = jr_enable_q[ring];
    assign csr_ring_jring_cfg[ring].weight = jr_weight_q[ring];
    assign csr_ring_jring_cfg[ring].clear = jr_clear_q[ring];
    assign csr_ring_jring_cfg[ring].resume = jr_resume_q[ring];
  end

  // Completion ring registers
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_cring
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cr_base_lo_q[ring] <= '0;
        cr_base_hi_q[ring] <= '0;
        cr_size_q[ring] <= '0;
        cr_head_q[ring] <= '0;
        cr_ctrl_q[ring] <= '0;
        cr_clear_q[ring] <= 1'b0;
      end else begin
        cr_clear_q[ring] <= 1'b0;
        if (write_cring[ring]) begin
          case (write_offset)
            CR_BASE_LO: begin
              cr_base_lo_q[ring] <= w_data_q[31:5];
              cr_head_q[ring] <= '0;
              cr_clear_q[ring] <= 1'b1;
            end
            CR_BASE_HI: begin
              cr_base_hi_q[ring] <= w_data_q;
              cr_head_q[ring] <= '0;
              cr_clear_q[ring] <= 1'b1;
            end
            CR_SIZE: begin
              cr_size_q[ring]  <= w_data_q[4:0];
              cr_head_q[ring]  <= '0;
              cr_clear_q[ring] <= 1'b1;
            end
            CR_HEAD: cr_head_q[ring] <= w_data_q[15:0];
            CR_CTRL: cr_ctrl_q[ring] <= w_data_q;
            default: ;
          endcase
        end
      end
    end

    assign csr_all_cring_cfg[ring].base = {cr_base_hi_q[ring], cr_base_lo_q[ring], 5'd0};
    assign csr_all_cring_cfg[ring].size_log2 = cr_size_q[ring];
    assign csr_all_cring_cfg[ring].head = cr_head_q[ring];
    assign csr_all_cring_cfg[ring].irq_line = cr_ctrl_q[ring][2:0];
    assign csr_all_cring_cfg[ring].coalesce_count = cr_ctrl_q[ring][15:8];
    assign csr_all_cring_cfg[ring].coalesce_cycles = cr_ctrl_q[ring][31:16];
  end

  // Slot registers
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sl_image_lo_q[slot] <= '0;
        sl_image_hi_q[slot] <= '0;
        sl_image_len_q[slot] <= '0;
        sl_lit_region_q[slot] <= '0;
        sl_rule_region_q[slot] <= '0;
      end else if (write_slot[slot]) begin
        case (write_offset)
          SL_IMAGE_LO: sl_image_lo_q[slot] <= w_data_q[31:5];
          SL_IMAGE_HI: sl_image_hi_q[slot] <= w_data_q;
          SL_IMAGE_LEN: sl_image_len_q[slot] <= w_data_q;
          SL_LIT_REGION: sl_lit_region_q[slot] <= w_data_q;
          SL_RULE_REGION: sl_rule_region_q[slot] <= w_data_q;
          default: ;
        endcase
      end
    end
  end

  // Pulse slot commands with the slot's registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cmd_q <= '0;
    end else begin
      slot_cmd_q.valid <= 1'b0;
      if ((write_slot != '0) && (write_offset == SL_CMD) &&
          ((w_data_q[1:0] == SLOT_CMD_LOAD) || (w_data_q[1:0] == SLOT_CMD_RETIRE))) begin
        slot_cmd_q.valid <= 1'b1;
        slot_cmd_q.cmd <= ppk_slot_cmd_e'(w_data_q[1:0]);
        slot_cmd_q.slot <= write_index[SLOT_W-1:0];
        slot_cmd_q.image_addr <= {
          sl_image_hi_q[write_index[SLOT_W-1:0]], sl_image_lo_q[write_index[SLOT_W-1:0]], 5'd0
        };
        slot_cmd_q.image_len <= sl_image_len_q[write_index[SLOT_W-1:0]];
        slot_cmd_q.lit_region <= sl_lit_region_q[write_index[SLOT_W-1:0]];
        slot_cmd_q.rule_region <= sl_rule_region_q[write_index[SLOT_W-1:0]];
      end
    end
  end

  // Read mux
  assign lane_perf_flat = lane_perf_q;

  always_comb begin
    logic             [        3:0] group;
    logic             [INDEX_W-1:0] index;
    logic             [ SLOT_W-1:0] slot;
    logic             [        5:0] offset;
    logic             [        7:0] global_offset;
    ppk_slot_status_t               slot_status;
    logic             [        1:0] perf_lane;
    logic             [        3:0] perf_state;
    logic             [        2:0] perf_chan;
    group = ar_addr_q[15:12];
    index = ar_addr_q[6+:INDEX_W];
    slot = index[SLOT_W-1:0];
    offset = {ar_addr_q[5:2], 2'b00};
    global_offset = {ar_addr_q[7:2], 2'b00};
    slot_status = rsm_all_slot_status[slot];
    perf_lane = ar_addr_q[7:6];
    perf_state = ar_addr_q[5:2];
    perf_chan = ar_addr_q[4:2];
    read_data = '0;
    case (group)
      GROUP_GLOBAL: begin
        if (ar_addr_q[11:8] == '0) begin
          case (global_offset)
            REG_ID[7:0]: read_data = ENGINE_ID;
            REG_CTRL[7:0]: read_data = 32'(stop_q);
            REG_STATUS[7:0]: read_data = 32'({ctx_busy, enabled_q, all_csr_idle});
            REG_GENERATION[7:0]: read_data = generation_q;
            REG_CTX_BASE_LO[7:0]: read_data = {ctx_base_lo_q, 10'd0};
            REG_CTX_BASE_HI[7:0]: read_data = ctx_base_hi_q;
            REG_MATCH_LIMIT[7:0]: read_data = match_limit_q;
            REG_CYCLE_BUDGET[7:0]: read_data = cycle_budget_q;
            REG_RUN_AHEAD[7:0]: read_data = run_ahead_q;
            REG_CRING_IRQ_STATUS[7:0]: read_data = 32'(irq_csr_cring_pending);
            REG_CRING_IRQ_MASK[7:0]: read_data = 32'(cring_irq_mask_q);
            REG_ERR_STATUS[7:0]: read_data = 32'(err_status_q);
            REG_ERR_MASK[7:0]: read_data = 32'(err_mask_q);
            REG_ERR_LINE[7:0]: read_data = 32'(err_line_q);
            REG_ERR_ADDR_LO[7:0]: read_data = err_addr_q[31:0];
            REG_ERR_ADDR_HI[7:0]: read_data = err_addr_q[63:32];
            default: begin
              for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
                if (global_offset == 8'(REG_PERF_BASE[7:0] + 8'(4 * counter))) begin
                  read_data = perf_q[counter];
                end
              end
            end
          endcase
        end

        // Select counters by compare, so that no read passes the end of an array
        if (ar_addr_q[11:8] == REG_LANE_PERF_BASE[11:8]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            for (int state = 0; state < LANE_STATES; state++) begin
              if ((perf_lane == 2'(lane)) && (perf_state == 4'(state))) begin
                read_data = lane_perf_flat[lane*LANE_STATES+state];
              end
            end
          end
        end
        if ((ar_addr_q[11:8] == REG_CHAN_PERF_BASE[11:8]) && (ar_addr_q[7:5] == '0)) begin
          for (int chan = 0; chan < CHAN_COUNTERS; chan++) begin
            if (perf_chan == 3'(chan)) begin
              read_data = chan_perf_q[chan];
            end
          end
        end
      end
      GROUP_JRING: begin
        if (ar_addr_q[11:10] == '0) begin
          case (offset)
            JR_BASE_LO: read_data = {jr_base_lo_q[index], 6'd0};
            JR_BASE_HI: read_data = jr_base_hi_q[index];
            JR_SIZE: read_data = 32'(jr_size_q[index]);
            JR_TAIL: read_data = 32'(jr_tail_q[index]);
            JR_HEAD: read_data = 32'(ring_csr_jring_status[index].head);
            JR_CTRL: read_data = {16'd0, jr_weight_q[index], 7'd0, jr_enable_q[index]};
            JR_ERROR: read_data = 32'(ring_csr_jring_status[index].stopped);
            default: ;
          endcase
        end
      end
      GROUP_CRING: begin
        if (ar_addr_q[11:10] == '0) begin
          case (offset)
            CR_BASE_LO: read_data = {cr_base_lo_q[index], 5'd0};
            CR_BASE_HI: read_data = cr_base_hi_q[index];
            CR_SIZE: read_data = 32'(cr_size_q[index]);
            CR_HEAD: read_data = 32'(cr_head_q[index]);
            CR_TAIL: read_data = 32'(result_csr_cring_status[index]);
            CR_CTRL: read_data = cr_ctrl_q[index];
            default: ;
          endcase
        end
      end
      GROUP_SLOT: begin
        if (ar_addr_q[11:9] == '0) begin
          case (offset)
            SL_STATE: read_data = {16'd0, slot_status.epoch, 6'd0, slot_status.state};
            SL_COUNT: read_data = slot_status.count;
            SL_IMAGE_LO: read_data = {sl_image_lo_q[slot], 5'd0};
            SL_IMAGE_HI: read_data = sl_image_hi_q[slot];
            SL_IMAGE_LEN: read_data = sl_image_len_q[slot];
            SL_LIT_REGION: read_data = sl_lit_region_q[slot];
            SL_RULE_REGION: read_data = sl_rule_region_q[slot];
            SL_ERROR: read_data = 32'(slot_status.error);
            default: ;
          endcase
        end
      end
      default: ;
    endcase
  end

  // Read channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
      end
      if (ar_held_q) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Configuration outputs
  assign run_ahead_floor = {run_ahead_q[31:5], 5'd0};

  assign csr_all_cfg.stop = stop_q;
  assign csr_all_cfg.enabled = enabled_q;
  assign csr_all_cfg.generation = generation_q;
  assign csr_all_cfg.ctx_base = {ctx_base_hi_q, ctx_base_lo_q, 10'd0};
  assign csr_all_cfg.match_limit = match_limit_q;
  assign csr_all_cfg.cycle_budget = cycle_budget_q;
  assign csr_all_cfg.run_ahead = (run_ahead_floor < RUN_AHEAD_MIN) ? RUN_AHEAD_MIN :
      run_ahead_floor;

  assign csr_all_cring_clear = cr_clear_q;
  assign csr_rsm_slot_cmd = slot_cmd_q;
  assign csr_ctx_cmd = ctx_cmd_q;
  assign csr_irq_cring_clear = cring_irq_clear_q;
  assign csr_irq_cring_mask = cring_irq_mask_q;
  assign csr_irq_err_active = (err_status_q & err_mask_q) != '0;
  assign csr_irq_err_line = err_line_q;

endmodule
