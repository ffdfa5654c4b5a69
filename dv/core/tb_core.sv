// Reference-model cases through rsl_dec_core, checked bit for bit
module tb_core;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int MAX_RUNS = 2048;
  localparam int RUN_ID_W = $bits(dec_tag_t) - 1;
  localparam int DECODE_WATCHDOG = 30000;
  localparam int ABORT_BUSY_LIMIT = 8;
  // Cycles between a buffer's release at the end of a first pass and the outcome
  localparam int HOLD_SLACK = 20;
  // Level-16 budget of 1,500 cycles less the gather and record allowance
  localparam int LEVEL16_LIMIT = 1500 - 140;
  localparam int LEVEL16_A = 140;
  localparam int LEVEL16_E = 1728;
  // Leaves of a''(24) and a''(6) in the PBCH code, where the SFN check of a
  // standard decode can stop it
  localparam int PBCH_A24_LEAF = 441;
  localparam int PBCH_A6_LEAF = 469;

  typedef struct {
    int               a;
    int               e;
    int               kind;
    int               rnti_count;
    int               rnti[RNTI_SLOTS];
    int               early_term;
    int               linked;
    int               llr_base;
    int               ok_mask;
    int               metric;
    int               winner;
    int               et_leaf;
    int               error;
    int               list_size;
    logic [A_MAX-1:0] payload;
  } case_t;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  int                                            cycle = 0;
  int                                            errors = 0;

  // Core ports
  logic                                          clear;
  logic                                          job_valid;
  logic                                          job_ready;
  dec_job_t                                      job;
  logic                                          llr_valid;
  logic                                          llr_ready;
  logic signed  [GATHER_LLRS-1:0][SUM_LLR_W-1:0] llr;
  logic                                          llr_last;
  logic                                          abort_valid;
  logic                                          abort_slot_ctx;
  logic                                          abort_busy;
  logic                                          outcome_valid;
  logic                                          outcome_ready;
  dec_outcome_t                                  outcome;
  logic         [     FRAMES-1:0]                frames_busy;
  logic                                          second_pass;

  // Cases and runs
  string                                         cases_path;
  int                                            fd;
  case_t                                         cases                   [             $];
  int                                            llr_store               [             $];
  int                                            run_case                [      MAX_RUNS];
  bit                                            run_expected            [      MAX_RUNS];
  bit                                            run_seen                [      MAX_RUNS];
  int                                            run_accepted            [      MAX_RUNS];
  int                                            run_first               [      MAX_RUNS];
  int                                            run_stop_bit            [      MAX_RUNS];
  int                                            runs = 0;
  int                                            ready_percent = 100;
  bit                                            both_frames_busy = 1'b0;

  // Mother-code buffers as seen at the engine, for the start order
  int                                            buffer_filled           [MOTHER_BUFFERS];
  bit                                            buffer_started          [MOTHER_BUFFERS];
  bit                                            buffer_was_full         [MOTHER_BUFFERS];
  int                                            run_buffer              [      MAX_RUNS];
  int                                            fills = 0;
  int                                            buffer_starts = 0;
  bit                                            third_waiting = 1'b0;
  int                                            second_passes = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) if (rst_n && second_pass) second_passes++;

  rsl_dec_core u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .i_llr_valid     (llr_valid),
      .o_llr_ready     (llr_ready),
      .i_llr           (llr),
      .i_llr_last      (llr_last),
      .i_abort_valid   (abort_valid),
      .i_abort_slot_ctx(abort_slot_ctx),
      .o_abort_busy    (abort_busy),
      .o_outcome_valid (outcome_valid),
      .i_outcome_ready (outcome_ready),
      .o_outcome       (outcome),
      .o_second_pass   (second_pass),
      .o_frames_busy   (frames_busy)
  );

  // Case file reader
  task automatic read_int(output int value);
    int c;
    bit negative;
    bit digits;
    value = 0;
    negative = 1'b0;
    digits = 1'b0;
    c = $fgetc(fd);
    forever begin
      if (c == "#") begin
        while (c != -1 && c != "\n") c = $fgetc(fd);
      end else if (c == " " || c == "\n" || c == "\t" || c == "\r") begin
        c = $fgetc(fd);
      end else begin
        break;
      end
    end
    if (c == "-") begin
      negative = 1'b1;
      c = $fgetc(fd);
    end
    while (c >= "0" && c <= "9") begin
      value  = value * 10 + (c - "0");
      digits = 1'b1;
      c      = $fgetc(fd);
    end
    if (!digits || !(c == -1 || c == " " || c == "\n" || c == "\t" || c == "\r")) begin
      $display("FAIL tb_core: %s: unparsed text after %0d cases", cases_path, cases.size());
      $fatal(1);
    end
    if (negative) value = -value;
  endtask

  task automatic read_cases();
    int count;
    int extra;
    fd = $fopen(cases_path, "r");
    if (fd == 0) begin
      $display("FAIL tb_core: cannot open %s", cases_path);
      $fatal(1);
    end
    read_int(count);
    for (int n = 0; n < count; n++) begin
      case_t item;
      int value;
      read_int(item.a);
      read_int(item.e);
      read_int(item.kind);
      read_int(item.rnti_count);
      for (int s = 0; s < RNTI_SLOTS; s++) read_int(item.rnti[s]);
      read_int(item.early_term);
      read_int(item.linked);
      if (item.a < 1 || item.a > A_MAX || item.e < 1 || item.e > E_MAX || item.kind > 1 ||
          item.rnti_count < 1 || item.rnti_count > RNTI_SLOTS || item.early_term > 63) begin
        $display("FAIL tb_core: %s: case %0d has a bad header", cases_path, n);
        $fatal(1);
      end
      item.llr_base = llr_store.size();
      for (int k = 0; k < item.e; k++) begin
        read_int(value);
        llr_store.push_back(value);
      end
      read_int(item.ok_mask);
      read_int(item.metric);
      read_int(item.winner);
      read_int(item.et_leaf);
      read_int(item.error);
      read_int(item.list_size);
      if (item.list_size != LIST_SIZE && item.list_size != FIRST_PASS_LIST) begin
        $display("FAIL tb_core: %s: case %0d has list size %0d", cases_path, n, item.list_size);
        $fatal(1);
      end
      item.payload = '0;
      for (int k = 0; k < item.a; k++) begin
        read_int(value);
        item.payload[k] = value[0];
      end
      cases.push_back(item);
    end
    // Nothing may follow the last case
    extra = $fgetc(fd);
    while (extra == " " || extra == "\n" || extra == "\r" || extra == "\t") extra = $fgetc(fd);
    if (extra != -1) begin
      $display("FAIL tb_core: %s: text after case %0d", cases_path, count);
      $fatal(1);
    end
    $fclose(fd);
    if (cases.size() == 0) begin
      $display("FAIL tb_core: %s holds no cases", cases_path);
      $fatal(1);
    end
  endtask

  function automatic dec_job_t make_job(input int index, input int run, input logic slot_ctx);
    dec_job_t header;
    case_t item;
    item = cases[index];
    header = '0;
    header.tag = dec_tag_t'({slot_ctx, RUN_ID_W'(run)});
    header.kind = (item.kind == 1) ? DEC_PBCH : DEC_DCI;
    header.units = AL_W'((item.e + UNIT_LLRS - 1) / UNIT_LLRS);
    header.link_en = item.linked[0];
    header.e = E_W'(item.e);
    header.a = A_W'(item.a);
    for (int s = 0; s < RNTI_SLOTS; s++) begin
      header.rnti_valid[s] = (s < item.rnti_count);
      header.rnti[s] = (s < item.rnti_count) ? RNTI_W'(item.rnti[s]) : '0;
    end
    // Case flags: early termination, fast-node mode, adaptive list, SFN check
    // and the expected a''(6) and a''(24)
    header.early_term = item.early_term[0];
    header.fast_nodes = item.early_term[1];
    header.adaptive_list = item.early_term[2];
    header.sfn_check = item.early_term[3];
    header.sfn_bits = item.early_term[5:4];
    return header;
  endfunction

  // Header, then LLR beats with random gaps
  task automatic send_case(input int index, input logic slot_ctx, input bit expect_outcome,
                           input int gap_percent, output int run);
    case_t item;
    int beats;
    item = cases[index];
    run  = runs++;
    if (run >= MAX_RUNS) begin
      $display("FAIL tb_core: more than %0d decodes", MAX_RUNS);
      $fatal(1);
    end
    run_case[run]     = index;
    run_expected[run] = expect_outcome;
    run_seen[run]     = 1'b0;
    run_first[run]    = -1;
    run_buffer[run]   = -1;
    run_stop_bit[run] = -1;

    while ($urandom_range(99) < gap_percent) @(negedge clk);
    job       = make_job(index, run, slot_ctx);
    job_valid = 1'b1;
    wait_handshake(1'b1, run);
    run_accepted[run] = cycle;
    job_valid         = 1'b0;
    job               = 'x;

    beats             = (item.e + GATHER_LLRS - 1) / GATHER_LLRS;
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(99) < gap_percent) @(negedge clk);
      for (int i = 0; i < GATHER_LLRS; i++) begin
        int k;
        k = b * GATHER_LLRS + i;
        llr[i] = (k < item.e) ? SUM_LLR_W'(llr_store[item.llr_base+k]) : SUM_LLR_W'($urandom);
      end
      llr_last  = (b == beats - 1);
      llr_valid = 1'b1;
      wait_handshake(1'b0, run);
      llr_valid = 1'b0;
      llr_last  = 1'b0;
      llr       = 'x;
    end
  endtask

  // Hold valid from a falling edge until ready is seen at a rising edge
  task automatic wait_handshake(input bit header, input int run);
    int waited;
    waited = 0;
    @(posedge clk);
    while (!(header ? job_ready : llr_ready)) begin
      waited++;
      if (waited > DECODE_WATCHDOG) begin
        $display("FAIL tb_core: %s of decode %0d not taken after %0d cycles",
                 header ? "header" : "LLR beat", run, waited);
        $fatal(1);
      end
      @(posedge clk);
    end
    @(negedge clk);
  endtask

  // Original index of the last CRC or SFN bit that each frame checked before
  // an early stop
  int sfn_stops_checked = 0;

  for (genvar f = 0; f < FRAMES; f++) begin : g_stop_probe
    int checked_bit = -1;

    always @(posedge clk) begin
      if (rst_n && u_dut.u_engine.g_frame[f].u_frame.et_stop) begin
        int run;
        run = int'(u_dut.u_engine.g_frame[f].u_frame.o_tag) & ((1 << RUN_ID_W) - 1);
        if (run < MAX_RUNS) run_stop_bit[run] = checked_bit;
      end
      if (u_dut.u_engine.g_frame[f].u_frame.crc_bit || u_dut.u_engine.g_frame[f].u_frame.sfn_bit) begin
        checked_bit = int'(u_dut.u_engine.g_frame[f].u_frame.o_info_index);
      end
    end
  end

  // Outcome check
  always @(posedge clk) begin
    if (rst_n && frames_busy == '1) both_frames_busy <= 1'b1;
    if (rst_n && $isunknown({outcome_valid, job_ready, llr_ready, frames_busy})) begin
      $display("FAIL cycle %0d: outcome valid %b, job ready %b, LLR ready %b, frames busy %b",
               cycle, outcome_valid, job_ready, llr_ready, frames_busy);
      errors++;
    end
    if (rst_n && outcome_valid) begin
      int run;
      run = int'(outcome.tag) & ((1 << RUN_ID_W) - 1);
      if (run < runs && run_first[run] < 0) run_first[run] = cycle;
      if (outcome_ready) check_outcome(run);
    end
  end

  task automatic check_outcome(input int run);
    case_t item;
    outcome_e status;
    logic [A_MAX-1:0] payload_mask;
    logic [A_MAX-1:0] expected_payload;
    if ($isunknown(outcome.tag) || run >= runs || run_seen[run]) begin
      $display("FAIL cycle %0d: outcome with unknown or repeated tag %h", cycle, outcome.tag);
      errors++;
      return;
    end
    run_seen[run] = 1'b1;
    item = cases[run_case[run]];
    if (!run_expected[run]) begin
      $display("FAIL cycle %0d: outcome for aborted decode %0d (case %0d)", cycle, run,
               run_case[run]);
      errors++;
      return;
    end
    status = (item.error != 0) ? OUTCOME_ERROR : (item.ok_mask != 0) ? OUTCOME_OK : OUTCOME_NODCI;
    payload_mask = (A_MAX'(1) << item.a) - 1'b1;
    expected_payload = (item.ok_mask != 0) ? item.payload : '0;
    if (outcome.status !== status || outcome.ok_mask !== RNTI_SLOTS'(item.ok_mask) ||
        outcome.metric !== ((item.ok_mask != 0) ? PM_W'(item.metric) : '0) ||
        outcome.early_stop !== (item.et_leaf >= 0) ||
        outcome.list_size !== LIST_FIELD_W'(item.list_size)) begin
      $display(
          "FAIL case %0d (decode %0d, A %0d E %0d): status %0d ok %b metric %0d stop %b list %0d, expected %0d %b %0d %b %0d",
          run_case[run], run, item.a, item.e, outcome.status, outcome.ok_mask, outcome.metric,
          outcome.early_stop, outcome.list_size, status, RNTI_SLOTS'(item.ok_mask), item.metric,
          item.et_leaf >= 0, item.list_size);
      errors++;
    end
    if ((outcome.payload & payload_mask) !== expected_payload) begin
      $display("FAIL case %0d (decode %0d): payload %h, expected %h", run_case[run], run,
               outcome.payload & payload_mask, expected_payload);
      errors++;
    end
    // A standard decode with the SFN check stops at the bit whose leaf the
    // model names, a''(24), a''(6) or else a CRC bit
    if (item.early_term[3:1] == 3'b100 && item.et_leaf >= 0) begin
      int stop_bit;
      stop_bit = (item.et_leaf == PBCH_A24_LEAF) ? 24 : (item.et_leaf == PBCH_A6_LEAF) ? 6 : -1;
      if ((stop_bit >= 0) ? run_stop_bit[run] != stop_bit : run_stop_bit[run] < item.a) begin
        $display("FAIL case %0d (decode %0d): stopped after bit %0d, expected the bit of leaf %0d",
                 run_case[run], run, run_stop_bit[run], item.et_leaf);
        errors++;
      end
      if (stop_bit >= 0) sfn_stops_checked++;
    end
    $display("case %0d (decode %0d): A %0d E %0d %s, %0d engine cycles", run_case[run], run,
             item.a, item.e, status.name(), run_first[run] - run_accepted[run]);
  endtask

  // Start order. A decode must start from the oldest full buffer that no frame
  // has taken, whatever the buffer's index.
  always @(posedge clk) begin
    int held;
    int waiting;
    if (!rst_n || clear) begin
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        buffer_was_full[b] = 1'b0;
        buffer_started[b]  = 1'b0;
      end
    end else begin
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        if (u_dut.mother_full[b] && !buffer_was_full[b]) begin
          int run;
          buffer_filled[b] = fills++;
          buffer_started[b] = 1'b0;
          run = int'(u_dut.mother_job[b].tag) & ((1 << RUN_ID_W) - 1);
          if (run < MAX_RUNS) run_buffer[run] = b;
        end
        if (!u_dut.mother_full[b]) buffer_started[b] = 1'b0;
        buffer_was_full[b] = u_dut.mother_full[b];
      end
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        if (u_dut.tables_release[b]) begin
          buffer_starts++;
          if (!u_dut.mother_full[b] || buffer_started[b]) begin
            $display("FAIL cycle %0d: start from buffer %0d, which is not waiting full", cycle, b);
            errors++;
          end
          for (int other = 0; other < MOTHER_BUFFERS; other++) begin
            if (other != b && buffer_was_full[other] && !buffer_started[other] &&
                buffer_filled[other] < buffer_filled[b]) begin
              $display(
                  "FAIL cycle %0d: start from buffer %0d while buffer %0d, full earlier, waits",
                  cycle, b, other);
              errors++;
            end
          end
          buffer_started[b] = 1'b1;
        end
      end
      held = 0;
      waiting = 0;
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        if (u_dut.mother_full[b] && buffer_started[b]) held++;
        if (u_dut.mother_full[b] && !buffer_started[b]) waiting++;
      end
      if (held == FRAMES && waiting != 0) third_waiting = 1'b1;
    end
  end

  // Outcome held while stalled, except across an abort or a clear
  logic         held_valid = 1'b0;
  dec_outcome_t held_outcome;

  always @(posedge clk) begin
    if (rst_n && held_valid && (outcome_valid !== 1'b1 || outcome !== held_outcome)) begin
      $display("FAIL cycle %0d: outcome changed from tag %h to %h (valid %b) while stalled", cycle,
               held_outcome.tag, outcome.tag, outcome_valid);
      errors++;
    end
    held_valid   <= rst_n && outcome_valid && !outcome_ready && !abort_valid && !clear;
    held_outcome <= outcome;
  end

  // Backpressure on outcomes
  always @(negedge clk) begin
    outcome_ready <= ($urandom_range(99) < ready_percent);
  end

  // Wait until the buffer of a decode is full
  task automatic wait_filled(input int run);
    int waited;
    waited = 0;
    while (run_buffer[run] < 0 && waited < DECODE_WATCHDOG) begin
      waited++;
      @(negedge clk);
    end
    if (run_buffer[run] < 0) begin
      $display("FAIL tb_core: the buffer of decode %0d never became full", run);
      $fatal(1);
    end
  endtask

  // Wait until every decode sent so far has answered
  task automatic drain(input string phase);
    int waited;
    waited = 0;
    forever begin
      bit pending;
      pending = 1'b0;
      for (int r = 0; r < runs; r++) begin
        if (run_expected[r] && !run_seen[r]) begin
          pending = 1'b1;
          if (cycle - run_accepted[r] > DECODE_WATCHDOG) begin
            $display("FAIL tb_core: %s: decode %0d (case %0d) has no outcome after %0d cycles",
                     phase, r, run_case[r], DECODE_WATCHDOG);
            $fatal(1);
          end
        end
      end
      if (!pending) break;
      @(negedge clk);
    end
    // Quiet period, so a late or extra outcome is seen here
    repeat (50) @(negedge clk);
  endtask

  function automatic int pick_case(input bit longest);
    int best;
    best = -1;
    foreach (cases[i]) begin
      if (cases[i].ok_mask != 0) begin
        if (best < 0 || (longest ? cases[i].e > cases[best].e : cases[i].e < cases[best].e))
          best = i;
      end
    end
    return best;
  endfunction

  // Passing case with the largest mother code, then the largest payload, so
  // the longest decode in engine cycles
  function automatic int pick_slowest();
    int best;
    int best_n;
    best   = -1;
    best_n = 0;
    foreach (cases[i]) begin
      int n;
      n = int'(mother_code_log2(K_W'(cases[i].a + CRC_W), E_W'(cases[i].e)));
      if (cases[i].ok_mask != 0 && cases[i].kind == 0) begin
        if (best < 0 || n > best_n || (n == best_n && cases[i].a > cases[best].a)) begin
          best   = i;
          best_n = n;
        end
      end
    end
    return best;
  endfunction

  task automatic abort_context(input logic slot_ctx);
    int busy_cycles;
    abort_valid    = 1'b1;
    abort_slot_ctx = slot_ctx;
    @(negedge clk);
    abort_valid = 1'b0;
    busy_cycles = 0;
    while (abort_busy) begin
      busy_cycles++;
      @(negedge clk);
    end
    if (busy_cycles > ABORT_BUSY_LIMIT) begin
      $display("FAIL tb_core: abort busy for %0d cycles", busy_cycles);
      errors++;
    end
  endtask

  // Buffer that rate recovery shows full with the job of a run, or -1
  function automatic int full_buffer_of(input int run, input logic slot_ctx);
    for (int b = 0; b < MOTHER_BUFFERS; b++) begin
      if (u_dut.u_rate_recover.o_buffer_full[b] === 1'b1 &&
          u_dut.u_rate_recover.o_buffer_job[b].tag === dec_tag_t'({slot_ctx, RUN_ID_W'(run)}))
        return b;
    end
    return -1;
  endfunction

  // Two long decodes of slot context 0, both held in their first passes
  task automatic start_two_first_passes(input int index, output int first_run,
                                        output int second_run);
    int waited;
    send_case(index, 1'b0, 1'b1, 0, first_run);
    send_case(index, 1'b0, 1'b1, 0, second_run);
    waited = 0;
    while (frames_busy !== '1 && waited < DECODE_WATCHDOG) begin
      waited++;
      @(negedge clk);
    end
    if (frames_busy !== '1 || run_first[first_run] >= 0 || run_first[second_run] >= 0) begin
      $display("FAIL tb_core: frames %b, outcomes at %0d and %0d, before the third decode",
               frames_busy, run_first[first_run], run_first[second_run]);
      errors++;
    end
  endtask

  // Abort of a slot context in the cycle its decode's buffer becomes full,
  // with both frames in adaptive first passes and gather idle, and one cycle
  // before and after. A fill delay is measured first on the same traffic.
  // Every later decode must find the buffer free again.
  task automatic abort_at_fill();
    int long_case;
    int short_case;
    int fill_delay;
    int first_run;
    int second_run;
    int third_run;
    int next_run;
    int seconds_before;
    int used;
    int busy_cycles;
    bit stale;
    bit buffer_used[MOTHER_BUFFERS];

    // First-pass decodes: the longest and the shortest
    long_case  = -1;
    short_case = -1;
    foreach (cases[i]) begin
      if (cases[i].early_term[2] && cases[i].list_size == FIRST_PASS_LIST &&
          cases[i].ok_mask != 0 && cases[i].error == 0) begin
        if (long_case < 0 || cases[i].e > cases[long_case].e) long_case = i;
        if (short_case < 0 || cases[i].e < cases[short_case].e) short_case = i;
      end
    end
    if (long_case < 0 || cases[long_case].e != LEVEL16_E || cases[short_case].e >= cases[long_case].e) begin
      $display("FAIL tb_core: no level-16 and short first-pass cases for the abort at fill");
      errors++;
      return;
    end
    ready_percent  = 100;
    seconds_before = second_passes;

    // Fill delay of the third decode, from its last beat to its buffer shown full
    start_two_first_passes(long_case, first_run, second_run);
    send_case(short_case, 1'b1, 1'b1, 0, third_run);
    fill_delay = 0;
    while (full_buffer_of(third_run, 1'b1) < 0 && fill_delay < DECODE_WATCHDOG) begin
      fill_delay++;
      @(negedge clk);
    end
    if (fill_delay < 2 || fill_delay >= DECODE_WATCHDOG || frames_busy !== '1) begin
      $display("FAIL tb_core: third buffer full %0d cycles after the last beat, frames %b",
               fill_delay, frames_busy);
      errors++;
      return;
    end
    drain("fill delay");
    $display("abort at fill: buffer full %0d cycles after the last beat", fill_delay);

    for (int offset = -1; offset <= 1; offset++) begin
      int expected_buffer;
      start_two_first_passes(long_case, first_run, second_run);
      send_case(short_case, 1'b1, 1'b0, 0, third_run);
      repeat (fill_delay - 1 + offset) @(negedge clk);

      // Abort sampled at the edge that writes the last LLR when the offset is 0
      if ((offset > 0) != (full_buffer_of(third_run, 1'b1) >= 0)) begin
        $display("FAIL tb_core: abort offset %0d: third buffer full %b at the abort, fill delay moved",
                 offset, full_buffer_of(third_run, 1'b1) >= 0);
        errors++;
      end
      if (frames_busy !== '1 || run_first[first_run] >= 0 || run_first[second_run] >= 0) begin
        $display("FAIL tb_core: abort offset %0d: frames %b not both in first passes", offset,
                 frames_busy);
        errors++;
      end
      abort_valid    = 1'b1;
      abort_slot_ctx = 1'b1;
      @(negedge clk);
      abort_valid = 1'b0;

      // Watch past the abort window, because a last write that slips past the
      // abort marks its buffer full a few cycles later
      stale = 1'b0;
      busy_cycles = 0;
      for (int waited = 0; waited < ABORT_BUSY_LIMIT + fill_delay + 8; waited++) begin
        if (abort_busy !== 1'b0) busy_cycles++;
        for (int b = 0; b < MOTHER_BUFFERS; b++) begin
          if (!stale && u_dut.u_rate_recover.o_buffer_full[b] !== 1'b0 &&
              u_dut.u_rate_recover.o_buffer_job[b].tag.slot_ctx !== 1'b0) begin
            $display("FAIL tb_core: abort offset %0d: buffer %0d full with the aborted job %0d cycles after the abort",
                     offset, b, waited + 1);
            errors++;
            stale = 1'b1;
          end
        end
        @(negedge clk);
      end
      if (busy_cycles > ABORT_BUSY_LIMIT) begin
        $display("FAIL tb_core: abort offset %0d: abort busy for %0d cycles", offset, busy_cycles);
        errors++;
      end
      if (offset <= 0 && run_buffer[third_run] >= 0) begin
        $display("FAIL tb_core: abort offset %0d: buffer %0d of the aborted decode became full",
                 offset, run_buffer[third_run]);
        errors++;
      end

      // The freed buffer takes the next header while both first passes still run
      expected_buffer = (MOTHER_BUFFERS * (MOTHER_BUFFERS - 1)) / 2 - run_buffer[first_run] -
          run_buffer[second_run];
      send_case(short_case, 1'b0, 1'b1, 0, next_run);
      wait_filled(next_run);
      if (run_first[first_run] >= 0 || run_first[second_run] >= 0 ||
          run_buffer[next_run] != expected_buffer) begin
        $display(
            "FAIL tb_core: abort offset %0d: next decode in buffer %0d, expected %0d, outcomes at %0d and %0d",
            offset, run_buffer[next_run], expected_buffer, run_first[first_run],
            run_first[second_run]);
        errors++;
      end
      drain("abort at fill");
      $display("abort at fill: offset %0d, next decode in buffer %0d", offset, run_buffer[next_run]);
    end

    // All three buffers again, each decode answered
    foreach (buffer_used[b]) buffer_used[b] = 1'b0;
    third_waiting = 1'b0;
    start_two_first_passes(long_case, first_run, second_run);
    send_case(short_case, 1'b1, 1'b1, 0, third_run);
    wait_filled(third_run);
    drain("after the aborts at fill");
    buffer_used[run_buffer[first_run]]  = 1'b1;
    buffer_used[run_buffer[second_run]] = 1'b1;
    buffer_used[run_buffer[third_run]]  = 1'b1;
    used = 0;
    foreach (buffer_used[b]) used += int'(buffer_used[b]);
    if (used != MOTHER_BUFFERS || !third_waiting) begin
      $display("FAIL tb_core: buffers %0d, %0d and %0d after the aborts at fill, third waited %b",
               run_buffer[first_run], run_buffer[second_run], run_buffer[third_run], third_waiting);
      errors++;
    end
    if (second_passes != seconds_before) begin
      $display("FAIL tb_core: %0d second passes in the first-pass decodes",
               second_passes - seconds_before);
      errors++;
    end
  endtask

  // Soft reset of the core: no ready from the cycle after it rises, since
  // rate recovery registers the clear, and idle afterwards
  task automatic clear_core(input int length);
    ready_percent = 0;
    @(negedge clk);
    clear = 1'b1;
    for (int index = 0; index < length; index++) begin
      @(posedge clk);
      if (index > 0 && (job_ready || llr_ready) !== 1'b0) begin
        $display("FAIL tb_core: ready asserted during a clear");
        errors++;
      end
      @(negedge clk);
    end
    clear = 1'b0;
    if (frames_busy !== '0) begin
      $display("FAIL tb_core: frames %b still busy after %0d cycles of clear", frames_busy, length);
      errors++;
    end
    ready_percent = 100;
  endtask

  initial begin
    int run;
    int level16_worst;
    int level16_count;
    int long_case;
    int slow_case;
    int expected_second;
    int short_case;

    clear = 1'b0;
    job_valid = 1'b0;
    job = 'x;
    llr_valid = 1'b0;
    llr = 'x;
    llr_last = 1'b0;
    abort_valid = 1'b0;
    abort_slot_ctx = 1'b0;
    if (!$value$plusargs("cases=%s", cases_path)) begin
      $display("FAIL tb_core: no +cases=<file>");
      $fatal(1);
    end
    read_cases();
    $display("tb_core: %0d cases from %s", cases.size(), cases_path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Every case, with valid gaps and outcome backpressure. Each adaptive
    // decode that the first pass does not decide restarts exactly once.
    expected_second = 0;
    second_passes   = 0;
    foreach (cases[i]) begin
      if (cases[i].early_term[2] && cases[i].list_size == LIST_SIZE && cases[i].error == 0)
        expected_second++;
    end
    foreach (cases[i]) begin
      int gap;
      case (i % 3)
        0: gap = 0;
        1: gap = 10;
        default: gap = 40;
      endcase
      ready_percent = ((i / 8) % 2 == 0) ? 100 : 50;
      send_case(i, 1'b0, 1'b1, gap, run);
    end
    drain("all cases");
    ready_percent = 100;
    $display("second passes = %0d", second_passes);
    if (second_passes != expected_second) begin
      $display("FAIL tb_core: %0d second passes, expected %0d", second_passes, expected_second);
      errors++;
    end

    // Level 16 alone, without gaps or backpressure
    level16_worst = 0;
    level16_count = 0;
    foreach (cases[i]) begin
      // An adaptive decode that needs its second pass runs about twice as long,
      // and the budget is set for a candidate that decodes cleanly
      if (cases[i].a == LEVEL16_A && cases[i].e == LEVEL16_E &&
          !(cases[i].early_term[2] && cases[i].list_size == LIST_SIZE)) begin
        int cycles;
        send_case(i, 1'b0, 1'b1, 0, run);
        drain("level 16");
        cycles = run_first[run] - run_accepted[run];
        level16_count++;
        if (cycles > level16_worst) level16_worst = cycles;
      end
    end
    if (level16_count != 0) begin
      $display("level16 cycles = %0d", level16_worst);
      if (level16_worst > LEVEL16_LIMIT) begin
        $display("FAIL tb_core: level-16 decode took %0d cycles, limit %0d", level16_worst,
                 LEVEL16_LIMIT);
        errors++;
      end
    end

    long_case  = pick_case(1'b1);
    slow_case  = pick_slowest();
    short_case = pick_case(1'b0);
    if (long_case >= 0 && slow_case >= 0) begin
      int first_run;
      int second_run;
      int third_run;
      int fourth_run;
      int abort_wait;

      // Two long decodes back to back share the engine
      both_frames_busy = 1'b0;
      send_case(long_case, 1'b0, 1'b1, 0, first_run);
      send_case(long_case, 1'b0, 1'b1, 0, second_run);
      drain("two frames");
      if (!both_frames_busy) begin
        $display("FAIL tb_core: two decodes back to back never held both frames");
        errors++;
      end

      // Abort a decode in flight, then decode normally
      if (!$value$plusargs("abort_wait=%d", abort_wait)) abort_wait = 200;
      send_case(long_case, 1'b1, 1'b0, 0, first_run);
      repeat (abort_wait) @(negedge clk);
      if (run_first[first_run] >= 0) begin
        $display("FAIL tb_core: decode %0d ended before its abort", first_run);
        errors++;
      end
      abort_context(1'b1);
      send_case(short_case, 1'b0, 1'b1, 0, second_run);
      drain("abort in flight");

      // In adaptive mode a frame holds its buffer through a first pass, so while
      // two long first passes run and a third decode waits full, no header is
      // taken until one of the passes has ended.
      if (cases[slow_case].early_term[2]) begin
        int outcome_at;
        third_waiting = 1'b0;
        send_case(slow_case, 1'b0, 1'b1, 0, first_run);
        send_case(slow_case, 1'b0, 1'b1, 0, second_run);
        send_case(short_case, 1'b0, 1'b1, 0, third_run);
        send_case(short_case, 1'b0, 1'b1, 0, fourth_run);
        outcome_at = run_first[first_run];
        if (outcome_at < 0 || (run_first[second_run] >= 0 && run_first[second_run] < outcome_at))
          outcome_at = run_first[second_run];
        if (outcome_at < 0) begin
          repeat (HOLD_SLACK) @(negedge clk);
          outcome_at = (run_first[first_run] >= 0) ? run_first[first_run] : run_first[second_run];
        end
        if (!third_waiting || outcome_at < 0 || run_accepted[fourth_run] < outcome_at - HOLD_SLACK) begin
          $display(
              "FAIL tb_core: header taken at %0d, first outcome of the held passes at %0d, third waited %b",
              run_accepted[fourth_run], outcome_at, third_waiting);
          errors++;
        end
        drain("buffers held through first passes");
      end else begin
        // Abort after the top-stage G, once the next decode holds the freed buffer.
        // The third decode waits full in the spare buffer. The older frame reaches
        // its G first, so the fourth decode is bound to the buffer of the first,
        // and the third must still start before it.
        send_case(slow_case, 1'b1, 1'b0, 0, first_run);
        send_case(slow_case, 1'b0, 1'b1, 0, second_run);
        send_case(short_case, 1'b0, 1'b1, 0, third_run);
        send_case(short_case, 1'b0, 1'b1, 0, fourth_run);
        if (run_first[first_run] >= 0) begin
          $display("FAIL tb_core: decode %0d ended before the re-bound buffer was filled",
                   first_run);
          errors++;
        end
        wait_filled(fourth_run);
        if (run_buffer[fourth_run] != run_buffer[first_run]) begin
          $display("FAIL tb_core: decode %0d took buffer %0d, not buffer %0d of the first decode",
                   fourth_run, run_buffer[fourth_run], run_buffer[first_run]);
          errors++;
        end
        abort_context(1'b1);
        send_case(short_case, 1'b0, 1'b1, 0, run);
        send_case(short_case, 1'b0, 1'b1, 10, run);
        drain("abort with a re-bound buffer");
      end
    end else begin
      $display("FAIL tb_core: no passing case for the abort and overlap checks");
      errors++;
    end

    // Three decodes in flight: both frames hold their buffers while the third
    // decode waits full. An abort of their slot context hands back all three
    // buffers and table entries, and the next decodes are correct.
    if (long_case >= 0) begin
      int runs_aborted[3];
      int waited;
      third_waiting = 1'b0;
      send_case(slow_case, 1'b1, 1'b0, 0, runs_aborted[0]);
      send_case(slow_case, 1'b1, 1'b0, 0, runs_aborted[1]);
      send_case(short_case, 1'b1, 1'b0, 0, runs_aborted[2]);
      waited = 0;
      while (!third_waiting && waited < DECODE_WATCHDOG) begin
        waited++;
        @(negedge clk);
      end
      if (!third_waiting) begin
        $display("FAIL tb_core: no third decode waited full while both frames held buffers");
        errors++;
      end
      wait_filled(runs_aborted[2]);
      waited = 0;
      while (u_dut.tables_valid[run_buffer[runs_aborted[2]]] !== 1'b1 && waited < DECODE_WATCHDOG) begin
        waited++;
        @(negedge clk);
      end
      repeat (20) @(negedge clk);
      for (int r = 0; r < 3; r++) begin
        if (run_first[runs_aborted[r]] >= 0) begin
          $display("FAIL tb_core: decode %0d ended before the abort of three", runs_aborted[r]);
          errors++;
        end
      end
      if (u_dut.mother_full !== '1 || u_dut.tables_valid[run_buffer[runs_aborted[2]]] !== 1'b1) begin
        $display("FAIL tb_core: buffers full %b, tables valid %b before the abort of three",
                 u_dut.mother_full, u_dut.tables_valid);
        errors++;
      end
      abort_context(1'b1);
      @(posedge clk);
      if (u_dut.mother_full !== '0 || u_dut.tables_valid !== '0 ||
          u_dut.u_rate_recover.owned_r !== '0 || frames_busy !== '0) begin
        $display("FAIL tb_core: after the abort of three, full %b, owned %b, tables %b, frames %b",
                 u_dut.mother_full, u_dut.u_rate_recover.owned_r, u_dut.tables_valid, frames_busy);
        errors++;
      end
      @(negedge clk);
      send_case(short_case, 1'b0, 1'b1, 0, run);
      send_case(long_case, 1'b0, 1'b1, 0, run);
      send_case(short_case, 1'b1, 1'b1, 10, run);
      drain("after the abort of three");
    end

    // A younger short decode finishes first and waits at the port until the
    // older long one is done, then both leave under random backpressure
    if (long_case >= 0) begin
      int first_run;
      int second_run;
      send_case(long_case, 1'b0, 1'b1, 0, first_run);
      send_case(short_case, 1'b0, 1'b1, 0, second_run);
      ready_percent = 0;
      while (!outcome_valid && cycle - run_accepted[first_run] < DECODE_WATCHDOG) @(negedge clk);
      if ($isunknown(
              outcome.tag
          ) || (int'(outcome.tag) & ((1 << RUN_ID_W) - 1)) != second_run) begin
        $display("FAIL tb_core: the short decode was not presented first");
        errors++;
      end
      // Long enough for the long decode to finish behind it
      repeat (2 * LEVEL16_LIMIT) @(negedge clk);
      ready_percent = 30;
      drain("stalled outcome");
      ready_percent = 100;
    end

    // Abort of a slot context in every cycle around its frame start. The start
    // offset is measured on a plain decode first, and after every abort the core
    // must be idle once abort busy falls.
    if (short_case >= 0) begin
      int start_offset;
      int returned;
      send_case(short_case, 1'b1, 1'b1, 0, run);
      returned = cycle;
      while (frames_busy == '0 && cycle - returned < DECODE_WATCHDOG) @(negedge clk);
      start_offset = cycle - returned;
      drain("start offset");
      for (int offset = 0; offset <= start_offset + 2; offset++) begin
        send_case(short_case, 1'b1, 1'b0, 0, run);
        repeat (offset) @(negedge clk);
        abort_context(1'b1);
        if (frames_busy !== '0) begin
          $display("FAIL tb_core: frames %b busy after an abort %0d cycles after the last beat",
                   frames_busy, offset);
          errors++;
        end
        drain("abort at start");
      end
      send_case(short_case, 1'b1, 1'b1, 0, run);
      drain("after aborts at start");
      $display("aborts at start: offsets 0 to %0d, frame start at %0d", start_offset + 2,
               start_offset);
    end

    if ($test$plusargs("abort_fill")) abort_at_fill();

    // Clear with two decodes in flight, then decode normally. clear_from and
    // clear_to step the clear through a range of delays after the second header.
    if ($test$plusargs("clear") && long_case >= 0) begin
      int clear_from;
      int clear_to;
      int clear_step;
      if (!$value$plusargs("clear_from=%d", clear_from)) clear_from = 300;
      if (!$value$plusargs("clear_to=%d", clear_to)) clear_to = clear_from;
      if (!$value$plusargs("clear_step=%d", clear_step)) clear_step = 1;
      for (int delay = clear_from; delay <= clear_to; delay += clear_step) begin
        int first_run;
        int second_run;
        send_case(long_case, 1'b0, 1'b0, 0, first_run);
        send_case(long_case, 1'b0, 1'b0, 0, second_run);
        repeat (delay) @(negedge clk);
        if (run_first[first_run] >= 0 || run_first[second_run] >= 0) begin
          $display("FAIL tb_core: a decode ended before the clear %0d cycles after its LLRs",
                   delay);
          errors++;
        end
        clear_core(16);
        send_case(short_case, 1'b0, 1'b1, 0, run);
        drain("clear");
      end
    end

    for (int r = 0; r < runs; r++) begin
      if (run_expected[r] && !run_seen[r]) begin
        $display("FAIL tb_core: decode %0d (case %0d) never answered", r, run_case[r]);
        errors++;
      end
    end
    if (buffer_starts == 0) begin
      $display("FAIL tb_core: no decode start was seen at the buffers");
      errors++;
    end
    $display("tb_core: %0d decodes, %0d buffer fills, %0d starts, %0d errors", runs, fills,
             buffer_starts, errors);
    if (sfn_stops_checked != 0) begin
      $display("tb_core: %0d early stops at an SFN bit", sfn_stops_checked);
    end
    if (errors != 0) begin
      $display("FAIL tb_core: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_core");
    $finish;
  end

endmodule
