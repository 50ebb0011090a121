// Context cache entry table

module ppk_ctx_table
  import ppk_pkg::*;
#(
    parameter  int unsigned ENTRIES       = CTX_CACHE_ENTRIES,
    parameter  int unsigned AGE_W         = 8,
    localparam int unsigned ENTRY_W       = $clog2(ENTRIES),
    localparam int unsigned ENTRY_BEATS_W = CTX_BEAT_W
) (
    input logic     clk,
    input logic     rst_n,
    input ppk_cfg_t csr_all_cfg,

    // Lookup events
    input logic               age_tick,
    input logic               alloc_valid,
    input logic [ENTRY_W-1:0] alloc_entry,
    input logic [ FLOW_W-1:0] alloc_flow,
    input logic               pin_valid,
    input logic               mark_valid,
    input logic [ENTRY_W-1:0] hit_entry,

    // Fill and write-back progress
    input logic                  fill_head_valid,
    input logic [   ENTRY_W-1:0] fill_head_entry,
    input logic                  fill_head_error,
    input ppk_ctx_hdr_t          fill_head_header,
    input logic                  fill_done_valid,
    input logic [   ENTRY_W-1:0] fill_done_entry,
    input logic                  fill_done_error,
    input logic [CTX_BEAT_W-1:0] fill_done_fail_low,
    input logic                  wb_start_fire,
    input logic [   ENTRY_W-1:0] wb_start_entry,
    input logic                  wb_read_done_valid,
    input logic [   ENTRY_W-1:0] wb_read_done_entry,
    input logic                  wb_done_valid,
    input logic [   ENTRY_W-1:0] wb_done_entry,
    input logic                  wb_done_error,

    // Commands
    input logic               cmd_unpin,
    input logic               cmd_free,
    input logic [ENTRY_W-1:0] cmd_entry,

    // Saves
    input logic           [LANES-1:0]              save_accept,
    input logic           [LANES-1:0][ENTRY_W-1:0] save_req_entry,
    input logic           [LANES-1:0]              save_req_none,
    input logic                                    commit_apply,
    input logic                      [ENTRY_W-1:0] commit_entry,
    input ppk_save_kind_e                          commit_kind,
    input ppk_ctx_hdr_t                            commit_header,

    // Release of the slot reference held by a header that lands after its entry's commit
    output logic              release_valid,
    output logic [SLOT_W-1:0] release_slot,

    // Entry state
    output logic [ENTRIES-1:0]                    entry_present,
    output logic [ENTRIES-1:0][       FLOW_W-1:0] entry_flow,
    output logic [ENTRIES-1:0]                    entry_pinned,
    output logic [ENTRIES-1:0]                    entry_dirty,
    output logic [ENTRIES-1:0]                    entry_filling,
    output logic [ENTRIES-1:0]                    entry_head_landed,
    output logic [ENTRIES-1:0]                    entry_fill_error,
    output logic [ENTRIES-1:0][   CTX_BEAT_W-1:0] entry_fail_low,
    output logic [ENTRIES-1:0]                    entry_wb_busy,
    output logic [ENTRIES-1:0]                    entry_wb_reading,
    output logic [ENTRIES-1:0]                    entry_saving,
    output logic [ENTRIES-1:0]                    entry_hdr_valid,
    output logic [ENTRIES-1:0][       SLOT_W-1:0] entry_slot,
    output logic [ENTRIES-1:0][ENTRY_BEATS_W-1:0] entry_beats,
    output logic [ENTRIES-1:0]                    entry_live,
    output logic [ENTRIES-1:0]                    entry_dirty_set,

    // Victim and write-back candidates
    output logic               victim_found,
    output logic [ENTRY_W-1:0] victim_entry,
    output logic               no_victim,
    output logic               wb_pick_found,
    output logic [ENTRY_W-1:0] wb_pick_entry
);

  typedef logic [ENTRY_W-1:0] entry_index_t;

  logic [ENTRIES-1:0]                    present_q;
  logic [ENTRIES-1:0][       FLOW_W-1:0] flow_q;
  logic [ENTRIES-1:0]                    pinned_q;
  logic [ENTRIES-1:0]                    dirty_q;
  logic [ENTRIES-1:0]                    filling_q;
  logic [ENTRIES-1:0]                    head_landed_q;
  logic [ENTRIES-1:0]                    fill_error_q;
  logic [ENTRIES-1:0][   CTX_BEAT_W-1:0] fail_low_q;
  logic [ENTRIES-1:0]                    wb_busy_q;
  logic [ENTRIES-1:0]                    wb_reading_q;
  logic [ENTRIES-1:0]                    saving_q;
  logic [ENTRIES-1:0]                    hdr_valid_q;
  logic [ENTRIES-1:0]                    hdr_gen_ok_q;
  logic [ENTRIES-1:0][       SLOT_W-1:0] hdr_slot_q;
  logic [ENTRIES-1:0][ENTRY_BEATS_W-1:0] entry_beats_q;
  logic [ENTRIES-1:0][        AGE_W-1:0] age_q;
  logic [ENTRIES-1:0]                    wb_failed_q;
  logic [ENTRIES-1:0]                    release_wait_q;
  logic                                  commit_early;
  logic                                  release_now;
  logic                                  release_valid_q;
  logic [SLOT_W-1:0]                     release_slot_q;
  logic [ENTRIES-1:0]                    live;
  logic [ENTRIES-1:0]                    victim_ok;
  logic [ENTRIES-1:0]                    wb_ok;
  logic [ENTRIES-1:0][          AGE_W:0] victim_key;
  logic [ENTRIES-1:0][          AGE_W:0] wb_key;
  logic                                  victim_valid;
  logic                                  wb_pick_valid;

  // Derive per-entry eligibility. A failed header already clears header valid, and a failed
  // later beat reaches only the jobs that read it.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      live[entry] = hdr_valid_q[entry] && hdr_gen_ok_q[entry];
      victim_ok[entry] = !pinned_q[entry] && !dirty_q[entry] && !wb_busy_q[entry] &&
                         !filling_q[entry] && !saving_q[entry];
      wb_ok[entry] = present_q[entry] && dirty_q[entry] && !pinned_q[entry] &&
                     !wb_busy_q[entry] && !saving_q[entry] && !filling_q[entry];
      victim_key[entry] = {!present_q[entry], age_q[entry]};
      wb_key[entry] = {!wb_failed_q[entry], age_q[entry]};
    end
  end

  // Find no entry that can ever be a victim
  assign no_victim = &(pinned_q | (wb_failed_q & (dirty_q | wb_busy_q)));

  // Pick the victim and the write-back candidate in the background. The write-back
  // prefers entries that have not failed yet, so that every dirty entry gets tried.
  ppk_ctx_pick #(
      .ENTRIES(ENTRIES),
      .KEY_W  (AGE_W + 1)
  ) u_victim_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidate (victim_ok),
      .key       (victim_key),
      .best_valid(victim_valid),
      .best_index(victim_entry)
  );

  ppk_ctx_pick #(
      .ENTRIES(ENTRIES),
      .KEY_W  (AGE_W + 1)
  ) u_wb_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidate (wb_ok),
      .key       (wb_key),
      .best_valid(wb_pick_valid),
      .best_index(wb_pick_entry)
  );

  // Recheck the picks, since they trail the entry state by two cycles
  assign victim_found  = victim_valid && victim_ok[victim_entry];
  assign wb_pick_found = wb_pick_valid && wb_ok[wb_pick_entry];

  // Mark this cycle's dirty events per entry
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_dirty_set[entry] = (wb_done_valid && (wb_done_entry == entry_index_t'(entry)) &&
                                wb_done_error) ||
                               (mark_valid && (hit_entry == entry_index_t'(entry))) ||
                               (commit_apply && (commit_entry == entry_index_t'(entry)) &&
                                ((commit_kind == SAVE_WRITE) ||
                                 (commit_kind == SAVE_DROP)));
    end
  end

  // Release the memory copy's slot reference once the header of a committed entry lands. A
  // commit before the landing takes the old copy as not live, and a header landing in the
  // commit's own cycle counts as landing after it.
  assign commit_early = commit_apply && !head_landed_q[commit_entry] &&
                        ((commit_kind == SAVE_WRITE) || (commit_kind == SAVE_DROP));
  assign release_now = fill_head_valid && !fill_head_error && fill_head_header.valid &&
                       (fill_head_header.generation == csr_all_cfg.generation) &&
                       (release_wait_q[fill_head_entry] ||
                        (commit_early && (commit_entry == fill_head_entry)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_slot_q  <= '0;
    end else begin
      release_valid_q <= release_now;
      release_slot_q  <= fill_head_header.slot;
    end
  end

  assign release_valid = release_valid_q;
  assign release_slot  = release_slot_q;

  // Update entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
      pinned_q <= '0;
      dirty_q <= '0;
      filling_q <= '0;
      head_landed_q <= '0;
      fill_error_q <= '0;
      fail_low_q <= '0;
      wb_busy_q <= '0;
      wb_reading_q <= '0;
      saving_q <= '0;
      hdr_valid_q <= '0;
      hdr_gen_ok_q <= '0;
      hdr_slot_q <= '0;
      entry_beats_q <= '0;
      age_q <= '0;
      flow_q <= '0;
      wb_failed_q <= '0;
      release_wait_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        // Age every entry on each load, restart on use
        if (age_tick && (age_q[entry] != '1)) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end

        // New context
        if (alloc_valid && (alloc_entry == entry_index_t'(entry))) begin
          present_q[entry] <= 1'b1;
          flow_q[entry] <= alloc_flow;
          pinned_q[entry] <= 1'b1;
          filling_q[entry] <= 1'b1;
          head_landed_q[entry] <= 1'b0;
          fill_error_q[entry] <= 1'b0;
          dirty_q[entry] <= 1'b0;
          hdr_valid_q[entry] <= 1'b0;
          hdr_gen_ok_q[entry] <= 1'b0;
          age_q[entry] <= '0;
          wb_failed_q[entry] <= 1'b0;
          release_wait_q[entry] <= 1'b0;
        end

        // Hit pins the entry
        if (pin_valid && (hit_entry == entry_index_t'(entry))) begin
          pinned_q[entry] <= 1'b1;
          age_q[entry] <= '0;
        end

        // Invalidate in place
        if (mark_valid && (hit_entry == entry_index_t'(entry))) begin
          hdr_valid_q[entry] <= 1'b0;
          dirty_q[entry] <= 1'b1;
        end

        // Header landed, the load stream can start. After a commit only the release is left.
        if (fill_head_valid && (fill_head_entry == entry_index_t'(entry)) &&
            release_wait_q[entry]) begin
          release_wait_q[entry] <= 1'b0;
          head_landed_q[entry] <= 1'b1;
        end else if (fill_head_valid && (fill_head_entry == entry_index_t'(entry))) begin
          head_landed_q[entry] <= 1'b1;
          fill_error_q[entry] <= fill_head_error;
          fail_low_q[entry] <= '0;
          hdr_valid_q[entry] <= !fill_head_error && fill_head_header.valid;
          hdr_gen_ok_q[entry] <= (fill_head_header.generation == csr_all_cfg.generation);
          hdr_slot_q[entry] <= fill_head_header.slot;
          entry_beats_q[entry] <= clamp_entries(fill_head_header.entry_count);
        end

        // Fill landed, an error in any burst drops the entry at a discarding save
        if (fill_done_valid && (fill_done_entry == entry_index_t'(entry))) begin
          filling_q[entry] <= 1'b0;
          fill_error_q[entry] <= fill_done_error;
          fail_low_q[entry] <= fill_done_fail_low;
        end

        // Command releases
        if (cmd_unpin && (cmd_entry == entry_index_t'(entry))) begin
          pinned_q[entry] <= 1'b0;
        end
        if (cmd_free && (cmd_entry == entry_index_t'(entry))) begin
          present_q[entry] <= 1'b0;
          pinned_q[entry] <= 1'b0;
          fill_error_q[entry] <= 1'b0;
        end

        // Save in progress
        for (int lane = 0; lane < LANES; lane++) begin
          if (save_accept[lane] && !save_req_none[lane] &&
              (save_req_entry[lane] == entry_index_t'(entry))) begin
            saving_q[entry] <= 1'b1;
          end
        end

        // Save committed. A write ahead of the header stands for the landed header, but a drop
        // leaves the bank's header to the fill.
        if (commit_early && (commit_entry == entry_index_t'(entry))) begin
          head_landed_q[entry] <= (commit_kind == SAVE_WRITE) ||
                                  (fill_head_valid && (fill_head_entry == entry_index_t'(entry)));
          release_wait_q[entry] <= !(fill_head_valid &&
                                     (fill_head_entry == entry_index_t'(entry)));
        end
        if (commit_apply && (commit_entry == entry_index_t'(entry))) begin
          saving_q[entry] <= 1'b0;
          pinned_q[entry] <= 1'b0;
          age_q[entry] <= '0;
          case (commit_kind)
            SAVE_WRITE: begin
              hdr_valid_q[entry] <= commit_header.valid;
              hdr_gen_ok_q[entry] <= (commit_header.generation == csr_all_cfg.generation);
              hdr_slot_q[entry] <= commit_header.slot;
              entry_beats_q[entry] <= clamp_entries(commit_header.entry_count);
              fill_error_q[entry] <= 1'b0;
              dirty_q[entry] <= 1'b1;
            end
            SAVE_DROP: begin
              hdr_valid_q[entry] <= 1'b0;
              fill_error_q[entry] <= 1'b0;
              dirty_q[entry] <= 1'b1;
            end
            default: begin
              if (fill_error_q[entry]) begin
                present_q[entry] <= 1'b0;
                fill_error_q[entry] <= 1'b0;
              end
            end
          endcase
        end

        // Write-back progress, an error leaves the entry dirty
        if (wb_start_fire && (wb_start_entry == entry_index_t'(entry))) begin
          wb_busy_q[entry] <= 1'b1;
          wb_reading_q[entry] <= 1'b1;
          dirty_q[entry] <= 1'b0;
        end
        if (wb_read_done_valid && (wb_read_done_entry == entry_index_t'(entry))) begin
          wb_reading_q[entry] <= 1'b0;
        end

        // Remember a failed write-back
        if (wb_done_valid && (wb_done_entry == entry_index_t'(entry))) begin
          wb_busy_q[entry]   <= 1'b0;
          wb_failed_q[entry] <= wb_done_error;
          if (wb_done_error) begin
            dirty_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  function automatic logic [ENTRY_BEATS_W-1:0] clamp_entries(input logic [7:0] count);
    if (count > 8'(CTX_MAX_ENTRIES)) begin
      return ENTRY_BEATS_W'(CTX_MAX_ENTRIES);
    end
    return ENTRY_BEATS_W'(count);
  endfunction

  assign entry_present = present_q;
  assign entry_flow = flow_q;
  assign entry_pinned = pinned_q;
  assign entry_dirty = dirty_q;
  assign entry_filling = filling_q;
  assign entry_head_landed = head_landed_q;
  assign entry_fill_error = fill_error_q;
  assign entry_fail_low = fail_low_q;
  assign entry_wb_busy = wb_busy_q;
  assign entry_wb_reading = wb_reading_q;
  assign entry_saving = saving_q;
  assign entry_hdr_valid = hdr_valid_q;
  assign entry_slot = hdr_slot_q;
  assign entry_beats = entry_beats_q;
  assign entry_live = live;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the generation of the configuration and a few header fields are used here
  logic unused_fields;
  assign unused_fields = ^{csr_all_cfg, fill_head_header, commit_header};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
