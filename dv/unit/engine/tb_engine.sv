// SC engine testbench: model cases fed through the buffer and table ports, one and two frames at a time
module tb_engine #(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX
);
  import rsl_pkg::*;

  // The engine can be built smaller than the package, which still sizes the cases and tables
  localparam int ENGINE_N_MAX = 1 << LOG_N_MAX;
  localparam int MAX_CASES = 64;
  localparam int TIMEOUT = 20000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  // Engine ports
  logic         [MOTHER_BUFFERS-1:0][ENGINE_N_MAX-1:0][LLR_W-1:0] mother_llr;
  logic         [MOTHER_BUFFERS-1:0]                              mother_full;
  dec_job_t     [MOTHER_BUFFERS-1:0]                              mother_job;
  logic         [MOTHER_BUFFERS-1:0]                              mother_release;
  code_tables_t                                                   tables         [MOTHER_BUFFERS];
  logic         [MOTHER_BUFFERS-1:0]                              tables_valid;
  logic         [MOTHER_BUFFERS-1:0]                              tables_release;
  logic                                                           abort_valid;
  logic                                                           abort_slot_ctx;
  logic                                                           abort_busy;
  logic                                                           outcome_valid;
  logic                                                           outcome_ready;
  dec_outcome_t                                                   outcome;
  logic         [        FRAMES-1:0]                              frames_busy;
  logic                                                           second_pass;

  rsl_sc_engine #(
      .LIST_SIZE(LIST_SIZE),
      .LOG_N_MAX(LOG_N_MAX)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (1'b0),
      .i_mother_llr    (mother_llr),
      .i_mother_full   (mother_full),
      .i_mother_job    (mother_job),
      .o_mother_release(mother_release),
      .i_tables        (tables),
      .i_tables_valid  (tables_valid),
      .o_tables_release(tables_release),
      .i_abort_valid   (abort_valid),
      .i_abort_slot_ctx(abort_slot_ctx),
      .o_abort_busy    (abort_busy),
      .o_outcome_valid (outcome_valid),
      .i_outcome_ready (outcome_ready),
      .o_outcome       (outcome),
      .o_second_pass   (second_pass),
      .o_frames_busy   (frames_busy)
  );

  // Cases
  int               case_count;
  int               case_a         [MAX_CASES];
  int               case_e         [MAX_CASES];
  int               case_kind      [MAX_CASES];
  int               case_n         [MAX_CASES];
  int               case_k         [MAX_CASES];
  int               case_rnti_valid[MAX_CASES];
  int               case_rnti      [MAX_CASES] [RNTI_SLOTS];
  int               case_et        [MAX_CASES];
  int               case_crc_init  [MAX_CASES];
  int               case_llr       [MAX_CASES] [     N_MAX];
  logic [N_MAX-1:0] case_frozen    [MAX_CASES];
  int               case_order     [MAX_CASES] [     K_MAX];
  int               case_ok_mask   [MAX_CASES];
  int               case_metric    [MAX_CASES];
  int               case_early     [MAX_CASES];
  int               case_list      [MAX_CASES];
  logic [A_MAX-1:0] case_payload   [MAX_CASES];

  int               errors = 0;
  bit               aborted        [MAX_CASES];
  bit               finished       [MAX_CASES];
  int               aborts_hit = 0;
  int               release_aborts = 0;

  task automatic read_cases(input string path);
    int    fd;
    int    value;
    string header;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    void'($fgets(header, fd));
    void'($fscanf(fd, "%d", case_count));
    if (case_count < 1 || case_count > MAX_CASES) begin
      $display("FAIL bad case count %0d", case_count);
      $finish;
    end
    for (int c = 0; c < case_count; c++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d",
              case_a[c],
              case_e[c],
              case_kind[c],
              case_n[c],
              case_k[c],
              case_rnti_valid[c]
          ) != 6) begin
        $display("FAIL unparsed case %0d", c);
        $finish;
      end
      if (case_n[c] > LOG_N_MAX) begin
        $display("FAIL case %0d has N = %0d, more than the engine takes", c, 1 << case_n[c]);
        $finish;
      end
      for (int r = 0; r < RNTI_SLOTS; r++) void'($fscanf(fd, "%d", case_rnti[c][r]));
      void'($fscanf(fd, "%d %d", case_et[c], case_crc_init[c]));
      for (int i = 0; i < (1 << case_n[c]); i++) void'($fscanf(fd, "%d", case_llr[c][i]));
      case_frozen[c] = '1;
      for (int i = 0; i < (1 << case_n[c]); i++) begin
        void'($fscanf(fd, "%d", value));
        case_frozen[c][i] = value[0];
      end
      for (int k = 0; k < case_k[c]; k++) void'($fscanf(fd, "%d", case_order[c][k]));
      void'($fscanf(fd, "%d %d %d", case_ok_mask[c], case_metric[c], case_early[c]));
      // An adaptive case also gives the list size of the pass that decides it
      case_list[c] = LIST_SIZE;
      if (case_et[c][2]) void'($fscanf(fd, "%d", case_list[c]));
      case_payload[c] = '0;
      for (int k = 0; k < case_a[c]; k++) begin
        if ($fscanf(fd, "%d", value) != 1) begin
          $display("FAIL unparsed payload of case %0d", c);
          $finish;
        end
        case_payload[c][k] = value[0];
      end
    end
    $fclose(fd);
  endtask

  // All-frozen node flags from the frozen mask
  function automatic logic [FROZEN_NODES-1:0] node_flags(input logic [N_MAX-1:0] frozen);
    logic [FROZEN_NODES-1:0] flags;
    flags = '0;
    for (int s = FROZEN_NODE_STAGE_LO; s <= FROZEN_NODE_STAGE_HI; s++) begin
      for (int j = 0; j < (N_MAX >> s); j++) begin
        logic all;
        all = 1'b1;
        for (int i = 0; i < (1 << s); i++) all = all && frozen[(j<<s)+i];
        flags[frozen_node_offset(s)+j] = all;
      end
    end
    return flags;
  endfunction

  // Type of the node of a stage whose first leaf is first, leaves at or above N frozen
  function automatic node_type_e type_of(input logic [N_MAX-1:0] frozen, input int stage,
                                         input int first);
    int count;
    int width;
    width = 1 << stage;
    count = 0;
    for (int i = 0; i < width; i++) count += int'(frozen[first+i]);
    if (count == width) return NODE_RATE0;
    if (count == 0) return NODE_RATE1;
    if (count == width - 1 && !frozen[first+width-1]) return NODE_REP;
    if (count == 1 && frozen[first]) return NODE_SPC;
    return NODE_MIXED;
  endfunction

  // Fast-node types from the frozen mask
  function automatic node_type_e [FROZEN_NODES-1:0] node_types(input logic [N_MAX-1:0] frozen);
    node_type_e [FROZEN_NODES-1:0] types;
    for (int s = FROZEN_NODE_STAGE_LO; s <= FROZEN_NODE_STAGE_HI; s++) begin
      for (int j = 0; j < (N_MAX >> s); j++) begin
        types[frozen_node_offset(s)+j] = type_of(frozen, s, j << s);
      end
    end
    return types;
  endfunction

  // What the decoding rules make of a case's tree: the number of sorts, and
  // the number of nodes decoded whole (repetition, rate-1, SPC) with the
  // leaves they cover. A repetition node of stage 7 descended to stage 4
  // gives the same records, sorts and node count, so only the leaves covered
  // tell it apart.
  typedef struct packed {
    int sorts;
    int nodes;
    int leaves;
  } walk_t;

  // Leaf by leaf, the highest node above a leaf that the walk takes whole
  // (rate-0, or a fast node in fast mode) covers it, and a leaf with no
  // such node is decoded alone
  function automatic walk_t expected_walk(input int c, input int list_size);
    walk_t walk;
    int    leaf;
    walk = '{0, 0, 0};
    leaf = 0;
    while (leaf < (1 << case_n[c])) begin
      int         whole;
      node_type_e kind;
      whole = 0;
      kind  = NODE_MIXED;
      for (int s = case_n[c]; s >= FROZEN_NODE_STAGE_LO; s--) begin
        node_type_e here;
        if (whole == 0 && s <= FROZEN_NODE_STAGE_HI) begin
          here = type_of(case_frozen[c], s, (leaf >> s) << s);
          if (here == NODE_RATE0 || (case_et[c][1] && (here == NODE_REP ||
              ((here == NODE_RATE1 || here == NODE_SPC) && s <= FAST_STAGE_HI)))) begin
            whole = s;
            kind  = here;
          end
        end
      end
      if (whole == 0) begin
        walk.sorts += int'(!case_frozen[c][leaf]);
        leaf++;
      end else begin
        int size;
        size = 1 << whole;
        if (kind != NODE_RATE0) begin
          walk.nodes++;
          walk.leaves += size;
        end
        if (kind == NODE_REP) walk.sorts += 1;
        else if (kind == NODE_RATE1) walk.sorts += (list_size - 1 < size) ? list_size - 1 : size;
        else if (kind == NODE_SPC) walk.sorts += ((list_size < size) ? list_size : size) - 1;
        leaf += size;
      end
    end
    return walk;
  endfunction

  task automatic load(input int b, input int c, input bit slot_ctx = 1'b0);
    code_tables_t t;
    dec_job_t     job;
    t = '0;
    t.n_log2 = N_LOG_W'(case_n[c]);
    t.k = K_W'(case_k[c]);
    t.a = A_W'(case_a[c]);
    t.kind = dec_kind_e'(case_kind[c]);
    t.crc_init = CRC_W'(case_crc_init[c]);
    t.frozen = case_frozen[c];
    t.frozen_node = node_flags(case_frozen[c]);
    t.node_type = node_types(case_frozen[c]);
    for (int k = 0; k < case_k[c]; k++) t.info_index[k] = K_W'(case_order[c][k]);
    job = '0;
    job.tag = dec_tag_t'(c);
    job.tag.slot_ctx = slot_ctx;
    job.kind = dec_kind_e'(case_kind[c]);
    job.e = E_W'(case_e[c]);
    job.a = A_W'(case_a[c]);
    job.rnti_valid = RNTI_SLOTS'(case_rnti_valid[c]);
    for (int r = 0; r < RNTI_SLOTS; r++) job.rnti[r] = RNTI_W'(case_rnti[c][r]);
    // Case flags: early termination, fast-node mode, adaptive list
    job.early_term = case_et[c][0];
    job.fast_nodes = case_et[c][1];
    job.adaptive_list = case_et[c][2];
    for (int i = 0; i < ENGINE_N_MAX; i++)
      mother_llr[b][i] = (i < (1 << case_n[c])) ? LLR_W'(case_llr[c][i]) : '0;
    mother_job[b] = job;
    tables[b] = t;
    mother_full[b] = 1'b1;
    tables_valid[b] = 1'b1;
  endtask

  // Buffer and table release, as rate recovery and the constructor do it
  always @(posedge i_clk) begin
    for (int b = 0; b < MOTHER_BUFFERS; b++) begin
      if (mother_release[b]) mother_full[b] <= 1'b0;
      if (tables_release[b]) tables_valid[b] <= 1'b0;
    end
  end

  function automatic int case_of(input dec_tag_t tag);
    dec_tag_t index;
    index = tag;
    index.slot_ctx = 1'b0;
    return int'(index);
  endfunction

  // Start and finish cycles per case
  longint cycle = 0;
  longint start_cycle   [MAX_CASES];
  int     done_count;
  longint busy_cycles;
  longint denied_cycles;

  always @(posedge i_clk) cycle <= cycle + 1;

  // The table release comes in the cycle after the frame's start
  always @(posedge i_clk) begin
    for (int b = 0; b < MOTHER_BUFFERS; b++) begin
      if (tables_release[b]) start_cycle[case_of(mother_job[b].tag)] = cycle - 1;
    end
    if (frames_busy != '0) busy_cycles++;
    for (int f = 0; f < FRAMES; f++) begin
      if (u_dut.req_valid[f] && !u_dut.grant[f]) denied_cycles++;
    end
  end

  // Sorter results and nodes decoded whole by each frame since its start
  walk_t                           frame_walk         [FRAMES];
  int                              walks_checked = 0;
  logic  [FRAMES-1:0]              node_started;
  logic  [FRAMES-1:0][N_LOG_W-1:0] node_started_stage;

  // Restarts of each frame since its start, and second-pass pulses against
  // the decodes that the model has decided at the full list
  int restarts        [FRAMES];
  int both_first_cycles = 0;
  int mixed_pass_cycles = 0;
  int second_count = 0;
  int second_expected = 0;

  // First-pass work still in flight when a first pass ends and its frame
  // waits to restart: a leaf sort or a node split in the sorter, a node row
  // in the node unit or a group, and CRC work queued. A sort is told apart at
  // the unit ports. It is a leaf sort when the frame's last leaf or node
  // fetch before it went to the leaf unit, and its kind is kept per frame
  // from the sorter's request to its result, as a frame has at most one sort
  // in flight.
  typedef enum int {
    FLIGHT_LEAF_SORT,
    FLIGHT_SPLIT,
    FLIGHT_NODE_ROW,
    FLIGHT_CRC,
    FLIGHTS
  } flight_e;

  int                             flight_count[FLIGHTS];
  logic [FRAMES-1:0]              first_stop;
  logic [FRAMES-1:0]              fetch_leaf;
  logic [FRAMES-1:0]              fetch_node;
  logic [FRAMES-1:0]              leaf_walk;
  logic [FRAMES-1:0]              sort_is_leaf;
  logic [FRAMES-1:0]              wait_seen;
  logic [FRAMES-1:0][FLIGHTS-1:0] flight_mask;

  for (genvar f = 0; f < FRAMES; f++) begin : g_walk_probe
    assign node_started[f]       = u_dut.g_frame[f].u_frame.node_start;
    assign node_started_stage[f] = u_dut.g_frame[f].u_frame.node_stage;
    assign fetch_leaf[f] = u_dut.g_frame[f].u_frame.o_req_valid && u_dut.g_frame[f].u_frame.i_grant &&
        !u_dut.g_frame[f].u_frame.o_req_sort && u_dut.g_frame[f].u_frame.o_req_leaf;
    assign fetch_node[f] = u_dut.g_frame[f].u_frame.o_req_valid && u_dut.g_frame[f].u_frame.i_grant &&
        !u_dut.g_frame[f].u_frame.o_req_sort &&
        (u_dut.g_frame[f].u_frame.o_fetch_node || u_dut.g_frame[f].u_frame.o_fetch_rep);
    assign first_stop[f] = u_dut.g_frame[f].u_frame.et_stop && u_dut.list_two[f];
  end

  always @(posedge i_clk) begin
    if (i_rst_n && $isunknown(outcome_valid)) begin
      $display("FAIL outcome valid unknown");
      errors++;
    end
    if (i_rst_n && $isunknown(frames_busy)) begin
      $display("FAIL frames busy %b", frames_busy);
      errors++;
    end
    if (i_rst_n && outcome_valid && outcome_ready) begin
      int c;
      c = case_of(outcome.tag);
      if ($isunknown(outcome.tag)) begin
        $display("FAIL outcome tag %h", outcome.tag);
        errors++;
      end else if (aborted[c]) begin
        $display("FAIL outcome for aborted case %0d", c);
        errors++;
      end else if (outcome.ok_mask !== RNTI_SLOTS'(case_ok_mask[c]) ||
          outcome.metric !== PM_W'(case_metric[c]) ||
          outcome.early_stop !== case_early[c][0] ||
          outcome.payload !== case_payload[c] || outcome.list_size !== LIST_FIELD_W'(case_list[c]) ||
          outcome.status !== ((case_ok_mask[c] != 0) ? OUTCOME_OK : OUTCOME_NODCI)) begin
        $display(
            "FAIL case %0d (A=%0d E=%0d): ok %h metric %0d stop %0d list %0d, expected ok %h metric %0d stop %0d list %0d%s",
            c, case_a[c], case_e[c], outcome.ok_mask, outcome.metric, outcome.early_stop,
            outcome.list_size, case_ok_mask[c], case_metric[c], case_early[c], case_list[c],
            (outcome.payload !== case_payload[c]) ? ", payload differs" : "");
        errors++;
      end else begin
        $display("case %0d A=%0d E=%0d N=%0d: %0d engine cycles%s", c, case_a[c], case_e[c],
                 1 << case_n[c], cycle - start_cycle[c],
                 case_et[c][2] ? $sformatf(", decided at list %0d", case_list[c]) : "");
      end
      // Exactly one restart for a decode that its second pass decides
      for (int f = 0; f < FRAMES; f++) begin
        if (u_dut.taken[f] && !aborted[c] &&
            restarts[f] != int'(case_et[c][2] && case_list[c] == LIST_SIZE)) begin
          $display("FAIL case %0d: %0d restarts of its frame", c, restarts[f]);
          errors++;
        end
      end
      if (case_et[c][2] && case_list[c] == LIST_SIZE) second_expected++;
      // An early stop ends the walk anywhere, so only whole decodes are compared
      if (!case_early[c][0] && !aborted[c]) begin
        walk_t expected;
        walk_t seen;
        expected = expected_walk(c, case_list[c]);
        seen = '{0, 0, 0};
        for (int f = 0; f < FRAMES; f++) if (u_dut.taken[f]) seen = frame_walk[f];
        if (seen != expected) begin
          $display(
              "FAIL case %0d (A=%0d E=%0d): %0d sorts, %0d whole nodes of %0d leaves, expected %0d, %0d, %0d",
              c, case_a[c], case_e[c], seen.sorts, seen.nodes, seen.leaves, expected.sorts,
              expected.nodes, expected.leaves);
          errors++;
        end
        walks_checked++;
      end
      done_count++;
      finished[c] = 1'b1;
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (u_dut.start[f] || u_dut.restart[f]) begin
        frame_walk[f] = '{0, 0, 0};
      end else begin
        if (u_dut.sorted_valid && u_dut.sorted_frame == FRAME_W'(f)) frame_walk[f].sorts++;
        if (node_started[f]) begin
          frame_walk[f].nodes++;
          frame_walk[f].leaves += 1 << node_started_stage[f];
        end
      end
    end
  end

  // Second passes counted against those expected, outside the abort rounds
  task automatic check_second_passes(input int count_before, input int expected_before);
    if (second_count - count_before != second_expected - expected_before) begin
      $display("FAIL %0d second passes counted, %0d expected", second_count - count_before,
               second_expected - expected_before);
      errors++;
    end
  endtask

  // Run all cases with at most `depth` decodes in the engine
  task automatic run(input int depth);
    int next;
    int started;
    int count_before;
    int expected_before;
    longint limit;
    count_before = second_count;
    expected_before = second_expected;
    next = 0;
    done_count = 0;
    busy_cycles = 0;
    denied_cycles = 0;
    limit = cycle + longint'(TIMEOUT) * case_count;
    while (done_count < case_count && cycle < limit) begin
      @(negedge i_clk);
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        if (next < case_count && !mother_full[b] && !tables_valid[b] && next - done_count < depth) begin
          load(b, next);
          next++;
        end
      end
    end
    if (done_count < case_count) begin
      $display("FAIL time-out with %0d of %0d cases done", done_count, case_count);
      errors++;
    end
    $display("%0d cases with up to %0d in flight: %0d busy cycles, %0d requests waited for a unit",
             case_count, depth, busy_cycles, denied_cycles);
    check_second_passes(count_before, expected_before);
  endtask

  // Wait until no buffer is loaded and no frame is busy. A frame that never
  // goes idle ends the run here, as every later step would wait for it too.
  task automatic wait_idle();
    longint limit;
    limit = cycle + TIMEOUT;
    while ((mother_full != '0 || tables_valid != '0 || frames_busy != '0) && cycle < limit) begin
      @(negedge i_clk);
    end
    if (cycle >= limit) begin
      $display("FAIL time-out waiting for the frames to go idle");
      $display("FAIL tb_engine with %0d errors", errors + 1);
      $finish;
    end
  endtask

  // Cases two at a time, both loaded in one cycle, so both frames reach the same nodes together
  task automatic run_pairs();
    int count_before;
    int expected_before;
    longint limit;
    count_before = second_count;
    expected_before = second_expected;
    done_count = 0;
    for (int c = 0; c + 1 < case_count; c += 2) begin
      wait_idle();
      finished[c]   = 1'b0;
      finished[c+1] = 1'b0;
      load(0, c);
      load(1, c + 1);
      limit = cycle + TIMEOUT;
      while (!(finished[c] && finished[c+1]) && cycle < limit) @(negedge i_clk);
      if (cycle >= limit) begin
        $display("FAIL time-out in the pair of cases %0d and %0d", c, c + 1);
        errors++;
        return;
      end
    end
    $display("%0d cases in pairs", done_count);
    check_second_passes(count_before, expected_before);
  endtask

  // Cases two at a time through buffer 0, the second loaded in the cycle after
  // the engine hands the buffer back, before the engine has seen it empty
  task automatic run_refill();
    longint limit;
    done_count = 0;
    for (int c = 0; c + 1 < case_count; c += 2) begin
      wait_idle();
      finished[c]   = 1'b0;
      finished[c+1] = 1'b0;
      load(0, c);
      limit = cycle + TIMEOUT;
      while (!mother_release[0] && cycle < limit) @(negedge i_clk);
      @(negedge i_clk);
      load(0, c + 1);

      while (!(finished[c] && finished[c+1]) && cycle < limit) @(negedge i_clk);
      if (cycle >= limit) begin
        $display("FAIL time-out in the refill of cases %0d and %0d", c, c + 1);
        errors++;
        return;
      end
    end
    $display("%0d cases with buffer 0 filled again on its release", done_count);
  endtask

  // Where an abort of an adaptive decode lands: anywhere after a delay, in
  // the first pass, in the wait before the restart, in the restart cycle
  // itself, or in the second pass
  typedef enum int {
    PHASE_ANY,
    PHASE_FIRST,
    PHASE_WAIT,
    PHASE_RESTART,
    PHASE_SECOND
  } abort_phase_e;

  abort_phase_e abort_phase = PHASE_ANY;
  int           phase_hits = 0;

  function automatic bit in_phase(input bit slot_ctx);
    for (int f = 0; f < FRAMES; f++) begin
      if (u_dut.busy[f] && u_dut.tag[f].slot_ctx == slot_ctx) begin
        case (abort_phase)
          PHASE_FIRST:   return u_dut.list_two[f] && u_dut.in_pass[f];
          PHASE_WAIT:    return u_dut.restart_wait[f] && !u_dut.restart[f];
          PHASE_RESTART: return u_dut.restart[f];
          PHASE_SECOND:  return !u_dut.list_two[f] && u_dut.in_pass[f] && restarts[f] > 0;
          default:       return 1'b1;
        endcase
      end
    end
    return 1'b0;
  endfunction

  // The last two cases, the second started a number of cycles after the
  // first. A first run at offset 0 measures when each frame becomes ready to
  // restart, and count offsets around their difference follow, so that at
  // some offset both frames are ready in the same cycle.
  int     both_ready_cycles = 0;
  longint ready_cycle      [FRAMES];

  // Last two cases, the second loaded offset cycles after the first
  task automatic run_last_pair(input int offset, output bit timed_out);
    longint limit;
    timed_out = 1'b0;
    wait_idle();
    finished[case_count-2] = 1'b0;
    finished[case_count-1] = 1'b0;
    ready_cycle = '{0, 0};
    load(0, case_count - 2);
    repeat (offset) @(negedge i_clk);
    load(1, case_count - 1);
    limit = cycle + TIMEOUT;
    while (!(finished[case_count-2] && finished[case_count-1]) && cycle < limit) @(negedge i_clk);
    if (cycle >= limit) begin
      $display("FAIL time-out at offset %0d", offset);
      errors++;
      timed_out = 1'b1;
    end
  endtask

  task automatic run_offsets(input int count);
    int count_before;
    int expected_before;
    int gap;
    bit timed_out;
    count_before = second_count;
    expected_before = second_expected;
    gap = 0;
    for (int step = 0; step <= count; step++) begin
      int offset;
      offset = (step == 0) ? 0 : gap - count / 2 + step - 1;
      if (offset < 0) continue;
      run_last_pair(offset, timed_out);
      if (timed_out) return;
      if (step == 0) gap = int'(ready_cycle[0] - ready_cycle[1]);
    end
    $display("%0d cycles with both frames ready to restart over %0d offsets around %0d", both_ready_cycles,
             count, gap);
    if (both_ready_cycles == 0) begin
      $display("FAIL the frames were never ready to restart in the same cycle");
      errors++;
    end
    check_second_passes(count_before, expected_before);
  endtask

  // The last two cases at every offset from 0 to count - 1, so that the
  // younger frame meets the older one's unit requests at many phases
  task automatic run_stagger(input int count);
    int count_before;
    int expected_before;
    int leaf_before;
    int hits;
    string offsets;
    bit timed_out;
    count_before = second_count;
    expected_before = second_expected;
    leaf_before = flight_count[FLIGHT_LEAF_SORT];
    offsets = "";
    for (int offset = 0; offset < count; offset++) begin
      hits = flight_count[FLIGHT_LEAF_SORT];
      run_last_pair(offset, timed_out);
      if (timed_out) return;
      if (flight_count[FLIGHT_LEAF_SORT] > hits) offsets = {offsets, $sformatf(" %0d", offset)};
    end
    $display("%0d offsets of the last two cases: %0d restarts with a leaf sort in flight, at offsets%s",
             count, flight_count[FLIGHT_LEAF_SORT] - leaf_before, offsets);
    check_second_passes(count_before, expected_before);
  endtask

  // Two decodes, one per slot context, and an abort of one context at a random time
  task automatic abort_round(input int first, input int second, input int delay,
                             input bit slot_ctx);
    int busy_length;
    int target;
    bit skip;
    longint limit;
    skip = 1'b0;
    wait_idle();
    finished[first]  = 1'b0;
    finished[second] = 1'b0;
    load(0, first, 1'b0);
    load(1, second, 1'b1);
    if (abort_phase == PHASE_ANY || abort_phase == PHASE_FIRST) begin
      repeat (delay) @(negedge i_clk);
    end
    if (abort_phase != PHASE_ANY) begin
      limit = cycle + TIMEOUT;
      while (!in_phase(slot_ctx) && !finished[slot_ctx ? second : first] && cycle < limit) begin
        @(negedge i_clk);
      end
      if (abort_phase == PHASE_SECOND) begin
        repeat (delay) begin
          if (!in_phase(slot_ctx)) break;
          @(negedge i_clk);
        end
      end
      // A decode that has left its phase, or never reached it, is not
      // aborted, so that no abort meets its outcome
      if (in_phase(slot_ctx)) phase_hits++;
      else skip = 1'b1;
    end

    target = slot_ctx ? second : first;
    if (!skip) begin
      // Rate recovery and the constructor drop the context's buffers themselves
      abort_valid    = 1'b1;
      abort_slot_ctx = slot_ctx;
      @(posedge i_clk);
      if (!finished[target]) begin
        aborted[target] = 1'b1;
        aborts_hit++;
      end
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        if (mother_full[b] && mother_job[b].tag.slot_ctx == slot_ctx) mother_full[b] <= 1'b0;
        if (tables_valid[b] && mother_job[b].tag.slot_ctx == slot_ctx) tables_valid[b] <= 1'b0;
      end
      @(negedge i_clk);
      abort_valid = 1'b0;
      busy_length = 0;
      while (abort_busy !== 1'b0 && busy_length <= 8) begin
        busy_length++;
        @(negedge i_clk);
      end
      if (busy_length > 8) begin
        $display("FAIL abort busy for %0d cycles", busy_length);
        errors++;
      end
    end

    limit = cycle + TIMEOUT;
    while ((frames_busy != '0 || (!finished[first] && !aborted[first]) ||
            (!finished[second] && !aborted[second])) && cycle < limit) begin
      @(negedge i_clk);
    end
    if (cycle >= limit) begin
      $display("FAIL time-out after the abort of case %0d", target);
      errors++;
    end
    aborted[first]  = 1'b0;
    aborted[second] = 1'b0;
  endtask

  // An abort of a decode's slot context in the cycle its frame gives the
  // buffer back. Rate recovery frees the buffer in the abort cycle and can
  // take the next job into it in the cycle after, so the engine's release
  // must not come then. The next job is loaded into the buffer as soon as
  // its full flag may rise again. A decode that keeps its buffer to the end
  // (an adaptive first pass that passes) is skipped.
  task automatic release_abort_round(input int first, input int second);
    longint limit;
    wait_idle();
    finished[first]  = 1'b0;
    finished[second] = 1'b0;
    load(0, first, 1'b1);
    limit = cycle + TIMEOUT;
    while ((u_dut.frame_release & ~u_dut.done) == '0 && !finished[first] && cycle < limit) begin
      @(negedge i_clk);
    end
    if (cycle >= limit) begin
      $display("FAIL time-out waiting for case %0d", first);
      errors++;
      return;
    end
    if (finished[first]) return;
    abort_valid    = 1'b1;
    abort_slot_ctx = 1'b1;
    @(posedge i_clk);
    if (!finished[first]) aborted[first] = 1'b1;
    mother_full[0]  <= 1'b0;
    tables_valid[0] <= 1'b0;
    @(negedge i_clk);
    abort_valid = 1'b0;
    if (mother_release[0]) begin
      $display("FAIL case %0d: buffer 0 released in the cycle after the abort that freed it",
               first);
      errors++;
    end
    release_aborts++;
    @(negedge i_clk);
    load(0, second, 1'b0);

    limit = cycle + TIMEOUT;
    while ((frames_busy != '0 || !finished[second]) && cycle < limit) @(negedge i_clk);
    if (cycle >= limit) begin
      $display("FAIL time-out after the abort of case %0d on its release", first);
      errors++;
    end
    aborted[first] = 1'b0;
  endtask

  initial begin
    string path;
    string phase_name;
    int    isolation_min;
    int    offsets;
    int    stagger;
    int    abort_delay;
    int    abort_from;
    int    delay;
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/engine/basic.txt";
    // Latest abort after the start of a round, which short codes need lower
    if (!$value$plusargs("abort_delay=%d", abort_delay)) abort_delay = 700;
    // With abort_from the 24 rounds step evenly from abort_from to abort_delay
    if (!$value$plusargs("abort_from=%d", abort_from)) abort_from = 0;
    if ($value$plusargs("abort_phase=%s", phase_name)) begin
      case (phase_name)
        "first":   abort_phase = PHASE_FIRST;
        "wait":    abort_phase = PHASE_WAIT;
        "restart": abort_phase = PHASE_RESTART;
        "second":  abort_phase = PHASE_SECOND;
        default: begin
          $display("FAIL unknown abort phase %s", phase_name);
          $finish;
        end
      endcase
    end
    if (!$value$plusargs("isolation_min=%d", isolation_min)) isolation_min = 0;
    read_cases(path);
    mother_full  = '0;
    tables_valid = '0;
    mother_llr   = '0;
    mother_job   = '0;
    for (int b = 0; b < MOTHER_BUFFERS; b++) tables[b] = '0;
    abort_valid = 1'b0;
    abort_slot_ctx = 1'b0;
    outcome_ready = 1'b1;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    run(1);
    if ($test$plusargs("pairs")) run_pairs();
    if ($test$plusargs("refill")) run_refill();
    if ($value$plusargs("offsets=%d", offsets)) run_offsets(offsets);
    if ($value$plusargs("stagger=%d", stagger)) run_stagger(stagger);
    run(2);
    for (int round = 0; round < 24; round++) begin
      int first;
      int second;
      first  = $urandom_range(case_count - 1);
      second = $urandom_range(case_count - 1);
      if (second == first) second = (first + 1) % case_count;
      if (abort_from > 0) delay = abort_from + round * (abort_delay - abort_from) / 23;
      else delay = $urandom_range(1, abort_delay);
      abort_round(first, second, delay, 1'($urandom));
    end
    $display("%0d of 24 aborts hit a running decode", aborts_hit);
    if (aborts_hit < 12) begin
      $display("FAIL too few aborts hit a decode");
      errors++;
    end
    if (abort_phase != PHASE_ANY) begin
      $display("%0d of 24 aborts hit the phase %s", phase_hits, abort_phase.name());
      if (phase_hits < 12) begin
        $display("FAIL too few aborts hit their phase");
        errors++;
      end
    end
    run(2);
    $display("%0d second passes; at first-pass ends in flight: %0d leaf sorts, %0d splits, %0d node rows, %0d CRC queues",
             second_count, flight_count[FLIGHT_LEAF_SORT], flight_count[FLIGHT_SPLIT],
             flight_count[FLIGHT_NODE_ROW], flight_count[FLIGHT_CRC]);
    for (int k = 0; k < FLIGHTS; k++) begin
      if (flight_count[k] < isolation_min) begin
        flight_e kind;
        kind = flight_e'(k);
        $display("FAIL fewer than %0d restarts with %s in flight", isolation_min, kind.name());
        errors++;
      end
    end
    $display("%0d cycles with both frames in first passes, %0d with one frame in each pass",
             both_first_cycles, mixed_pass_cycles);
    if ($test$plusargs("pass_mix") && (both_first_cycles == 0 || mixed_pass_cycles == 0)) begin
      $display("FAIL the two frames never ran both first passes or one pass each");
      errors++;
    end

    // After the counts above, so that they stay those of the main sequence
    for (int c = 0; release_aborts < 4 && c + 1 < case_count; c++) release_abort_round(c, c + 1);
    $display("%0d aborts in the cycle of a buffer's give-back", release_aborts);
    if (release_aborts == 0) begin
      $display("FAIL no abort met a buffer's give-back");
      errors++;
    end

    $display("%0d decodes walked the tree as the rules do", walks_checked);
    if (walks_checked == 0) begin
      $display("FAIL no decode had its walk checked");
      errors++;
    end
    if (errors == 0) $display("PASS tb_engine");
    else $display("FAIL tb_engine with %0d errors", errors);
    $finish;
  end

  // Restart and in-flight probes. They are placed after the main sequence so
  // that the random abort times of the existing tests stay as they were.

  // Cycles with both frames in first passes, and with one frame in each pass
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      bit second[FRAMES];
      for (int f = 0; f < FRAMES; f++) second[f] = u_dut.in_pass[f] && !u_dut.list_two[f] && restarts[f] > 0;
      if (&(u_dut.list_two & u_dut.in_pass)) both_first_cycles++;
      if (&u_dut.restart_ready) both_ready_cycles++;
      for (int f = 0; f < FRAMES; f++) if (u_dut.restart_ready[f] && ready_cycle[f] == 0) ready_cycle[f] = cycle;
      if ((u_dut.list_two[0] && u_dut.in_pass[0] && second[1]) ||
          (u_dut.list_two[1] && u_dut.in_pass[1] && second[0])) mixed_pass_cycles++;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && second_pass !== |u_dut.restart) begin
      $display("FAIL second-pass pulse %b with restarts %b", second_pass, u_dut.restart);
      errors++;
    end
    if (i_rst_n && second_pass) second_count++;
    for (int f = 0; f < FRAMES; f++) begin
      if (u_dut.start[f]) restarts[f] = 0;
      else if (u_dut.restart[f]) restarts[f]++;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_walk       <= '1;
      sort_is_leaf    <= '0;
      wait_seen       <= '0;
      flight_mask     <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        logic [FLIGHTS-1:0] seen;
        logic               sorted;
        seen = wait_seen[f] ? flight_mask[f] : '0;
        sorted = u_dut.u_sort.o_valid && u_dut.u_sort.o_frame == FRAME_W'(f);

        // Kind of the frame's sort in flight
        if (fetch_leaf[f]) leaf_walk[f] <= 1'b1;
        else if (fetch_node[f]) leaf_walk[f] <= 1'b0;
        if (u_dut.u_sort.i_valid && u_dut.u_sort.i_frame == FRAME_W'(f)) sort_is_leaf[f] <= leaf_walk[f];

        wait_seen[f] <= u_dut.restart_wait[f] || first_stop[f];
        if (first_stop[f]) begin
          if (u_dut.node_load[f] || u_dut.unit_valid[f] || u_dut.u_node.pending_r[f] ||
              (u_dut.u_node.rank_valid_r && u_dut.u_node.rank_frame_r == FRAME_W'(f))) begin
            seen[FLIGHT_NODE_ROW] = 1'b1;
          end
          if (!u_dut.crc_idle[f]) seen[FLIGHT_CRC] = 1'b1;
        end
        if (u_dut.restart_wait[f]) begin
          if (sorted) begin
            if (sort_is_leaf[f]) seen[FLIGHT_LEAF_SORT] = 1'b1;
            else seen[FLIGHT_SPLIT] = 1'b1;
          end
          if (u_dut.node_load[f] || u_dut.unit_valid[f] || u_dut.u_node.pending_r[f]) begin
            seen[FLIGHT_NODE_ROW] = 1'b1;
          end
          if (!u_dut.crc_idle[f] && !u_dut.restart[f]) seen[FLIGHT_CRC] = 1'b1;
        end
        flight_mask[f] <= seen;
        if (u_dut.restart[f]) begin
          for (int k = 0; k < FLIGHTS; k++) flight_count[k] += int'(flight_mask[f][k]);
        end
      end
    end
  end

endmodule
