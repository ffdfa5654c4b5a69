// Candidate table of the slot sequencer
//
// Every admitted candidate holds one entry with up to two decodes, one per
// payload size. A size either owns a decode or is attached to a pending decode
// of another entry with the same key, and every size points at the decode that
// will answer it, so an outcome is merged by matching that pointer across the
// table in the cycle the outcome is accepted. We pick the oldest entry through
// an age matrix for dispatch and for deduplication (rsl_seq_dedup), and keep
// one ready bit per entry and part (own and partner units) filled by a
// rotating range query. A completed entry is not reused until the writer
// reports that its record has been taken by the host.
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
    // Deduplication and allocation
    input logic i_dedup_start,
    input candidate_t i_dedup_candidate,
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
  localparam int QUERY_W = INDEX_W + 1;
  localparam int QUERIES = 2 * TABLE_ENTRIES;
  localparam int QUERY_GROUP = (QUERIES < 8) ? QUERIES : 8;
  localparam int QUERY_GROUPS = QUERIES / QUERY_GROUP;

  typedef enum logic [1:0] {
    DEC_IDLE    = 2'd0,
    DEC_PENDING = 2'd1,
    DEC_RUNNING = 2'd2,
    DEC_DONE    = 2'd3
  } dec_state_e;

  function automatic logic [INDEX_W-1:0] first_index(input logic [TABLE_ENTRIES-1:0] vector);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = TABLE_ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) index = INDEX_W'(i);
    end
    return index;
  endfunction

  // Every position above the lowest set bit, in groups of eight to keep
  // both the depth and the area of the OR small
  function automatic logic [QUERIES-1:0] above_lowest(input logic [QUERIES-1:0] vector);
    logic [QUERY_GROUPS-1:0] group_any;
    logic [QUERY_GROUPS-1:0] group_below;
    logic [     QUERIES-1:0] mask;
    for (int g = 0; g < QUERY_GROUPS; g++) begin
      group_any[g] = |vector[QUERY_GROUP*g+:QUERY_GROUP];
    end
    for (int g = 0; g < QUERY_GROUPS; g++) begin
      group_below[g] = |(group_any & ((QUERY_GROUPS'(1) << g) - 1'b1));
      for (int k = 0; k < QUERY_GROUP; k++) begin
        mask[QUERY_GROUP*g+k] = group_below[g] ||
            (|(vector[QUERY_GROUP*g+:QUERY_GROUP] & ((QUERY_GROUP'(1) << k) - 1'b1)));
      end
    end
    return mask;
  endfunction

  function automatic logic [UNIT_W-1:0] buffer_unit(input logic [UNIT_W-1:0] base,
                                                    input logic [REGION_UNIT_W-1:0] unit);
    return base + UNIT_W'(unit);
  endfunction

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
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 merge_r;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 merge_nxt;
  logic         [TABLE_ENTRIES-1:0]                                    cut_r;
  logic         [TABLE_ENTRIES-1:0]                                    cut_nxt;
  logic         [TABLE_ENTRIES-1:0]                                    ok_seen_r;
  logic         [TABLE_ENTRIES-1:0]                                    ok_seen_nxt;
  logic         [TABLE_ENTRIES-1:0]                                    started_r;
  logic         [TABLE_ENTRIES-1:0]                                    started_nxt;
  logic         [TABLE_ENTRIES-1:0][       TIME_W-1:0]                 start_time_r;
  logic         [TABLE_ENTRIES-1:0][       TIME_W-1:0]                 start_time_nxt;
  logic         [TABLE_ENTRIES-1:0][              1:0]                 ready_r;
  logic         [TABLE_ENTRIES-1:0][              1:0]                 ready_nxt;
  logic         [TABLE_ENTRIES-1:0][TABLE_ENTRIES-1:0]                 older_r;
  logic         [TABLE_ENTRIES-1:0][TABLE_ENTRIES-1:0]                 older_nxt;


  // Range query
  logic         [      QUERIES-1:0]                                    query_above_r;
  logic         [      QUERIES-1:0]                                    query_above_nxt;
  logic                                                                range_valid_r;
  logic                                                                range_valid_nxt;
  logic         [       UNIT_W-1:0]                                    range_base_r;
  logic         [       UNIT_W-1:0]                                    range_base_nxt;
  logic         [         AL_W-1:0]                                    range_count_r;
  logic         [         AL_W-1:0]                                    range_count_nxt;
  logic         [   SLOT_TAG_W-1:0]                                    range_tag_r;
  logic         [   SLOT_TAG_W-1:0]                                    range_tag_nxt;
  logic         [      QUERY_W-1:0]                                    range_query_r;
  logic         [      QUERY_W-1:0]                                    range_query_nxt;
  logic         [        GEN_W-1:0]                                    range_gen_r;
  logic         [        GEN_W-1:0]                                    range_gen_nxt;
  logic                                                                answer_valid_r;
  logic         [      QUERY_W-1:0]                                    answer_query_r;
  logic         [        GEN_W-1:0]                                    answer_gen_r;

  // Dispatch
  logic                                                                select_valid_r;
  logic                                                                select_valid_nxt;
  logic         [      INDEX_W-1:0]                                    select_entry_r;
  logic         [      INDEX_W-1:0]                                    select_entry_nxt;
  logic                                                                select_size_r;
  logic                                                                select_size_nxt;
  logic                                                                job_valid_r;
  logic                                                                job_valid_nxt;
  dec_job_t                                                            job_r;
  dec_job_t                                                            job_nxt;
  logic         [SLOT_CONTEXTS-1:0][  IN_FLIGHT_W-1:0]                 in_flight_r;
  logic         [SLOT_CONTEXTS-1:0][  IN_FLIGHT_W-1:0]                 in_flight_nxt;

  // Held outcome for merges
  logic                                                                held_valid_r;
  logic                                                                held_valid_nxt;
  dec_outcome_t                                                        held_r;
  dec_outcome_t                                                        held_nxt;
  rnti_set_t                                                           held_rnti_r;
  rnti_set_t                                                           held_rnti_nxt;
  logic         [          A_W-1:0]                                    held_a_r;
  logic         [          A_W-1:0]                                    held_a_nxt;

  // Merge and complete offers
  logic                                                                merge_valid_r;
  logic                                                                merge_valid_nxt;
  logic         [      INDEX_W-1:0]                                    merge_entry_r;
  logic         [      INDEX_W-1:0]                                    merge_entry_nxt;
  logic                                                                merge_size_r;
  logic                                                                merge_size_nxt;
  logic                                                                complete_valid_r;
  logic                                                                complete_valid_nxt;
  logic         [      INDEX_W-1:0]                                    complete_entry_r;
  logic         [      INDEX_W-1:0]                                    complete_entry_nxt;
  logic                                                                complete_fetch_r;
  logic                                                                complete_offer_r;
  logic                                                                complete_started_r;
  logic         [       TIME_W-1:0]                                    complete_start_r;

  // Combinational helpers
  logic         [TABLE_ENTRIES-1:0]                                    free_vector;
  logic         [        ENTRY_W:0]                                    used_r;
  logic         [        ENTRY_W:0]                                    used_nxt;
  logic         [      INDEX_W-1:0]                                    free_index_r;
  logic         [TABLE_ENTRIES-1:0]                                    dispatch_request;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 eligible;
  logic         [      INDEX_W-1:0]                                    dispatch_index;
  logic         [TABLE_ENTRIES-1:0][    DEC_SIZES-1:0]                 pending_decode;
  // The candidate RNTIs are used up by deduplication
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t                                                          dedup_candidate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    DEC_SIZES-1:0]                                    dedup_attach;
  logic         [    DEC_SIZES-1:0][      INDEX_W-1:0]                 dedup_entry;
  logic         [    DEC_SIZES-1:0]                                    dedup_size;
  rnti_union_t  [    DEC_SIZES-1:0]                                    dedup_union;
  logic         [      QUERIES-1:0]                                    query_need;
  logic         [      QUERIES-1:0]                                    query_ahead;
  logic         [TABLE_ENTRIES-1:0]                                    merge_request;
  logic         [TABLE_ENTRIES-1:0]                                    complete_request;
  logic         [    IN_FLIGHT_W:0]                                    in_flight_total;
  logic                                                                outcome_accept;
  logic                                                                outcome_live;
  logic                                                                job_load;
  logic         [      QUERY_W-1:0]                                    query_pick;
  logic                                                                pick_valid_r;
  logic                                                                pick_valid_nxt;
  logic         [      QUERY_W-1:0]                                    pick_r;
  logic         [      QUERY_W-1:0]                                    pick_nxt;
  logic                                                                query_found;
  logic                                                                job_taken_r;

  assign in_flight_total = (IN_FLIGHT_W + 1)'(in_flight_r[0]) + (IN_FLIGHT_W + 1)'(in_flight_r[1]);
  assign outcome_accept  = i_outcome_valid && !held_valid_r && !i_clear;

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

  // Outcome tag check against the entry it names
  always_comb begin
    dec_tag_t tag;
    logic [INDEX_W-1:0] entry;
    tag = i_outcome.tag;
    entry = INDEX_W'(tag.entry);
    outcome_live = busy_r[entry] && (ctx_r[entry] == tag.slot_ctx) && (gen_r[entry] == tag.gen) &&
        own_r[entry][tag.size_index] && (state_r[entry][tag.size_index] == DEC_RUNNING);
  end

  // Eligibility and oldest pick for dispatch
  always_comb begin
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      for (int s = 0; s < DEC_SIZES; s++) begin
        eligible[i][s] = busy_r[i] && own_r[i][s] && (state_r[i][s] == DEC_PENDING) &&
            ready_r[i][0] && (ready_r[i][1] || !geometry_r[i].link_en) &&
            i_slot_eligible[ctx_r[i]];
      end
      dispatch_request[i] = |eligible[i];
    end
  end

  // Range queries still needed, one per entry and part
  always_comb begin
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      for (int p = 0; p < 2; p++) begin
        query_need[2*i+p] = busy_r[i] && !ready_r[i][p] &&
            ((own_r[i][0] && (state_r[i][0] == DEC_PENDING)) ||
             (own_r[i][1] && (state_r[i][1] == DEC_PENDING))) &&
            ((p == 0) || geometry_r[i].link_en);
      end
    end
    for (int q = 0; q < QUERIES; q++) begin
      query_ahead[q] = query_need[q] && query_above_r[q];
    end
    query_found = |query_need;
    query_pick  = '0;
    if (|query_ahead) begin
      for (int q = QUERIES - 1; q >= 0; q--) begin
        if (query_ahead[q]) query_pick = QUERY_W'(q);
      end
    end else begin
      for (int q = QUERIES - 1; q >= 0; q--) begin
        if (query_need[q]) query_pick = QUERY_W'(q);
      end
    end
  end

  // Merge and completion requests
  always_comb begin
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      merge_request[i] = |merge_r[i];
      complete_request[i] = busy_r[i] && !(|pending_r[i]) && !(|merge_r[i]) &&
          !(merge_valid_r && (merge_entry_r == INDEX_W'(i))) &&
          !(own_r[i][0] && (state_r[i][0] != DEC_DONE)) &&
          !(own_r[i][1] && (state_r[i][1] != DEC_DONE));
    end
  end

  // Oldest eligible entry for dispatch
  rsl_seq_oldest #(
      .ENTRIES(TABLE_ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_dispatch_oldest (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_check  (1'b1),
      .i_request(dispatch_request),
      .i_older  (older_r),
      .o_index  (dispatch_index)
  );

  // Deduplication against pending decodes
  always_comb begin
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      for (int s = 0; s < DEC_SIZES; s++) begin
        pending_decode[i][s] = busy_r[i] && own_r[i][s] && (state_r[i][s] == DEC_PENDING);
      end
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

  assign job_load = select_valid_r && !job_valid_r &&
      (state_r[select_entry_r][select_size_r] == DEC_PENDING) && busy_r[select_entry_r] &&
      !i_dispatch_hold && !i_expire[ctx_r[select_entry_r]] &&
      (in_flight_total < (IN_FLIGHT_W + 1)'(IN_FLIGHT_MAX));

  // Next state
  always_comb begin
    logic      [INDEX_W-1:0] query_entry;
    /* verilator lint_off UNUSEDSIGNAL */
    geometry_t               query_geometry;
    logic      [INDEX_W-1:0] load_entry;
    logic                    load_size;
    geometry_t               load_geometry;
    dec_tag_t                outcome_tag;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      [INDEX_W-1:0] outcome_entry;
    logic                    any_merge;
    logic                    candidate_ok;
    logic      [INDEX_W-1:0] commit_entry;
    logic                    in_use;

    query_entry        = pick_r[QUERY_W-1:1];
    query_geometry     = geometry_r[query_entry];
    load_entry         = select_entry_r;
    load_size          = select_size_r;
    load_geometry      = geometry_r[load_entry];
    outcome_tag        = i_outcome.tag;
    outcome_entry      = INDEX_W'(outcome_tag.entry);
    any_merge          = 1'b0;
    candidate_ok       = 1'b0;
    commit_entry       = free_index_r;
    in_use             = 1'b0;

    busy_nxt           = busy_r;
    waiting_nxt        = waiting_r;
    ctx_nxt            = ctx_r;
    gen_nxt            = gen_r;
    geometry_nxt       = geometry_r;
    a_nxt              = a_r;
    rnti_count_nxt     = rnti_count_r;
    own_nxt            = own_r;
    state_nxt          = state_r;
    dec_rnti_nxt       = dec_rnti_r;
    dec_valid_nxt      = dec_valid_r;
    link_entry_nxt     = link_entry_r;
    link_size_nxt      = link_size_r;
    map_nxt            = map_r;
    pending_nxt        = pending_r;
    merge_nxt          = merge_r;
    cut_nxt            = cut_r;
    ok_seen_nxt        = ok_seen_r;
    started_nxt        = started_r;
    start_time_nxt     = start_time_r;
    ready_nxt          = ready_r;
    older_nxt          = older_r;
    query_above_nxt    = query_above_r;
    range_valid_nxt    = 1'b0;
    range_base_nxt     = range_base_r;
    range_count_nxt    = range_count_r;
    range_tag_nxt      = range_tag_r;
    range_query_nxt    = range_query_r;
    range_gen_nxt      = range_gen_r;
    select_valid_nxt   = select_valid_r;
    select_entry_nxt   = select_entry_r;
    select_size_nxt    = select_size_r;
    job_valid_nxt      = job_valid_r;
    job_nxt            = job_r;
    in_flight_nxt      = in_flight_r;
    held_valid_nxt     = held_valid_r;
    held_nxt           = held_r;
    held_rnti_nxt      = held_rnti_r;
    held_a_nxt         = held_a_r;
    merge_valid_nxt    = merge_valid_r;
    merge_entry_nxt    = merge_entry_r;
    merge_size_nxt     = merge_size_r;
    complete_valid_nxt = complete_valid_r;
    complete_entry_nxt = complete_entry_r;
    o_commit_shared    = 1'b0;

    // Range answers
    if (answer_valid_r && i_range_ok) begin
      if (busy_r[answer_query_r[QUERY_W-1:1]] && (gen_r[answer_query_r[QUERY_W-1:1]] == answer_gen_r)) begin
        ready_nxt[answer_query_r[QUERY_W-1:1]][answer_query_r[0]] = 1'b1;
      end
    end

    // Next range query: pick one cycle, read its fields the next
    pick_valid_nxt = query_found;
    pick_nxt = query_pick;
    // The sweep position is kept as a mask of the queries after the last pick.
    // We build it from the request vectors rather than the encoded pick, so the
    // 128-way encoder and a compare are not in series on the busy_r path.
    if (query_found) begin
      query_above_nxt = (|query_ahead) ? above_lowest(query_ahead) : above_lowest(query_need);
    end

    if (pick_valid_r) begin
      range_valid_nxt = 1'b1;
      range_query_nxt = pick_r;
      range_gen_nxt   = gen_r[query_entry];
      range_count_nxt = query_geometry.level;
      range_tag_nxt   = i_slot_tag[ctx_r[query_entry]];
      if (pick_r[0]) begin
        range_base_nxt =
            buffer_unit(i_region_base[query_geometry.link_region], query_geometry.link_unit);
      end else begin
        range_base_nxt =
            buffer_unit(i_region_base[query_geometry.region], query_geometry.first_unit);
      end
    end

    // Dispatch: pick, then load the job register. A job whose slot expires
    // before gather takes it is dropped, so the abort need not wait for it.
    if (job_valid_r && (i_job_ready || i_expire[job_r.tag.slot_ctx])) begin
      job_valid_nxt = 1'b0;
    end

    if (job_load) begin
      state_nxt[load_entry][load_size] = DEC_RUNNING;
      job_valid_nxt = 1'b1;
      job_nxt.tag.slot_ctx = ctx_r[load_entry];
      job_nxt.tag.entry = ENTRY_W'(load_entry);
      job_nxt.tag.size_index = load_size;
      job_nxt.tag.gen = gen_r[load_entry];
      job_nxt.kind = load_geometry.kind;
      job_nxt.base_unit =
          buffer_unit(i_region_base[load_geometry.region], load_geometry.first_unit);
      job_nxt.units = load_geometry.level;
      job_nxt.link_en = load_geometry.link_en;
      job_nxt.link_base_unit =
          buffer_unit(i_region_base[load_geometry.link_region], load_geometry.link_unit);
      job_nxt.e = load_geometry.e;
      job_nxt.a = a_r[load_entry][load_size];
      job_nxt.rnti_valid = dec_valid_r[load_entry][load_size];
      job_nxt.rnti = dec_rnti_r[load_entry][load_size];
      job_nxt.early_term = i_early_term;
      in_flight_nxt[ctx_r[load_entry]] = in_flight_r[ctx_r[load_entry]] + 1'b1;

      // first decode start of every candidate answered by this decode
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        for (int s = 0; s < DEC_SIZES; s++) begin
          if (busy_r[i] && pending_r[i][s] && (link_entry_r[i][s] == load_entry) &&
              (link_size_r[i][s] == load_size) && !started_r[i]) begin
            started_nxt[i] = 1'b1;
            start_time_nxt[i] = i_time;
          end
        end
      end
    end

    if (select_valid_r && (job_load || !job_valid_r)) begin
      select_valid_nxt = 1'b0;
    end

    if (!select_valid_r && !job_valid_r && (|dispatch_request) && !i_dispatch_hold) begin
      select_valid_nxt = 1'b1;
      select_entry_nxt = dispatch_index;
      select_size_nxt  = !eligible[dispatch_index][0];
    end

    // Outcome acceptance: merge into every candidate answered by the decode
    if (outcome_accept && outcome_live) begin
      state_nxt[outcome_entry][outcome_tag.size_index] = DEC_DONE;
      in_flight_nxt[outcome_tag.slot_ctx] = in_flight_nxt[outcome_tag.slot_ctx] - 1'b1;
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        for (int s = 0; s < DEC_SIZES; s++) begin
          if (busy_r[i] && pending_r[i][s] && (link_entry_r[i][s] == outcome_entry) &&
              (link_size_r[i][s] == outcome_tag.size_index)) begin
            candidate_ok = 1'b0;
            for (int k = 0; k < RNTI_SLOTS; k++) begin
              if ((3'(k) < rnti_count_r[i]) && i_outcome.ok_mask[map_r[i][s][k]]) begin
                candidate_ok = 1'b1;
              end
            end
            pending_nxt[i][s] = 1'b0;
            if ((i_outcome.status == OUTCOME_OK) && candidate_ok) begin
              merge_nxt[i][s] = 1'b1;
              any_merge = 1'b1;
            end
          end
        end
      end
      if (any_merge) begin
        held_valid_nxt = 1'b1;
        held_nxt = i_outcome;
        held_rnti_nxt = dec_rnti_r[outcome_entry][outcome_tag.size_index];
        held_a_nxt = a_r[outcome_entry][outcome_tag.size_index];
      end
    end

    // Merge offer
    if (merge_valid_r && i_merge_grant) begin
      merge_nxt[merge_entry_r][merge_size_r] = 1'b0;
      ok_seen_nxt[merge_entry_r] = 1'b1;
      merge_valid_nxt = 1'b0;
    end

    if (!merge_valid_r && (|merge_request)) begin
      merge_valid_nxt = 1'b1;
      merge_entry_nxt = first_index(merge_request);
      merge_size_nxt  = !merge_r[first_index(merge_request)][0];
    end

    if (held_valid_r && !(|merge_nxt)) begin
      held_valid_nxt = 1'b0;
    end

    // Deadline expiry: drop pending decodes, clear running marks, cut waiting candidates
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if (busy_r[i] && i_expire[ctx_r[i]]) begin
        if (|pending_nxt[i]) cut_nxt[i] = 1'b1;
        pending_nxt[i] = '0;
        for (int s = 0; s < DEC_SIZES; s++) begin
          if (own_r[i][s] && (state_nxt[i][s] != DEC_IDLE)) state_nxt[i][s] = DEC_DONE;
        end
      end
    end

    // Abort: nothing of the context is in flight any more
    for (int c = 0; c < SLOT_CONTEXTS; c++) begin
      if (i_abort_fire[c]) in_flight_nxt[c] = '0;
    end

    // Completion offer, then the record waits in the writer until its hand-off
    if (i_free_valid) begin
      waiting_nxt[INDEX_W'(i_free_entry)] = 1'b0;
    end

    if (complete_valid_r && i_complete_grant) begin
      busy_nxt[complete_entry_r] = 1'b0;
      waiting_nxt[complete_entry_r] = 1'b1;
      gen_nxt[complete_entry_r] = gen_r[complete_entry_r] + 1'b1;
      own_nxt[complete_entry_r] = '0;
      for (int s = 0; s < DEC_SIZES; s++) begin
        state_nxt[complete_entry_r][s] = DEC_IDLE;
      end
      complete_valid_nxt = 1'b0;
    end

    if (!complete_valid_r && (|complete_request)) begin
      complete_valid_nxt = 1'b1;
      complete_entry_nxt = first_index(complete_request);
    end

    // Commit into the lowest free entry
    if (i_commit) begin
      busy_nxt[commit_entry] = 1'b1;
      ctx_nxt[commit_entry] = dedup_candidate.slot_ctx;
      geometry_nxt[commit_entry] = dedup_candidate.geometry;
      a_nxt[commit_entry] = dedup_candidate.a;
      rnti_count_nxt[commit_entry] = dedup_candidate.rnti_count;
      cut_nxt[commit_entry] = 1'b0;
      ok_seen_nxt[commit_entry] = 1'b0;
      started_nxt[commit_entry] = 1'b0;
      ready_nxt[commit_entry] = '0;
      merge_nxt[commit_entry] = '0;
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
      pending_r        <= '0;
      merge_r          <= '0;
      ready_r          <= '0;
      query_above_r    <= {{(QUERIES - 1) {1'b1}}, 1'b0};
      range_valid_r    <= 1'b0;
      pick_valid_r     <= 1'b0;
      answer_valid_r   <= 1'b0;
      select_valid_r   <= 1'b0;
      job_valid_r      <= 1'b0;
      in_flight_r      <= '0;
      held_valid_r     <= 1'b0;
      merge_valid_r    <= 1'b0;
      complete_valid_r <= 1'b0;
      older_r          <= '0;
      cut_r            <= '0;
      ok_seen_r        <= '0;
      started_r        <= '0;
    end else begin
      busy_r           <= busy_nxt;
      waiting_r        <= waiting_nxt;
      free_index_r     <= first_index(free_vector);
      used_r           <= used_nxt;
      gen_r            <= gen_nxt;
      own_r            <= own_nxt;
      state_r          <= state_nxt;
      pending_r        <= pending_nxt;
      merge_r          <= merge_nxt;
      ready_r          <= ready_nxt;
      query_above_r    <= query_above_nxt;
      range_valid_r    <= range_valid_nxt;
      pick_valid_r     <= pick_valid_nxt;
      answer_valid_r   <= range_valid_r;
      select_valid_r   <= select_valid_nxt;
      job_valid_r      <= job_valid_nxt;
      in_flight_r      <= in_flight_nxt;
      held_valid_r     <= held_valid_nxt;
      merge_valid_r    <= merge_valid_nxt;
      complete_valid_r <= complete_valid_nxt;
      older_r          <= older_nxt;
      cut_r            <= cut_nxt;
      ok_seen_r        <= ok_seen_nxt;
      started_r        <= started_nxt;
    end
  end

  // Registers without reset: data qualified by the state above
  always_ff @(posedge i_clk) begin
    ctx_r            <= ctx_nxt;
    geometry_r       <= geometry_nxt;
    a_r              <= a_nxt;
    rnti_count_r     <= rnti_count_nxt;
    dec_rnti_r       <= dec_rnti_nxt;
    dec_valid_r      <= dec_valid_nxt;
    link_entry_r     <= link_entry_nxt;
    link_size_r      <= link_size_nxt;
    map_r            <= map_nxt;
    start_time_r     <= start_time_nxt;
    pick_r           <= pick_nxt;
    range_base_r     <= range_base_nxt;
    range_count_r    <= range_count_nxt;
    range_tag_r      <= range_tag_nxt;
    range_query_r    <= range_query_nxt;
    range_gen_r      <= range_gen_nxt;
    answer_query_r   <= range_query_r;
    answer_gen_r     <= range_gen_r;
    select_entry_r   <= select_entry_nxt;
    select_size_r    <= select_size_nxt;
    job_r            <= job_nxt;
    held_r           <= held_nxt;
    held_rnti_r      <= held_rnti_nxt;
    held_a_r         <= held_a_nxt;
    merge_entry_r    <= merge_entry_nxt;
    merge_size_r     <= merge_size_nxt;
    complete_entry_r <= complete_entry_nxt;
  end

  // A decode counts as started once gather takes it, because a job whose slot
  // expires in the job register never runs. Registered to keep gather's ready
  // off the path to the host's counters.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      job_taken_r <= 1'b0;
    end else begin
      job_taken_r <= job_valid_r && i_job_ready;
    end
  end

  assign o_decode_started = job_taken_r;

  // Outputs
  assign o_range_valid = range_valid_r;
  assign o_range_base = range_base_r;
  assign o_range_count = range_count_r;
  assign o_range_tag = range_tag_r;
  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  assign o_outcome_ready = !held_valid_r && !i_clear;

  // Merge command for one candidate: lowest RNTI slot of the candidate that passed
  always_comb begin
    logic found;
    o_merge = '0;
    o_merge.op = STAGE_MERGE;
    o_merge.entry = ENTRY_W'(merge_entry_r);
    o_merge.slot_ctx = ctx_r[merge_entry_r];
    o_merge.status = STATUS_OK;
    o_merge.a = held_a_r;
    o_merge.metric = held_r.metric;
    o_merge.payload = held_r.payload;
    o_merge.size_index = merge_size_r;
    found = 1'b0;
    for (int k = 0; k < RNTI_SLOTS; k++) begin
      logic [RNTI_SLOT_W-1:0] slot;
      slot = map_r[merge_entry_r][merge_size_r][k];
      if (!found && (3'(k) < rnti_count_r[merge_entry_r]) && held_r.ok_mask[slot]) begin
        found = 1'b1;
        o_merge.rnti_slot = RNTI_SLOT_W'(k);
        o_merge.rnti = held_rnti_r[slot];
      end
    end
  end

  assign o_merge_valid = merge_valid_r;

  // Complete command
  always_comb begin
    o_complete = '0;
    o_complete.op = STAGE_COMPLETE;
    o_complete.entry = ENTRY_W'(complete_entry_r);
    o_complete.slot_ctx = ctx_r[complete_entry_r];
    o_complete.counted = 1'b1;
    o_complete.rule = cut_r[complete_entry_r] ? RULE_LATE_UNLESS_OK : RULE_BEST;
    o_complete.started = complete_started_r;
    o_complete.start_time = complete_start_r;
  end

  assign o_complete_valid = complete_offer_r;

  // Start time of the offered record: fetch it one cycle, then offer. It is
  // fetched one lower because the writer subtracts it from a registered time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      complete_fetch_r <= 1'b0;
      complete_offer_r <= 1'b0;
    end else if (complete_offer_r) begin
      complete_offer_r <= !i_complete_grant;
    end else begin
      complete_fetch_r <= complete_valid_r && !complete_fetch_r;
      complete_offer_r <= complete_fetch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete_valid_r && !complete_fetch_r && !complete_offer_r) begin
      complete_started_r <= started_r[complete_entry_r];
      complete_start_r   <= start_time_r[complete_entry_r] - 1'b1;
    end
  end

  assign o_complete_late = cut_r[complete_entry_r] && !ok_seen_r[complete_entry_r];

  // Assertions
`ifndef SYNTHESIS
  logic [TABLE_ENTRIES-1:0] record_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      record_due_r <= '0;
    end else begin
      if (complete_valid_r && i_complete_grant) record_due_r[complete_entry_r] <= 1'b0;
      if (i_commit) record_due_r[free_index_r] <= 1'b1;
    end
  end

  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (complete_valid_r && i_complete_grant) |-> record_due_r[complete_entry_r])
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

  a_dispatch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      job_load |-> ready_r[select_entry_r][0] &&
                   (ready_r[select_entry_r][1] || !geometry_r[select_entry_r].link_en))
  else $error("rsl_seq_table: dispatch of a decode whose units are not ready");

  a_in_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      in_flight_total <= (IN_FLIGHT_W + 1)'(IN_FLIGHT_MAX))
  else $error("rsl_seq_table: more than three decodes in flight");

  a_commit_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_commit |-> !o_full)
  else $error("rsl_seq_table: commit into a full table");

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (o_job_valid && !i_job_ready && !i_expire[o_job.tag.slot_ctx]) |=> (o_job_valid && $stable(
      o_job
  )))
  else $error("rsl_seq_table: job changed while waiting");

  a_merge_into_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (merge_valid_r && i_merge_grant) |-> busy_r[merge_entry_r])
  else $error("rsl_seq_table: merge into a free entry");

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (complete_valid_r && i_complete_grant) |-> busy_r[complete_entry_r])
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
