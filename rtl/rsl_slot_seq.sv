// Slot sequencer: admission, slot contexts, deadlines and the staging channel
//
// We look at the head descriptor without taking it, check it, and pop it
// only once its admission is certain, so a descriptor that cannot be admitted
// stays in the ring. Candidates go into rsl_seq_table, which deduplicates, dispatches
// and merges outcomes. Every record-related command leaves on one staging
// channel to the result writer in a fixed priority (merge, complete,
// slot_done, admission), which keeps each slot's slot_done behind its records.
// Entries and regions are given back only when the writer hands their record
// to the host. No output port follows an input port in the same cycle.
module rsl_slot_seq
  import rsl_seq_pkg::*;
#(
    parameter int TABLE_ENTRIES = rsl_pkg::TABLE_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    // Descriptors and ring state from the host
    input logic i_desc_valid,
    output logic o_desc_ready,
    input logic [rsl_pkg::DESC_W-1:0] i_desc,
    input logic [rsl_pkg::RING_INDEX_W-1:0] i_desc_index,
    input logic i_job_halted,
    input logic i_early_term,
    input logic i_fast_nodes,
    input logic i_adaptive_list,
    input logic [rsl_pkg::REGIONS-1:0][rsl_pkg::UNIT_W-1:0] i_region_base,
    input logic [rsl_pkg::REGIONS-1:0][rsl_pkg::UNIT_W-1:0] i_region_count,
    // Gather
    output logic o_claim_valid,
    output logic [rsl_pkg::REGIONS-1:0] o_claim_regions,
    output logic [rsl_pkg::SLOT_TAG_W-1:0] o_claim_tag,
    output logic o_release_valid,
    output logic [rsl_pkg::REGIONS-1:0] o_release_regions,
    output logic o_range_valid,
    output logic [rsl_pkg::UNIT_W-1:0] o_range_base,
    output logic [rsl_pkg::AL_W-1:0] o_range_count,
    output logic [rsl_pkg::SLOT_TAG_W-1:0] o_range_tag,
    input logic i_range_ok,
    output logic o_job_valid,
    input logic i_job_ready,
    output rsl_pkg::dec_job_t o_job,
    // Abort to gather and core
    output logic o_abort_valid,
    output logic o_abort_slot_ctx,
    input logic i_abort_busy,
    // Decoder core outcomes
    input logic i_outcome_valid,
    output logic o_outcome_ready,
    input rsl_pkg::dec_outcome_t i_outcome,
    // Reports of history passes from rate recovery
    input logic i_hist_report_valid,
    input rsl_pkg::dec_tag_t i_hist_report_tag,
    input rsl_pkg::hist_report_t i_hist_report,
    // Result writer
    output logic o_stage_valid,
    input logic i_stage_ready,
    output stage_cmd_t o_stage,
    input logic i_handoff_valid,
    input handoff_t i_handoff,
    input logic i_direct_room,
    // UCI encoder
    output logic o_uci_valid,
    input logic i_uci_ready,
    output uci_job_t o_uci,
    // Counters and status
    output logic o_count_decode,
    output logic o_count_shared,
    output logic o_count_late,
    output logic o_bad_desc,
    output logic [rsl_pkg::ENTRY_W:0] o_entries_used,
    output logic [1:0] o_open_slots,
    output logic o_busy,
    output logic [TIME_W-1:0] o_time
);

  import rsl_pkg::*;

  localparam int UCI_COUNT_W = $clog2(TABLE_ENTRIES + 1);

  typedef enum logic [2:0] {
    ADMIT_IDLE,
    ADMIT_CHECK,
    ADMIT_DECIDE,
    ADMIT_DEDUP,
    ADMIT_COMMIT
  } admit_state_e;

  logic                                                   clear_r;
  admit_state_e                                           admit_state_r;
  admit_state_e                                           admit_state_nxt;
  logic             [       DESC_W-1:0]                   desc_r;
  logic             [ RING_INDEX_W-1:0]                   desc_index_r;
  action_e                                                action_r;
  logic                                                   record_counted_r;
  candidate_t                                             candidate_r;

  // Slot contexts
  logic             [SLOT_CONTEXTS-1:0]                   open_r;
  logic             [SLOT_CONTEXTS-1:0]                   open_nxt;
  logic             [SLOT_CONTEXTS-1:0]                   closed_r;
  logic             [SLOT_CONTEXTS-1:0]                   closed_nxt;
  logic             [SLOT_CONTEXTS-1:0]                   done_sent_r;
  logic             [SLOT_CONTEXTS-1:0]                   done_sent_nxt;
  logic             [SLOT_CONTEXTS-1:0]                   expired_r;
  logic             [SLOT_CONTEXTS-1:0]                   expired_nxt;
  logic             [SLOT_CONTEXTS-1:0][  DEADLINE_W-1:0] deadline_r;
  logic             [SLOT_CONTEXTS-1:0][  DEADLINE_W-1:0] deadline_nxt;
  logic             [SLOT_CONTEXTS-1:0][     REGIONS-1:0] regions_r;
  logic             [SLOT_CONTEXTS-1:0][     REGIONS-1:0] regions_nxt;
  logic             [SLOT_CONTEXTS-1:0][      SLOT_W-1:0] slot_r;
  logic             [SLOT_CONTEXTS-1:0][      SLOT_W-1:0] slot_nxt;
  logic             [SLOT_CONTEXTS-1:0][RING_INDEX_W-1:0] close_index_r;
  logic             [SLOT_CONTEXTS-1:0][RING_INDEX_W-1:0] close_index_nxt;
  logic             [SLOT_CONTEXTS-1:0][       TAG_W-1:0] close_tag_r;
  logic             [SLOT_CONTEXTS-1:0][       TAG_W-1:0] close_tag_nxt;
  logic             [SLOT_CONTEXTS-1:0]                   fast_nodes_r;
  logic             [SLOT_CONTEXTS-1:0]                   fast_nodes_nxt;
  logic             [SLOT_CONTEXTS-1:0]                   adaptive_list_r;
  logic             [SLOT_CONTEXTS-1:0]                   adaptive_list_nxt;
  logic             [SLOT_CONTEXTS-1:0][  SLOT_TAG_W-1:0] slot_tag;
  logic                                                   current_valid_r;
  logic                                                   current_valid_nxt;
  logic                                                   current_r;
  logic                                                   current_nxt;
  logic             [SLOT_CONTEXTS-1:0]                   expire_now;
  logic             [SLOT_CONTEXTS-1:0]                   deadline_hold;
  logic             [SLOT_CONTEXTS-1:0]                   slot_eligible_r;
  logic             [SLOT_CONTEXTS-1:0]                   slot_eligible_nxt;

  // Aborts
  logic             [SLOT_CONTEXTS-1:0]                   abort_request_r;
  logic             [SLOT_CONTEXTS-1:0]                   abort_request_nxt;
  logic                                                   abort_wait_r;
  logic                                                   abort_wait_nxt;
  logic                                                   abort_ctx_r;
  logic                                                   abort_ctx_nxt;
  logic             [SLOT_CONTEXTS-1:0]                   abort_fire;

  // Time, UCI queue, blocked reader
  logic             [       TIME_W-1:0]                   time_r;
  logic             [  UCI_COUNT_W-1:0]                   uci_count_r;
  logic             [  UCI_COUNT_W-1:0]                   uci_count_nxt;
  logic                                                   blocked_r;
  logic                                                   blocked_nxt;
  logic             [        ENTRY_W:0]                   entries_used_r;

  // Outcome register
  logic                                                   outcome_valid_r;
  rsl_pkg::dec_outcome_t                                  outcome_r;
  logic                                                   table_outcome_ready;
  logic             [SLOT_CONTEXTS-1:0]                   outcome_waiting_r;

  // Table interface
  logic                                                   dedup_start;
  logic                                                   dedup_done;
  logic                                                   commit;
  logic                                                   commit_shared;
  logic                                                   table_full;
  logic             [      ENTRY_W-1:0]                   free_entry;
  logic             [        ENTRY_W:0]                   table_used;
  logic             [SLOT_CONTEXTS-1:0]                   slot_busy;
  logic                                                   merge_valid;
  stage_cmd_t                                             merge_cmd;
  logic                                                   merge_grant;
  logic                                                   complete_valid;
  stage_cmd_t                                             complete_cmd;
  stage_cmd_t                                             complete_stage;
  logic                                                   complete_late;
  logic                                                   complete_grant;
  logic                                                   dispatch_hold;
  logic                                                   decode_started;

  // Staging channel
  logic                                                   stage_valid_r;
  stage_cmd_t                                             stage_r;
  logic                                                   stage_load;
  logic             [SLOT_CONTEXTS-1:0]                   slot_done_request;
  logic                                                   slot_done_grant;
  logic                                                   slot_done_ctx;
  stage_cmd_t                                             slot_done_cmd;
  logic                                                   admit_offer;
  stage_cmd_t                                             admit_cmd;
  logic                                                   admit_grant;
  logic                                                   admit_take;
  logic                                                   desc_pop;
  logic                                                   desc_ready_r;

  // Hand-off register
  logic                                                   handoff_valid_r;
  handoff_t                                               handoff_r;
  logic                                                   handoff_ends_slot;

  // Counter pulses
  logic                                                   count_shared_r;
  logic                                                   count_late_r;
  logic                                                   bad_desc_r;

  // UCI queue
  logic                                                   uci_push;
  logic                                                   uci_in_ready;
  logic                                                   uci_pop;
  uci_job_t                                               uci_job_in;

  // Descriptor views, each kind reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  slot_open_desc_t                                        open_desc;
  slot_close_desc_t                                       close_desc;
  uci_desc_t                                              uci_desc;
  pbch_desc_t                                             pbch_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  hist_job_t                                              commit_hist;
  logic                                                   entry_room;
  logic             [SLOT_CONTEXTS-1:0]                   context_reusable;
  logic                                                   open_possible;
  logic                                                   open_take;
  logic                                                   open_ctx;
  logic                                                   implicit_close;

  // Soft-reset clear, registered as in every unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_r <= 1'b0;
    else clear_r <= i_clear;
  end

  // Hand-off from the writer. Every effect of it (the slot context freed, the
  // release to gather, the table entry freed) is applied from this register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) handoff_valid_r <= 1'b0;
    else handoff_valid_r <= i_handoff_valid;
  end

  always_ff @(posedge i_clk) handoff_r <= i_handoff;

  assign handoff_ends_slot = handoff_valid_r && handoff_r.ends_slot;

  assign open_desc  = slot_open_desc_t'(desc_r);
  assign close_desc = slot_close_desc_t'(desc_r);
  assign uci_desc   = uci_desc_t'(desc_r);
  assign pbch_desc  = pbch_desc_t'(desc_r);

  // History request of a pbch, taken from the held descriptor at commit
  always_comb begin
    commit_hist = '0;
    if (pbch_desc.kind == DESC_PBCH) begin
      commit_hist.sfn_check = pbch_desc.sfn_check;
      commit_hist.sfn_bits = pbch_desc.sfn_bits;
      commit_hist.request.keep = pbch_desc.keep;
      commit_hist.request.keep_entry = pbch_desc.keep_entry;
      commit_hist.request.keep_tag = pbch_desc.keep_tag;
      commit_hist.request.combine_mask = pbch_desc.combine_mask;
      commit_hist.request.diff_tag = pbch_desc.diff_tag;
      commit_hist.request.diff_word = pbch_desc.diff_word;
    end
  end

  for (genvar c = 0; c < SLOT_CONTEXTS; c++) begin : g_slot_tag
    assign slot_tag[c] = slot_r[c][SLOT_TAG_W-1:0];
  end

  // Deadline counters and expiry. A new slot's counter holds in the cycle of
  // the host's handshake, one after the take, so the slot still expires D + 1
  // cycles after the handshake.
  always_comb begin
    for (int c = 0; c < SLOT_CONTEXTS; c++) begin
      deadline_hold[c] = desc_ready_r && (action_r == ACTION_OPEN) && (current_r == 1'(c));
      expire_now[c] = open_r[c] && !expired_r[c] && (deadline_r[c] == '0) && !deadline_hold[c];
      slot_eligible_nxt[c] = closed_r[c] || blocked_r || i_job_halted;
    end
  end

  // Slot context reuse waits for its abort and any outcome of it in the
  // outcome register or held at the core's port since the cycle before. The
  // port is looked at through a register to keep the engine off the claim
  // path. An outcome first offered in the reuse cycle cannot be of a free
  // context (a_no_outcome_at_reuse).
  always_comb begin
    for (int c = 0; c < SLOT_CONTEXTS; c++) begin
      context_reusable[c] = !open_r[c] && !abort_request_r[c] &&
          !(abort_wait_r && (abort_ctx_r == 1'(c))) &&
          !outcome_waiting_r[c] &&
          !(outcome_valid_r && (outcome_r.tag.slot_ctx == 1'(c)));
    end
    open_ctx = !context_reusable[0];
    open_possible = (|context_reusable) &&
        !(open_r[0] && (|(regions_r[0] & open_desc.region_mask))) &&
        !(open_r[1] && (|(regions_r[1] & open_desc.region_mask)));
  end

  assign entry_room = ((ENTRY_W + 1)'(table_used) + (ENTRY_W + 1)'(uci_count_r)) <
      (ENTRY_W + 1)'(TABLE_ENTRIES);

  // Abort: one context at a time. The table drops a job of the context from
  // its job register at expiry, so none is left behind the abort.
  always_comb begin
    abort_fire = '0;
    for (int c = SLOT_CONTEXTS - 1; c >= 0; c--) begin
      if (abort_request_r[c] && !abort_wait_r) begin
        abort_fire = '0;
        abort_fire[c] = 1'b1;
      end
    end
  end

  assign o_abort_valid = (|abort_fire) && !clear_r;
  assign o_abort_slot_ctx = abort_fire[1];

  // Checks of the head descriptor
  rsl_seq_check u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear_r),
      .i_check         (admit_state_r == ADMIT_CHECK),
      .i_desc          (desc_r),
      .i_current_valid (current_valid_r),
      .i_current       (current_r),
      .i_regions       (regions_r),
      .i_region_count  (i_region_count),
      .o_action        (action_r),
      .o_record_counted(record_counted_r),
      .o_candidate     (candidate_r)
  );

  // Command offered by admission
  always_comb begin
    admit_offer = 1'b0;
    admit_cmd = '0;
    admit_cmd.tag = open_desc.tag;
    admit_cmd.ring_index = desc_index_r;
    admit_cmd.slot_ctx = current_r;
    admit_cmd.slot = record_counted_r ? slot_r[current_r] : '0;
    admit_cmd.fast_nodes = record_counted_r && fast_nodes_r[current_r];
    admit_cmd.adaptive_list = record_counted_r && adaptive_list_r[current_r];
    admit_cmd.counted = record_counted_r;
    admit_cmd.entry = free_entry;
    admit_cmd.rnti = candidate_r.rnti[0];
    admit_cmd.a = candidate_r.a[0];

    if ((admit_state_r == ADMIT_DECIDE) && entry_room && i_direct_room) begin
      if (action_r == ACTION_RECORD) begin
        admit_offer = 1'b1;
        admit_cmd.op = STAGE_RECORD;
        admit_cmd.status = STATUS_ERROR;
      end else if (action_r == ACTION_UCI_ERROR) begin
        admit_offer = 1'b1;
        admit_cmd.op = STAGE_UCI_ERROR;
        admit_cmd.status = STATUS_ERROR;
        admit_cmd.slot = '0;
        admit_cmd.fast_nodes = 1'b0;
        admit_cmd.adaptive_list = 1'b0;
        admit_cmd.counted = 1'b0;
      end
    end

    if (admit_state_r == ADMIT_COMMIT) begin
      admit_offer = 1'b1;
      if (expired_r[current_r] || expire_now[current_r]) begin
        admit_cmd.op = STAGE_RECORD;
        admit_cmd.status = STATUS_LATE;
      end else begin
        admit_cmd.op = STAGE_OPEN;
        admit_cmd.status = STATUS_OK;
      end
    end
  end

  // Staging channel: merge, complete, slot_done, admission
  always_comb begin
    slot_done_request = '0;
    for (int c = 0; c < SLOT_CONTEXTS; c++) begin
      slot_done_request[c] = open_r[c] && closed_r[c] && !done_sent_r[c] && !slot_busy[c] &&
          !expire_now[c] && !abort_request_r[c];
    end
    slot_done_ctx = !slot_done_request[0];
    slot_done_cmd = '0;
    slot_done_cmd.op = STAGE_SLOT_DONE;
    slot_done_cmd.slot_ctx = slot_done_ctx;
    slot_done_cmd.slot = slot_r[slot_done_ctx];
    slot_done_cmd.fast_nodes = fast_nodes_r[slot_done_ctx];
    slot_done_cmd.adaptive_list = adaptive_list_r[slot_done_ctx];
    slot_done_cmd.ring_index = close_index_r[slot_done_ctx];
    slot_done_cmd.tag = close_tag_r[slot_done_ctx];
    slot_done_cmd.status = STATUS_OK;
    slot_done_cmd.counted = 1'b1;
  end

  // Every record of a slot carries the modes latched at its slot_open
  always_comb begin
    complete_stage = complete_cmd;
    complete_stage.fast_nodes = fast_nodes_r[complete_cmd.slot_ctx];
    complete_stage.adaptive_list = adaptive_list_r[complete_cmd.slot_ctx];
  end

  assign stage_load = !stage_valid_r || i_stage_ready;
  assign merge_grant = stage_load && merge_valid;
  assign complete_grant = stage_load && !merge_valid && complete_valid;
  assign slot_done_grant = stage_load && !merge_valid && !complete_valid && (|slot_done_request);
  assign admit_grant = stage_load && !merge_valid && !complete_valid && !(|slot_done_request) &&
      admit_offer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      stage_valid_r <= 1'b0;
    end else if (stage_load) begin
      stage_valid_r <= merge_valid || complete_valid || (|slot_done_request) || admit_offer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_grant) begin
      stage_r <= merge_cmd;
    end else if (complete_grant) begin
      stage_r <= complete_stage;
    end else if (slot_done_grant) begin
      stage_r <= slot_done_cmd;
    end else if (admit_grant) begin
      stage_r <= admit_cmd;
    end
  end

  assign o_stage_valid = stage_valid_r && !clear_r;
  assign o_stage = stage_r;

  // Admission steps
  assign dedup_start = (admit_state_r == ADMIT_DECIDE) && (action_r == ACTION_DECODE) &&
      entry_room && !table_full;
  assign commit = admit_grant && (admit_state_r == ADMIT_COMMIT) && (admit_cmd.op == STAGE_OPEN);
  assign uci_push = (admit_state_r == ADMIT_DECIDE) && (action_r == ACTION_UCI) && entry_room &&
      uci_in_ready;

  // A candidate with decodes is popped when deduplication starts, because
  // nothing stops its commit from then on. The host then shows the next
  // descriptor by the commit, which captures it. Every other descriptor is
  // popped in the cycle after its take.
  always_comb begin
    admit_state_nxt = admit_state_r;
    admit_take = 1'b0;
    desc_pop = 1'b0;
    blocked_nxt = 1'b0;
    case (admit_state_r)
      // The host pops a descriptor in the cycle after desc_pop, while
      // desc_ready_r is high, so that cycle still shows it and is skipped.
      ADMIT_IDLE: begin
        if (i_desc_valid && !desc_ready_r) admit_state_nxt = ADMIT_CHECK;
      end
      ADMIT_CHECK: admit_state_nxt = ADMIT_DECIDE;
      ADMIT_DECIDE: begin
        case (action_r)
          ACTION_OPEN: begin
            admit_take  = open_possible;
            blocked_nxt = !open_possible;
          end
          ACTION_CLOSE: admit_take = 1'b1;
          ACTION_DECODE: begin
            blocked_nxt = !(entry_room && !table_full);
            if (dedup_start) admit_state_nxt = ADMIT_DEDUP;
          end
          ACTION_UCI: begin
            admit_take  = uci_push;
            blocked_nxt = !entry_room;
          end
          default: begin
            admit_take  = admit_grant;
            blocked_nxt = !entry_room;
          end
        endcase
        if (admit_take) admit_state_nxt = ADMIT_IDLE;
        desc_pop = admit_take || dedup_start;
      end
      ADMIT_DEDUP: begin
        if (dedup_done) admit_state_nxt = ADMIT_COMMIT;
      end
      ADMIT_COMMIT: begin
        admit_take = admit_grant;
        if (admit_grant) admit_state_nxt = i_desc_valid ? ADMIT_CHECK : ADMIT_IDLE;
      end
      default: admit_state_nxt = ADMIT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) desc_ready_r <= 1'b0;
    else desc_ready_r <= desc_pop;
  end

  assign o_desc_ready = desc_ready_r && !clear_r;

  // The same as admit_take of a slot_open, formed apart so that the region
  // claim does not depend on the staging grant and the writer's room
  assign open_take = (admit_state_r == ADMIT_DECIDE) && (action_r == ACTION_OPEN) && open_possible;

  // A slot_open over a current slot closes that slot in its first decide cycle,
  // whether or not the open is taken then. The open may wait for the regions of
  // that very slot, which are freed only after its slot_done.
  assign implicit_close = (admit_state_r == ADMIT_DECIDE) && (action_r == ACTION_OPEN) &&
      current_valid_r;
  assign dispatch_hold = (admit_state_r == ADMIT_DEDUP) || (admit_state_r == ADMIT_COMMIT) ||
      dedup_start;

  // Slot contexts
  always_comb begin
    open_nxt = open_r;
    closed_nxt = closed_r;
    done_sent_nxt = done_sent_r;
    expired_nxt = expired_r;
    deadline_nxt = deadline_r;
    regions_nxt = regions_r;
    slot_nxt = slot_r;
    close_index_nxt = close_index_r;
    close_tag_nxt = close_tag_r;
    fast_nodes_nxt = fast_nodes_r;
    adaptive_list_nxt = adaptive_list_r;
    current_valid_nxt = current_valid_r;
    current_nxt = current_r;
    abort_request_nxt = abort_request_r;
    abort_wait_nxt = abort_wait_r;
    abort_ctx_nxt = abort_ctx_r;
    o_claim_valid = 1'b0;
    o_release_valid = 1'b0;
    o_release_regions = regions_r[handoff_r.slot_ctx];

    for (int c = 0; c < SLOT_CONTEXTS; c++) begin
      if (open_r[c] && !expired_r[c] && !done_sent_r[c] && (deadline_r[c] != '0) &&
          !deadline_hold[c]) begin
        deadline_nxt[c] = deadline_r[c] - 1'b1;
      end
      if (expire_now[c]) begin
        expired_nxt[c] = 1'b1;
        abort_request_nxt[c] = 1'b1;
      end
      if (abort_fire[c]) begin
        abort_request_nxt[c] = 1'b0;
        abort_wait_nxt = 1'b1;
        abort_ctx_nxt = 1'(c);
      end
    end

    if (abort_wait_r && !i_abort_busy) begin
      abort_wait_nxt = 1'b0;
    end

    // The tag sits in the same bits of slot_open and slot_close
    if (((admit_take && (action_r == ACTION_CLOSE)) || implicit_close) && current_valid_r) begin
      closed_nxt[current_r] = 1'b1;
      close_index_nxt[current_r] = desc_index_r;
      close_tag_nxt[current_r] = close_desc.tag;
      current_valid_nxt = 1'b0;
    end

    if (open_take) begin
      open_nxt[open_ctx] = 1'b1;
      closed_nxt[open_ctx] = 1'b0;
      done_sent_nxt[open_ctx] = 1'b0;
      expired_nxt[open_ctx] = 1'b0;
      deadline_nxt[open_ctx] = open_desc.deadline;
      regions_nxt[open_ctx] = open_desc.region_mask;
      slot_nxt[open_ctx] = open_desc.slot;
      // The descriptor's modes win over CTRL when it gives them
      if (open_desc.mode_valid) begin
        fast_nodes_nxt[open_ctx]    = open_desc.fast_nodes;
        adaptive_list_nxt[open_ctx] = open_desc.adaptive_list;
      end else begin
        fast_nodes_nxt[open_ctx]    = i_fast_nodes;
        adaptive_list_nxt[open_ctx] = i_adaptive_list;
      end
      current_valid_nxt = 1'b1;
      current_nxt = open_ctx;
      o_claim_valid = !clear_r;
    end

    // The context stays open, holding its regions, until its slot_done is written
    if (slot_done_grant) begin
      done_sent_nxt[slot_done_ctx] = 1'b1;
    end

    // The release leaves while the context is still open, so a claim of its
    // regions comes one cycle after gather has seen the release at the earliest
    if (handoff_ends_slot) begin
      open_nxt[handoff_r.slot_ctx] = 1'b0;
      done_sent_nxt[handoff_r.slot_ctx] = 1'b0;
      o_release_valid = !clear_r;
    end
  end

  assign o_claim_regions = open_desc.region_mask;
  assign o_claim_tag = open_desc.slot[SLOT_TAG_W-1:0];

  // UCI jobs wait in the queue until the encoder takes them
  always_comb begin
    uci_job_in = '0;
    uci_job_in.tag = uci_desc.tag;
    uci_job_in.ring_index = desc_index_r;
    uci_job_in.a = uci_desc.a;
    uci_job_in.e = uci_desc.e;
    uci_job_in.address = uci_desc.address;
    uci_job_in.admit_time = time_r;
  end

  assign uci_pop = o_uci_valid && i_uci_ready;

  always_comb begin
    uci_count_nxt = uci_count_r;
    if (uci_push && !uci_pop) uci_count_nxt = uci_count_r + 1'b1;
    if (!uci_push && uci_pop) uci_count_nxt = uci_count_r - 1'b1;
  end

  rsl_seq_uci_queue #(
      .WIDTH($bits(uci_job_t)),
      .DEPTH(TABLE_ENTRIES)
  ) u_uci_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear_r),
      .i_in_valid (uci_push),
      .o_in_ready (uci_in_ready),
      .i_in_data  (uci_job_in),
      .o_out_valid(o_uci_valid),
      .i_out_ready(i_uci_ready),
      .o_out_data (o_uci)
  );

  // Candidate table
  rsl_seq_table #(
      .TABLE_ENTRIES(TABLE_ENTRIES)
  ) u_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (clear_r),
      .i_time              (time_r),
      .i_region_base       (i_region_base),
      .i_slot_tag          (slot_tag),
      .i_slot_eligible     (slot_eligible_r),
      .i_expire            (expire_now),
      .i_abort_fire        (abort_fire),
      .i_dispatch_hold     (dispatch_hold),
      .i_early_term        (i_early_term),
      .i_slot_fast_nodes   (fast_nodes_r),
      .i_slot_adaptive_list(adaptive_list_r),
      .i_dedup_start       (dedup_start),
      .i_dedup_candidate   (candidate_r),
      .i_commit_hist       (commit_hist),
      .o_dedup_done        (dedup_done),
      .i_commit            (commit),
      .o_commit_shared     (commit_shared),
      .o_full              (table_full),
      .o_free_entry        (free_entry),
      .o_used              (table_used),
      .o_slot_busy         (slot_busy),
      .o_range_valid       (o_range_valid),
      .o_range_base        (o_range_base),
      .o_range_count       (o_range_count),
      .o_range_tag         (o_range_tag),
      .i_range_ok          (i_range_ok),
      .o_job_valid         (o_job_valid),
      .i_job_ready         (i_job_ready),
      .o_job               (o_job),
      .o_decode_started    (decode_started),
      .i_outcome_valid     (outcome_valid_r),
      .o_outcome_ready     (table_outcome_ready),
      .i_outcome           (outcome_r),
      .i_hist_report_valid (i_hist_report_valid),
      .i_hist_report_tag   (i_hist_report_tag),
      .i_hist_report       (i_hist_report),
      .o_merge_valid       (merge_valid),
      .o_merge             (merge_cmd),
      .i_merge_grant       (merge_grant),
      .o_complete_valid    (complete_valid),
      .o_complete          (complete_cmd),
      .o_complete_late     (complete_late),
      .i_complete_grant    (complete_grant),
      .i_free_valid        (handoff_valid_r && handoff_r.frees_entry),
      .i_free_entry        (handoff_r.entry)
  );

  // Outcome register. The engine sends its outcome straight from its frames,
  // so the table's tag check and lookups start from this register to keep
  // the path inside one unit. It refills in the cycle the table takes it.
  assign o_outcome_ready = (!outcome_valid_r || table_outcome_ready) && !clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      outcome_valid_r <= 1'b0;
    end else if (o_outcome_ready) begin
      outcome_valid_r <= i_outcome_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_outcome_ready && i_outcome_valid) outcome_r <= i_outcome;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      outcome_waiting_r <= '0;
    end else begin
      for (int c = 0; c < SLOT_CONTEXTS; c++) begin
        outcome_waiting_r[c] <= i_outcome_valid && !o_outcome_ready &&
            (i_outcome.tag.slot_ctx == 1'(c));
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      admit_state_r   <= ADMIT_IDLE;
      open_r          <= '0;
      closed_r        <= '0;
      done_sent_r     <= '0;
      expired_r       <= '0;
      current_valid_r <= 1'b0;
      current_r       <= 1'b0;
      abort_request_r <= '0;
      abort_wait_r    <= 1'b0;
      abort_ctx_r     <= 1'b0;
      time_r          <= '0;
      uci_count_r     <= '0;
      blocked_r       <= 1'b0;
      slot_eligible_r <= '0;
      deadline_r      <= '0;
      fast_nodes_r    <= '0;
      adaptive_list_r <= '0;
    end else begin
      admit_state_r   <= admit_state_nxt;
      open_r          <= open_nxt;
      closed_r        <= closed_nxt;
      done_sent_r     <= done_sent_nxt;
      expired_r       <= expired_nxt;
      current_valid_r <= current_valid_nxt;
      current_r       <= current_nxt;
      abort_request_r <= abort_request_nxt;
      abort_wait_r    <= abort_wait_nxt;
      abort_ctx_r     <= abort_ctx_nxt;
      time_r          <= time_r + 1'b1;
      uci_count_r     <= uci_count_nxt;
      blocked_r       <= blocked_nxt;
      slot_eligible_r <= slot_eligible_nxt;
      deadline_r      <= deadline_nxt;
      fast_nodes_r    <= fast_nodes_nxt;
      adaptive_list_r <= adaptive_list_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    regions_r     <= regions_nxt;
    slot_r        <= slot_nxt;
    close_index_r <= close_index_nxt;
    close_tag_r   <= close_tag_nxt;
    if ((admit_state_r == ADMIT_IDLE) || ((admit_state_r == ADMIT_COMMIT) && admit_grant)) begin
      desc_r       <= i_desc;
      desc_index_r <= i_desc_index;
    end
  end

  // Counter pulses, one cycle after their event. The decode count comes from
  // the dispatch's own register of the job handshake.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      count_shared_r <= 1'b0;
      count_late_r   <= 1'b0;
      bad_desc_r     <= 1'b0;
    end else begin
      count_shared_r <= commit && commit_shared;
      count_late_r <= (complete_grant && complete_late) ||
          (admit_grant && (admit_cmd.op == STAGE_RECORD) && (admit_cmd.status == STATUS_LATE));
      bad_desc_r <= (admit_grant && (admit_cmd.status == STATUS_ERROR)) || implicit_close;
    end
  end

  assign o_count_decode = decode_started && !clear_r;
  assign o_count_shared = count_shared_r && !clear_r;
  assign o_count_late   = count_late_r && !clear_r;
  assign o_bad_desc     = bad_desc_r && !clear_r;

  // Status
  // Registered for the status port, admission uses the count of this cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      entries_used_r <= '0;
    end else begin
      entries_used_r <= table_used + (ENTRY_W + 1)'(uci_count_r);
    end
  end

  assign o_entries_used = entries_used_r;
  assign o_open_slots = {1'b0, open_r[0]} + {1'b0, open_r[1]};
  assign o_busy = (|open_r) || (table_used != '0) || (uci_count_r != '0) ||
      (admit_state_r != ADMIT_IDLE) || stage_valid_r || o_job_valid;
  assign o_time = time_r;

  // Assertions
`ifndef SYNTHESIS
  // The host shows the descriptor under admission until the cycle of its pop
  logic desc_shown;

  assign desc_shown = (admit_state_r == ADMIT_CHECK) || (admit_state_r == ADMIT_DECIDE) ||
      ((admit_state_r == ADMIT_DEDUP) && desc_ready_r);

  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      desc_shown && !i_desc_valid |=> clear_r)
  else $error("rsl_slot_seq: descriptor withdrawn before it was taken");

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      desc_shown && i_desc_valid |-> (i_desc == desc_r))
  else $error("rsl_slot_seq: descriptor changed while it was checked");

  // A descriptor popped when deduplication starts is committed, and the host
  // has popped it by the commit. The sampled clear in the antecedent keeps a
  // clear of one edge, which the disable sees released already, from starting
  // a check.
  a_popped_commits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      !clear_r && ((admit_state_r == ADMIT_DEDUP) || (admit_state_r == ADMIT_COMMIT)) &&
      !admit_take |=> (admit_state_r == ADMIT_DEDUP) || (admit_state_r == ADMIT_COMMIT))
  else $error("rsl_slot_seq: popped descriptor left admission without its commit");

  a_commit_after_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      (admit_state_r == ADMIT_COMMIT) |-> !desc_ready_r)
  else $error("rsl_slot_seq: commit in the cycle of its own pop");

  // A reset of one edge is seen released by the disable, so these checks
  // start only in a cycle sampled out of reset
  for (genvar c = 0; c < SLOT_CONTEXTS; c++) begin : g_reuse_checks
    a_no_outcome_at_reuse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
        !(open_nxt[c] && !open_r[c] && i_outcome_valid && (i_outcome.tag.slot_ctx == 1'(c))))
    else $error("rsl_slot_seq: slot context %0d reused while an outcome of it is offered", c);
  end

  a_open_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      open_take == (admit_take && (action_r == ACTION_OPEN)))
  else $error("rsl_slot_seq: slot_open taken apart from its admission");

  a_outcome_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      (i_rst_n && outcome_valid_r && !table_outcome_ready) |=> (outcome_valid_r && $stable(
      outcome_r
  )))
  else $error("rsl_slot_seq: outcome register changed before the table took it");

  a_stage_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      (i_rst_n && o_stage_valid && !i_stage_ready) |=> (o_stage_valid && $stable(
      o_stage
  )))
  else $error("rsl_slot_seq: staging command changed while waiting");

  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      o_entries_used <= (ENTRY_W + 1)'(TABLE_ENTRIES))
  else $error("rsl_slot_seq: more entries in use than the table holds");

  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      !(admit_take && (action_r == ACTION_OPEN) && (&open_r)))
  else $error("rsl_slot_seq: third slot opened");

  a_current_left_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      (i_rst_n && current_valid_r && (!current_valid_nxt || (current_nxt != current_r))) |=>
      closed_r[$past(
      current_r
  )])
  else $error("rsl_slot_seq: a slot stopped being current without a close");

  a_regions_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      (&open_r) |-> ((regions_r[0] & regions_r[1]) == '0))
  else $error("rsl_slot_seq: two open slots hold one region");

  a_slot_done_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      slot_done_grant |-> closed_r[slot_done_ctx] && !slot_busy[slot_done_ctx])
  else $error("rsl_slot_seq: slot_done before its records");

  a_abort_after_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      o_abort_valid |-> !(o_job_valid && (o_job.tag.slot_ctx == o_abort_slot_ctx)))
  else $error("rsl_slot_seq: abort while a job of its context waits for gather");

  a_release_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      handoff_ends_slot |-> !abort_request_r[handoff_r.slot_ctx])
  else $error("rsl_slot_seq: regions released before the abort of their slot");

  a_modes_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      (i_rst_n && !clear_r && !(admit_take && (action_r == ACTION_OPEN))) |=> $stable(
      {fast_nodes_r, adaptive_list_r}
  ))
  else $error("rsl_slot_seq: slot modes changed outside a slot_open");

  a_handoff_done_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      handoff_ends_slot |-> done_sent_r[handoff_r.slot_ctx])
  else $error("rsl_slot_seq: slot_done written for a slot that did not send one");

  a_claim_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      !(o_claim_valid && o_release_valid && (|(o_claim_regions & o_release_regions))))
  else $error("rsl_slot_seq: region claimed in the cycle of its release");
`endif

endmodule
