// Context lookup and decision

module ppk_ctx_lookup
  import ppk_pkg::*;
#(
    parameter  int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Dispatch
    input  logic     dispatch_ctx_load_valid,
    output logic     ctx_dispatch_load_ready,
    input  ppk_job_t dispatch_all_job,

    // Commands
    input logic              cmd_lookup_valid,
    input logic [FLOW_W-1:0] cmd_flow,
    input logic              cmd_hold_flow,
    input logic              cmd_hold_all,
    input logic              cmd_free,

    // Entry state
    input logic [ENTRIES-1:0]             entry_present,
    input logic [ENTRIES-1:0][FLOW_W-1:0] entry_flow,
    input logic [ENTRIES-1:0]             entry_pinned,
    input logic [ENTRIES-1:0]             entry_filling,
    input logic [ENTRIES-1:0]             entry_saving,
    input logic [ENTRIES-1:0]             entry_live,
    input logic                           victim_found,
    input logic [ENTRY_W-1:0]             victim_entry,
    input logic                           no_victim,
    input logic                           fill_alloc_ready,
    input logic                           commit_fire,

    // Decision
    output logic               lookup_busy,
    output logic               lookup_done,
    output logic [ FLOW_W-1:0] lookup_flow,
    output logic               pin_fire,
    output logic               alloc_fire,
    output logic [ENTRY_W-1:0] alloc_entry,
    output logic               mark_fire,
    output logic               mark_dec,
    output logic [ENTRY_W-1:0] hit_entry,
    output logic               age_tick,
    output logic               hit_pulse,
    output logic               miss_pulse,

    // Lane load streams
    input  logic [  LANES-1:0] stream_in_ready,
    output logic [  LANES-1:0] stream_push,
    output logic [ENTRY_W-1:0] stream_entry,
    output logic               stream_none,
    output logic [  TAG_W-1:0] stream_tag,
    output logic               stream_flow_start,

    // Entry pinned by each job tag
    output logic [JOB_TAGS-1:0][ENTRY_W-1:0] pin_entry,
    output logic [JOB_TAGS-1:0]              pin_none
);

  typedef logic [ENTRY_W-1:0] entry_index_t;

  typedef enum logic [1:0] {
    LOOKUP_LOAD = 2'd0,
    LOOKUP_INVALIDATE = 2'd1
  } ppk_ctx_lookup_e;

  logic                                       lookup_valid_q;
  ppk_ctx_lookup_e                            lookup_kind_q;
  logic            [   TAG_W-1:0]             lookup_tag_q;
  logic            [  LANE_W-1:0]             lookup_lane_q;
  logic            [  FLOW_W-1:0]             lookup_flow_q;
  logic                                       lookup_flow_start_q;
  logic            [ ENTRIES-1:0]             hit_q;
  logic                                       hit_fresh_q;
  logic                                       hit_any;
  logic                                       dispatch_fire;
  logic                                       lookup_start;
  logic                                       tag_change;
  logic                                       decide;
  logic                                       stream_ready;
  logic                                       victim_usable;
  logic                                       alloc_by_cmd;
  logic                                       refuse_fire;
  entry_index_t    [JOB_TAGS-1:0]             pin_entry_q;
  logic            [JOB_TAGS-1:0]             pin_none_q;

  // Accept a load when the lookup stage is free
  assign ctx_dispatch_load_ready = !lookup_valid_q && !cmd_hold_all &&
                                   !(cmd_hold_flow && (dispatch_all_job.flow_id == cmd_flow));
  assign dispatch_fire = dispatch_ctx_load_valid && ctx_dispatch_load_ready;
  assign lookup_start = dispatch_fire || cmd_lookup_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_start) begin
      lookup_valid_q <= 1'b1;
    end else if (lookup_done) begin
      lookup_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_lookup_valid) begin
      lookup_kind_q <= LOOKUP_INVALIDATE;
      lookup_flow_q <= cmd_flow;
      lookup_flow_start_q <= 1'b0;
    end else if (dispatch_fire) begin
      lookup_kind_q <= LOOKUP_LOAD;
      lookup_tag_q <= dispatch_all_job.tag;
      lookup_lane_q <= dispatch_all_job.lane;
      lookup_flow_q <= dispatch_all_job.flow_id;
      lookup_flow_start_q <= dispatch_all_job.flow_start;
    end
  end

  assign lookup_busy = lookup_valid_q;
  assign lookup_flow = lookup_flow_q;

  // Match the flow against every tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
      hit_fresh_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        hit_q[entry] <= entry_present[entry] && (entry_flow[entry] == lookup_flow_q);
      end
      hit_fresh_q <= lookup_valid_q && !lookup_start && !lookup_done && !tag_change;
    end
  end

  always_comb begin
    hit_any   = (hit_q != '0);
    hit_entry = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (hit_q[entry]) begin
        hit_entry = hit_entry | entry_index_t'(entry);
      end
    end
  end

  // Decide the lookup
  assign decide = lookup_valid_q && hit_fresh_q;
  assign victim_usable = victim_found && fill_alloc_ready;

  always_comb begin
    stream_ready = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lookup_lane_q == LANE_W'(lane)) begin
        stream_ready = stream_in_ready[lane];
      end
    end
  end

  always_comb begin
    pin_fire = 1'b0;
    alloc_fire = 1'b0;
    alloc_entry = victim_entry;
    alloc_by_cmd = 1'b0;
    mark_fire = 1'b0;
    mark_dec = 1'b0;
    refuse_fire = 1'b0;
    lookup_done = 1'b0;
    age_tick = 1'b0;
    hit_pulse = 1'b0;
    miss_pulse = 1'b0;
    if (decide) begin
      if (lookup_kind_q == LOOKUP_LOAD) begin
        if (hit_any) begin
          if (!entry_pinned[hit_entry] && stream_ready) begin
            pin_fire = 1'b1;
            lookup_done = 1'b1;
            age_tick = 1'b1;
            hit_pulse = 1'b1;
          end
        end else if (victim_usable && stream_ready) begin
          alloc_fire = 1'b1;
          lookup_done = 1'b1;
          age_tick = 1'b1;
          miss_pulse = 1'b1;
        end else if (no_victim && stream_ready) begin
          refuse_fire = 1'b1;
          lookup_done = 1'b1;
          miss_pulse  = 1'b1;
        end
      end else begin
        if (hit_any) begin
          if (entry_pinned[hit_entry] || entry_saving[hit_entry] || entry_filling[hit_entry]) begin
            lookup_done = 1'b1;
          end else if (!commit_fire) begin
            mark_fire = 1'b1;
            mark_dec = entry_live[hit_entry];
            lookup_done = 1'b1;
          end
        end else if (victim_usable) begin
          alloc_fire   = 1'b1;
          alloc_by_cmd = 1'b1;
          lookup_done  = 1'b1;
        end
      end
    end
  end

  assign tag_change = alloc_fire || cmd_free;

  // Queue each lane's load streams in dispatch order
  assign stream_entry = hit_any ? hit_entry : victim_entry;
  assign stream_none = refuse_fire;
  assign stream_tag = lookup_tag_q;
  assign stream_flow_start = lookup_flow_start_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stream_push[lane] = (pin_fire || (alloc_fire && !alloc_by_cmd) || refuse_fire) &&
                          (lookup_lane_q == LANE_W'(lane));
    end
  end

  always_ff @(posedge clk) begin
    if (pin_fire || (alloc_fire && !alloc_by_cmd) || refuse_fire) begin
      pin_entry_q[lookup_tag_q] <= stream_entry;
      pin_none_q[lookup_tag_q]  <= refuse_fire;
    end
  end

  assign pin_entry = pin_entry_q;
  assign pin_none = pin_none_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag, lane, flow and FLOW_START of a job are used here
  ppk_job_t unused_job;
  assign unused_job = dispatch_all_job;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
