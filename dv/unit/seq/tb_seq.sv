// Sequencer and result writer against behavioural gather, core, encoder and host
module tb_seq #(
    parameter int TABLE = 16
);
  timeunit 1ns; timeprecision 1ps;

  import rsl_pkg::*;
  import rsl_seq_pkg::*;

  localparam int REGION_UNITS = 32;
  localparam int WATCHDOG_IDLE = 200000;
  localparam int RNTI_POOL = 6;
  localparam logic [15:0] RNTIS[RNTI_POOL] = '{
      16'h1234,
      16'hFFFF,
      16'hFFFE,
      16'h4321,
      16'h0001,
      16'h0002
  };
  localparam int SIZE_POOL = 5;
  localparam int SIZES[SIZE_POOL] = '{12, 20, 39, 57, 140};
  localparam int RING_STALL_CYCLES = 30000;
  localparam int REVERSE_LEAD = 300;
  localparam int REVERSE_GAP_MAX = 12;
  localparam int SWEEP_LIMIT = 2 * TABLE;
  // Program markers of the commit tests: late candidates until the writer's
  // intake stops, where firmware starts over after its soft reset, and the
  // start of a round once every record of the last one is out
  localparam int FILL_MARK = -1000000;
  localparam int RESUME_MARK = -1000001;
  localparam int ROUND_MARK = -1000002;
  localparam int FILL_LIMIT = 24;
  localparam int HOLD_LIMIT = 20000;
  localparam int CLEAR_ROUNDS = 4;

  // Test knobs
  string mode;
  int slots_to_run;
  int seed;
  int deadline_min;
  int deadline_span;
  int unit_delay;
  int latency_min;
  int latency_span;
  int stall_percent;
  int close_gap;
  int big_slot_percent;
  int uci_stall;
  int mode_valid_percent;
  int glitch_per_mille;
  int mode_seed = 1;
  bit plain_slots;
  bit gather_stalls;
  bit history_mode;
  bit uci_limits;
  bit commit_wait;
  bit wait_clear;
  bit clear_mode;
  bit clear_pop;
  int gather_stall_until = 0;
  int jobs_waiting_at_expiry = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  // The units act on the host's clear one cycle after it rises and falls
  bit unit_clear = 1'b0;
  int cycle = 0;
  int errors = 0;
  int last_progress = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic                                        desc_valid;
  logic                                        desc_shown;
  logic                                        desc_ready;
  logic         [      DESC_W-1:0]             desc;
  logic         [RING_INDEX_W-1:0]             desc_index;
  logic                                        job_halted;
  logic                                        fast_nodes;
  logic                                        adaptive_list;
  logic         [     REGIONS-1:0][UNIT_W-1:0] region_base;
  logic         [     REGIONS-1:0][UNIT_W-1:0] region_count;
  logic                                        claim_valid;
  logic         [     REGIONS-1:0]             claim_regions;
  logic         [  SLOT_TAG_W-1:0]             claim_tag;
  logic                                        release_valid;
  logic         [     REGIONS-1:0]             release_regions;
  logic                                        range_valid;
  logic         [      UNIT_W-1:0]             range_base;
  logic         [        AL_W-1:0]             range_count;
  logic         [  SLOT_TAG_W-1:0]             range_tag;
  logic                                        range_ok;
  logic                                        job_valid;
  logic                                        job_ready;
  dec_job_t                                    job;
  logic                                        abort_valid;
  logic                                        abort_slot_ctx;
  logic                                        abort_busy;
  logic                                        outcome_valid;
  logic                                        outcome_ready;
  dec_outcome_t                                outcome;
  logic                                        hist_report_valid;
  dec_tag_t                                    hist_report_tag;
  hist_report_t                                hist_report;
  logic                                        stage_valid;
  logic                                        stage_ready;
  stage_cmd_t                                  stage;
  logic                                        handoff_valid;
  handoff_t                                    handoff;
  logic                                        direct_room;
  logic                                        uci_valid;
  logic                                        uci_ready;
  uci_job_t                                    uci;
  logic                                        count_decode;
  logic                                        count_shared;
  logic                                        count_late;
  logic                                        bad_desc;
  logic         [       ENTRY_W:0]             entries_used;
  logic         [             1:0]             open_slots;
  logic                                        busy;
  logic         [      TIME_W-1:0]             time_now;
  logic                                        uci_done_valid;
  logic                                        uci_done_ready;
  uci_done_t                                   uci_done;
  logic                                        rec_valid;
  logic                                        rec_ready;
  logic         [      DESC_W-1:0]             rec;

  rsl_slot_seq #(
      .TABLE_ENTRIES(TABLE)
  ) u_seq (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_clear          (clear),
      .i_desc_valid     (desc_shown),
      .o_desc_ready     (desc_ready),
      .i_desc           (desc),
      .i_desc_index     (desc_index),
      .i_job_halted     (job_halted),
      .i_early_term     (1'b0),
      .i_fast_nodes     (fast_nodes),
      .i_adaptive_list  (adaptive_list),
      .i_region_base    (region_base),
      .i_region_count   (region_count),
      .o_claim_valid    (claim_valid),
      .o_claim_regions  (claim_regions),
      .o_claim_tag      (claim_tag),
      .o_release_valid  (release_valid),
      .o_release_regions(release_regions),
      .o_range_valid    (range_valid),
      .o_range_base     (range_base),
      .o_range_count    (range_count),
      .o_range_tag      (range_tag),
      .i_range_ok       (range_ok),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (job),
      .o_abort_valid    (abort_valid),
      .o_abort_slot_ctx (abort_slot_ctx),
      .i_abort_busy     (abort_busy),
      .i_outcome_valid  (outcome_valid),
      .o_outcome_ready  (outcome_ready),
      .i_outcome        (outcome),
      .i_hist_report_valid(hist_report_valid),
      .i_hist_report_tag(hist_report_tag),
      .i_hist_report    (hist_report),
      .o_stage_valid    (stage_valid),
      .i_stage_ready    (stage_ready),
      .o_stage          (stage),
      .i_handoff_valid  (handoff_valid),
      .i_handoff        (handoff),
      .i_direct_room    (direct_room),
      .o_uci_valid      (uci_valid),
      .i_uci_ready      (uci_ready),
      .o_uci            (uci),
      .o_count_decode   (count_decode),
      .o_count_shared   (count_shared),
      .o_count_late     (count_late),
      .o_bad_desc       (bad_desc),
      .o_entries_used   (entries_used),
      .o_open_slots     (open_slots),
      .o_busy           (busy),
      .o_time           (time_now)
  );

  // The host shows no descriptor while it clears
  assign desc_shown = desc_valid && !clear;

  rsl_result_writer #(
      .TABLE_ENTRIES(TABLE)
  ) u_writer (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_time          (time_now),
      .i_stage_valid   (stage_valid),
      .o_stage_ready   (stage_ready),
      .i_stage         (stage),
      .i_uci_done_valid(uci_done_valid),
      .o_uci_done_ready(uci_done_ready),
      .i_uci_done      (uci_done),
      .o_rec_valid     (rec_valid),
      .i_rec_ready     (rec_ready),
      .o_rec           (rec),
      .o_handoff_valid (handoff_valid),
      .o_handoff       (handoff),
      .o_direct_room   (direct_room)
  );

  // Firmware program
  typedef struct {
    logic [DESC_W-1:0] bits;
    int                slot_id;
  } program_t;

  program_t program_q[$];

  // Truth of the air: which (slot, geometry, A) carries a DCI, for which RNTIs
  typedef struct {
    logic [15:0]      rnti_a;
    logic [15:0]      rnti_b;
    logic [PM_W-1:0]  metric;
    logic [A_MAX-1:0] payload;
    bit               first_pass;
  } truth_t;

  truth_t truth[string];

  // Admitted descriptors and their expected answers
  typedef struct {
    int               ring;
    int               kind;
    int               slot_id;
    logic [TAG_W-1:0] tag;
    bit               counted;
    bit               error;
    bit               late_at_once;
    int               admit_cycle;
    geometry_t        geometry;
    int               sizes;
    int               a[2];
    int               rnti_count;
    logic [15:0]      rnti[4];
    int               finish_cycle[2];
    int               link_ring[2];
    int               link_size[2];
    bit               dec_pending[2];
    int               dec_count[2];
    logic [15:0]      dec_rnti[2][4];
    bit               recorded;
    bit               dropped;
    bit               history;
    bit               solo;
    hist_job_t        hist_job;
    hist_report_t     report;
    bit               reported;
  } admitted_t;

  admitted_t admitted[int];
  int entry_ring[int];

  typedef struct {
    int                 slot_number;
    logic [REGIONS-1:0] regions;
    longint             deadline;
    int                 open_cycle;
    longint             expiry_cycle;
    bit                 fast;
    bit                 adaptive;
    bit                 closed;
    int                 close_ring;
    logic [TAG_W-1:0]   close_tag;
    int                 members[$];
    int                 counts[4];
    bit                 done;
    bit                 released;
  } slot_t;

  slot_t slots[int];
  int current_slot = -1;
  int slot_of_ctx_hint[int];

  // Unit validity in the LLR buffer
  int unit_valid_cycle[LLR_UNITS];
  logic [SLOT_TAG_W-1:0] unit_tag[LLR_UNITS];

  // Core model
  typedef struct {
    dec_job_t job;
    int       slot_id;
    int       done_cycle;
    int       serial;
    int       owner_ring;
    bit       aborting;
    int       report_serial;
  } engine_job_t;

  // History pass reports waiting for the report port. A stale one carries the
  // tag of a decode that is no longer running and must be discarded.
  typedef struct {
    int           due_cycle;
    dec_tag_t     tag;
    hist_report_t report;
    int           owner_ring;
    bit           stale;
    int           serial;
  } report_t;

  report_t report_q[$];
  int report_serial = 0;
  bit report_done[int];
  int stale_reports_sent = 0;
  int pops_cancelled = 0;
  int dedup_clears = 0;
  int dedup_clear_cycle = -1;
  int next_pop_clear = 0;
  int history_errors = 0;
  int solo_refused = 0;
  int cross_waits = 0;
  int expiry_releases = 0;
  int history_records = 0;
  int history_starts = 0;
  bit cross_waited[int];

  engine_job_t engine_q[$];
  engine_job_t presented;
  bit presented_valid = 0;
  bit presented_stale = 0;
  // Outcome in the sequencer's outcome register
  engine_job_t held;
  bit held_valid = 0;
  int stale_taken = 0;
  int abort_busy_until = 0;
  int jobs_in_flight = 0;
  int job_serial = 0;
  bit job_shown = 0;
  int job_shown_cycle = 0;
  int job_owner = -1;
  int decodes_started = 0;
  int shared_count = 0;
  int late_pulses = 0;
  int bad_pulses = 0;
  int implicit_closes = 0;
  int jobs_taken = 0;
  int uci_errors = 0;
  int mode_flips = 0;
  int glitch_until = -1;
  bit base_mode = 1;
  int slot_modes[2] = '{0, 0};
  bit adaptive_base = 0;
  int adaptive_glitch_until = -1;
  int adaptive_modes[2] = '{0, 0};

  // Mode rules seen at slot_open admission, each with another slot still open
  logic [1:0] head_ctrl;
  // CTRL modes of the cycle before, in which the sequencer took the descriptor
  // that the host hands over now
  logic [1:0] take_ctrl;
  int descriptor_over_ctrl[2] = '{0, 0};
  int write_while_waiting = 0;
  int write_ignored_while_waiting = 0;
  int write_after_admission = 0;
  int first_pass_ok = 0;

  // UCI model
  typedef struct {
    uci_job_t job;
    int       done_cycle;
  } uci_pending_t;

  typedef struct {
    int        ring;
    uci_desc_t desc;
  } uci_expected_t;

  uci_pending_t uci_q[$];
  uci_expected_t uci_expected[$];
  int uci_two_admitted = 0;
  int uci_two_refused = 0;

  // Reverse arrival: per slot the candidates' geometries and unit delays in
  // admission order, and per ring when its units were answered valid
  geometry_t reverse_geometry[int][$];
  int reverse_offset[int][$];
  int seen_cycle[int];
  int seen_own[int];
  int seen_link[int];
  bit started[int][2];
  int max_seen_delay = 0;
  int order_checks = 0;
  int unseen_passes = 0;
  int second_decodes = 0;
  int crowded_until = 0;
  logic [UNIT_W-1:0] answer_base;
  logic [AL_W-1:0] answer_count;

  int status_counts[4] = '{0, 0, 0, 0};
  int decoded_early = 0;
  int last_dispatch_ring[int];
  int last_dispatch_size[int];
  int ring_next = 0;
  // Ring count of index 0, which moves when firmware starts over after a soft reset
  int ring_base = 0;
  int records_seen = 0;
  int slot_done_seen = 0;
  int program_done_cycle = -1;

  // Commit tests: candidates popped at the start of deduplication whose open
  // or record command has not been offered yet, by ring, and the one left
  // waiting with the result ring full
  int uncommitted[int];
  bit offered_index[int];
  int last_offer = 0;
  bit filled = 0;
  int round_fills = 0;
  int rounds = 1;
  int round = 0;
  int hold_since = 0;
  int held_rounds = 0;
  bit rewrite_shown[int];
  bit hold_records = 0;
  int commit_hold = 0;
  int held_ring = -1;
  int held_wait = -1;
  bit clear_request = 0;
  int cleared_before_commit = 0;
  int fills = 0;

  // Helpers
  function automatic string key_of(int slot_id, geometry_t g, int a);
    return $sformatf("%0d:%0h:%0d", slot_id, g, a);
  endfunction

  function automatic logic [RING_INDEX_W-1:0] index_of(int ring);
    return RING_INDEX_W'(ring - ring_base);
  endfunction

  // The latest ring count with this index
  function automatic int ring_of(logic [RING_INDEX_W-1:0] index);
    return (ring_next - 1) - int'(RING_INDEX_W'(ring_next - 1 - ring_base - int'(index)));
  endfunction

  function automatic int effective_e(int e, int al);
    return (e == 0) ? 108 * al : e;
  endfunction

  function automatic bit level_ok(int al);
    return (al == 1) || (al == 2) || (al == 4) || (al == 8) || (al == 16);
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("FAIL tb_seq cycle %0d: %s", cycle, message);
  endtask

  // Descriptor builders
  // The mode draws have a generator of their own, so the other draws of a
  // seed stay those of the tests written before the adaptive mode
  function automatic int mode_random(int range);
    return int'($unsigned($random(mode_seed)) % range);
  endfunction

  // Some slot_opens give their own modes, which CTRL must not override
  function automatic logic [DESC_W-1:0] make_open(int slot_number, longint deadline,
                                                  logic [REGIONS-1:0] regions);
    slot_open_desc_t d;
    d = '0;
    d.kind = DESC_SLOT_OPEN;
    d.tag = 8'(slot_number);
    d.slot = 16'(slot_number);
    d.deadline = 32'(deadline);
    d.region_mask = regions;
    d.fast_nodes = 1'(mode_random(2));
    d.adaptive_list = 1'(mode_random(2));
    d.mode_valid = (mode_random(100) < mode_valid_percent);
    return DESC_W'(d);
  endfunction

  function automatic logic [DESC_W-1:0] make_close(int slot_number, int tag);
    slot_close_desc_t d;
    d = '0;
    d.kind = DESC_SLOT_CLOSE;
    d.tag = 8'(tag);
    d.slot = 16'(slot_number);
    return DESC_W'(d);
  endfunction

  // Random candidate geometry inside the slot's regions
  function automatic dci_desc_t random_dci(logic [REGIONS-1:0] regions, int pool_seed);
    dci_desc_t d;
    int levels[5] = '{1, 2, 4, 8, 16};
    int region;
    int al;
    int unit;
    int a0;
    int a1;
    int e;
    int n;
    d = '0;
    d.kind = DESC_DCI;
    d.tag = 8'($urandom);
    do region = $urandom_range(0, REGIONS - 1); while (!regions[region]);
    al = levels[$urandom_range(0, 4)];
    unit = al * $urandom_range(0, REGION_UNITS / al - 1);
    a0 = SIZES[$urandom_range(0, 3)];
    a1 = ($urandom_range(0, 2) == 0) ? SIZES[$urandom_range(0, 3)] : 0;
    e = ($urandom_range(0, 1) == 0) ? 0 : 108 * al - $urandom_range(0, 20);
    if ((a0 + 24 > effective_e(e, al)) || (a1 + 24 > effective_e(e, al))) begin
      al = 8;
      unit = 8 * $urandom_range(0, REGION_UNITS / 8 - 1);
      e = 0;
    end
    d.region = 3'(region);
    d.first_unit = 8'(unit);
    d.al = 5'(al);
    d.e = 11'(e);
    d.a0 = 8'(a0);
    d.a1 = 8'(a1);
    if ($urandom_range(0, 7) == 0) begin
      int link_region;
      do link_region = $urandom_range(0, REGIONS - 1); while (!regions[link_region]);
      d.link_en = 1'b1;
      d.link_region = 3'(link_region);
      d.link_unit = 8'(al * $urandom_range(0, REGION_UNITS / al - 1));
    end
    n = $urandom_range(1, 4);
    d.rnti_count = 3'(n);
    d.rnti0 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
    d.rnti1 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
    d.rnti2 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
    d.rnti3 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
    return d;
  endfunction

  function automatic dci_desc_t corrupt(dci_desc_t d, logic [REGIONS-1:0] regions);
    case ($urandom_range(
        0, 8
    ))
      0: d.al = 5'd3;
      1: d.a0 = 8'd141;
      2: d.a0 = 8'd0;
      3: d.rnti_count = 3'd0;
      4: begin
        d.e = 11'(d.a0 + 23);
      end
      5: begin
        int r;
        r = 0;
        while (regions[r] && r < REGIONS - 1) r++;
        if (!regions[r]) d.region = 3'(r);
        else d.a1 = 8'd200;
      end
      6: begin
        // effective E of 108 for A = 100 at level 1
        d.al = 5'd1;
        d.e  = '0;
        d.a0 = 8'd100;
        d.a1 = '0;
      end
      7: begin
        int r;
        r = 0;
        while (regions[r] && r < REGIONS - 1) r++;
        d.link_en = 1'b1;
        d.link_region = 3'(r);
        d.link_unit = '0;
        if (regions[r]) d.link_unit = 8'(REGION_UNITS);
      end
      default: d.first_unit = 8'(REGION_UNITS - 1 + (d.al == 5'd1));
    endcase
    return d;
  endfunction

  // A slot of distinct candidates whose units arrive youngest first
  task automatic add_reverse_slot(input int s, input int slot_number,
                                  input logic [REGIONS-1:0] regions);
    program_t p;
    int count;
    int last_offset;
    int region_list[$];
    geometry_t geometries[$];
    int offsets[$];
    for (int r = 0; r < REGIONS; r++) if (regions[r]) region_list.push_back(r);
    count = $urandom_range(6, (TABLE - 4 < 12) ? TABLE - 4 : 12);
    p.slot_id = s;
    p.bits = make_open(slot_number, REVERSE_LEAD + count * REVERSE_GAP_MAX + 2 * SWEEP_LIMIT + 300,
                       regions);
    program_q.push_back(p);

    for (int c = 0; c < count; c++) begin
      dci_desc_t d;
      int levels[4] = '{1, 2, 4, 8};
      d = '0;
      d.kind = DESC_DCI;
      d.tag = 8'($urandom);
      d.region = 3'(region_list[c%region_list.size()]);
      d.first_unit = 8'(8 * (c / region_list.size()));
      d.al = 5'(levels[$urandom_range(0, 3)]);
      d.a0 = 8'(SIZES[$urandom_range(0, 3)]);
      if ($urandom_range(0, 2) == 0) d.a1 = 8'(SIZES[$urandom_range(0, 3)]);
      d.rnti_count = 3'($urandom_range(1, 2));
      d.rnti0 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
      d.rnti1 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
      // Partners of their own in the units above 24, so every range query is distinct
      if (d.al <= 2 && $urandom_range(0, 1) == 0) begin
        d.link_en = 1'b1;
        d.link_region = 3'(region_list[(c+1)%region_list.size()]);
        d.link_unit = 8'(24 + 2 * (c / region_list.size()));
      end
      p.bits = DESC_W'(d);
      program_q.push_back(p);
      geometries.push_back(geometry_of(p.bits));
      for (int z = 0; z < 2; z++) begin
        if ((z == 0 || d.a1 != 0) && $urandom_range(0, 1) == 0) begin
          truth_t t;
          t.rnti_a = d.rnti0;
          t.rnti_b = d.rnti0;
          t.metric = PM_W'($urandom_range(0, 1023));
          t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
          t.first_pass = 1'(mode_random(2));
          truth[key_of(s, geometry_of(p.bits), z==0?int'(d.a0) : int'(d.a1))] = t;
        end
      end
    end

    // The last candidate's units come first, each older one some cycles later
    last_offset = 0;
    for (int c = count - 1; c >= 0; c--) begin
      offsets.push_front(last_offset);
      last_offset += $urandom_range(0, REVERSE_GAP_MAX);
    end
    reverse_geometry[s] = geometries;
    reverse_offset[s] = offsets;

    p.bits = make_close(slot_number, slot_number + 1);
    program_q.push_back(p);
  endtask

  // A pbch of the history runs: plain, SFN check only, keeping or combining,
  // or keeping into an entry of its own combine mask (an admission error).
  // Two first units per region make equal keys common.
  function automatic pbch_desc_t history_pbch(pbch_desc_t b);
    int kind;
    b.first_unit = 8'(8 * $urandom_range(0, 1));
    kind = $urandom_range(0, 9);
    b.sfn_bits = 2'($urandom_range(0, 3));
    b.keep_tag = 8'($urandom);
    b.keep_entry = 2'($urandom_range(0, 3));
    for (int k = 0; k < HIST_ENTRIES; k++) begin
      b.diff_tag[k]  = 8'($urandom);
      b.diff_word[k] = $urandom;
    end
    case (kind)
      0, 1, 2: begin
        b.keep = 1'b0;
        b.combine_mask = '0;
        b.sfn_check = 1'b0;
      end
      3: begin
        b.keep = 1'b0;
        b.combine_mask = '0;
        b.sfn_check = 1'b1;
      end
      9: begin
        b.keep = 1'b1;
        b.combine_mask = 4'($urandom_range(0, 15)) | (4'b1 << b.keep_entry);
        b.sfn_check = 1'($urandom_range(0, 1));
      end
      default: begin
        b.keep = 1'($urandom_range(0, 1));
        b.combine_mask = 4'($urandom_range(0, 15));
        if (b.keep) b.combine_mask[b.keep_entry] = 1'b0;
        if (!b.keep && b.combine_mask == '0) b.combine_mask = 4'b1 << $urandom_range(0, 3);
        b.sfn_check = 1'($urandom_range(0, 1));
      end
    endcase
    return b;
  endfunction

  // Build the whole firmware program with its truths
  task automatic build_program();
    int slot_number;
    logic [REGIONS-1:0] masks[3] = '{8'h0F, 8'hF0, 8'h33};
    slot_number = 100;
    // a dci before any slot is answered with error
    begin
      program_t  p;
      dci_desc_t d;
      d = random_dci(8'hFF, 0);
      p.bits = DESC_W'(d);
      p.slot_id = -1;
      program_q.push_back(p);
    end
    if (uci_limits) add_uci_limits();
    for (int s = 0; s < slots_to_run; s++) begin
      program_t p;
      logic [REGIONS-1:0] regions;
      int candidates;
      longint deadline;
      dci_desc_t pool[8];
      regions = masks[$urandom_range(0, 2)];
      if (mode == "order" || mode == "reverse" || mode == "modes" || history_mode)
        regions = masks[s%2];
      if (mode == "reverse") begin
        add_reverse_slot(s, slot_number, regions);
        slot_number++;
        continue;
      end
      deadline = deadline_min + $urandom_range(0, deadline_span);
      p.bits = make_open(slot_number, deadline, regions);
      p.slot_id = s;
      program_q.push_back(p);
      for (int k = 0; k < 8; k++) pool[k] = random_dci(regions, 0);

      // Pool entry 0 decodes at both sizes with one metric, entry 1 passes for two RNTIs
      pool[0].al = 5'd8;
      pool[0].e = '0;
      pool[0].first_unit = 8'(8 * $urandom_range(0, REGION_UNITS / 8 - 1));
      pool[0].a0 = 8'd57;
      pool[0].a1 = 8'd39;
      pool[0].rnti_count = 3'd2;
      pool[0].rnti0 = 16'h4321;
      pool[0].rnti1 = 16'h1234;
      pool[1].rnti_count = 3'd2;
      pool[1].rnti0 = 16'hFFFE;
      pool[1].rnti1 = 16'hFFFF;

      candidates = $urandom_range(1, 20);
      if (mode == "order") candidates = $urandom_range(1, TABLE - 4);
      if (mode == "result_full") candidates = $urandom_range(8, TABLE - 4);
      if ($urandom_range(0, 99) < big_slot_percent) candidates = TABLE + 10;
      for (int c = 0; c < candidates; c++) begin
        int pick;
        pick = $urandom_range(0, 99);
        if (!plain_slots && (pick < 8)) begin
          uci_desc_t u;
          u = '0;
          u.kind = DESC_UCI;
          u.tag = 8'($urandom);
          u.a = 10'($urandom_range(12, 40));
          u.e = 14'($urandom_range(64, 400));
          u.address = 40'($urandom) << 4;
          if ($urandom_range(0, 3) == 0) u.address[3:0] = 4'h8;
          p.bits = DESC_W'(u);
        end else if (pick < (history_mode ? 50 : 13)) begin
          pbch_desc_t b;
          int region;
          b = '0;
          b.kind = DESC_PBCH;
          b.tag = 8'($urandom);
          do region = $urandom_range(0, REGIONS - 1); while (!regions[region]);
          b.region = 3'(region);
          b.first_unit = 8'(8 * $urandom_range(0, REGION_UNITS / 8 - 1));
          if (history_mode) b = history_pbch(b);
          p.bits = DESC_W'(b);
          if ($urandom_range(0, 1) == 0) begin
            truth_t t;
            t.rnti_a = 16'h0;
            t.rnti_b = 16'h0;
            t.metric = PM_W'($urandom_range(0, 1023));
            t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
            t.first_pass = 1'(mode_random(2));
            truth[key_of(s, geometry_of(p.bits), PBCH_A)] = t;
          end
        end else if (!plain_slots && (pick < 18)) begin
          dci_desc_t d;
          d = corrupt(random_dci(regions, 0), regions);
          p.bits = DESC_W'(d);
        end else begin
          dci_desc_t d;
          d = pool[$urandom_range(0, 7)];
          d.tag = 8'($urandom);
          if ($urandom_range(0, 2) == 0) begin
            d.rnti_count = 3'($urandom_range(1, 4));
            d.rnti0 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
            d.rnti1 = RNTIS[$urandom_range(0, RNTI_POOL-1)];
          end
          p.bits = DESC_W'(d);
        end
        // A single slot can draw no passing candidate, so the first one is
        // pool entry 0. It replaces the draw to leave the later ones as they were.
        if (mode == "result_full" && c == 0) p.bits = DESC_W'(pool[0]);
        p.slot_id = s;
        program_q.push_back(p);
      end

      // truths for the pool and PBCH geometries of this slot
      begin
        truth_t t;
        t.rnti_a = 16'h1234;
        t.rnti_b = 16'h4321;
        t.metric = 10'd200;
        t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
        t.first_pass = 1'(mode_random(2));
        truth[key_of(s, geometry_of(DESC_W'(pool[0])), 57)] = t;
        t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
        t.first_pass = 1'(mode_random(2));
        truth[key_of(s, geometry_of(DESC_W'(pool[0])), 39)] = t;
        t.rnti_a = 16'hFFFF;
        t.rnti_b = 16'hFFFE;
        truth[key_of(s, geometry_of(DESC_W'(pool[1])), int'(pool[1].a0))] = t;
      end
      for (int k = 2; k < 8; k++) begin
        geometry_t g;
        g = geometry_of(DESC_W'(pool[k]));
        for (int z = 0; z < SIZE_POOL; z++) begin
          if ($urandom_range(0, 2) == 0) begin
            truth_t t;
            t.rnti_a = RNTIS[$urandom_range(0, RNTI_POOL-1)];
            t.rnti_b = ($urandom_range(0, 3) == 0) ? 16'hFFFE : t.rnti_a;
            t.metric = PM_W'($urandom_range(0, 3) == 0 ? 100 : $urandom_range(0, 1023));
            t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
            t.first_pass = 1'(mode_random(2));
            truth[key_of(s, g, SIZES[z])] = t;
          end
        end
      end

      if (close_gap > 0) begin
        p.bits = '0;
        p.slot_id = -2 - close_gap;
        program_q.push_back(p);
      end
      // The halted ring never brings the last slot_close
      if (mode == "halted" && s == slots_to_run - 1) break;
      // Half the slots end by the next slot_open instead of their slot_close
      if (mode == "no_close" && s < slots_to_run - 1 && $urandom_range(0, 1) == 0) begin
        slot_number++;
        continue;
      end
      p.bits = make_close(slot_number, slot_number + 1);
      p.slot_id = s;
      program_q.push_back(p);
      if ($urandom_range(0, 9) == 0) begin
        p.bits = make_close(slot_number, 7);
        p.slot_id = -1;
        program_q.push_back(p);
      end
      slot_number++;
    end
  endtask

  // What firmware writes into a popped dci's ring entry: another tag,
  // geometry, size and RNTI in the same region
  function automatic logic [DESC_W-1:0] rewritten(logic [DESC_W-1:0] bits);
    dci_desc_t d;
    d = dci_desc_t'(bits);
    d.tag = ~d.tag;
    d.first_unit = 8'((int'(d.first_unit) + 8) % REGION_UNITS);
    d.al = 5'd4;
    d.e = '0;
    d.a0 = 8'd20;
    d.a1 = '0;
    d.link_en = 1'b0;
    d.link_region = '0;
    d.link_unit = '0;
    d.rnti_count = 3'd1;
    d.rnti0 = 16'hFFFE;
    return DESC_W'(d);
  endfunction

  task automatic add_commit_truths(input int s, input dci_desc_t d);
    truth_t t;
    t.rnti_a = 16'h1234;
    t.rnti_b = 16'h4321;
    t.metric = PM_W'($urandom_range(0, 1023));
    t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
    t.first_pass = 1'(mode_random(2));
    truth[key_of(s, geometry_of(DESC_W'(d)), int'(d.a0))] = t;
    t.metric = PM_W'($urandom_range(0, 1023));
    t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
    truth[key_of(s, geometry_of(DESC_W'(d)), int'(d.a1))] = t;
    t.rnti_a = 16'hFFFE;
    t.rnti_b = 16'hFFFE;
    t.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
    truth[key_of(s, geometry_of(rewritten(DESC_W'(d))), 20)] = t;
  endtask

  // Commit tests. In each round the first slot expires at once and its
  // candidates fill the writer's direct queue with late records while the
  // host takes none, so the first candidate of the second slot is popped and
  // then waits for the staging channel. The next one shares its decode. With
  // the soft reset, firmware starts over after it with a third slot, which
  // holds the rewritten entry.
  task automatic build_commit_program();
    program_t p;
    dci_desc_t first;
    dci_desc_t d;
    logic [REGIONS-1:0] masks[2] = '{8'h0F, 8'hF0};
    int slot_id;
    int slot_number;

    slot_id = 0;
    slot_number = 200;
    for (int r = 0; r < rounds; r++) begin
      if (r > 0) begin
        p.bits = '0;
        p.slot_id = ROUND_MARK;
        program_q.push_back(p);
      end
      p.bits = DESC_W'(random_dci(8'hFF, 0));
      p.slot_id = -1;
      program_q.push_back(p);

      p.bits = make_open(slot_number, 20, masks[0]);
      p.slot_id = slot_id;
      program_q.push_back(p);
      p.bits = '0;
      p.slot_id = -2 - 60;
      program_q.push_back(p);
      p.bits = DESC_W'(random_dci(masks[0], 0));
      p.slot_id = FILL_MARK;
      program_q.push_back(p);
      p.bits = make_close(slot_number, slot_number + 1);
      p.slot_id = slot_id;
      program_q.push_back(p);
      slot_id++;
      slot_number++;

      p.bits = make_open(slot_number, deadline_min, masks[1]);
      p.slot_id = slot_id;
      program_q.push_back(p);
      first = random_dci(masks[1], 0);
      first.al = 5'd8;
      first.e = '0;
      first.first_unit = 8'(8 * $urandom_range(0, REGION_UNITS / 8 - 1));
      first.a0 = 8'd57;
      first.a1 = 8'd39;
      first.link_en = 1'b0;
      first.link_region = '0;
      first.link_unit = '0;
      first.rnti_count = 3'd2;
      first.rnti0 = 16'h4321;
      first.rnti1 = 16'h1234;
      p.bits = DESC_W'(first);
      program_q.push_back(p);
      p.bits = '0;
      p.slot_id = -2 - $urandom_range(20, 150);
      program_q.push_back(p);
      d = first;
      d.tag = first.tag + 8'd1;
      d.rnti1 = 16'hFFFF;
      p.bits = DESC_W'(d);
      p.slot_id = slot_id;
      program_q.push_back(p);
      for (int c = 0; c < 4; c++) begin
        p.bits = DESC_W'(random_dci(masks[1], 0));
        program_q.push_back(p);
      end
      p.bits = make_close(slot_number, slot_number + 1);
      program_q.push_back(p);
      add_commit_truths(slot_id, first);
      slot_id++;
      slot_number++;
      if (!wait_clear) continue;

      p.bits = '0;
      p.slot_id = RESUME_MARK;
      program_q.push_back(p);
      p.bits = make_open(slot_number, deadline_min, masks[1]);
      p.slot_id = slot_id;
      program_q.push_back(p);
      p.bits = rewritten(DESC_W'(first));
      program_q.push_back(p);
      d = first;
      d.tag = first.tag + 8'd2;
      p.bits = DESC_W'(d);
      program_q.push_back(p);
      p.bits = DESC_W'(corrupt(random_dci(masks[1], 0), masks[1]));
      program_q.push_back(p);
      p.bits = DESC_W'(random_dci(masks[1], 0));
      program_q.push_back(p);
      p.bits = make_close(slot_number, slot_number + 1);
      program_q.push_back(p);
      add_commit_truths(slot_id, first);
      slot_id++;
      slot_number++;
    end
  endtask

  // Every admitted descriptor answered or dropped and every slot done
  function automatic bit all_answered();
    foreach (admitted[ring]) if (!admitted[ring].recorded && !admitted[ring].dropped) return 0;
    foreach (slots[k]) if (!slots[k].done) return 0;
    return 1;
  endfunction

  function automatic geometry_t geometry_of(logic [DESC_W-1:0] bits);
    dci_desc_t  d;
    pbch_desc_t b;
    geometry_t  g;
    d = dci_desc_t'(bits);
    b = pbch_desc_t'(bits);
    g = '0;
    if (d.kind == DESC_PBCH) begin
      g.kind = DEC_PBCH;
      g.region = b.region;
      g.first_unit = b.first_unit;
      g.level = 5'(PBCH_UNITS);
      g.e = 11'(PBCH_E);
    end else begin
      g.kind = DEC_DCI;
      g.region = d.region;
      g.first_unit = d.first_unit;
      g.level = d.al;
      g.e = 11'(effective_e(int'(d.e), int'(d.al)));
      g.link_en = d.link_en;
      g.link_region = d.link_en ? d.link_region : '0;
      g.link_unit = d.link_en ? d.link_unit : '0;
    end
    return g;
  endfunction

  // Admission rules of the interface page
  function automatic bit dci_error(dci_desc_t d, logic [REGIONS-1:0] held);
    int al;
    int e;
    al = int'(d.al);
    if (!level_ok(al)) return 1;
    e = effective_e(int'(d.e), al);
    if (!held[d.region]) return 1;
    if (int'(d.first_unit) + al > REGION_UNITS) return 1;
    if (d.link_en) begin
      if (!held[d.link_region]) return 1;
      if (int'(d.link_unit) + al > REGION_UNITS) return 1;
    end
    if ((d.rnti_count < 1) || (d.rnti_count > 4)) return 1;
    if ((d.a0 < 1) || (d.a0 > 140) || (d.a1 > 140)) return 1;
    if (int'(d.a0) + 24 > e) return 1;
    if ((d.a1 != 0) && (int'(d.a1) + 24 > e)) return 1;
    if (e > 108 * al) return 1;
    return 0;
  endfunction

  function automatic bit uci_two_segments(int a, int e);
    return (a >= 1013) || ((a >= 360) && (e >= 1088));
  endfunction

  // A two-segment job has K_r = ceil(A/2) + 11 and E_r = floor(E/2), and a
  // one-segment job below A = 20 carries three parity-check bits
  function automatic bit uci_error(uci_desc_t u);
    int a;
    int e;
    a = int'(u.a);
    e = int'(u.e);
    if ((a < 12) || (a > 1706)) return 1;
    if (u.address[3:0] != 0) return 1;
    if (uci_two_segments(a, e)) return ((e / 2) > 8192) || ((e / 2) < ((a + 1) / 2 + 11));
    if (e > 8192) return 1;
    return e < a + ((a >= 20) ? 11 : 9);
  endfunction

  // UCI admission case, with the verdict worked out by hand
  typedef struct {
    int a;
    int e;
    bit aligned;
    bit error;
  } uci_case_t;

  // UCI admission at the limits. The case type sits outside the task,
  // because Verilator's coverage build stops on a typedef inside a task.
  task automatic add_uci_limits();
    uci_case_t cases[$] = '{
        // A range
        '{11, 500, 1, 1},
        '{12, 500, 1, 0},
        '{1706, 1728, 1, 0},
        '{1707, 1728, 1, 1},
        '{2040, 40, 1, 1},
        '{2047, 4000, 1, 1},
        // one segment: E limit, CRC and parity-check bits
        '{12, 20, 1, 1},
        '{12, 21, 1, 0},
        '{19, 27, 1, 1},
        '{19, 28, 1, 0},
        '{20, 30, 1, 1},
        '{20, 31, 1, 0},
        '{100, 8192, 1, 0},
        '{100, 8193, 1, 1},
        '{1012, 1022, 1, 1},
        '{1012, 1023, 1, 0},
        // segmentation thresholds; only E above 8,192 or near 2 K_r tells them apart
        '{359, 1087, 1, 0},
        '{359, 1088, 1, 0},
        '{360, 1087, 1, 0},
        '{360, 1088, 1, 0},
        '{359, 8193, 1, 1},
        '{360, 8193, 1, 0},
        '{1012, 1087, 1, 0},
        '{1013, 1087, 1, 0},
        '{1012, 1030, 1, 0},
        '{1013, 1030, 1, 1},
        // two segments: E_r against K_r, odd A rounds up
        '{1706, 1727, 1, 1},
        '{1706, 1726, 1, 1},
        '{1013, 1035, 1, 1},
        '{1013, 1036, 1, 0},
        '{1013, 1037, 1, 0},
        '{1014, 1035, 1, 1},
        '{1014, 1036, 1, 0},
        // two segments: E_r limit
        '{1706, 16385, 1, 0},
        '{1706, 16386, 1, 1},
        '{400, 16385, 1, 0},
        '{400, 16386, 1, 1},
        '{1706, 32767, 1, 1},
        // address
        '{1706, 1728, 0, 1},
        '{400, 2000, 0, 1}
    };
    foreach (cases[k]) begin
      program_t  p;
      uci_desc_t u;
      u = '0;
      u.kind = DESC_UCI;
      u.tag = 8'($urandom);
      u.a = UCI_A_W'(cases[k].a);
      u.e = UCI_JOB_E_W'(cases[k].e);
      u.address = 40'($urandom) << 4;
      if (!cases[k].aligned) u.address[3:0] = 4'h8;
      if (uci_error(u) != cases[k].error) begin
        fail($sformatf("admission model gives A %0d E %0d error %0b", cases[k].a, cases[k].e,
                       !cases[k].error));
      end
      p.bits = DESC_W'(u);
      p.slot_id = -1;
      program_q.push_back(p);
    end

    // Random jobs over the whole A range, E mostly near one of its limits
    for (int k = 0; k < 200; k++) begin
      program_t  p;
      uci_desc_t u;
      int a;
      int e;
      a = $urandom_range(12, 1720);
      case ($urandom_range(0, 4))
        0: e = 2 * ((a + 1) / 2 + 11) + $urandom_range(0, 4) - 2;
        1: e = a + 11 + $urandom_range(0, 2) - 1;
        2: e = 16385 + $urandom_range(0, 2) - 1;
        3: e = 8192 + $urandom_range(0, 2);
        default: e = $urandom_range(0, 32767);
      endcase
      u = '0;
      u.kind = DESC_UCI;
      u.tag = 8'($urandom);
      u.a = UCI_A_W'(a);
      u.e = UCI_JOB_E_W'(e);
      u.address = 40'($urandom) << 4;
      if ($urandom_range(0, 19) == 0) u.address[3:0] = 4'h4;
      p.bits = DESC_W'(u);
      p.slot_id = -1;
      program_q.push_back(p);
    end
  endtask

  function automatic int open_count();
    int count;
    count = 0;
    foreach (slots[k]) if (!slots[k].released) count++;
    return count;
  endfunction

  // Which mode rule decided a slot admitted while another slot is open
  task automatic note_modes(input slot_open_desc_t o, input bit other_open);
    logic [1:0] ctrl;
    ctrl = take_ctrl;
    if (!other_open) return;
    if (o.mode_valid) begin
      if (o.fast_nodes != ctrl[0]) descriptor_over_ctrl[0]++;
      if (o.adaptive_list != ctrl[1]) descriptor_over_ctrl[1]++;
      if (ctrl != head_ctrl) write_ignored_while_waiting++;
    end else begin
      if (ctrl != head_ctrl) write_while_waiting++;
      // CTRL.FAST_NODES turns over in the next cycle, which this slot must not take
      write_after_admission++;
    end
  endtask

  // Adds a candidate's RNTIs to a decode's set, or tells that they do not fit
  function automatic bit add_rntis(input admitted_t c, inout logic [15:0] joined[4],
                                   inout int count);
    for (int k = 0; k < c.rnti_count; k++) begin
      bit found;
      found = 0;
      for (int m = 0; m < count; m++) if (joined[m] == c.rnti[k]) found = 1;
      if (!found) begin
        if (count == RNTI_SLOTS) return 0;
        joined[count] = c.rnti[k];
        count++;
      end
    end
    return 1;
  endfunction

  // Each size tries the oldest decode of its slot and key that is not
  // dispatched yet. It gets a decode of its own when that decode's RNTI set
  // would grow past four, even if a younger decode holds all its RNTIs.
  task automatic attach_candidate(input int ring);
    admitted_t c;
    c = admitted[ring];
    for (int s = 0; s < c.sizes; s++) begin
      int owner;
      int owner_size;
      int count;
      logic [15:0] joined[4];

      // Oldest pending match. A solo candidate (history or SFN check) takes
      // no decode of another and gives its own to none.
      owner = -1;
      owner_size = 0;
      foreach (admitted[r]) begin
        if ((r == ring) || (admitted[r].slot_id != c.slot_id) ||
            (admitted[r].geometry != c.geometry)) continue;
        for (int z = 0; z < admitted[r].sizes; z++) begin
          if (admitted[r].dec_pending[z] && (admitted[r].a[z] == c.a[s]) &&
              (c.solo || admitted[r].solo)) begin
            solo_refused++;
            continue;
          end
          if (admitted[r].dec_pending[z] && (admitted[r].a[z] == c.a[s]) &&
              ((owner < 0) || (admitted[r].admit_cycle < admitted[owner].admit_cycle))) begin
            owner = r;
            owner_size = z;
          end
        end
      end

      // Attach if the union fits
      if (owner >= 0) begin
        joined = admitted[owner].dec_rnti[owner_size];
        count = admitted[owner].dec_count[owner_size];
        if (add_rntis(c, joined, count)) begin
          admitted[owner].dec_rnti[owner_size] = joined;
          admitted[owner].dec_count[owner_size] = count;
          admitted[ring].link_ring[s] = owner;
          admitted[ring].link_size[s] = owner_size;
          continue;
        end
      end

      // Decode of its own
      joined = '{default: '0};
      count = 0;
      void'(add_rntis(c, joined, count));
      admitted[ring].dec_rnti[s] = joined;
      admitted[ring].dec_count[s] = count;
      admitted[ring].dec_pending[s] = 1;
      admitted[ring].link_ring[s] = ring;
      admitted[ring].link_size[s] = s;
    end
  endtask

  // Admission bookkeeping on the descriptor handshake
  task automatic on_admit(input logic [DESC_W-1:0] bits, input int ring);
    slot_open_desc_t o;
    dci_desc_t d;
    uci_desc_t u;
    admitted_t a;
    o = slot_open_desc_t'(bits);
    d = dci_desc_t'(bits);
    u = uci_desc_t'(bits);
    last_progress = cycle;
    case (o.kind)
      DESC_SLOT_OPEN: begin
        slot_t s;
        int id;
        if (current_slot >= 0) begin
          fail($sformatf(
               "slot_open at ring %0d admitted while slot %0d is current",
               ring,
               slots[current_slot].slot_number
               ));
        end
        id = slots.num();
        s.slot_number = int'(o.slot);
        s.regions = o.region_mask;
        s.deadline = longint'(o.deadline);
        s.open_cycle = cycle;
        s.expiry_cycle = longint'(cycle) + longint'(o.deadline) + 1;
        s.fast = o.mode_valid ? o.fast_nodes : take_ctrl[0];
        s.adaptive = o.mode_valid ? o.adaptive_list : take_ctrl[1];
        slot_modes[s.fast]++;
        adaptive_modes[s.adaptive]++;
        note_modes(o, open_count() > 0);
        base_mode = !base_mode;
        if (mode_random(2) == 0) adaptive_base = !adaptive_base;
        s.closed = 0;
        s.done = 0;
        s.released = 0;
        s.counts = '{0, 0, 0, 0};
        foreach (slots[k]) begin
          if (!slots[k].released && (slots[k].regions & o.region_mask) != 0) begin
            fail($sformatf(
                 "slot_open %0d admitted while slot %0d holds its regions",
                 s.slot_number,
                 slots[k].slot_number
                 ));
          end
        end
        slots[id] = s;
        current_slot = id;
      end
      DESC_SLOT_CLOSE: begin
        if (current_slot >= 0) begin
          slots[current_slot].closed = 1;
          slots[current_slot].close_ring = ring;
          slots[current_slot].close_tag = o.tag;
          current_slot = -1;
        end
      end
      DESC_DCI, DESC_PBCH: begin
        a = '{default: 0};
        a.ring = ring;
        a.kind = int'(o.kind);
        a.tag = o.tag;
        a.admit_cycle = cycle;
        a.finish_cycle = '{-1, -1};
        a.link_ring = '{-1, -1};
        a.geometry = geometry_of(bits);
        if (o.kind == DESC_PBCH) begin
          pbch_desc_t b;
          b = pbch_desc_t'(bits);
          a.history = b.keep || (b.combine_mask != '0);
          a.solo = a.history || b.sfn_check;
          a.hist_job.sfn_check = b.sfn_check;
          a.hist_job.sfn_bits = b.sfn_bits;
          a.hist_job.request.keep = b.keep;
          a.hist_job.request.keep_entry = b.keep_entry;
          a.hist_job.request.keep_tag = b.keep_tag;
          a.hist_job.request.combine_mask = b.combine_mask;
          a.hist_job.request.diff_tag = b.diff_tag;
          a.hist_job.request.diff_word = b.diff_word;
          a.sizes = 1;
          a.a[0] = PBCH_A;
          a.rnti_count = 1;
          a.rnti[0] = 16'h0;
        end else begin
          a.sizes = ((d.a1 != 0) && (d.a1 != d.a0)) ? 2 : 1;
          a.a[0] = int'(d.a0);
          a.a[1] = int'(d.a1);
          a.rnti_count = int'(d.rnti_count);
          a.rnti = '{d.rnti0, d.rnti1, d.rnti2, d.rnti3};
        end
        if (current_slot < 0) begin
          a.slot_id = -1;
          a.counted = 0;
          a.error   = 1;
        end else begin
          pbch_desc_t b;
          b = pbch_desc_t'(bits);
          a.slot_id = current_slot;
          a.counted = 1;
          if (o.kind == DESC_PBCH) begin
            a.error = !slots[current_slot].regions[b.region] ||
                (int'(b.first_unit) + 8 > REGION_UNITS) ||
                (b.keep && b.combine_mask[b.keep_entry]);
            if (b.keep && b.combine_mask[b.keep_entry]) history_errors++;
          end else begin
            a.error = dci_error(d, slots[current_slot].regions);
          end
          // A candidate is committed five or more cycles after its handshake,
          // so one whose slot expires in between is answered late at once but
          // counted as attached here, and expects its late record from the
          // expiry instead.
          a.late_at_once = !a.error && (longint'(cycle) - 1 >= slots[current_slot].expiry_cycle);
          slots[current_slot].members.push_back(ring);
        end
        admitted[ring] = a;
        if (!a.error && !a.late_at_once) attach_candidate(ring);
      end
      DESC_UCI: begin
        if (uci_two_segments(int'(u.a), int'(u.e)) && (u.a <= 1706)) begin
          if (uci_error(u)) uci_two_refused++;
          else uci_two_admitted++;
        end
        if (uci_error(u)) begin
          a = '{default: 0};
          a.ring = ring;
          a.kind = DESC_UCI;
          a.tag = u.tag;
          a.error = 1;
          a.slot_id = -1;
          admitted[ring] = a;
        end else begin
          uci_expected.push_back('{ring: ring, desc: u});
          a = '{default: 0};
          a.ring = ring;
          a.kind = DESC_UCI;
          a.tag = u.tag;
          a.slot_id = -1;
          admitted[ring] = a;
        end
      end
      default: begin
        a = '{default: 0};
        a.ring = ring;
        a.kind = int'(o.kind);
        a.tag = o.tag;
        a.error = 1;
        a.slot_id = -1;
        admitted[ring] = a;
      end
    endcase
  endtask

  // History fields of a record (bits 151:144, payload bits 39:32) from the
  // interface page: keep entry when keep is set, kept and the combined mask
  // of the pass, in ok and nodci records of a history candidate only
  function automatic logic [PAYLOAD_FIELD_W-1:0] history_field(admitted_t a, status_e status);
    logic [PAYLOAD_FIELD_W-1:0] field;
    field = '0;
    if (!a.history || !((status == STATUS_OK) || (status == STATUS_NODCI))) return field;
    if (a.hist_job.request.keep) field[33:32] = a.hist_job.request.keep_entry;
    if (a.reported) begin
      field[34] = a.report.kept;
      field[39:36] = a.report.combined_mask;
    end
    return field;
  endfunction

  // Expected best outcome over finished sizes and the candidate's RNTIs
  task automatic expected_result(input admitted_t a, input bit only_finished, input longint expiry,
                                 output bit ok, output int size, output int slot,
                                 output truth_t best, output bit all_finished);
    ok = 0;
    size = 0;
    slot = 0;
    best = '{default: 0};
    all_finished = 1;
    for (int s = 0; s < a.sizes; s++) begin
      string key;
      bit finished;
      finished = (a.finish_cycle[s] >= 0) && (longint'(a.finish_cycle[s]) <= expiry);
      if (!only_finished) finished = 1;
      if (!finished) begin
        all_finished = 0;
        continue;
      end
      key = key_of(a.slot_id, a.geometry, a.a[s]);
      if (!truth.exists(key)) continue;
      for (int k = 0; k < a.rnti_count; k++) begin
        logic [15:0] r;
        truth_t t;
        t = truth[key];
        r = a.rnti[k];
        if ((a.kind == DESC_PBCH) || (r == t.rnti_a) || (r == t.rnti_b)) begin
          if (!ok || (t.metric < best.metric)) begin
            ok   = 1;
            size = s;
            slot = k;
            best = t;
          end
        end
      end
    end
  endtask

  // Record checks
  task automatic on_record(input logic [DESC_W-1:0] bits);
    result_rec_t r;
    slot_done_rec_t sd;
    uci_done_rec_t ud;
    r = result_rec_t'(bits);
    sd = slot_done_rec_t'(bits);
    ud = uci_done_rec_t'(bits);
    last_progress = cycle;
    records_seen++;
    case (r.kind)
      REC_RESULT: begin
        admitted_t a;
        status_e expected_status;
        bit ok;
        int size;
        int slot;
        truth_t best;
        bit all_finished;
        longint expiry;
        int ring;
        ring = $isunknown(r.ring_index) ? -1 : ring_of(r.ring_index);
        if (!admitted.exists(ring)) begin
          fail($sformatf("result for ring index %0d that was never admitted", r.ring_index));
          return;
        end
        a = admitted[ring];
        if (a.dropped) begin
          fail($sformatf("record for ring %0d that a soft reset dropped", r.ring_index));
          return;
        end
        if (a.recorded) begin
          fail($sformatf("second record for ring index %0d", r.ring_index));
          return;
        end
        admitted[ring].recorded = 1;
        if (r.tag !== a.tag) fail($sformatf("ring %0d tag %0h, expected %0h", a.ring, r.tag, a.tag));
        if (r.fast_nodes !== 1'((a.slot_id >= 0) && slots[a.slot_id].fast)) begin
          fail($sformatf("ring %0d mode flag %0b", a.ring, r.fast_nodes));
        end
        if (r.adaptive_list !== 1'((a.slot_id >= 0) && slots[a.slot_id].adaptive)) begin
          fail($sformatf("ring %0d adaptive flag %0b", a.ring, r.adaptive_list));
        end
        if (a.slot_id >= 0) begin
          if (slots[a.slot_id].done)
            fail($sformatf("ring %0d recorded after its slot_done", a.ring));
          if (r.slot !== 16'(slots[a.slot_id].slot_number))
            fail($sformatf("ring %0d slot %0d", a.ring, r.slot));
          expiry = slots[a.slot_id].expiry_cycle;
        end else begin
          if (r.slot !== 0) fail($sformatf("ring %0d outside a slot has slot %0d", a.ring, r.slot));
          expiry = 64'h7FFF_FFFF_FFFF;
        end

        if (a.error) begin
          expected_status = STATUS_ERROR;
        end else if (a.late_at_once) begin
          expected_status = STATUS_LATE;
        end else if (longint'(cycle) > expiry) begin
          expected_result(a, 1, expiry, ok, size, slot, best, all_finished);
          expected_status = ok ? STATUS_OK : (all_finished ? STATUS_NODCI : STATUS_LATE);
        end else begin
          expected_result(a, 0, expiry, ok, size, slot, best, all_finished);
          expected_status = ok ? STATUS_OK : STATUS_NODCI;
        end

        if (r.status !== expected_status) begin
          fail($sformatf(
               "ring %0d status %0d, expected %0d (finish %0d %0d, expiry %0d, now %0d)",
               a.ring,
               r.status,
               expected_status,
               a.finish_cycle[0],
               a.finish_cycle[1],
               expiry,
               cycle
               ));
        end else if (expected_status == STATUS_OK) begin
          logic [A_MAX-1:0] mask;
          int list_size;
          mask = '0;
          for (int k = 0; k < a.a[size]; k++) mask[k] = 1'b1;
          list_size = (slots[a.slot_id].adaptive && best.first_pass) ? 2 : 8;
          if (list_size == 2) first_pass_ok++;
          if (r.list_size !== 4'(list_size)) begin
            fail($sformatf("ring %0d ok record list size %0d, expected %0d", a.ring, r.list_size,
                           list_size));
          end
          if ((r.rnti !== a.rnti[slot]) || (r.a !== 8'(a.a[size])) || (r.metric !== best.metric) ||
              (r.payload !== (PAYLOAD_FIELD_W'(best.payload & mask) |
                              history_field(a, expected_status)))) begin
            fail($sformatf(
                 "ring %0d ok record rnti %0h A %0d metric %0d, expected %0h %0d %0d",
                 a.ring,
                 r.rnti,
                 r.a,
                 r.metric,
                 a.rnti[slot],
                 a.a[size],
                 best.metric
                 ));
          end
        end else if (a.kind != DESC_UCI && a.kind != 0 && a.kind < 6) begin
          if ((r.rnti !== a.rnti[0]) || (r.a !== 8'(a.a[0])) || (r.metric !== 0) ||
              (r.payload !== history_field(a, expected_status))) begin
            fail($sformatf(
                 "ring %0d record without ok carries rnti %0h A %0d metric %0d payload %0h",
                 a.ring,
                 r.rnti,
                 r.a,
                 r.metric,
                 r.payload
                 ));
          end
        end

        if ((r.status == expected_status) && (expected_status != STATUS_OK) &&
            (r.list_size !== 4'd8)) begin
          fail($sformatf("ring %0d status %0d list size %0d", a.ring, r.status, r.list_size));
        end

        if ((expected_status == STATUS_OK || expected_status == STATUS_NODCI) &&
            ($isunknown(r.cycles) || r.cycles == 0 || int'(r.cycles) > cycle - a.admit_cycle)) begin
          fail($sformatf(
               "ring %0d cycles %0d outside (0, %0d]", a.ring, r.cycles, cycle - a.admit_cycle));
        end

        if (a.history && (r.status == expected_status) && (history_field(a, expected_status) != 0))
          history_records++;
        if (a.history && (r.status == expected_status) &&
            ((expected_status == STATUS_OK) || (expected_status == STATUS_NODCI)) && !a.reported)
          fail($sformatf("ring %0d history candidate recorded without a pass report", a.ring));
        if (a.counted && a.slot_id >= 0) slots[a.slot_id].counts[r.status]++;
        status_counts[r.status]++;
        if ((r.status == STATUS_OK || r.status == STATUS_NODCI) && cycle < 60000) decoded_early++;
      end

      REC_SLOT_DONE: begin
        int id;
        id = -1;
        slot_done_seen++;
        foreach (slots[k]) begin
          if (!slots[k].done && slots[k].closed && (16'(slots[k].slot_number) == sd.slot)) id = k;
        end
        if (id < 0) begin
          fail($sformatf("slot_done for slot %0d that is not closed and open", sd.slot));
          return;
        end
        foreach (slots[id].members[m]) begin
          if (!admitted[slots[id].members[m]].recorded) begin
            fail(
                $sformatf(
                "slot_done of slot %0d before the record of ring %0d", sd.slot, slots[id].members[m]
                ));
          end
        end
        if (sd.fast_nodes !== slots[id].fast) begin
          fail($sformatf("slot_done of slot %0d mode flag %0b", sd.slot, sd.fast_nodes));
        end
        if (sd.adaptive_list !== slots[id].adaptive) begin
          fail($sformatf("slot_done of slot %0d adaptive flag %0b", sd.slot, sd.adaptive_list));
        end
        if ((sd.ring_index !== index_of(slots[id].close_ring)) || (sd.tag !== slots[id].close_tag)) begin
          fail($sformatf("slot_done of slot %0d ring %0d tag %0h", sd.slot, sd.ring_index, sd.tag));
        end
        if ((sd.ok_count !== 8'(slots[id].counts[0])) || (sd.nodci_count !== 8'(slots[id].counts[1])) ||
            (sd.late_count !== 8'(slots[id].counts[2])) || (sd.error_count !== 8'(slots[id].counts[3]))) begin
          fail($sformatf(
               "slot_done of slot %0d counts %0d %0d %0d %0d, expected %0d %0d %0d %0d",
               sd.slot,
               sd.ok_count,
               sd.nodci_count,
               sd.late_count,
               sd.error_count,
               slots[id].counts[0],
               slots[id].counts[1],
               slots[id].counts[2],
               slots[id].counts[3]
               ));
        end
        slots[id].done = 1;
      end

      REC_UCI_DONE: begin
        admitted_t a;
        int ring;
        ring = $isunknown(ud.ring_index) ? -1 : ring_of(ud.ring_index);
        if (!admitted.exists(ring)) begin
          fail($sformatf("uci_done for ring %0d never admitted", ud.ring_index));
          return;
        end
        a = admitted[ring];
        if (a.recorded) fail($sformatf("second uci_done for ring %0d", ud.ring_index));
        admitted[ring].recorded = 1;
        if (ud.status == STATUS_ERROR) uci_errors++;
        if ((a.kind != DESC_UCI) || (ud.tag !== a.tag) ||
            (ud.status !== (a.error ? STATUS_ERROR : STATUS_OK))) begin
          fail($sformatf("uci_done ring %0d status %0d tag %0h", ud.ring_index, ud.status, ud.tag));
        end
      end

      default: fail($sformatf("record of kind %0d", r.kind));
    endcase
  endtask

  // Slot of a dispatched job: the candidates of an open slot with its geometry
  function automatic int slot_of_job(dec_job_t j);
    foreach (admitted[ring]) begin
      admitted_t a;
      a = admitted[ring];
      if (a.recorded || a.error || a.late_at_once || a.slot_id < 0 || a.kind == DESC_UCI) continue;
      if (slots[a.slot_id].done) continue;
      if ((a.geometry.kind == j.kind) && (a.geometry.region == 3'((j.base_unit) / REGION_UNITS)) &&
          (a.geometry.first_unit == 8'(j.base_unit % REGION_UNITS)) && (a.geometry.level == j.units) &&
          (a.geometry.e == j.e) && (a.geometry.link_en == j.link_en) &&
          ((a.a[0] == int'(j.a)) || ((a.sizes == 2) && (a.a[1] == int'(j.a))))) begin
        return a.slot_id;
      end
    end
    return -1;
  endfunction

  // A job carries a decode of the model when key, A and RNTI set are equal
  function automatic bit job_is_decode(dec_job_t j, int ring, int size);
    admitted_t a;
    geometry_t g;
    int count;
    a = admitted[ring];
    g = a.geometry;
    if ((g.kind != j.kind) || (g.region != 3'(j.base_unit / REGION_UNITS)) ||
        (g.first_unit != 8'(j.base_unit % REGION_UNITS)) || (g.level != j.units) ||
        (g.e != j.e) || (g.link_en != j.link_en) || (a.a[size] != int'(j.a)))
      return 0;
    if (j.link_en && ((g.link_region != 3'(j.link_base_unit / REGION_UNITS)) ||
                      (g.link_unit != 8'(j.link_base_unit % REGION_UNITS))))
      return 0;
    count = 0;
    for (int m = 0; m < RNTI_SLOTS; m++) begin
      bit found;
      if (!j.rnti_valid[m]) continue;
      count++;
      found = 0;
      for (int k = 0; k < a.dec_count[size]; k++) if (a.dec_rnti[size][k] == j.rnti[m]) found = 1;
      if (!found) return 0;
    end
    return count == a.dec_count[size];
  endfunction

  // Outcome of a job from the truth: one winner, ok for the RNTI slots it is alive for
  function automatic dec_outcome_t outcome_of(dec_job_t j, int slot_id);
    dec_outcome_t o;
    geometry_t g;
    string key;
    o = '0;
    o.tag = j.tag;
    o.status = OUTCOME_NODCI;
    g = '0;
    g.kind = j.kind;
    g.region = 3'(j.base_unit / REGION_UNITS);
    g.first_unit = 8'(j.base_unit % REGION_UNITS);
    g.level = j.units;
    g.e = j.e;
    g.link_en = j.link_en;
    g.link_region = j.link_en ? 3'(j.link_base_unit / REGION_UNITS) : '0;
    g.link_unit = j.link_en ? 8'(j.link_base_unit % REGION_UNITS) : '0;
    key = key_of(slot_id, g, int'(j.a));
    if (truth.exists(key)) begin
      truth_t t;
      t = truth[key];
      for (int m = 0; m < RNTI_SLOTS; m++) begin
        if (j.rnti_valid[m] && ((j.kind == DEC_PBCH) || (j.rnti[m] == t.rnti_a) || (j.rnti[m] == t.rnti_b))) begin
          o.ok_mask[m] = 1'b1;
        end
      end
      if (o.ok_mask != 0) begin
        o.status  = OUTCOME_OK;
        o.metric  = t.metric;
        o.payload = t.payload;
      end
    end
    // An adaptive decode that passes in its first pass reports list two
    o.list_size = 4'd8;
    if ((o.status == OUTCOME_OK) && (slot_id >= 0) && slots[slot_id].adaptive &&
        truth[key].first_pass) begin
      o.list_size = 4'd2;
    end
    return o;
  endfunction

  // Mark the sizes of every candidate that this accepted outcome answers
  task automatic on_outcome_accepted(input engine_job_t e);
    foreach (admitted[ring]) begin
      admitted_t a;
      a = admitted[ring];
      if (a.slot_id != e.slot_id || a.error || a.late_at_once || a.kind == DESC_UCI) continue;
      for (int s = 0; s < a.sizes; s++) begin
        if ((a.finish_cycle[s] < 0) && (a.a[s] == int'(e.job.a)) && (a.admit_cycle <= e.serial) &&
            (a.link_ring[s] == e.owner_ring) && (a.link_size[s] == int'(e.job.tag.size_index)) &&
            (a.geometry.kind == e.job.kind) && (a.geometry.level == e.job.units) &&
            (a.geometry.e == e.job.e) && (a.geometry.link_en == e.job.link_en) &&
            (!e.job.link_en || ((a.geometry.link_region == 3'(e.job.link_base_unit / REGION_UNITS)) &&
                                (a.geometry.link_unit == 8'(e.job.link_base_unit % REGION_UNITS)))) &&
            (a.geometry.region == 3'(e.job.base_unit / REGION_UNITS)) &&
            (a.geometry.first_unit == 8'(e.job.base_unit % REGION_UNITS))) begin
          bit covered;
          covered = 1;
          for (int k = 0; k < a.rnti_count; k++) begin
            bit found;
            found = (a.kind == DESC_PBCH);
            for (int m = 0; m < RNTI_SLOTS; m++) begin
              if (e.job.rnti_valid[m] && e.job.rnti[m] == a.rnti[k]) found = 1;
            end
            if (!found) covered = 0;
          end
          if (covered) admitted[ring].finish_cycle[s] = cycle;
        end
      end
    end
  endtask

  // Cycle from which every unit of a candidate, own and partner, is valid
  function automatic int units_ready(admitted_t a);
    int ready;
    ready = a.admit_cycle;
    for (int u = 0; u < int'(a.geometry.level); u++) begin
      int own;
      int partner;
      own = int'(a.geometry.region) * REGION_UNITS + int'(a.geometry.first_unit) + u;
      partner = int'(a.geometry.link_region) * REGION_UNITS + int'(a.geometry.link_unit) + u;
      if (unit_valid_cycle[own] < 0) return 32'h7FFF_FFFF;
      if (unit_valid_cycle[own] > ready) ready = unit_valid_cycle[own];
      if (a.geometry.link_en) begin
        if (unit_valid_cycle[partner] < 0) return 32'h7FFF_FFFF;
        if (unit_valid_cycle[partner] > ready) ready = unit_valid_cycle[partner];
      end
    end
    return ready;
  endfunction

  // Candidates whose own or partner units the last range query found valid. A
  // candidate counts as seen once both parts are.
  task automatic mark_seen();
    foreach (admitted[ring]) begin
      admitted_t a;
      int delay;
      a = admitted[ring];
      if (a.kind != DESC_DCI || a.error || a.recorded || a.slot_id < 0) continue;
      if (seen_cycle.exists(ring) || (a.geometry.level != answer_count)) continue;
      if (int'(a.geometry.region) * REGION_UNITS + int'(a.geometry.first_unit) == int'(answer_base)) begin
        seen_own[ring] = cycle;
      end
      if (a.geometry.link_en &&
          (int'(a.geometry.link_region) * REGION_UNITS + int'(a.geometry.link_unit) == int'(answer_base))) begin
        seen_link[ring] = cycle;
      end
      if (!seen_own.exists(ring) || (a.geometry.link_en && !seen_link.exists(ring))) continue;
      seen_cycle[ring] = cycle;
      delay = cycle - units_ready(a);
      if (delay > max_seen_delay) max_seen_delay = delay;
      if (delay > SWEEP_LIMIT) begin
        fail($sformatf("ring %0d seen ready %0d cycles after its units were valid", ring, delay));
      end
    end
  endtask

  // A decode must not start ahead of an older one that was seen ready in time
  // for the pick, three cycles before the job handshake
  task automatic check_reverse_start(input int owner_ring, input int owner_size);
    bit free;
    if (owner_ring < 0) begin
      fail($sformatf("dispatched job A %0d unit %0d has no owner", job.a, job.base_unit));
      return;
    end
    if (started.exists(owner_ring) && started[owner_ring][owner_size]) begin
      fail($sformatf("decode of ring %0d size %0d started twice", owner_ring, owner_size));
    end
    started[owner_ring][owner_size] = 1;
    free = (crowded_until < cycle - 4);
    if (free) order_checks++;
    foreach (admitted[ring]) begin
      admitted_t a;
      int ready;
      a = admitted[ring];
      if (ring > owner_ring || a.kind != DESC_DCI || a.error || a.recorded || a.slot_id < 0)
        continue;
      ready = units_ready(a);
      for (int z = 0; z < a.sizes; z++) begin
        if (ring == owner_ring && z >= owner_size) continue;
        if (started.exists(ring) && started[ring][z]) continue;
        if (seen_cycle.exists(ring) && seen_cycle[ring] <= cycle - 3) begin
          if (free) begin
            fail($sformatf(
                 "decode of ring %0d size %0d started before ring %0d size %0d, seen ready at cycle %0d",
                 owner_ring,
                 owner_size,
                 ring,
                 z,
                 seen_cycle[ring]
                 ));
          end
        end else if (ready <= cycle - 3) begin
          unseen_passes++;
        end
      end
    end
  endtask

  // A history candidate starts only once every older history candidate, of
  // either slot, has started or been answered. An expiry answers a pending one
  // at its expiry cycle, and the younger one can then show three cycles later.
  task automatic check_history_start(input int owner_ring);
    admitted_t h;
    h = admitted[owner_ring];
    if ((h.hist_job !== {job.sfn_check, job.sfn_bits, job.hist})) begin
      fail($sformatf("job of ring %0d carries history request %0h, expected %0h", owner_ring,
                     {job.sfn_check, job.sfn_bits, job.hist}, h.hist_job));
    end
    if (!h.history) return;
    history_starts++;
    foreach (admitted[ring]) begin
      admitted_t o;
      longint expiry;
      o = admitted[ring];
      if (ring >= owner_ring || !o.history || o.error || o.late_at_once || o.dropped) continue;
      if (!o.dec_pending[0]) continue;
      expiry = slots[o.slot_id].expiry_cycle;
      if (longint'(cycle) <= expiry + 2) begin
        fail($sformatf(
             "history candidate ring %0d started while older ring %0d of slot %0d waits (expiry %0d)",
             owner_ring, ring, o.slot_id, expiry));
      end else if (units_ready(h) < expiry) begin
        expiry_releases++;
      end
    end
  endtask

  // A history candidate whose units are ready and whose slot is closed, held
  // by an older one of the other slot whose units are not
  task automatic note_cross_waits();
    foreach (admitted[young]) begin
      admitted_t y;
      y = admitted[young];
      if (!y.history || y.error || y.late_at_once || y.dropped || !y.dec_pending[0]) continue;
      if (cross_waited.exists(young) || !slots[y.slot_id].closed) continue;
      if (units_ready(y) > cycle) continue;
      foreach (admitted[old]) begin
        admitted_t o;
        o = admitted[old];
        if (old >= young || !o.history || o.error || o.late_at_once || o.dropped) continue;
        if (!o.dec_pending[0] || o.slot_id == y.slot_id) continue;
        if (longint'(cycle) >= slots[o.slot_id].expiry_cycle) continue;
        if (units_ready(o) > cycle) begin
          cross_waited[young] = 1;
          cross_waits++;
          break;
        end
      end
    end
  endtask

  // Everything of the environment, once per cycle between clock edges
  initial begin
    int program_index;
    int pause_until;
    bit desc_live;
    int uci_take_count;
    bit range_answer;
    bit desc_taken;
    int clear_until;
    int clear_length;
    int clears;
    int first_clear;
    slot_open_desc_t head_open;

    // Under Verilator, $random(mode_seed) reseeds the generator that $urandom
    // uses unless this process has its own, so give it one from the run's seed
    if ($value$plusargs("verilator+seed+%d", seed)) process::self().srandom(seed);

    mode = "random";
    void'($value$plusargs("mode=%s", mode));
    slots_to_run = 12;
    void'($value$plusargs("slots=%d", slots_to_run));
    void'($value$plusargs("mode_seed=%d", mode_seed));
    deadline_min = 2000000;
    deadline_span = 0;
    unit_delay = 300;
    latency_min = 20;
    latency_span = 400;
    stall_percent = 20;
    close_gap = 0;
    big_slot_percent = 15;
    uci_stall = 0;
    mode_valid_percent = 30;
    glitch_per_mille = 1;
    if (mode == "modes") begin
      mode_valid_percent = 50;
      glitch_per_mille = 20;
      slots_to_run = 40;
    end
    if (mode == "expiry") begin
      deadline_min  = 300;
      deadline_span = 3000;
    end
    if (mode == "order") begin
      close_gap = 3 * TABLE + 40;
      big_slot_percent = 0;
      unit_delay = 0;
    end
    if (mode == "uci_stall") uci_stall = 1;
    // Gather stops for long stretches, so jobs sit in the job register as their slot expires
    gather_stalls = (mode == "expiry_stall");
    if (gather_stalls) begin
      deadline_min  = 300;
      deadline_span = 3000;
    end
    if (mode == "reverse") begin
      big_slot_percent = 0;
      unit_delay = 0;
      latency_min = 4;
      latency_span = 8;
      stall_percent = 0;
    end
    // One slot whose records all wait for the host far beyond its deadline
    if (mode == "result_full") begin
      deadline_min = 8000;
      slots_to_run = 1;
      big_slot_percent = 0;
    end
    plain_slots = (mode == "order") || (mode == "result_full");
    // History candidates over two open slots, with short deadlines and
    // regions whose units come late
    history_mode = (mode == "history");
    // UCI jobs at the admission limits ahead of a few plain slots
    uci_limits = (mode == "uci_limits");
    // One-cycle clears placed at the pop of a candidate, either in the cycle
    // the pop is shown (the host then never pops it) or in the cycle after
    // (the clear then reaches the sequencer during deduplication)
    clear_pop = (mode == "clear_pop");
    clear_mode = (mode == "clear") || clear_pop;
    if (uci_limits) slots_to_run = 3;
    // A popped candidate waits for its commit while the host takes no record
    commit_wait = (mode == "commit_wait") || (mode == "commit_clear");
    wait_clear = (mode == "commit_clear");
    if (commit_wait) begin
      hold_records = 1;
      commit_hold = $urandom_range(200, 600);
      if (wait_clear) rounds = CLEAR_ROUNDS;
    end
    if (history_mode) begin
      deadline_min = 1500;
      deadline_span = 4000;
      big_slot_percent = 0;
      latency_min = 20;
      latency_span = 200;
    end

    for (int r = 0; r < REGIONS; r++) begin
      region_base[r]  = UNIT_W'(r * REGION_UNITS);
      region_count[r] = UNIT_W'(REGION_UNITS);
    end
    for (int u = 0; u < LLR_UNITS; u++) unit_valid_cycle[u] = -1;

    if (commit_wait) build_commit_program();
    else build_program();

    desc_valid = 0;
    desc = '0;
    desc_index = '0;
    job_halted = 0;
    fast_nodes = 1;
    adaptive_list = 0;
    range_ok = 0;
    job_ready = 0;
    abort_busy = 0;
    outcome_valid = 0;
    outcome = '0;
    uci_ready = 0;
    uci_done_valid = 0;
    uci_done = '0;
    rec_ready = 0;
    program_index = 0;
    pause_until = 0;
    desc_live = 0;
    uci_take_count = 0;
    range_answer = 0;
    desc_taken = 0;
    clear_until = -1;
    clear_length = 0;
    clears = 0;
    first_clear = $urandom_range(1000, 4000);

    repeat (5) @(negedge clk);
    rst_n = 1;

    forever begin
      @(negedge clk);

      if ($isunknown({desc_ready, claim_valid, release_valid, range_valid, job_valid, abort_valid,
                      outcome_ready, stage_valid, uci_valid, count_decode, count_shared, count_late,
                      bad_desc, busy, stage_ready, uci_done_ready, rec_valid, handoff_valid}))
        fail("a valid, ready or count output is unknown");

      // Soft reset under traffic. The host hides its descriptor at once, and
      // the units drop everything not yet answered a cycle later.
      unit_clear = clear;
      clear = (cycle <= clear_until);
      if (mode == "clear" && !clear && cycle > 500 && (cycle == first_clear || $urandom_range(
              0, 2999
          ) == 0)) begin
        clear_length = $urandom_range(0, 3);
        clear_until = cycle + clear_length;
        clear = 1;
        clears++;
      end
      // The commit tests clear while the held candidate waits, one cycle
      // longer in each round, and firmware then starts over from ring index 0
      if (clear_request && !clear) begin
        clear_request = 0;
        clear_length = round;
        clear_until = cycle + clear_length;
        clear = 1;
        clears++;
        if (uncommitted.exists(held_ring)) cleared_before_commit++;
        hold_records = 0;
        ring_base = ring_next;
        desc_valid = 0;
        desc_live = 0;
        desc_taken = 0;
        while (program_index < program_q.size() && program_q[program_index].slot_id != RESUME_MARK)
          program_index++;
        pause_until = clear_until + 3;
      end
      if (clear_pop && !clear && cycle > 500 && cycle >= next_pop_clear) begin
        head_open = slot_open_desc_t'(desc);
        if ((cycle == dedup_clear_cycle) || ((pops_cancelled <= dedup_clears) && desc_ready &&
            desc_valid && ((head_open.kind == DESC_DCI) || (head_open.kind == DESC_PBCH)))) begin
          if (cycle == dedup_clear_cycle) dedup_clears++;
          else pops_cancelled++;
          clear_length = 0;
          clear_until = cycle;
          clear = 1;
          clears++;
          next_pop_clear = cycle + $urandom_range(800, 2000);
        end
      end
      if (unit_clear && (cycle - 1 == clear_until - clear_length)) begin
        foreach (admitted[ring]) if (!admitted[ring].recorded) admitted[ring].dropped = 1;
        uncommitted.delete();
        offered_index.delete();
        foreach (slots[k]) begin
          slots[k].done = 1;
          slots[k].released = 1;
        end
        current_slot = -1;
        engine_q.delete();
        report_q.delete();
        presented_valid = 0;
        held_valid = 0;
        jobs_in_flight  = 0;
        uci_q.delete();
        uci_expected.delete();
        range_answer = 0;
        for (int u = 0; u < LLR_UNITS; u++) unit_valid_cycle[u] = -1;
      end
      if (clear_until == cycle - 2) begin
        if (busy !== 1'b0 || entries_used !== 0 || open_slots !== 0) begin
          fail($sformatf(
               "after a soft reset busy %0b, %0d entries, %0d open slots",
               busy,
               entries_used,
               open_slots
               ));
        end
      end

      take_ctrl = {adaptive_list, fast_nodes};

      // Firmware turns the mode over after every slot_open, and inverts it for
      // short stretches in the middle of slots
      if (cycle > glitch_until && $urandom_range(0, 999) < glitch_per_mille) begin
        glitch_until = cycle + $urandom_range(1, 300);
        mode_flips++;
      end
      fast_nodes = base_mode ^ (cycle <= glitch_until);
      if (cycle > adaptive_glitch_until && mode_random(1000) < glitch_per_mille) begin
        adaptive_glitch_until = cycle + 1 + mode_random(300);
        mode_flips++;
      end
      adaptive_list = adaptive_base ^ (cycle <= adaptive_glitch_until);

      // A halted ring brings nothing more once the program is out
      job_halted = (mode == "halted") && (program_index >= program_q.size()) && !desc_valid;

      // Descriptor source: holds a descriptor until taken, skips pause markers
      if (desc_taken) begin
        desc_valid = 0;
        desc_live  = 0;
        desc_taken = 0;
        // Firmware rewrites the entry of a popped candidate at once, and the
        // bus shows it until the next descriptor
        if (uncommitted.exists(ring_next - 1)) begin
          desc = rewritten(desc);
          rewrite_shown[ring_next-1] = 1;
        end
      end
      // Late candidates until the writer's intake stops, and one more whose
      // record then waits in front of it. The writer's ready is looked at
      // three cycles after the last record command was offered.
      if (!desc_live && program_index < program_q.size() && cycle >= pause_until &&
          program_q[program_index].slot_id == FILL_MARK && uncommitted.num() == 0 &&
          cycle >= last_offer + 3) begin
        if (filled || round_fills >= FILL_LIMIT) begin
          program_index++;
        end else begin
          program_t filler;
          dci_desc_t d;
          filled = (stage_ready === 1'b0);
          d = dci_desc_t'(program_q[program_index].bits);
          d.tag = 8'(fills);
          filler.bits = DESC_W'(d);
          filler.slot_id = 0;
          program_q.insert(program_index, filler);
          fills++;
          round_fills++;
        end
      end
      if (!desc_live && program_index < program_q.size() &&
          program_q[program_index].slot_id == RESUME_MARK)
        program_index++;
      if (!desc_live && program_index < program_q.size() &&
          program_q[program_index].slot_id == ROUND_MARK && all_answered()) begin
        program_index++;
        round++;
        hold_records = 1;
        hold_since = cycle;
        held_ring = -1;
        filled = 0;
        round_fills = 0;
      end
      if (!desc_live && program_index < program_q.size() && cycle >= pause_until &&
          program_q[program_index].slot_id != FILL_MARK &&
          program_q[program_index].slot_id != ROUND_MARK) begin
        if (program_q[program_index].slot_id <= -2) begin
          pause_until = cycle + (-2 - program_q[program_index].slot_id);
          program_index++;
        end else begin
          desc = program_q[program_index].bits;
          desc_index = index_of(ring_next);
          desc_valid = 1;
          desc_live = 1;
          head_ctrl = {adaptive_list, fast_nodes};
        end
      end

      // Range answer for last cycle's query
      range_ok = range_answer;
      if (mode == "reverse" && range_answer) mark_seen();
      range_answer = 0;

      // Core outcome, an aborted one leaves when the abort is over
      if (cycle > abort_busy_until) begin
        for (int k = engine_q.size() - 1; k >= 0; k--) begin
          if (engine_q[k].aborting) engine_q.delete(k);
        end
        if (presented_valid && presented_stale) begin
          presented_valid = 0;
          presented_stale = 0;
        end
      end
      if (!presented_valid) begin
        foreach (engine_q[k]) begin
          if (!presented_valid && engine_q[k].done_cycle <= cycle &&
              ((engine_q[k].report_serial < 0) ||
               report_done.exists(engine_q[k].report_serial + 1))) begin
            presented = engine_q[k];
            presented_valid = 1;
            presented_stale = engine_q[k].aborting;
            engine_q.delete(k);
            break;
          end
        end
      end
      outcome_valid = presented_valid;
      outcome = presented_valid ? outcome_of(presented.job, presented.slot_id) : '0;
      abort_busy = (cycle <= abort_busy_until);

      // History pass reports, the earliest due first
      hist_report_valid = 0;
      hist_report_tag = '0;
      hist_report = '0;
      begin
        int first;
        first = -1;
        foreach (report_q[k]) begin
          if (report_q[k].due_cycle <= cycle &&
              (first < 0 || report_q[k].serial < report_q[first].serial)) first = k;
        end
        if (first >= 0 && !clear && !unit_clear) begin
          report_t rp;
          rp = report_q[first];
          report_q.delete(first);
          hist_report_valid = 1;
          hist_report_tag = rp.tag;
          hist_report = rp.report;
          report_done[rp.serial] = 1;
          if (rp.stale) begin
            stale_reports_sent++;
          end else if (rp.owner_ring >= 0 &&
                       longint'(cycle) <= slots[admitted[rp.owner_ring].slot_id].expiry_cycle) begin
            admitted[rp.owner_ring].report = rp.report;
            admitted[rp.owner_ring].reported = 1;
          end
        end
      end

      job_ready = ($urandom_range(0, 99) >= stall_percent) && !clear && !unit_clear;
      if (gather_stalls && cycle > gather_stall_until && $urandom_range(0, 399) == 0) begin
        gather_stall_until = cycle + $urandom_range(200, 2000);
      end
      if (cycle <= gather_stall_until) job_ready = 0;
      rec_ready = ($urandom_range(0, 99) >= stall_percent) && !clear && !unit_clear;
      if (mode == "result_full" && cycle < RING_STALL_CYCLES) rec_ready = 0;
      if (hold_records && cycle >= hold_since + HOLD_LIMIT) hold_records = 0;
      if (hold_records) rec_ready = 0;
      if (mode == "result_full" && cycle == RING_STALL_CYCLES && entries_used < 4) begin
        fail($sformatf("only %0d entries held when the host resumed", entries_used));
      end
      uci_ready = (uci_stall ? (cycle > 60000) : ($urandom_range(0, 99) >= 50)) && !clear &&
          !unit_clear;
      if (clear || unit_clear) outcome_valid = 0;

      // UCI completions
      uci_done_valid = 0;
      if (uci_q.size() > 0 && uci_q[0].done_cycle <= cycle) begin
        uci_done_valid = 1;
        uci_done.status = STATUS_OK;
        uci_done.tag = uci_q[0].job.tag;
        uci_done.ring_index = uci_q[0].job.ring_index;
        uci_done.admit_time = uci_q[0].job.admit_time;
      end

      #0.1;

      // Range query, answered next cycle
      if (range_valid) begin
        bit all_valid;
        all_valid = 1;
        for (int u = 0; u < range_count; u++) begin
          int unit;
          unit = int'(range_base) + u;
          if ((unit_valid_cycle[unit] < 0) || (unit_valid_cycle[unit] > cycle) || (unit_tag[unit] != range_tag)) begin
            all_valid = 0;
          end
        end
        range_answer = all_valid;
        answer_base  = range_base;
        answer_count = range_count;
      end

      // A slot_open over a current slot closes that slot with its own ring index and tag
      head_open = slot_open_desc_t'(desc);
      if (bad_desc && desc_valid && (head_open.kind == DESC_SLOT_OPEN)) begin
        if (current_slot < 0) begin
          fail(
              $sformatf(
              "bad-descriptor pulse for the slot_open at ring %0d without a current slot", ring_next
              ));
        end else begin
          slots[current_slot].closed = 1;
          slots[current_slot].close_ring = ring_next;
          slots[current_slot].close_tag = head_open.tag;
          current_slot = -1;
          implicit_closes++;
        end
      end

      // Commits of popped candidates. The command is offered from the cycle
      // after the commit until the writer takes it, and a late one is a record
      // command.
      if (commit_wait && stage_valid && !clear &&
          ((stage.op == STAGE_OPEN) || (stage.op == STAGE_RECORD))) begin
        int ring;
        offered_index[int'(stage.ring_index)] = 1;
        ring = ring_of(stage.ring_index);
        if (uncommitted.exists(ring)) begin
          if (ring == held_ring) held_wait = cycle - uncommitted[ring];
          uncommitted.delete(ring);
          last_offer = cycle;
        end
      end

      // Handshakes of this cycle
      if (desc_shown && desc_ready) begin
        // The next descriptor is captured in the commit cycle of the one before
        if (commit_wait) begin
          foreach (uncommitted[ring]) begin
            fail($sformatf("ring %0d popped before the commit of ring %0d", ring_next, ring));
          end
        end
        on_admit(desc, ring_next);
        // A candidate of an expired slot is deduplicated too, and answered
        // with late at its commit
        if (commit_wait && admitted.exists(ring_next) &&
            (admitted[ring_next].kind == DESC_DCI || admitted[ring_next].kind == DESC_PBCH) &&
            !admitted[ring_next].error) begin
          if (offered_index.exists(int'(index_of(ring_next))))
            fail($sformatf("ring %0d popped after its commit", ring_next));
          else uncommitted[ring_next] = cycle;
        end
        if (clear_pop && (pops_cancelled > dedup_clears) && cycle + 1 >= next_pop_clear &&
            admitted.exists(ring_next) && admitted[ring_next].slot_id >= 0 &&
            (admitted[ring_next].kind == DESC_DCI || admitted[ring_next].kind == DESC_PBCH) &&
            !admitted[ring_next].error && !admitted[ring_next].late_at_once) begin
          dedup_clear_cycle = cycle + 1;
        end
        ring_next++;
        program_index++;
        desc_taken = 1;
      end

      // Table entry of each candidate, which its jobs carry in their tag. The
      // command gives only the low 16 bits of the ring count.
      if (stage_valid && (stage.op == STAGE_OPEN) && !clear) begin
        int ring;
        ring = ring_of(stage.ring_index);
        if (!admitted.exists(ring)) fail($sformatf("entry %0d given to ring %0d", stage.entry, ring));
        entry_ring[int'(stage.entry)] = ring;
      end

      if (claim_valid) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (claim_regions[r]) begin
            for (int u = 0; u < REGION_UNITS; u++) begin
              int unit;
              unit = r * REGION_UNITS + u;
              unit_tag[unit] = claim_tag;
              unit_valid_cycle[unit] = cycle + 1 + $urandom_range(0, unit_delay);
            end
          end
        end
        if (history_mode) begin
          for (int r = 0; r < REGIONS; r++) begin
            int region_delay;
            if (!claim_regions[r]) continue;
            region_delay = ($urandom_range(0, 2) == 0) ? $urandom_range(1500, 4500) :
                $urandom_range(0, 60);
            for (int u = 0; u < REGION_UNITS; u++) begin
              unit_valid_cycle[r*REGION_UNITS+u] = cycle + 1 + region_delay;
            end
          end
        end
        if (mode == "reverse") begin
          geometry_t geometries[$];
          int offsets[$];
          // The claim comes a cycle before the slot_open's handshake
          geometries = reverse_geometry[slots.num()];
          offsets = reverse_offset[slots.num()];
          for (int c = 0; c < geometries.size(); c++) begin
            geometry_t g;
            g = geometries[c];
            for (int u = 0; u < int'(g.level); u++) begin
              unit_valid_cycle[int'(g.region)*REGION_UNITS+int'(g.first_unit)+u] =
                  cycle + 1 + REVERSE_LEAD + offsets[c];
              if (g.link_en) begin
                unit_valid_cycle[int'(g.link_region)*REGION_UNITS+int'(g.link_unit)+u] =
                    cycle + 1 + REVERSE_LEAD + offsets[c];
              end
            end
          end
        end
      end

      if (release_valid) begin
        int id;
        id = -1;
        foreach (slots[k]) begin
          if (!slots[k].released && slots[k].closed && slots[k].regions == release_regions && id < 0)
            id = k;
        end
        if (id < 0)
          fail($sformatf("release of regions %0h that no closed slot holds", release_regions));
        else slots[id].released = 1;
        // Gather must not be left reading units of the released regions
        foreach (engine_q[k]) begin
          if (id >= 0 && engine_q[k].slot_id == id && !engine_q[k].aborting) begin
            fail($sformatf("regions of slot %0d released before the abort of its decodes", id));
          end
        end
        for (int r = 0; r < REGIONS; r++) begin
          if (release_regions[r]) begin
            for (int u = 0; u < REGION_UNITS; u++) unit_valid_cycle[r*REGION_UNITS+u] = -1;
          end
        end
      end

      // A candidate admitted after its decode was dispatched does not attach to it
      if (!job_valid) job_shown = 0;
      if (job_valid && !job_shown) begin
        job_shown = 1;
        job_shown_cycle = cycle;
        job_owner = entry_ring.exists(int'(job.tag.entry)) ? entry_ring[int'(job.tag.entry)] : -1;
        if ((job_owner < 0) || !admitted[job_owner].dec_pending[job.tag.size_index]) begin
          fail($sformatf("job of entry %0d size %0d matches no pending decode of the model",
                         job.tag.entry, job.tag.size_index));
          job_owner = -1;
        end else if (!job_is_decode(job, job_owner, int'(job.tag.size_index))) begin
          fail($sformatf("job of entry %0d size %0d does not carry the key and RNTIs of ring %0d",
                         job.tag.entry, job.tag.size_index, job_owner));
          job_owner = -1;
        end else begin
          check_history_start(job_owner);
          admitted[job_owner].dec_pending[job.tag.size_index] = 0;
        end
      end

      if (job_valid && !job_ready) begin
        int slot_id;
        slot_id = slot_of_job(job);
        if (slot_id >= 0 && longint'(cycle) == slots[slot_id].expiry_cycle)
          jobs_waiting_at_expiry++;
      end

      if (job_valid && job_ready) begin
        engine_job_t e;
        int slot_id;
        slot_id = slot_of_job(job);
        if (slot_id < 0)
          fail($sformatf(
               "dispatched job A %0d unit %0d answers no open candidate", job.a, job.base_unit));
        if (slot_id >= 0 && job.fast_nodes !== slots[slot_id].fast) begin
          fail($sformatf(
               "job A %0d unit %0d of slot %0d has mode %0b", job.a, job.base_unit, slot_id,
               job.fast_nodes));
        end
        if (slot_id >= 0 && job.adaptive_list !== slots[slot_id].adaptive) begin
          fail($sformatf(
               "job A %0d unit %0d of slot %0d has adaptive flag %0b", job.a, job.base_unit,
               slot_id, job.adaptive_list));
        end
        if (slot_id >= 0 && longint'(cycle) > slots[slot_id].expiry_cycle) begin
          fail($sformatf(
               "gather took a job of slot %0d %0d cycles after its expiry",
               slot_id,
               longint'(cycle) - slots[slot_id].expiry_cycle
               ));
        end
        for (int u = 0; u < job.units; u++) begin
          if ((unit_valid_cycle[job.base_unit + u] < 0) || (unit_valid_cycle[job.base_unit + u] > cycle)) begin
            fail($sformatf("job dispatched before unit %0d was valid", job.base_unit + u));
          end
          if (job.link_en && ((unit_valid_cycle[job.link_base_unit + u] < 0) ||
                              (unit_valid_cycle[job.link_base_unit + u] > cycle))) begin
            fail($sformatf(
                 "job dispatched before partner unit %0d was valid", job.link_base_unit + u));
          end
        end
        if ((mode == "order" || mode == "reverse") && slot_id >= 0) begin
          int owner_ring;
          int owner_size;
          owner_ring = job_owner;
          owner_size = int'(job.tag.size_index);
          if (mode == "reverse") begin
            check_reverse_start(owner_ring, owner_size);
          end else if ((owner_ring >= 0) && last_dispatch_ring.exists(
                  slot_id
              ) && ((owner_ring < last_dispatch_ring[slot_id]) ||
                    ((owner_ring == last_dispatch_ring[slot_id]) &&
                     (owner_size <= last_dispatch_size[slot_id])))) begin
            fail($sformatf(
                 "decode of ring %0d size %0d dispatched after ring %0d size %0d",
                 owner_ring,
                 owner_size,
                 last_dispatch_ring[slot_id],
                 last_dispatch_size[slot_id]
                 ));
          end
          last_dispatch_ring[slot_id] = owner_ring;
          last_dispatch_size[slot_id] = owner_size;

          // Starts of a key that an older candidate of the slot also owns a decode of
          if (owner_ring >= 0) begin
            bit second;
            second = 0;
            foreach (admitted[ring]) begin
              if ((ring >= owner_ring) || (admitted[ring].slot_id != slot_id) ||
                  (admitted[ring].geometry != admitted[owner_ring].geometry)) continue;
              for (int z = 0; z < admitted[ring].sizes; z++) begin
                if ((admitted[ring].link_ring[z] == ring) &&
                    (admitted[ring].a[z] == admitted[owner_ring].a[owner_size]))
                  second = 1;
              end
            end
            if (second) second_decodes++;
          end
        end
        jobs_taken++;
        e.job = job;
        e.slot_id = slot_id;
        e.serial = job_shown_cycle;
        e.owner_ring = job_owner;
        job_shown = 0;
        e.aborting = 0;
        e.done_cycle = cycle + latency_min + $urandom_range(0, latency_span);
        e.report_serial = -1;
        if (job.hist.keep || (job.hist.combine_mask != '0)) begin
          report_t rp;
          rp.due_cycle = cycle + 1 + $urandom_range(0, latency_min);
          rp.tag = job.tag;
          rp.report.kept = job.hist.keep && 1'($urandom_range(0, 1));
          rp.report.combined_mask = job.hist.combine_mask & 4'($urandom_range(0, 15));
          rp.owner_ring = job_owner;
          rp.stale = 0;
          rp.serial = report_serial++;
          e.report_serial = rp.serial;
          report_q.push_back(rp);
          // The same entry under another generation, after the real report and
          // while the decode still runs, so only the generation tells them apart
          rp.due_cycle++;
          rp.tag.gen = rp.tag.gen + 1'b1;
          rp.report.kept = !rp.report.kept;
          rp.report.combined_mask = ~rp.report.combined_mask;
          rp.stale = 1;
          rp.serial = report_serial++;
          report_q.push_back(rp);
        end
        engine_q.push_back(e);
        jobs_in_flight++;
        if (jobs_in_flight > IN_FLIGHT_MAX)
          fail($sformatf("%0d decodes in flight", jobs_in_flight));
        last_progress = cycle;
      end

      // The table takes the held outcome in the first cycle after its handshake
      // in which the port is ready again, and only an outcome taken by the
      // expiry cycle counts. A merge backlog can hold it past the expiry.
      if (held_valid && outcome_ready) begin
        if ((held.slot_id >= 0) && (longint'(cycle) <= slots[held.slot_id].expiry_cycle))
          on_outcome_accepted(held);
        held_valid = 0;
      end

      if (outcome_valid && outcome_ready) begin
        held = presented;
        held_valid = 1;
        presented_valid = 0;
        if (presented_stale) stale_taken++;
        else jobs_in_flight--;
        presented_stale = 0;
      end

      if (abort_valid) begin
        // Aborted jobs may still finish until the abort is over
        abort_busy_until = cycle + $urandom_range(1, 8);
        foreach (engine_q[k]) begin
          if (engine_q[k].job.tag.slot_ctx == abort_slot_ctx && !engine_q[k].aborting) begin
            engine_q[k].aborting = 1;
            jobs_in_flight--;
            if ($urandom_range(0, 1) == 0) begin
              engine_q[k].done_cycle = cycle + $urandom_range(0, abort_busy_until - cycle);
            end
          end
        end
        // An aborted outcome may stay at the port while the abort is busy
        if (presented_valid && !(outcome_valid && outcome_ready) &&
            presented.job.tag.slot_ctx == abort_slot_ctx) begin
          jobs_in_flight--;
          presented_stale = 1;
        end
      end

      if (uci_valid && uci_ready) begin
        uci_pending_t p;
        if (uci_expected.size() == 0) begin
          fail("uci job that was never admitted");
        end else begin
          uci_desc_t u;
          u = uci_expected[0].desc;
          if (uci.ring_index !== index_of(uci_expected[0].ring)) begin
            fail($sformatf("uci job ring %0d, expected %0d", uci.ring_index, uci_expected[0].ring));
          end
          if ((uci.tag !== u.tag) || (uci.a !== u.a) || (uci.e !== u.e) ||
              (uci.address !== u.address)) begin
            fail($sformatf("uci job ring %0d carries tag %0h A %0d E %0d address %0h", uci.ring_index,
                           uci.tag, uci.a, uci.e, uci.address));
          end
          void'(uci_expected.pop_front());
        end
        p.job = uci;
        p.done_cycle = cycle + $urandom_range(5, 60);
        uci_q.push_back(p);
        last_progress = cycle;
      end

      if (uci_done_valid && uci_done_ready) void'(uci_q.pop_front());

      if (count_decode) decodes_started++;
      if (count_shared) shared_count++;
      if (count_late) late_pulses++;
      if (bad_desc) bad_pulses++;

      if (rec_valid && rec_ready) on_record(rec);

      if (history_mode) note_cross_waits();

      // One popped candidate is left waiting with the rewritten entry on the
      // bus and the writer's intake stopped, then the host takes records again
      // or clears
      if (commit_wait && held_ring < 0) begin
        foreach (uncommitted[ring]) begin
          if (held_ring < 0 && rewrite_shown.exists(ring) && stage_ready === 1'b0 &&
              cycle - uncommitted[ring] >= commit_hold) begin
            held_ring = ring;
            held_rounds++;
            if (wait_clear) clear_request = 1;
            else hold_records = 0;
          end
        end
      end

      // The dispatch order is checked only where nothing else could have held a pick
      if (jobs_in_flight >= IN_FLIGHT_MAX - 1 || (desc_valid && (head_open.kind == DESC_DCI))) begin
        crowded_until = cycle;
      end

      // End of the test
      if (program_index >= program_q.size() && (!desc_valid || desc_taken)) begin
        bit all_done;
        all_done = 1;
        foreach (admitted[ring])
        if (!admitted[ring].recorded && !admitted[ring].dropped) all_done = 0;
        foreach (slots[k])
        if (!slots[k].done && (slots[k].closed || mode != "halted")) all_done = 0;
        if (all_done && uci_q.size() == 0 && (!busy || mode == "halted")) begin
          if (engine_q.size() != 0 || presented_valid) begin
            fail("decodes still in the core after every record");
          end
          if ((mode == "expiry" || gather_stalls) && status_counts[STATUS_LATE] == 0)
            fail("no late record in an expiry run");
          if (gather_stalls && jobs_waiting_at_expiry == 0)
            fail("no job waited for gather as its slot expired");
          if (mode == "result_full" && status_counts[STATUS_LATE] != 0)
            fail("late record although every decode finished before the deadline");
          if (mode == "uci_stall" && decoded_early == 0)
            fail("no candidate decoded while the uplink stalled");
          if (clear_mode && clears == 0) fail("no soft reset happened");
          if (commit_wait) begin
            if (held_rounds != rounds) begin
              fail($sformatf("a popped candidate waited %0d cycles for the staging channel in %0d of %0d rounds (%0d late candidates)",
                             commit_hold, held_rounds, rounds, fills));
            end else if (wait_clear && (clears != rounds || cleared_before_commit != rounds)) begin
              fail($sformatf("%0d soft resets, %0d of them before the commit of the waiting candidate",
                             clears, cleared_before_commit));
            end
            if (wait_clear) begin
              $display("tb_seq %s: %0d rounds, %0d late candidates, each held candidate left waiting %0d cycles for its commit, soft resets of 1 to %0d cycles",
                       mode, rounds, fills, commit_hold, rounds);
            end else begin
              $display("tb_seq %s: %0d late candidates, ring %0d committed %0d cycles after its pop",
                       mode, fills, held_ring, held_wait);
            end
          end
          if (clear_pop && (pops_cancelled == 0 || dedup_clears == 0)) begin
            fail($sformatf("%0d pops cancelled and %0d clears during deduplication",
                           pops_cancelled, dedup_clears));
          end
          if (uci_limits) begin
            if (uci_two_admitted == 0 || uci_two_refused == 0)
              fail("no two-segment job admitted or none refused");
            $display("tb_seq uci_limits: %0d two-segment jobs admitted, %0d refused, %0d uci errors",
                     uci_two_admitted, uci_two_refused, uci_errors);
          end
          if (mode == "no_close" && implicit_closes == 0) fail("no slot was closed by a slot_open");
          if (history_mode) begin
            if (history_errors == 0) fail("no pbch kept into an entry of its own combine mask");
            if (solo_refused == 0) fail("no history or SFN-check candidate met a decode of its key");
            if (cross_waits == 0) fail("no history candidate waited for an older one of the other slot");
            if (expiry_releases == 0) fail("no expiry released a waiting history candidate");
            if (stale_reports_sent == 0) fail("no stale pass report was sent");
            if (history_records == 0) fail("no record carried history fields");
            $display(
                "tb_seq history: %0d history starts, %0d admission errors, %0d refused shares, %0d cross-slot waits, %0d expiry releases, %0d stale reports, %0d records with history fields",
                history_starts, history_errors, solo_refused, cross_waits, expiry_releases,
                stale_reports_sent, history_records);
          end
          if (clear_pop) begin
            $display("tb_seq clear_pop: %0d pops cancelled, %0d clears during deduplication",
                     pops_cancelled, dedup_clears);
          end
          if (mode == "order") begin
            $display("tb_seq order: %0d starts of a key that an older candidate owns a decode of",
                     second_decodes);
          end
          if (mode == "reverse") begin
            if (status_counts[STATUS_LATE] != 0) fail("late record in a slot with time to spare");
            if (order_checks == 0) fail("no dispatch was free to be checked for its order");
            if (unseen_passes == 0) fail("no decode started ahead of an older one not yet seen");
            $display(
                "tb_seq reverse: %0d dispatches checked, %0d passed an older decode not yet seen, ready seen at most %0d cycles after its units",
                order_checks, unseen_passes, max_seen_delay);
          end
          if (!clear_mode && !wait_clear) begin
            if (late_pulses != status_counts[STATUS_LATE]) begin
              fail($sformatf(
                   "%0d late pulses for %0d late records", late_pulses, status_counts[STATUS_LATE]
                   ));
            end
            if (bad_pulses != status_counts[STATUS_ERROR] + uci_errors + implicit_closes) begin
              fail($sformatf(
                   "%0d bad-descriptor pulses for %0d error records and %0d implicit closes",
                   bad_pulses,
                   status_counts[STATUS_ERROR] + uci_errors,
                   implicit_closes
                   ));
            end
            if (decodes_started != jobs_taken) begin
              fail($sformatf("%0d decode pulses for %0d jobs", decodes_started, jobs_taken));
            end
          end
          if (status_counts[STATUS_OK] == 0 || status_counts[STATUS_ERROR] == 0)
            fail("no ok or no error record");
          if (slots.num() >= 4 && (slot_modes[0] == 0 || slot_modes[1] == 0))
            fail($sformatf("slots of one mode only (%0d off, %0d on)", slot_modes[0], slot_modes[1]));
          if (slots.num() >= 4 && (adaptive_modes[0] == 0 || adaptive_modes[1] == 0)) begin
            fail($sformatf("slots of one adaptive mode only (%0d off, %0d on)", adaptive_modes[0],
                           adaptive_modes[1]));
          end
          if (mode == "modes") begin
            if (descriptor_over_ctrl[0] == 0 || descriptor_over_ctrl[1] == 0 ||
                write_while_waiting == 0 || write_ignored_while_waiting == 0 ||
                write_after_admission == 0 || first_pass_ok == 0) begin
              fail($sformatf(
                   "mode rules not all seen with two slots open: descriptor over CTRL %0d %0d, write while waiting %0d (ignored %0d), after admission %0d, first-pass ok %0d",
                   descriptor_over_ctrl[0], descriptor_over_ctrl[1], write_while_waiting,
                   write_ignored_while_waiting, write_after_admission, first_pass_ok));
            end
            $display(
                "tb_seq modes: descriptor over CTRL %0d fast, %0d adaptive; write while waiting %0d, ignored %0d; write after admission %0d; first-pass ok records %0d",
                descriptor_over_ctrl[0], descriptor_over_ctrl[1], write_while_waiting,
                write_ignored_while_waiting, write_after_admission, first_pass_ok);
          end
          if (errors == 0) begin
            $display(
                "PASS tb_seq mode %s: %0d descriptors, %0d slots (%0d fast), %0d records (ok %0d, nodci %0d, late %0d, error %0d), %0d decodes, %0d shared, %0d aborted outcomes taken, %0d implicit closes, %0d mode inversions",
                mode, ring_next, slots.num(), slot_modes[1], records_seen, status_counts[0],
                status_counts[1], status_counts[2], status_counts[3], decodes_started, shared_count,
                stale_taken, implicit_closes, mode_flips);
            if (gather_stalls) begin
              $display("tb_seq expiry_stall: %0d jobs waited for gather as their slot expired",
                       jobs_waiting_at_expiry);
            end
          end
          $finish;
        end
      end

      if (cycle - last_progress > WATCHDOG_IDLE) begin
        foreach (admitted[ring]) begin
          if (!admitted[ring].recorded && !admitted[ring].dropped) begin
            $display("  ring %0d slot %0d has no record", ring, admitted[ring].slot_id);
          end
        end
        fail("no progress, the sequencer hangs");
        $finish;
      end
      if (errors > 20) begin
        $display("FAIL tb_seq: too many errors");
        $finish;
      end
    end
  end

endmodule
