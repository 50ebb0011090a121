// Context save commit and slot references

module ppk_ctx_commit
  import ppk_pkg::*;
#(
    parameter  int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic     clk,
    input logic     rst_n,
    input ppk_cfg_t csr_all_cfg,

    // Lane saves
    input  logic           [LANES-1:0]              commit_valid,
    output logic           [LANES-1:0]              commit_grant,
    input  ppk_save_kind_e [LANES-1:0]              commit_kind,
    input  ppk_ctx_hdr_t   [LANES-1:0]              commit_header,
    input  logic           [LANES-1:0][ENTRY_W-1:0] save_entry,
    input  logic           [LANES-1:0]              save_none,

    // Entry state and invalidation
    input logic [ENTRIES-1:0]             entry_live,
    input logic [ENTRIES-1:0][SLOT_W-1:0] entry_slot,
    input logic                           mark_fire,
    input logic                           mark_dec,
    input logic [ENTRY_W-1:0]             hit_entry,
    input logic                           release_valid,
    input logic [SLOT_W-1:0]              release_slot,

    // Granted commit
    output logic                 commit_fire,
    output logic                 commit_apply,
    output logic [ENTRY_W-1:0]   commit_entry,
    output ppk_save_kind_e       commit_kind_sel,
    output ppk_ctx_hdr_t         commit_header_sel,

    // Slot references and save completions
    output ppk_slot_ref_t             ctx_rsm_ref_inc,
    output ppk_slot_ref_t             ctx_rsm_ref_dec,
    output logic          [LANES-1:0] ctx_lane_save_done
);

  logic                      commit_new_live;
  logic                      commit_old_live;
  logic                      commit_inc;
  logic                      commit_dec;
  ppk_slot_ref_t             ref_inc_q;
  ppk_slot_ref_t             ref_dec_q;
  logic          [LANES-1:0] save_done_q;
  logic          [LANES-1:0] commit_request;

  // Commit one save per cycle, since the slot reference ports are single. A release of a late
  // header takes the decrement port, so no commit goes in its cycle.
  assign commit_request = commit_valid & {LANES{!release_valid}};

  ppk_rr_arb #(
      .N(LANES)
  ) u_commit_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(commit_request),
      .advance(1'b1),
      .grant  (commit_grant)
  );

  assign commit_fire = (commit_request != '0);

  always_comb begin
    commit_entry = '0;
    commit_apply = 1'b0;
    commit_kind_sel = SAVE_DISCARD;
    commit_header_sel = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (commit_grant[lane]) begin
        commit_entry = save_entry[lane];
        commit_apply = !save_none[lane];
        commit_kind_sel = ppk_save_kind_e'(commit_kind[lane]);
        commit_header_sel = commit_header[lane];
      end
    end
  end

  // Compare the old and new slot references
  assign commit_old_live = entry_live[commit_entry];
  assign commit_new_live = commit_header_sel.valid &&
                           (commit_header_sel.generation == csr_all_cfg.generation);

  always_comb begin
    commit_inc = 1'b0;
    commit_dec = 1'b0;
    if (commit_apply) begin
      case (commit_kind_sel)
        SAVE_WRITE: begin
          commit_inc = commit_new_live && (!commit_old_live ||
                                           (entry_slot[commit_entry] != commit_header_sel.slot));
          commit_dec = commit_old_live && (!commit_new_live ||
                                           (entry_slot[commit_entry] != commit_header_sel.slot));
        end
        SAVE_DROP: begin
          commit_dec = commit_old_live;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_inc_q   <= '0;
      ref_dec_q   <= '0;
      save_done_q <= '0;
    end else begin
      ref_inc_q.valid <= commit_inc;
      ref_inc_q.slot <= commit_header_sel.slot;
      ref_dec_q.valid <= commit_dec || mark_dec || release_valid;
      if (release_valid) begin
        ref_dec_q.slot <= release_slot;
      end else if (mark_fire) begin
        ref_dec_q.slot <= entry_slot[hit_entry];
      end else begin
        ref_dec_q.slot <= entry_slot[commit_entry];
      end
      save_done_q <= commit_grant & {LANES{commit_fire}};
    end
  end

  assign ctx_rsm_ref_inc = ref_inc_q;
  assign ctx_rsm_ref_dec = ref_dec_q;
  assign ctx_lane_save_done = save_done_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the generation of the configuration is used here
  logic unused_cfg;
  assign unused_cfg = ^csr_all_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
