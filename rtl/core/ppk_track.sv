// Lane gap tracker and sequencer

module ppk_track
  import ppk_pkg::*;
  import ppk_track_pkg::*;
#(
    // Kept for the top level's instance; every lane is alike
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANE_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   lane_track_job_valid,
    output logic                                   track_lane_job_ready,
    // The job's slot is the lane's business
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_track_job_t                         lane_track_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   lane_track_class_valid,
    output logic                                   track_lane_class_ready,
    input  ppk_class_beat_t                        lane_track_class,
    input  logic                                   lane_track_ctx_valid,
    output logic                                   track_lane_ctx_ready,
    input  ppk_ctx_beat_t                          lane_track_ctx,
    input  logic                                   lane_track_save_req_valid,
    output logic                                   track_lane_save_req_ready,
    input  logic            [           TAG_W-1:0] lane_track_save_tag,
    output logic                                   track_lane_save_valid,
    input  logic                                   lane_track_save_ready,
    output ppk_ctx_beat_t                          track_lane_save,
    output logic            [                 7:0] track_lane_save_count,
    output logic                                   track_lane_save_decided,
    output logic                                   track_lane_save_dropped,
    output logic                                   track_lane_done_valid,
    input  logic                                   lane_track_done_ready,
    output ppk_track_done_t                        track_lane_done,
    output logic                                   track_lane_mark_wait,
    input  logic            [EVENTS_PER_CYCLE-1:0] verify_track_event_valid,
    output logic                                   track_verify_event_ready,
    input  ppk_event_t      [EVENTS_PER_CYCLE-1:0] verify_track_event,
    input  ppk_watermark_t                         verify_track_watermark,
    output logic                                   track_result_match_valid,
    input  logic                                   result_track_match_ready,
    output ppk_match_group_t                       track_result_match,
    output logic                                   track_csr_idle
);

  localparam int unsigned EVENTS = EVENTS_PER_CYCLE;
  localparam int unsigned MATCH_GROUPS = 8;
  localparam int unsigned GROUP_PTR_W = $clog2(MATCH_GROUPS);
  localparam int unsigned GROUP_CNT_W = $clog2(MATCH_GROUPS + 1);
  localparam int unsigned LAST_CNT_W = $clog2(EVENTS + 1);

  // --------------------------------------------------------------------------
  // Job state

  logic                                                                  job_active_q;
  logic               [        TAG_W-1:0]                                cur_tag_q;
  logic               [        TAG_W-1:0]                                prev_tag_q;
  logic                                                                  prev_valid_q;
  logic               [        POS_W-1:0]                                cur_base_q;
  logic               [       MARK_W-1:0]                                cur_next_q;
  logic                                                                  last_seen_q;
  logic                                                                  retrigger_q;
  logic                                                                  overflow_q;
  logic                                                                  done_valid_q;
  logic               [  ENTRY_CNT_W-1:0]                                own_count;
  logic                                                                  job_take;
  logic                                                                  done_take;
  logic                                                                  done_set;
  logic               [     JOB_TAGS-1:0]                                load_lost_q;

  // --------------------------------------------------------------------------
  // Scheduler and group stages

  logic                                                                  issue;
  ppk_event_t         [       EVENTS-1:0]                                head_event;
  logic               [       EVENTS-1:0]                                group_mask;
  logic                                                                  event_current;
  logic                                                                  advance_valid;
  logic               [        POS_W-1:0]                                advance_pos;
  logic               [       MARK_W-1:0]                                advance_next;
  logic                                                                  beat_finished;
  logic                                                                  beat_last;
  ppk_track_advance_t                                                    applied_advance;
  logic               [      CLASSES-1:0][   LANE_BYTES-1:0]             applied_fail;
  logic               [        POS_W-1:0]                                track_pos;
  logic                                                                  sched_idle;
  logic                                                                  match_room;
  logic                                                                  entry_room;
  logic                                                                  issue_room;
  logic                                                                  group_b;
  logic                                                                  group_c;
  logic                                                                  group_d;
  logic               [   LAST_CNT_W-1:0]                                last_b;
  logic               [   LAST_CNT_W-1:0]                                last_c;
  logic               [   LAST_CNT_W-1:0]                                last_d;
  ppk_track_slot_t    [       EVENTS-1:0]                                slot_d;
  logic               [       EVENTS-1:0]                                want_match;
  // Every slot of a group has the group's end age
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [       EVENTS-1:0][        AGE_W-1:0]             end_age;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                  alloc_denied;
  logic               [  ENTRY_CNT_W+1:0]                                held_used;
  ppk_track_insert_t  [       EVENTS-1:0]                                insert;

  // --------------------------------------------------------------------------
  // Entries

  ppk_track_entry_t [TRACK_ENTRIES-1:0]                    entries;
  logic             [TRACK_ENTRIES-1:0]                    entry_valid;
  logic             [TRACK_ENTRIES-1:0][       EVENTS-1:0] entry_insert_hit;
  logic             [TRACK_ENTRIES-1:0]                    entry_load;
  logic                                                    write_retrigger;
  logic                                                    write_overflow;
  logic             [       EVENTS-1:0]                    write_alloc;
  logic             [       EVENTS-1:0][       POSM_W-1:0] write_newest;
  logic             [       EVENTS-1:0][       BODY_W-1:0] write_body;
  ppk_track_key_t   [       EVENTS-1:0]                    write_key;
  logic                                                    step_seen_q;
  logic             [       POSM_W-1:0]                    step_pos_q;
  logic             [              2:0]                    last_delta;
  logic             [      CLASSES-1:0]                    cross_valid;
  logic             [      CLASSES-1:0][              1:0] cross_offset;
  logic             [TRACK_ENTRIES-1:0]                    release_mask;
  logic             [TRACK_ENTRIES-1:0]                    sweep_mask;
  logic                                                    clear_valid;
  logic             [       EVENTS-1:0]                    cand_valid;
  logic             [       EVENTS-1:0][TRACK_ENTRIES-1:0] cand_row;
  logic                                                    load_cand_valid;
  logic             [TRACK_ENTRIES-1:0]                    load_cand_row;
  logic             [TRACK_ENTRIES-1:0]                    next_entry_q;
  logic             [TRACK_ENTRIES-1:0]                    entry_held;
  logic                                                    load_held;
  logic                                                    load_current;
  logic                                                    load_hold;
  logic             [              1:0]                    take_q;
  logic                                                    over_q;
  logic             [  ENTRY_CNT_W-1:0]                    held_count;
  logic                                                    load_valid;
  ppk_track_entry_t                                        load_entry;
  logic                                                    load_drop;
  logic             [        TAG_W-1:0]                    load_tag;

  // --------------------------------------------------------------------------
  // Class history, save and matches

  logic             [      CLASSES-1:0][       HIST_W-1:0] hist;
  logic             [              1:0][        TAG_W-1:0] saved_tag;
  logic             [      CLASSES-1:0][     CAP_AGES-1:0] saved_rows;
  logic             [       POSM_W-1:0]                    saved_pos;
  logic                                                    save_set;
  logic                                                    saved_newest_set;
  logic                                                    restore_valid;
  logic             [              1:0]                    restore_beat;
  logic             [              1:0]                    save_beat;
  logic             [       WORD_W-1:0]                    save_data;
  logic                                                    save_busy;
  logic                                                    save_allowed;
  logic             [TRACK_ENTRIES-1:0]                    before_entry;
  logic                                                    before_held_q;
  ppk_match_group_t [ MATCH_GROUPS-1:0]                    match_q;
  logic             [  GROUP_PTR_W-1:0]                    match_write_q;
  logic             [  GROUP_PTR_W-1:0]                    match_read_q;
  logic             [  GROUP_CNT_W-1:0]                    match_count_q;
  logic                                                    match_push;
  logic                                                    match_pop;
  ppk_match_group_t                                        match_group;

  // ==========================================================================
  // Inputs and scheduler

  ppk_track_sched u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .verify_track_event_valid(verify_track_event_valid),
      .track_verify_event_ready(track_verify_event_ready),
      .verify_track_event      (verify_track_event),
      .verify_track_watermark  (verify_track_watermark),
      .lane_track_class_valid  (lane_track_class_valid),
      .track_lane_class_ready  (track_lane_class_ready),
      .lane_track_class        (lane_track_class),
      .job_active              (job_active_q),
      .cur_tag                 (cur_tag_q),
      .cur_base                (cur_base_q),
      .cur_next                (cur_next_q),
      .done_valid              (done_valid_q),
      .done_take               (done_take),
      .match_room              (issue_room),
      .issue                   (issue),
      .head_event              (head_event),
      .group_mask              (group_mask),
      .event_current           (event_current),
      .advance_valid           (advance_valid),
      .advance_pos             (advance_pos),
      .advance_next            (advance_next),
      .beat_finished           (beat_finished),
      .beat_last               (beat_last),
      .applied_advance         (applied_advance),
      .applied_fail            (applied_fail),
      .applied_pos             (track_pos),
      .sched_idle              (sched_idle),
      .mark_wait               (track_lane_mark_wait)
  );

  // Keep room for every group in flight with a last component and a new group
  assign match_room = (GROUP_CNT_W + 1)'(match_count_q) + (GROUP_CNT_W + 1)'(last_b != '0) +
      (GROUP_CNT_W + 1)'(last_c != '0) + (GROUP_CNT_W + 1)'(last_d != '0) +
      (GROUP_CNT_W + 1)'(1) <= (GROUP_CNT_W + 1)'(MATCH_GROUPS);

  // Hold the groups while the job before still holds entries and the groups could need
  // entries that it holds, so that the job before never takes the current job's usable entries.
  // The lane asks for the save of every job, which frees them.
  assign issue_room = match_room && (entry_room || !before_held_q);

  // ==========================================================================
  // Group stages: look up, read, test, update

  // Size the stages' counts of last components for one group
  ppk_track_stages #(
      .MATCH_DEPTH(EVENTS)
  ) u_stages (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue           (issue),
      .head_event      (head_event),
      .group_mask      (group_mask),
      .cur_tag         (cur_tag_q),
      .track_pos       (track_pos),
      .next_pos        (cur_base_q),
      .applied_advance (applied_advance),
      .hist            (hist),
      .entries         (entries),
      .entry_valid     (entry_valid),
      .cand_valid      (cand_valid),
      .cand_row        (cand_row),
      .held_count      (held_count),
      .load_valid      (load_valid),
      .load_cand_row   (load_cand_row),
      .group_b         (group_b),
      .group_c         (group_c),
      .group_d         (group_d),
      .last_b          (last_b),
      .last_c          (last_c),
      .last_d          (last_d),
      .slot_d          (slot_d),
      .want_match      (want_match),
      .end_age         (end_age),
      .alloc_denied    (alloc_denied),
      .entry_room      (entry_room),
      .held_used       (held_used),
      .insert          (insert),
      .entry_insert_hit(entry_insert_hit),
      .write_alloc     (write_alloc),
      .write_newest    (write_newest),
      .write_body      (write_body),
      .retrigger       (write_retrigger),
      .overflow        (write_overflow),
      .entry_load      (entry_load)
  );

  // Keep the position of the last advance of the job and the size of that advance. The
  // position is only read once the job has advanced, so a job start need not hold it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen_q <= 1'b0;
    end else if (job_take) begin
      step_seen_q <= 1'b0;
    end else if (applied_advance.valid) begin
      step_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pos_q <= '0;
    end else if (applied_advance.valid) begin
      step_pos_q <= POSM_W'(track_pos);
    end
  end

  assign last_delta = step_seen_q ? 3'(POSM_W'(track_pos) - step_pos_q) : 3'd0;

  // ==========================================================================
  // Entry table

  // Decode the start here, not in the entry's port list, where Icarus reads the enum
  // comparison as unknown and the clear is lost
  assign clear_valid = job_take && (lane_track_job.start == TRACK_CLEAR);

  always_comb begin
    // Whole-record copy, so only the key is read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_insert_t request;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int slot = 0; slot < EVENTS; slot++) begin
      request = insert[slot];
      write_key[slot] = request.key;
    end
  end

  ppk_track_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .cur_tag      (cur_tag_q),
      .cur_pos      (POSM_W'(track_pos)),
      .step         (applied_advance.valid),
      .step_delta   (applied_advance.delta),
      .cross_valid  (cross_valid),
      .cross_offset (cross_offset),
      .write_hit    (entry_insert_hit),
      .write_alloc  (write_alloc),
      .write_key    (write_key),
      .write_newest (write_newest),
      .write_body   (write_body),
      .load_valid   (entry_load),
      .load_entry   (load_entry),
      .clear_valid  (clear_valid),
      .clear_tag    (lane_track_job.tag),
      .release_valid(release_mask | sweep_mask),
      .entries      (entries)
  );

  for (genvar index = 0; index < TRACK_ENTRIES; index++) begin : g_valid
    assign entry_valid[index] = entries[index].valid;
  end

  // Drop entries of jobs that were never saved, keeping the new job and the one before it
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_entry_t held;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      sweep_mask[index] = job_take && held.valid && (held.tag != lane_track_job.tag) &&
          !(prev_valid_q && (held.tag == prev_tag_q));
    end
  end

  // Mark the entries restored for a job that has not started. Every other entry belongs to the
  // current job or the job before it, because the job start sweeps all other tags. A flag and
  // not the tag tells them apart, since the next job can take the tag of the job before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_entry_q <= '0;
    end else begin
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        if (entry_load[index]) begin
          next_entry_q[index] <= job_take ? (load_tag != lane_track_job.tag) :
              (!job_active_q || (load_tag != cur_tag_q));
        end else if (job_take) begin
          next_entry_q[index] <= 1'b0;
        end
      end
    end
  end

  assign entry_held = entry_valid & ~next_entry_q;
  assign load_current = job_take ? (lane_track_ctx.tag == lane_track_job.tag) :
      (job_active_q && (lane_track_ctx.tag == cur_tag_q));
  assign load_held = load_valid && load_current;

  // Find the entries of the job before. The next flow's restored entries are left out, because
  // they are freed only after the current job ends, and so are the entries that a job take
  // sweeps. A job before on the current job's tag counts as the job's own.
  always_comb begin
    // Whole-record copy, so only the tag is read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_entry_t held;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      before_entry[index] = entry_held[index] && !sweep_mask[index] &&
          (held.tag != (job_take ? lane_track_job.tag : cur_tag_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_held_q <= 1'b0;
    end else begin
      before_held_q <= (before_entry != '0);
    end
  end

  // Hold the next job's entry beats while the current job and the job before hold more than
  // their usable entries. The count is registered to keep the adders off the ready path, and it
  // holds a taken job's restored entries as the job's own only three cycles after the take, so
  // the cycle of a job take and the two after it are held as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q <= 1'b0;
      take_q <= '0;
    end else begin
      over_q <= (held_used > (ENTRY_CNT_W + 2)'(USABLE_ENTRIES));
      take_q <= {take_q[0], job_take};
    end
  end

  // Refuse only a valid beat, since the lane's FIFO data has no reset
  assign load_hold = lane_track_ctx_valid &&
      (lane_track_ctx.index >= CTX_BEAT_W'(CTX_ENTRY_BEAT)) && !load_current &&
      (job_take || (take_q != '0) || over_q);

  // Pick free entries for the next cycle
  ppk_track_alloc u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_valid    (entry_valid),
      .entry_held     (entry_held),
      .load_held      (load_held),
      .cand_valid     (cand_valid),
      .cand_row       (cand_row),
      .load_cand_valid(load_cand_valid),
      .load_cand_row  (load_cand_row),
      .held_entries   (held_count)
  );

  // ==========================================================================
  // Class history and context streams

  ppk_track_class u_class (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance_valid  (applied_advance.valid),
      .advance_delta  (applied_advance.delta),
      .advance_fail   (applied_fail),
      .start_valid    (job_take),
      .start_tag      (lane_track_job.tag),
      .last_delta     (last_delta),
      .capture_valid  (done_set),
      .capture_tag    (cur_tag_q),
      .capture_pos    (POSM_W'(track_pos)),
      .restore_valid  (restore_valid),
      .restore_current(job_active_q && (lane_track_ctx.tag == cur_tag_q)),
      .restore_tag    (lane_track_ctx.tag),
      .restore_beat   (restore_beat),
      .restore_data   (lane_track_ctx.data),
      .save_set       (save_set),
      .save_beat      (save_beat),
      .save_data      (save_data),
      .saved_tag      (saved_tag),
      .saved_newest   (saved_newest_set),
      .saved_rows     (saved_rows),
      .saved_pos      (saved_pos),
      .cross_valid    (cross_valid),
      .cross_offset   (cross_offset),
      .hist           (hist)
  );

  assign save_allowed = !(job_active_q && (lane_track_save_tag == cur_tag_q));

  ppk_track_save u_save (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lane_track_ctx_valid     (lane_track_ctx_valid),
      .track_lane_ctx_ready     (track_lane_ctx_ready),
      .lane_track_ctx           (lane_track_ctx),
      .lane_track_save_req_valid(lane_track_save_req_valid),
      .track_lane_save_req_ready(track_lane_save_req_ready),
      .lane_track_save_tag      (lane_track_save_tag),
      .track_lane_save_valid    (track_lane_save_valid),
      .lane_track_save_ready    (lane_track_save_ready),
      .track_lane_save          (track_lane_save),
      .track_lane_save_count    (track_lane_save_count),
      .track_lane_save_decided  (track_lane_save_decided),
      .track_lane_save_dropped  (track_lane_save_dropped),
      .save_allowed             (save_allowed),
      .entries                  (entries),
      .load_hold                (load_hold),
      .load_cand_valid          (load_cand_valid),
      .load_valid               (load_valid),
      .load_entry               (load_entry),
      .load_drop                (load_drop),
      .load_tag                 (load_tag),
      .restore_valid            (restore_valid),
      .restore_beat             (restore_beat),
      .save_beat                (save_beat),
      .save_data                (save_data),
      .saved_tag                (saved_tag),
      .saved_newest_set         (saved_newest_set),
      .saved_rows               (saved_rows),
      .saved_pos                (saved_pos),
      .save_set                 (save_set),
      .release_mask             (release_mask),
      .save_busy                (save_busy)
  );

  // ==========================================================================
  // Matches, one group a cycle in end order

  always_comb begin
    // Whole-record copy, so only the rule is read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [EVENTS-1:0][RULE_W-1:0] rules;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_d[slot];
      rules[slot] = one.rule;
    end

    // Whole-member writes, because Icarus takes no variable index into a struct member
    match_group = '0;
    match_group.tag = cur_tag_q;
    match_group.end_pos = track_pos - POS_W'(end_age[0]);
    match_group.valid = want_match;
    match_group.rule = rules;
  end

  assign match_push = (want_match != '0);
  assign match_pop = track_result_match_valid && result_track_match_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_write_q <= '0;
      match_read_q  <= '0;
      match_count_q <= '0;
    end else begin
      if (match_push) begin
        match_write_q <= match_write_q + 1'b1;
      end
      if (match_pop) begin
        match_read_q <= match_read_q + 1'b1;
      end
      if (match_push != match_pop) begin
        match_count_q <= match_push ? match_count_q + 1'b1 : match_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (match_push) begin
      match_q[match_write_q] <= match_group;
    end
  end

  assign track_result_match_valid = (match_count_q != '0);
  assign track_result_match = match_q[match_read_q];

  // ==========================================================================
  // Job start and end

  assign track_lane_job_ready = !job_active_q;
  assign job_take = lane_track_job_valid && track_lane_job_ready;
  assign done_set = job_active_q && last_seen_q && !done_valid_q && !group_b && !group_c &&
      !group_d && !applied_advance.valid && !event_current && (match_count_q == '0);
  assign done_take = done_valid_q && lane_track_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      cur_tag_q <= '0;
      prev_tag_q <= '0;
      prev_valid_q <= 1'b0;
      cur_base_q <= '0;
      cur_next_q <= '0;
      last_seen_q <= 1'b0;
      retrigger_q <= 1'b0;
      overflow_q <= 1'b0;
      done_valid_q <= 1'b0;
      load_lost_q <= '0;
    end else begin
      if (job_take) begin
        job_active_q <= 1'b1;
        cur_tag_q <= lane_track_job.tag;
        cur_base_q <= POS_W'(lane_track_job.start_pos - MARK_W'(1));
        cur_next_q <= lane_track_job.start_pos;
        last_seen_q <= 1'b0;
        retrigger_q <= 1'b0;
        overflow_q <= load_lost_q[lane_track_job.tag] && (lane_track_job.start == TRACK_KEEP);
        load_lost_q[lane_track_job.tag] <= 1'b0;
      end else begin
        if (advance_valid) begin
          cur_base_q <= advance_pos;
          cur_next_q <= advance_next;
        end
        if (beat_finished && beat_last) begin
          last_seen_q <= 1'b1;
        end
        if (write_retrigger) begin
          retrigger_q <= 1'b1;
        end
        if (write_overflow || (group_d && alloc_denied)) begin
          overflow_q <= 1'b1;
        end
      end
      if (load_drop) begin
        load_lost_q[load_tag] <= 1'b1;
        if (job_active_q && (load_tag == cur_tag_q)) begin
          overflow_q <= 1'b1;
        end
      end
      if (done_set) begin
        done_valid_q <= 1'b1;
      end else if (done_take) begin
        done_valid_q <= 1'b0;
        job_active_q <= 1'b0;
        prev_tag_q   <= cur_tag_q;
        prev_valid_q <= 1'b1;
      end
    end
  end

  // Count the job's own entries while its end is shown. No entry of the job is added from then
  // on, so a count within the save limit tells the lane that the save drops nothing.
  always_comb begin
    // Whole-record copy, so only the valid bit and the tag are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_entry_t held;
    /* verilator lint_on UNUSEDSIGNAL */
    own_count = '0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      own_count = own_count + ENTRY_CNT_W'(held.valid && (held.tag == cur_tag_q));
    end
  end

  always_comb begin
    track_lane_done = '0;
    track_lane_done.tag = cur_tag_q;
    track_lane_done.status[ST_RETRIGGER] = retrigger_q;
    track_lane_done.status[ST_OVERFLOW] = overflow_q;
    track_lane_done.fits = (own_count <= ENTRY_CNT_W'(SAVE_ENTRIES));
  end

  assign track_lane_done_valid = done_valid_q;

  assign track_csr_idle = !job_active_q && !save_busy && sched_idle && !group_b && !group_c &&
      !group_d &&
      !applied_advance.valid && (match_count_q == '0);

endmodule
