// Candidate table of the slot sequencer
//
// Every admitted candidate holds one entry with up to two decodes, one per
// payload size. A size either owns a decode or is attached to a pending decode
// of another entry with the same key, and every size points at the decode that
// will answer it, so an outcome is merged by matching that pointer across the
// table in the cycle the outcome is accepted (rsl_seq_merge sends the merges).
// An age matrix orders the entries for dispatch (rsl_seq_dispatch) and for
// deduplication (rsl_seq_dedup), and only decodes whose units rsl_seq_ready
// has found valid are dispatched. A completed entry is not reused until the
// writer reports that its record has been taken by the host. PBCH history
// candidates are flagged and ordered by rsl_seq_hist.
module rsl_seq_table
  import rsl_seq_pkg::*;
#(
    parameter int TABLE_ENTRIES = rsl_pkg::TABLE_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic [TIME_W-1:0] i_time,
    input logic [rsl_pkg::REGIONS-1:0][rsl_pkg::UNIT_W-1:0] i_region_base,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0][rsl_pkg::SLOT_TAG_W-1:0] i_slot_tag,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_slot_eligible,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_expire,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_abort_fire,
    input logic i_dispatch_hold,
    input logic i_early_term,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_slot_fast_nodes,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_slot_adaptive_list,
    // Deduplication and allocation
    input logic i_dedup_start,
    input candidate_t i_dedup_candidate,
    input hist_job_t i_commit_hist,
    output logic o_dedup_done,
    input logic i_commit,
    output logic o_commit_shared,
    output logic o_full,
    output logic [rsl_pkg::ENTRY_W-1:0] o_free_entry,
    output logic [rsl_pkg::ENTRY_W:0] o_used,
    output logic [rsl_pkg::SLOT_CONTEXTS-1:0] o_slot_busy,
    // Range query to gather
    output logic o_range_valid,
    output logic [rsl_pkg::UNIT_W-1:0] o_range_base,
    output logic [rsl_pkg::AL_W-1:0] o_range_count,
    output logic [rsl_pkg::SLOT_TAG_W-1:0] o_range_tag,
    input logic i_range_ok,
    // Dispatch
    output logic o_job_valid,
    input logic i_job_ready,
    output rsl_pkg::dec_job_t o_job,
    output logic o_decode_started,
    // Outcomes
    input logic i_outcome_valid,
    output logic o_outcome_ready,
    input rsl_pkg::dec_outcome_t i_outcome,
    // Reports of history passes
    input logic i_hist_report_valid,
    input rsl_pkg::dec_tag_t i_hist_report_tag,
    input rsl_pkg::hist_report_t i_hist_report,
    // Merge and complete commands for the stage channel
    output logic o_merge_valid,
    output stage_cmd_t o_merge,
    input logic i_merge_grant,
    output logic o_complete_valid,
    output stage_cmd_t o_complete,
    output logic o_complete_late,
    input logic i_complete_grant,
    // Record of an entry handed to the host
    input logic i_free_valid,
    input logic [rsl_pkg::ENTRY_W-1:0] i_free_entry
);

  import rsl_pkg::*;

  localparam int INDEX_W = $clog2(TABLE_ENTRIES);

  typedef enum logic [1:0] {
    DEC_IDLE    = 2'd0,
    DEC_PENDING = 2'd1,
    DEC_RUNNING = 2'd2,
    DEC_DONE    = 2'd3
  } dec_state_e;

  // Entry state
  logic         [TABLE_ENTRIES-1:0]                                    busy_r;
  logic         [TABLE_ENTRIES-1:0]                                    busy_nxt;
  logic         [TABLE_ENTRIES-1:0]                                    waiting_r;
  logic         [TABLE_ENTRIES-1:0]                                    waiting_nxt;
  logic         [TABLE_ENTRIES-1:0]                                    ctx_r;
  logic         [TABLE_ENTRIES-1:0]                                    ctx_nxt;
  logic         [TABLE_ENTRIES-1:0][        GEN_W-1:0]                 gen_r;
  logic         [TABLE_ENTRIES-1:0][        GEN_W-1:0]                 gen_nxt;
  geometry_t    [TABLE_ENTRIES-1:0]                                    geometry_r;
  geometry_t    [TABLE_ENTRIES-1:0]                                    geometry_nxt;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0][       A_W-1:0] a_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0][       A_W-1:0] a_nxt;
  logic         [TABLE_ENTRIES-1:0][              2:0]                 rnti_count_r;
  logic         [TABLE_ENTRIES-1:0][              2:0]                 rnti_count_nxt;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 own_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 own_nxt;
  dec_state_e   [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 state_r;
  dec_state_e   [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 state_nxt;
  rnti_set_t    [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 dec_rnti_r;
  rnti_set_t    [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 dec_rnti_nxt;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0][RNTI_SLOTS-1:0] dec_valid_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0][RNTI_SLOTS-1:0] dec_valid_nxt;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0][   INDEX_W-1:0] link_entry_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0][   INDEX_W-1:0] link_entry_nxt;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 link_size_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 link_size_nxt;
  rnti_map_t    [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 map_r;
  rnti_map_t    [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 map_nxt;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 pending_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 pending_nxt;
  logic         [TABLE_ENTRIES-1:0]                                    cut_r;
  logic         [TABLE_ENTRIES-1:0]                                    cut_nxt;
  logic         [TABLE_ENTRIES-1:0]                                    started_r;
  logic         [TABLE_ENTRIES-1:0]                                    started_nxt;
  logic         [TABLE_ENTRIES-1:0][       TIME_W-1:0]                 start_time_r;
  logic         [TABLE_ENTRIES-1:0][       TIME_W-1:0]                 start_time_nxt;
  logic         [       TIME_W-1:0]                                    start_stamp;
  logic         [TABLE_ENTRIES-1:0][TABLE_ENTRIES-1:0]                 older_r;
  logic         [TABLE_ENTRIES-1:0][TABLE_ENTRIES-1:0]                 older_nxt;

  // Dispatch
  logic                                                                pick_valid;
  logic         [      INDEX_W-1:0]                                    pick_entry;
  logic                                                                job_load;
  logic         [      INDEX_W-1:0]                                    load_entry;
  logic                                                                load_size;

  // Combinational helpers
  logic         [TABLE_ENTRIES-1:0]                                    free_vector;
  logic         [        ENTRY_W:0]                                    used_r;
  logic         [        ENTRY_W:0]                                    used_nxt;
  logic         [      INDEX_W-1:0]                                    free_index_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 pending_decode;
  // The candidate RNTIs are used up by deduplication
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t                                                          dedup_candidate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    DEC_SIZES-1:0]                                    dedup_attach;
  logic         [    DEC_SIZES-1:0][      INDEX_W-1:0]                 dedup_entry;
  logic         [    DEC_SIZES-1:0]                                    dedup_size;
  rnti_union_t  [    DEC_SIZES-1:0]                                    dedup_union;
  logic         [TABLE_ENTRIES-1:0]                                    complete_request;
  logic                                                                complete_taken;
  logic         [      INDEX_W-1:0]                                    complete_entry;
  logic         [TABLE_ENTRIES-1:0][              1:0]                 entry_ready;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 answered;
  logic                                                                outcome_take;
  logic                                                                merge_held;
  logic         [TABLE_ENTRIES-1:0]                                    merge_due;
  logic         [TABLE_ENTRIES-1:0]                                    ok_seen;
  logic                                                                outcome_accept;
  logic                                                                outcome_live;

  // History
  logic         [TABLE_ENTRIES-1:0]                                    history;
  logic         [TABLE_ENTRIES-1:0]                                    solo;
  logic         [TABLE_ENTRIES-1:0]                                    start_hold;
  logic         [TABLE_ENTRIES-1:0]                                    start_open;
  hist_job_t                                                           pick_hist;
  hist_fields_t [TABLE_ENTRIES-1:0]                                    hist_fields;
  logic                                                                report_live;
  logic                                                                report_take;

  assign outcome_accept = i_outcome_valid && !merge_held && !i_clear;

  // Start times are stored one cycle early, to keep the subtract out of the
  // 64-entry read that fetches them for a record
  assign start_stamp = i_time - 1'b1;

  // Free entry and occupancy. The free pick is registered, which is safe
  // because a commit is at least five cycles behind the one before it.
  always_comb begin
    free_vector = ~(busy_r | waiting_r);
    o_slot_busy = '0;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if (busy_r[i]) o_slot_busy[ctx_r[i]] = 1'b1;
    end
  end

  // The occupancy is kept as a count that a commit raises and a hand-off
  // lowers, because a sum over the entries sat in front of admission and
  // took half the cycle.
  always_comb begin
    logic used_up;
    logic used_down;
    used_up   = i_commit && free_vector[free_index_r];
    used_down = i_free_valid && waiting_r[INDEX_W'(i_free_entry)];
    used_nxt  = used_r;
    if (used_up && !used_down) used_nxt = used_r + 1'b1;
    if (used_down && !used_up) used_nxt = used_r - 1'b1;
  end

  assign o_used = used_r;

  assign o_full = !(|free_vector);
  assign o_free_entry = ENTRY_W'(free_index_r);

  // A tag is live while the entry it names still runs that decode. Outcomes
  // and history reports are both checked with it.
  function automatic logic tag_live(input dec_tag_t tag);
    logic [INDEX_W-1:0] entry;
    entry = INDEX_W'(tag.entry);
    return busy_r[entry] && (ctx_r[entry] == tag.slot_ctx) && (gen_r[entry] == tag.gen) &&
        own_r[entry][tag.size_index] && (state_r[entry][tag.size_index] == DEC_RUNNING);
  endfunction

  // Outcome tag check. Every call of tag_live sits in an always_comb block,
  // because the function reads the entry state directly and a continuous
  // assignment would not wake up when that state changes.
  always_comb begin
    outcome_live = tag_live(i_outcome.tag);
  end

  // Completion requests
  always_comb begin
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      complete_request[i] = busy_r[i] && !(|pending_r[i]) && !merge_due[i] &&
          !(own_r[i][0] && (state_r[i][0] != DEC_DONE)) &&
          !(own_r[i][1] && (state_r[i][1] != DEC_DONE));
    end
  end

  rsl_seq_complete #(
      .ENTRIES(TABLE_ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_complete (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_request       (complete_request),
      .i_ctx           (ctx_r),
      .i_cut           (cut_r),
      .i_ok_seen       (ok_seen),
      .i_started       (started_r),
      .i_hist_fields   (hist_fields),
      .i_start_time    (start_time_r),
      .o_taken         (complete_taken),
      .o_entry         (complete_entry),
      .o_complete_valid(o_complete_valid),
      .o_complete      (o_complete),
      .o_complete_late (o_complete_late),
      .i_complete_grant(i_complete_grant)
  );

  // Deduplication against pending decodes
  always_comb begin
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      for (int s = 0; s < DEC_SIZES; s++) begin
        pending_decode[i][s] = busy_r[i] && own_r[i][s] && (state_r[i][s] == DEC_PENDING);
      end
      start_open[i] = pending_decode[i][0];
    end
  end

  rsl_seq_dedup #(
      .ENTRIES(TABLE_ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_dedup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_start       (i_dedup_start),
      .i_candidate   (i_dedup_candidate),
      .i_pending     (pending_decode),
      .i_ctx         (ctx_r),
      .i_solo        (solo),
      .i_geometry    (geometry_r),
      .i_a           (a_r),
      .i_older       (older_r),
      .i_dec_rnti    (dec_rnti_r),
      .i_dec_valid   (dec_valid_r),
      .o_done        (o_dedup_done),
      .o_candidate   (dedup_candidate),
      .o_attach      (dedup_attach),
      .o_target_entry(dedup_entry),
      .o_target_size (dedup_size),
      .o_union       (dedup_union)
  );

  // PBCH history: flags, start order, requests and reports. A report is
  // taken by tag as an outcome is, so one from a dropped decode is discarded.
  always_comb begin
    report_live = tag_live(i_hist_report_tag) && history[INDEX_W'(i_hist_report_tag.entry)];
  end

  assign report_take = i_hist_report_valid && report_live && !i_clear;

  rsl_seq_hist #(
      .ENTRIES(TABLE_ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_hist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_commit        (i_commit),
      .i_commit_entry  (free_index_r),
      .i_commit_history(dedup_candidate.history),
      .i_commit_solo   (dedup_candidate.solo),
      .i_commit_job    (i_commit_hist),
      .i_start_open    (start_open),
      .i_older         (older_r),
      .o_history       (history),
      .o_solo          (solo),
      .o_start_hold    (start_hold),
      .i_read          (pick_valid),
      .i_read_entry    (pick_entry),
      .o_read_job      (pick_hist),
      .i_report_take   (report_take),
      .i_report_entry  (INDEX_W'(i_hist_report_tag.entry)),
      .i_report        (i_hist_report),
      .o_fields        (hist_fields)
  );

  // Readiness of each entry's units
  rsl_seq_ready #(
      .ENTRIES(TABLE_ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_ready (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_busy        (busy_r),
      .i_ctx         (ctx_r),
      .i_gen         (gen_r),
      .i_geometry    (geometry_r),
      .i_pending     (pending_decode),
      .i_region_base (i_region_base),
      .i_slot_tag    (i_slot_tag),
      .i_commit      (i_commit),
      .i_commit_entry(free_index_r),
      .o_ready       (entry_ready),
      .o_range_valid (o_range_valid),
      .o_range_base  (o_range_base),
      .o_range_count (o_range_count),
      .o_range_tag   (o_range_tag),
      .i_range_ok    (i_range_ok)
  );

  // Candidate sizes answered by the decode of the outcome. The acceptance is
  // applied after the OR across the table, not inside it, because the tag
  // check arrives last and is on the critical path.
  assign outcome_take = outcome_accept && outcome_live;

  always_comb begin
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      for (int s = 0; s < DEC_SIZES; s++) begin
        answered[i][s] = busy_r[i] && pending_r[i][s] &&
            (link_entry_r[i][s] == INDEX_W'(i_outcome.tag.entry)) &&
            (link_size_r[i][s] == i_outcome.tag.size_index);
      end
    end
  end

  rsl_seq_merge #(
      .ENTRIES(TABLE_ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_merge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_busy        (busy_r),
      .i_ctx         (ctx_r),
      .i_rnti_count  (rnti_count_r),
      .i_map         (map_r),
      .i_outcome     (i_outcome),
      .i_outcome_rnti(dec_rnti_r[INDEX_W'(i_outcome.tag.entry)][i_outcome.tag.size_index]),
      .i_outcome_a   (a_r[INDEX_W'(i_outcome.tag.entry)][i_outcome.tag.size_index]),
      .i_take        (outcome_take),
      .i_answered    (answered),
      .o_held        (merge_held),
      .o_merge_due   (merge_due),
      .o_ok_seen     (ok_seen),
      .i_commit      (i_commit),
      .i_commit_entry(free_index_r),
      .o_merge_valid (o_merge_valid),
      .o_merge       (o_merge),
      .i_merge_grant (i_merge_grant)
  );

  // Dispatch pick and job register
  rsl_seq_dispatch #(
      .ENTRIES(TABLE_ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_dispatch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_pending           (pending_decode),
      .i_ready             (entry_ready),
      .i_start_hold        (start_hold),
      .i_older             (older_r),
      .i_ctx               (ctx_r),
      .i_gen               (gen_r),
      .i_geometry          (geometry_r),
      .i_a                 (a_r),
      .i_dec_rnti          (dec_rnti_r),
      .i_dec_valid         (dec_valid_r),
      .i_region_base       (i_region_base),
      .i_slot_eligible     (i_slot_eligible),
      .i_expire            (i_expire),
      .i_abort_fire        (i_abort_fire),
      .i_dispatch_hold     (i_dispatch_hold),
      .i_early_term        (i_early_term),
      .i_slot_fast_nodes   (i_slot_fast_nodes),
      .i_slot_adaptive_list(i_slot_adaptive_list),
      .o_pick_valid        (pick_valid),
      .o_pick_entry        (pick_entry),
      .i_pick_hist         (pick_hist),
      .o_load              (job_load),
      .o_load_entry        (load_entry),
      .o_load_size         (load_size),
      .i_outcome_take      (outcome_take),
      .i_outcome_ctx       (i_outcome.tag.slot_ctx),
      .o_job_valid         (o_job_valid),
      .i_job_ready         (i_job_ready),
      .o_job               (o_job),
      .o_decode_started    (o_decode_started)
  );

  // Next state
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    dec_tag_t               outcome_tag;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     [INDEX_W-1:0] outcome_entry;
    logic     [INDEX_W-1:0] commit_entry;
    logic                   in_use;

    outcome_tag     = i_outcome.tag;
    outcome_entry   = INDEX_W'(outcome_tag.entry);
    commit_entry    = free_index_r;
    in_use          = 1'b0;

    busy_nxt        = busy_r;
    waiting_nxt     = waiting_r;
    ctx_nxt         = ctx_r;
    gen_nxt         = gen_r;
    geometry_nxt    = geometry_r;
    a_nxt           = a_r;
    rnti_count_nxt  = rnti_count_r;
    own_nxt         = own_r;
    state_nxt       = state_r;
    dec_rnti_nxt    = dec_rnti_r;
    dec_valid_nxt   = dec_valid_r;
    link_entry_nxt  = link_entry_r;
    link_size_nxt   = link_size_r;
    map_nxt         = map_r;
    pending_nxt     = pending_r;
    cut_nxt         = cut_r;
    started_nxt     = started_r;
    start_time_nxt  = start_time_r;
    older_nxt       = older_r;
    o_commit_shared = 1'b0;

    // Running mark of a loaded decode
    if (job_load) begin
      state_nxt[load_entry][load_size] = DEC_RUNNING;

      // first decode start of every candidate answered by this decode
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        for (int s = 0; s < DEC_SIZES; s++) begin
          if (busy_r[i] && pending_r[i][s] && (link_entry_r[i][s] == load_entry) &&
              (link_size_r[i][s] == load_size) && !started_r[i]) begin
            started_nxt[i] = 1'b1;
            start_time_nxt[i] = start_stamp;
          end
        end
      end
    end

    // Outcome acceptance: every candidate answered by the decode stops waiting
    if (outcome_take) begin
      state_nxt[outcome_entry][outcome_tag.size_index] = DEC_DONE;
      pending_nxt = pending_nxt & ~answered;
    end

    // Deadline expiry: drop pending decodes, clear running marks, cut waiting candidates.
    // The idle test reads state_r, which is the same because a load or an outcome
    // never starts from an idle size, and keeps the outcome's tag check off this path.
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if (busy_r[i] && i_expire[ctx_r[i]]) begin
        if (|pending_nxt[i]) cut_nxt[i] = 1'b1;
        pending_nxt[i] = '0;
        for (int s = 0; s < DEC_SIZES; s++) begin
          if (own_r[i][s] && (state_r[i][s] != DEC_IDLE)) state_nxt[i][s] = DEC_DONE;
        end
      end
    end

    // Completion offer, then the record waits in the writer until its hand-off
    if (i_free_valid) begin
      waiting_nxt[INDEX_W'(i_free_entry)] = 1'b0;
    end

    if (complete_taken) begin
      busy_nxt[complete_entry] = 1'b0;
      waiting_nxt[complete_entry] = 1'b1;
      gen_nxt[complete_entry] = gen_r[complete_entry] + 1'b1;
      own_nxt[complete_entry] = '0;
      for (int s = 0; s < DEC_SIZES; s++) begin
        state_nxt[complete_entry][s] = DEC_IDLE;
      end
    end

    // Commit into the lowest free entry
    if (i_commit) begin
      busy_nxt[commit_entry] = 1'b1;
      ctx_nxt[commit_entry] = dedup_candidate.slot_ctx;
      geometry_nxt[commit_entry] = dedup_candidate.geometry;
      a_nxt[commit_entry] = dedup_candidate.a;
      rnti_count_nxt[commit_entry] = dedup_candidate.rnti_count;
      cut_nxt[commit_entry] = 1'b0;
      started_nxt[commit_entry] = 1'b0;
      for (int n = 0; n < DEC_SIZES; n++) begin
        in_use = (n == 0) || dedup_candidate.two_sizes;
        pending_nxt[commit_entry][n] = in_use;
        map_nxt[commit_entry][n] = dedup_union[n].map;
        if (in_use && dedup_attach[n]) begin
          own_nxt[commit_entry][n] = 1'b0;
          state_nxt[commit_entry][n] = DEC_IDLE;
          link_entry_nxt[commit_entry][n] = dedup_entry[n];
          link_size_nxt[commit_entry][n] = dedup_size[n];
          dec_rnti_nxt[dedup_entry[n]][dedup_size[n]] = dedup_union[n].rnti;
          dec_valid_nxt[dedup_entry[n]][dedup_size[n]] = dedup_union[n].valid;
          o_commit_shared = 1'b1;
        end else begin
          own_nxt[commit_entry][n] = in_use;
          state_nxt[commit_entry][n] = in_use ? DEC_PENDING : DEC_IDLE;
          link_entry_nxt[commit_entry][n] = commit_entry;
          link_size_nxt[commit_entry][n] = 1'(n);
          dec_rnti_nxt[commit_entry][n] = dedup_union[n].rnti;
          dec_valid_nxt[commit_entry][n] = dedup_union[n].valid;
        end
      end
      for (int j = 0; j < TABLE_ENTRIES; j++) begin
        older_nxt[commit_entry][j] = 1'b0;
        older_nxt[j][commit_entry] = busy_r[j] && (j != int'(commit_entry));
      end
    end
  end

  // Registers with reset: control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= '0;
      waiting_r <= '0;
      free_index_r <= '0;
      used_r <= '0;
      gen_r <= '0;
      own_r <= '0;
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        for (int s = 0; s < DEC_SIZES; s++) begin
          state_r[i][s] <= DEC_IDLE;
        end
      end
      pending_r <= '0;
      older_r   <= '0;
      cut_r     <= '0;
      started_r <= '0;
    end else begin
      busy_r       <= busy_nxt;
      waiting_r    <= waiting_nxt;
      free_index_r <= INDEX_W'(first_index(entry_vector_t'(free_vector)));
      used_r       <= used_nxt;
      gen_r        <= gen_nxt;
      own_r        <= own_nxt;
      state_r      <= state_nxt;
      pending_r    <= pending_nxt;
      older_r      <= older_nxt;
      cut_r        <= cut_nxt;
      started_r    <= started_nxt;
    end
  end

  // Registers without reset: data qualified by the state above
  always_ff @(posedge i_clk) begin
    ctx_r        <= ctx_nxt;
    geometry_r   <= geometry_nxt;
    a_r          <= a_nxt;
    rnti_count_r <= rnti_count_nxt;
    dec_rnti_r   <= dec_rnti_nxt;
    dec_valid_r  <= dec_valid_nxt;
    link_entry_r <= link_entry_nxt;
    link_size_r  <= link_size_nxt;
    map_r        <= map_nxt;
    start_time_r <= start_time_nxt;
  end

  // Outputs
  assign o_outcome_ready = !merge_held && !i_clear;

  // Assertions
`ifndef SYNTHESIS
  // first_index takes entry vectors of the full table
  initial
    assert (TABLE_ENTRIES <= $bits(entry_vector_t))
    else $error("rsl_seq_table: more entries than first_index takes");

  logic [TABLE_ENTRIES-1:0] record_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      record_due_r <= '0;
    end else begin
      if (complete_taken) record_due_r[complete_entry] <= 1'b0;
      if (i_commit) record_due_r[free_index_r] <= 1'b1;
    end
  end

  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      complete_taken |-> record_due_r[complete_entry])
  else $error("rsl_seq_table: record for an entry that already has one");

  a_commit_after_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_commit |-> !record_due_r[free_index_r])
  else $error("rsl_seq_table: entry reused before its record");

  a_outcome_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (outcome_accept && outcome_live) |->
      state_r[i_outcome.tag.entry[INDEX_W-1:0]][i_outcome.tag.size_index] == DEC_RUNNING)
  else $error("rsl_seq_table: outcome merged into a decode without its running mark");

  a_load_not_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      job_load |-> (state_r[load_entry][load_size] != DEC_IDLE))
  else $error("rsl_seq_table: decode loaded from an idle size");

  a_commit_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_commit |-> !o_full)
  else $error("rsl_seq_table: commit into a full table");

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      complete_taken |-> busy_r[complete_entry])
  else $error("rsl_seq_table: second record for an entry");

  a_older_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_commit |-> !busy_r[free_index_r] && !waiting_r[free_index_r])
  else $error("rsl_seq_table: commit into a busy or waiting entry");

  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      used_r == (ENTRY_W + 1)'($countones(
      busy_r | waiting_r
  )))
  else $error("rsl_seq_table: occupancy count differs from the entries in use");

  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_free_valid |-> waiting_r[INDEX_W'(i_free_entry)])
  else $error("rsl_seq_table: hand-off of an entry with no waiting record");
  for (genvar n = 0; n < DEC_SIZES; n++) begin : g_commit_check
    a_commit_attach_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        (i_commit && dedup_attach[n] && ((n == 0) || dedup_candidate.two_sizes)) |->
        pending_decode[dedup_entry[n]][dedup_size[n]])
    else $error("rsl_seq_table: size %0d attached to a decode that is no longer pending", n);
  end
`endif

endmodule
