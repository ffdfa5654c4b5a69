// Rate recovery with the PBCH history pass, against the combining model's buffers and history
module tb_history;
  import rsl_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int STEP_FIELDS = 17;
  localparam int SETTLE_CYCLES = 4;
  localparam int ROW_LLRS = 32;
  localparam int ROWS = N_MAX / ROW_LLRS;

  typedef enum int {
    STEP_JOB  = 0,
    STEP_LOAD = 1
  } step_e;

  typedef struct {
    step_e    kind;
    bit       alone;
    dec_job_t job;
    int       abort_delay;
    int       clear_delay;
    int       foreign_delay;
    int       n;
    int       llr_at;
    bit       done;
    bit       kept;
    int       mask;
    int       valid;
    int       expect_at;
    int       entry;
  } step_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic job_valid = 1'b0;
  logic job_ready;
  dec_job_t job = '0;
  logic llr_valid = 1'b0;
  logic llr_ready;
  logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0] llr = '0;
  logic llr_last = 1'b0;
  logic construct_start;
  logic [$clog2(MOTHER_BUFFERS)-1:0] construct_entry;
  dec_job_t construct_job;
  logic [MOTHER_BUFFERS-1:0][N_MAX-1:0][LLR_W-1:0] mother_llr;
  logic [MOTHER_BUFFERS-1:0] buffer_full;
  dec_job_t [MOTHER_BUFFERS-1:0] buffer_job;
  logic [$clog2(MOTHER_BUFFERS)-1:0] buffer_older;
  logic [MOTHER_BUFFERS-1:0] release_buffer = '0;
  logic abort_valid = 1'b0;
  logic abort_slot_ctx = 1'b0;
  logic [HIST_ENTRIES-1:0] hist_valid;
  logic hist_report_valid;
  dec_tag_t hist_report_tag;
  hist_report_t hist_report;

  step_t steps[$];
  int llr_pool[$];
  int expect_pool[$];
  int cycle = 0;
  int errors = 0;

  // Progress shared by the driver and the monitor
  int sent = 0;
  int finished = 0;
  int owner[MOTHER_BUFFERS] = '{default: -1};
  int report_seen[int];
  int pass_start_cycle[int];
  int taken[$];

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_history: watchdog at cycle %0d, %0d of %0d steps sent, %0d finished",
               cycle, sent, steps.size(), finished);
      $fatal(1);
    end
  end

  rsl_rate_recover u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_clear            (clear),
      .i_job_valid        (job_valid),
      .o_job_ready        (job_ready),
      .i_job              (job),
      .i_llr_valid        (llr_valid),
      .o_llr_ready        (llr_ready),
      .i_llr              (llr),
      .i_llr_last         (llr_last),
      .o_construct_start  (construct_start),
      .o_construct_entry  (construct_entry),
      .o_construct_job    (construct_job),
      .o_mother_llr       (mother_llr),
      .o_buffer_full      (buffer_full),
      .o_buffer_job       (buffer_job),
      .o_buffer_older     (buffer_older),
      .i_release          (release_buffer),
      .i_abort_valid      (abort_valid),
      .i_abort_slot_ctx   (abort_slot_ctx),
      .o_hist_valid       (hist_valid),
      .o_hist_report_valid(hist_report_valid),
      .o_hist_report_tag  (hist_report_tag),
      .o_hist_report      (hist_report)
  );

  function automatic void fail(input string message);
    $display("FAIL tb_history: %s", message);
    errors++;
  endfunction

  task automatic load_steps(input string path);
    int fd;
    int codes;
    int fields[STEP_FIELDS];
    logic [DIFF_WORD_W-1:0] word;
    logic [DIFF_WORD_W-1:0] words[HIST_ENTRIES];
    logic [N_MAX-1:0] code;
    int value;
    int kind;
    string line;
    step_t step;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_history: cannot open %s", path);
      $fatal(1);
    end
    if ($fgets(line, fd) == 0 || line.substr(0, 0) != "#") begin
      $display("FAIL tb_history: %s has no header line", path);
      $fatal(1);
    end
    if ($fscanf(fd, "%d", codes) != 1) $fatal(1, "no code table");
    for (int index = 0; index < codes; index++) begin
      if ($fscanf(fd, "%h %h", word, code) != 2) $fatal(1, "code table cut short");
    end
    while ($fscanf(
        fd, "%d", kind
    ) == 1) begin
      step.kind = step_e'(kind);
      step.alone = 1'b0;
      step.job = '0;
      step.abort_delay = -1;
      step.clear_delay = -1;
      step.foreign_delay = -1;
      step.n = 0;
      step.done = 1'b0;
      step.kept = 1'b0;
      step.mask = 0;
      step.valid = 0;
      step.expect_at = 0;
      step.entry = 0;
      if (step.kind == STEP_LOAD) begin
        void'($fscanf(fd, "%d", step.entry));
        step.llr_at = llr_pool.size();
        for (int index = 0; index < N_MAX; index++) begin
          if ($fscanf(fd, "%d", value) != 1) $fatal(1, "entry load cut short");
          llr_pool.push_back(value);
        end
        steps.push_back(step);
        continue;
      end
      for (int field = 0; field < 13; field++) begin
        if ($fscanf(fd, "%d", fields[field]) != 1) $fatal(1, "job line cut short");
      end
      for (int entry = 0; entry < HIST_ENTRIES; entry++) begin
        if ($fscanf(fd, "%h", words[entry]) != 1) $fatal(1, "job words cut short");
      end
      for (int field = 13; field < 17; field++) begin
        if ($fscanf(fd, "%d", fields[field]) != 1) $fatal(1, "job line cut short");
      end
      step.alone = fields[0] != 0;
      step.job = '0;
      step.job.tag.slot_ctx = fields[1][0];
      step.job.tag.entry = ENTRY_W'(steps.size());
      step.job.tag.gen = GEN_W'(steps.size() >> ENTRY_W);
      step.job.kind = dec_kind_e'(fields[2][0]);
      step.job.a = A_W'(fields[3]);
      step.job.e = E_W'(fields[4]);
      step.job.units = AL_W'(fields[4] / UNIT_LLRS);
      step.job.hist.keep = fields[5][0];
      step.job.hist.keep_entry = HIST_ENTRY_W'(fields[6]);
      step.job.hist.keep_tag = BURST_TAG_W'(fields[7]);
      step.job.hist.combine_mask = HIST_ENTRIES'(fields[8]);
      for (int entry = 0; entry < HIST_ENTRIES; entry++) begin
        step.job.hist.diff_tag[entry]  = BURST_TAG_W'(fields[9+entry]);
        step.job.hist.diff_word[entry] = words[entry];
      end
      step.abort_delay = fields[13];
      step.clear_delay = fields[14];
      step.foreign_delay = fields[15];
      step.n = fields[16];
      step.llr_at = llr_pool.size();
      for (int index = 0; index < fields[4]; index++) begin
        if ($fscanf(fd, "%d", value) != 1) $fatal(1, "job LLRs cut short");
        llr_pool.push_back(value);
      end
      if ($fscanf(fd, "%d %d %d %d", step.done, step.kept, step.mask, step.valid) != 4) begin
        $fatal(1, "job outcome cut short");
      end
      step.expect_at = expect_pool.size();
      if (step.done) begin
        for (int index = 0; index < step.n; index++) begin
          if ($fscanf(fd, "%d", value) != 1) $fatal(1, "expected buffer cut short");
          expect_pool.push_back(value);
        end
      end
      steps.push_back(step);
    end
    $fclose(fd);
    if (steps.size() == 0) $fatal(1, "no steps in %s", path);
  endtask

  function automatic bit history_job(input dec_job_t made);
    return made.hist.keep || made.hist.combine_mask != '0;
  endfunction

  function automatic bit stops(input step_t step);
    return step.kind == STEP_JOB && (step.abort_delay >= 0 || step.clear_delay >= 0);
  endfunction

  // Entry contents written behind the design, into the macro model
  task automatic load_entry(input step_t step);
    logic [ROW_LLRS*LLR_W-1:0] row;
    for (int index = 0; index < ROWS; index++) begin
      for (int lane = 0; lane < ROW_LLRS; lane++) begin
        row[lane*LLR_W+:LLR_W] = LLR_W'(llr_pool[step.llr_at+index*ROW_LLRS+lane]);
      end
      u_dut.u_history.u_history.g_macros.g_rows[0].g_columns[0].g_64x256.u_macro.mem[
          step.entry*ROWS+index] = row;
    end
  endtask

  task automatic check_buffer(input int buffer, input int index);
    step_t step;
    int wrong;
    int expected;
    step  = steps[index];
    wrong = 0;
    for (int position = 0; position < N_MAX; position++) begin
      expected = (position < step.n) ? expect_pool[step.expect_at+position] : 0;
      if (mother_llr[buffer][position] !== LLR_W'(expected)) begin
        if (wrong < 4) begin
          fail($sformatf(
               "step %0d buffer %0d: d(%0d) = %0d, expected %0d",
               index,
               buffer,
               position,
               $signed(
                   mother_llr[buffer][position]
               ),
               expected
               ));
        end
        wrong++;
      end
    end
  endtask

  // Driver: headers and beats in step order, a step that stops its pass or
  // loads an entry only when everything before it has finished
  initial begin
    string path;
    int beats;
    step_t step;
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/history/passes.txt";
    load_steps(path);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < steps.size(); index++) begin
      step = steps[index];
      if (step.alone || step.kind == STEP_LOAD || (index > 0 && stops(steps[index-1]))) begin
        while (finished < index) @(negedge clk);
      end
      if (step.kind == STEP_LOAD) begin
        load_entry(step);
        finished++;
        sent++;
        continue;
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
      job = step.job;
      job_valid = 1'b1;
      do @(negedge clk); while (!job_taken_last);
      job_valid = 1'b0;
      taken.push_back(index);
      sent++;
      beats = (step.job.e + GATHER_LLRS - 1) / GATHER_LLRS;
      for (int beat = 0; beat < beats; beat++) begin
        for (int lane = 0; lane < GATHER_LLRS; lane++) begin
          llr[lane] = (beat * GATHER_LLRS + lane < step.job.e) ?
              SUM_LLR_W'(llr_pool[step.llr_at+beat*GATHER_LLRS+lane]) : SUM_LLR_W'($urandom);
        end
        llr_last  = (beat == beats - 1);
        llr_valid = 1'b1;
        do @(negedge clk); while (!llr_taken_last);
        llr_valid = 1'b0;
        if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
      end
    end
  end

  // Handshakes seen at the clock edge, read by the driver after it
  logic job_taken_last = 1'b0;
  logic llr_taken_last = 1'b0;
  always @(posedge clk) begin
    job_taken_last <= job_valid && job_ready;
    llr_taken_last <= llr_valid && llr_ready;
  end

  // Monitor: buffers, reports, valid bits and the stops
  initial begin
    int release_at[MOTHER_BUFFERS];
    int stop_at;
    int foreign_at;
    logic foreign_ctx;
    int stop_step;
    int settle;
    int index;
    int cycles;
    int combined;
    logic [MOTHER_BUFFERS-1:0] full;
    full = '0;
    stop_at = -1;
    foreign_at = -1;
    foreign_ctx = 1'b0;
    stop_step = -1;
    settle = 0;
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) release_at[buffer] = -1;
    wait (rst_n);
    while (finished < steps.size()) begin
      @(negedge clk);
      abort_valid = 1'b0;
      clear = 1'b0;
      release_buffer = '0;

      // Buffer given to each taken header
      if (construct_start) begin
        if (taken.size() == 0) begin
          fail("constructor start without a header");
        end else begin
          index = taken.pop_front();
          if (owner[construct_entry] >= 0) fail($sformatf("step %0d given busy buffer", index));
          owner[construct_entry] = index;
          if (construct_job !== steps[index].job) fail($sformatf("step %0d job differs", index));
        end
      end

      // Pass start, and the stop of a step that asks for one
      if (u_dut.pass_start) begin
        index = owner[u_dut.map_buffer_r];
        pass_start_cycle[index] = cycle;
        if (!history_job(steps[index].job))
          fail($sformatf("step %0d: pass for a plain job", index));
        if (steps[index].abort_delay >= 0) stop_at = cycle + steps[index].abort_delay;
        if (steps[index].clear_delay >= 0) stop_at = cycle + steps[index].clear_delay;
        if (stop_at >= 0) stop_step = index;
        if (steps[index].foreign_delay >= 0) begin
          foreign_at  = cycle + steps[index].foreign_delay;
          foreign_ctx = !steps[index].job.tag.slot_ctx;
        end
      end
      // An abort of the other slot context, which the pass must ride through
      if (foreign_at >= 0 && cycle == foreign_at) begin
        abort_valid = 1'b1;
        abort_slot_ctx = foreign_ctx;
        if (!u_dut.u_history.o_busy) fail("abort of the other context after the pass ended");
        foreign_at = -1;
      end
      if (stop_at >= 0 && cycle == stop_at) begin
        if (steps[stop_step].abort_delay >= 0) begin
          abort_valid = 1'b1;
          abort_slot_ctx = steps[stop_step].job.tag.slot_ctx;
        end else begin
          clear = 1'b1;
        end
        if (!u_dut.u_history.o_busy)
          fail($sformatf("step %0d: stop after its pass ended", stop_step));
        stop_at = -1;
        foreign_at = -1;
        foreign_ctx = 1'b0;
        settle = SETTLE_CYCLES;
      end else if (settle > 0) begin
        settle--;
        if (settle == 0) begin
          if (buffer_full != '0 || u_dut.owned_r != '0) begin
            fail($sformatf("step %0d: buffer not freed by the stop", stop_step));
          end
          if (report_seen.exists(stop_step))
            fail($sformatf("step %0d: report from a stopped pass", stop_step));
          if (hist_valid !== HIST_ENTRIES'(steps[stop_step].valid)) begin
            fail($sformatf(
                 "step %0d: valid bits %b after the stop, expected %b",
                 stop_step,
                 hist_valid,
                 HIST_ENTRIES'(steps[stop_step].valid)
                 ));
          end
          for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) owner[buffer] = -1;
          finished++;
          stop_step = -1;
        end
      end

      // Reports
      if (hist_report_valid) begin
        index = -1;
        for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
          if (owner[buffer] >= 0 && steps[owner[buffer]].job.tag === hist_report_tag)
            index = owner[buffer];
        end
        if (index < 0) begin
          fail($sformatf("report with tag %h of no waiting job", hist_report_tag));
        end else begin
          report_seen[index] = cycle;
          if (!history_job(steps[index].job))
            fail($sformatf("step %0d: report for a plain job", index));
          if (hist_report.kept !== steps[index].kept ||
              hist_report.combined_mask !== HIST_ENTRIES'(steps[index].mask)) begin
            fail($sformatf(
                 "step %0d: report kept %b mask %b, expected %b %b",
                 index,
                 hist_report.kept,
                 hist_report.combined_mask,
                 steps[index].kept,
                 HIST_ENTRIES'(steps[index].mask)
                 ));
          end
          cycles   = cycle - pass_start_cycle[index];
          combined = $countones(steps[index].mask);
          $display("tb_history: step %0d pass of %0d combined, keep %0d writing %0d: %0d cycles",
                   index, combined, steps[index].job.hist.keep, u_dut.u_history.writes_r, cycles);
        end
      end

      // Full buffers against the model
      for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
        if (buffer_full[buffer] && !full[buffer]) begin
          index = owner[buffer];
          full[buffer] = 1'b1;
          if (index < 0) begin
            fail($sformatf("buffer %0d full with no job", buffer));
            continue;
          end
          if (!steps[index].done)
            fail($sformatf("step %0d: buffer full after a stopped pass", index));
          check_buffer(buffer, index);
          if (report_seen.exists(index) && report_seen[index] != cycle)
            fail($sformatf("step %0d: report and full flag in different cycles", index));
          if (history_job(steps[index].job) != report_seen.exists(index)) begin
            fail($sformatf(
                 "step %0d: report %0d for a job with history %0d",
                 index,
                 report_seen.exists(
                     index
                 ),
                 history_job(
                     steps[index].job
                 )
                 ));
          end
          if (hist_valid !== HIST_ENTRIES'(steps[index].valid)) begin
            fail($sformatf(
                 "step %0d: valid bits %b, expected %b",
                 index,
                 hist_valid,
                 HIST_ENTRIES'(steps[index].valid)
                 ));
          end
          release_at[buffer] = cycle + $urandom_range(0, 40);
        end
        if (full[buffer] && cycle >= release_at[buffer]) begin
          release_buffer[buffer] = 1'b1;
          if ($test$plusargs("trace"))
            $display("tb_history: cycle %0d release %0d step %0d", cycle, buffer, owner[buffer]);
          full[buffer] = 1'b0;
          owner[buffer] = -1;
          release_at[buffer] = -1;
          finished++;
        end
      end
    end
    @(negedge clk);
    release_buffer = '0;
    repeat (8) @(negedge clk);
    if (hist_report_valid || buffer_full != '0) fail("activity after the last step");
    if (errors == 0) $display("PASS tb_history: %0d steps", steps.size());
    else $display("FAIL tb_history: %0d errors", errors);
    $finish;
  end

endmodule
