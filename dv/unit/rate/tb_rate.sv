// rsl_rate_recover unit test against mother-code buffers from the Python reference
module tb_rate;
  import rsl_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ABORT_PERCENT = 15;
  localparam int GAP_PERCENT = 25;
  localparam int SENDS = 1024;
  localparam int FILL_CYCLES_LIMIT = 400;

  typedef enum {
    D_IDLE,
    D_HEADER,
    D_WAIT_START,
    D_BEATS
  } driver_e;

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

  // Cases, with their LLRs and expected buffers in flat pools
  int case_a[$];
  int case_e[$];
  int case_kind[$];
  int case_n[$];
  int case_llr_at[$];
  int case_expect_at[$];
  int llr_pool[$];
  int expect_pool[$];

  int cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_rate: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  rsl_rate_recover u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_clear          (clear),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .i_llr_valid      (llr_valid),
      .o_llr_ready      (llr_ready),
      .i_llr            (llr),
      .i_llr_last       (llr_last),
      .o_construct_start(construct_start),
      .o_construct_entry(construct_entry),
      .o_construct_job  (construct_job),
      .o_mother_llr     (mother_llr),
      .o_buffer_full    (buffer_full),
      .o_buffer_job     (buffer_job),
      .o_buffer_older   (buffer_older),
      .i_release        (release_buffer),
      .i_abort_valid    (abort_valid),
      .i_abort_slot_ctx (abort_slot_ctx)
  );

  task automatic load_cases(input string path);
    int fd;
    int a, e, kind, n, value;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_rate: cannot open %s", path);
      $fatal(1);
    end
    if ($fgets(line, fd) == 0 || line.substr(0, 0) != "#") begin
      $display("FAIL tb_rate: %s has no header line", path);
      $fatal(1);
    end
    while ($fscanf(
        fd, "%d %d %d %d", a, e, kind, n
    ) == 4) begin
      case_a.push_back(a);
      case_e.push_back(e);
      case_kind.push_back(kind);
      case_n.push_back(n);
      case_llr_at.push_back(llr_pool.size());
      case_expect_at.push_back(expect_pool.size());
      for (int index = 0; index < e + n; index++) begin
        if ($fscanf(fd, "%d", value) != 1) begin
          $display("FAIL tb_rate: case %0d of %s is cut short", case_a.size() - 1, path);
          $fatal(1);
        end
        if (index < e) llr_pool.push_back(value);
        else expect_pool.push_back(value);
      end
    end
    $fclose(fd);
    if (case_a.size() == 0) begin
      $display("FAIL tb_rate: no cases in %s", path);
      $fatal(1);
    end
  endtask

  function automatic dec_job_t make_job(input int send, input int index, input logic slot_ctx);
    dec_job_t made;
    made = '0;
    made.tag.slot_ctx = slot_ctx;
    made.tag.entry = ENTRY_W'(send);
    made.tag.gen = GEN_W'(send >> ENTRY_W);
    made.kind = dec_kind_e'(case_kind[index][0]);
    made.a = A_W'(case_a[index]);
    made.e = E_W'(case_e[index]);
    made.base_unit = UNIT_W'($urandom);
    made.units = AL_W'(case_e[index] / UNIT_LLRS);
    made.rnti_valid = RNTI_SLOTS'($urandom);
    made.rnti = {RNTI_SLOTS{16'($urandom)}};
    made.early_term = 1'($urandom);
    return made;
  endfunction

  function automatic int owned_count(input int owner[MOTHER_BUFFERS]);
    int count;
    count = 0;
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
      if (owner[buffer] >= 0) count++;
    end
    return count;
  endfunction

  task automatic check_buffer(input int buffer, input int index, input dec_job_t sent);
    int n;
    int at;
    int wrong;
    int expected;
    n = case_n[index];
    at = case_expect_at[index];
    wrong = 0;
    if (buffer_job[buffer] !== sent) begin
      $error("case %0d buffer %0d: job record differs from the header", index, buffer);
      errors++;
    end
    for (int position = 0; position < N_MAX; position++) begin
      expected = (position < n) ? expect_pool[at+position] : 0;
      if (mother_llr[buffer][position] !== LLR_W'(expected)) begin
        if (wrong < 4) begin
          $error("case %0d (A %0d, E %0d, N %0d) buffer %0d: d(%0d) = %0d, expected %0d", index,
                 case_a[index], case_e[index], n, buffer, position,
                 $signed(mother_llr[buffer][position]), expected);
        end
        wrong++;
      end
    end
    if (wrong != 0) errors++;
  endtask

  initial begin
    string path;
    driver_e state;
    int queue[$];
    int send_case[SENDS];
    dec_job_t send_job[SENDS];
    logic send_no_abort[SENDS];
    logic no_abort[$];
    int send;
    int current;
    int beat;
    int beats;
    int abort_beat;
    int next_job_at;
    int header_cycle;
    int owner[MOTHER_BUFFERS];
    logic owner_ctx[MOTHER_BUFFERS];
    logic [MOTHER_BUFFERS-1:0] full;
    int fill_sequence[MOTHER_BUFFERS];
    int release_at[MOTHER_BUFFERS];
    int grace[MOTHER_BUFFERS];
    int sequence_count;
    logic checked[$];
    int checked_count;
    int fills;
    int aborts;
    int foreign_aborts;
    int clears;
    int first_beat_latency;
    logic job_transfer;
    logic llr_transfer;
    int early_aborts;
    int early_abort_cycle;
    int header_aborts;
    int abort_beats;
    int late_releases;
    logic withdraw_header;
    logic withdraw_beat;
    logic [MOTHER_BUFFERS-1:0] late_release;
    int buffer_fills[MOTHER_BUFFERS];
    int all_full_cycles;
    bit busy;

    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/rate/buffers.txt";
    load_cases(path);
    for (int index = 0; index < case_a.size(); index++) begin
      queue.push_back(index);
      no_abort.push_back(1'b0);
      checked.push_back(1'b0);
    end
    state = D_IDLE;
    send = 0;
    current = 0;
    beat = 0;
    beats = 0;
    abort_beat = -1;
    next_job_at = 0;
    header_cycle = 0;
    full = '0;
    sequence_count = 0;
    checked_count = 0;
    fills = 0;
    aborts = 0;
    foreign_aborts = 0;
    clears = 0;
    first_beat_latency = 0;
    early_aborts = 0;
    early_abort_cycle = -10;
    header_aborts = 0;
    abort_beats = 0;
    late_releases = 0;
    withdraw_header = 1'b0;
    withdraw_beat = 1'b0;
    late_release = '0;
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
      owner[buffer] = -1;
      owner_ctx[buffer] = 1'b0;
      grace[buffer] = 0;
      fill_sequence[buffer] = 0;
      release_at[buffer] = 0;
      buffer_fills[buffer] = 0;
    end
    all_full_cycles = 0;
    busy = 1'b0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (checked_count < case_a.size() || queue.size() != 0 || state != D_IDLE || busy) begin
      @(posedge clk);
      busy = owned_count(owner) != 0;
      if (cycle == WATCHDOG_CYCLES - 10) begin
        $display("tb_rate: stuck with %0d of %0d cases checked, %0d queued, driver %s, %0d owned",
                 checked_count, case_a.size(), queue.size(), state.name(), owned_count(owner));
      end
      // A header offered in an abort cycle is void, whatever the slot context
      job_transfer = job_valid && job_ready && !abort_valid;
      llr_transfer = llr_valid && llr_ready;
      abort_valid <= 1'b0;
      release_buffer <= late_release;
      late_release = '0;
      clear <= 1'b0;

      // Constructor start names the buffer of the header just taken
      if (construct_start && cycle - early_abort_cycle <= 1) begin
        // The start pulse of a header aborted at once may meet the abort, and the constructor drops it
        early_abort_cycle = -10;
      end else if (construct_start) begin
        if (state != D_WAIT_START) begin
          $error("constructor start without a job header");
          errors++;
        end else begin
          if (owner[construct_entry] >= 0 || full[construct_entry]) begin
            $error("job %0d given buffer %0d, which is in use", send, construct_entry);
            errors++;
          end
          if (construct_job !== send_job[send%SENDS]) begin
            $error("job %0d: constructor job differs from the header", send);
            errors++;
          end
          owner[construct_entry] = send;
          owner_ctx[construct_entry] = send_job[send%SENDS].tag.slot_ctx;
          state = D_BEATS;
        end
      end

      // Full flags
      if ($isunknown({buffer_full, buffer_older})) begin
        $error("full flags %b, older buffer %b", buffer_full, buffer_older);
        errors++;
      end
      for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
        if (grace[buffer] > 0) begin
          grace[buffer]--;
          if (grace[buffer] == 0 && buffer_full[buffer] !== 1'b0) begin
            $error("buffer %0d still full after its release or abort", buffer);
            errors++;
          end
        end else if (buffer_full[buffer] && !full[buffer]) begin
          if (owner[buffer] < 0) begin
            $error("buffer %0d became full with no job", buffer);
            errors++;
          end else begin
            check_buffer(buffer, send_case[owner[buffer]%SENDS], send_job[owner[buffer]%SENDS]);
            if (!checked[send_case[owner[buffer]%SENDS]]) checked_count++;
            checked[send_case[owner[buffer]%SENDS]] = 1'b1;
            full[buffer] = 1'b1;
            fill_sequence[buffer] = sequence_count++;
            buffer_fills[buffer]++;
            release_at[buffer] = cycle + $urandom_range(0, 60);
            fills++;
          end
        end else if (!buffer_full[buffer] && full[buffer]) begin
          $error("buffer %0d lost its full flag", buffer);
          errors++;
          full[buffer] = 1'b0;
        end
      end

      // Engine order: the oldest of the full buffers
      begin
        int oldest;
        int full_count;
        bit settled;
        oldest = -1;
        full_count = 0;
        settled = 1'b1;
        for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
          if (grace[buffer] != 0) settled = 1'b0;
          if (full[buffer]) begin
            full_count++;
            if (oldest < 0 || fill_sequence[buffer] < fill_sequence[oldest]) oldest = buffer;
          end
        end
        if (full_count == MOTHER_BUFFERS) all_full_cycles++;
        if (settled && full_count >= 2 && buffer_older !== $clog2(MOTHER_BUFFERS)'(oldest)) begin
          $error("older buffer %0d, but buffer %0d was filled first", buffer_older, oldest);
          errors++;
        end
      end

      // Transfers
      if (state == D_HEADER && job_transfer) begin
        job_valid <= 1'b0;
        state = D_WAIT_START;
      end
      if (state == D_BEATS && llr_transfer) begin
        if (beat == 0) begin
          if (first_beat_latency == 0 || cycle - header_cycle < first_beat_latency) begin
            first_beat_latency = cycle - header_cycle;
          end
        end
        beat++;
        if (beat == beats) begin
          llr_valid <= 1'b0;
          state = D_IDLE;
          next_job_at = cycle + (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 30));
        end
      end

      // Header or beat withdrawn after the abort cycle of its own slot context.
      // A beat offered in that cycle is discarded by the design.
      if (withdraw_header) begin
        withdraw_header = 1'b0;
        job_valid <= 1'b0;
        queue.push_back(current);
        no_abort[current] = 1'b1;
        state = D_IDLE;
        next_job_at = cycle + 2;
      end
      if (withdraw_beat) begin
        withdraw_beat = 1'b0;
        if (llr_transfer) abort_beats++;
        llr_valid <= 1'b0;
      end
      if (state == D_WAIT_START && cycle - header_cycle > FILL_CYCLES_LIMIT) begin
        $error("job %0d: no constructor start", send);
        $fatal(1);
      end

      // Soft reset once, half way
      if (clears == 0 && checked_count > case_a.size() / 2 &&
          (state == D_BEATS || state == D_IDLE)) begin
        clear <= 1'b1;
        clears++;
        job_valid <= 1'b0;
        llr_valid <= 1'b0;
        state = D_IDLE;
        // The design registers the clear, so its flags fall a cycle later
        // than after an abort
        for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
          if (owner[buffer] >= 0 && !full[buffer]) queue.push_back(send_case[owner[buffer]%SENDS]);
          if (full[buffer] && $urandom_range(0, 1) == 0) begin
            late_release[buffer] = 1'b1;
            late_releases++;
          end
          owner[buffer] = -1;
          full[buffer]  = 1'b0;
          grace[buffer] = 3;
        end
        withdraw_header = 1'b0;
        withdraw_beat = 1'b0;
        next_job_at = cycle + 2;
        continue;
      end

      // Abort right after the header was taken
      if (state == D_WAIT_START && abort_beat == -2) begin
        abort_valid <= 1'b1;
        abort_slot_ctx <= send_job[send%SENDS].tag.slot_ctx;
        abort_beat = -1;
        aborts++;
        early_aborts++;
        early_abort_cycle = cycle;
        for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
          if (owner[buffer] >= 0 && owner_ctx[buffer] == send_job[send%SENDS].tag.slot_ctx) begin
            if (!full[buffer]) queue.push_back(send_case[owner[buffer]%SENDS]);
            if (full[buffer] && $urandom_range(0, 1) == 0) begin
              late_release[buffer] = 1'b1;
              late_releases++;
            end
            owner[buffer] = -1;
            full[buffer]  = 1'b0;
            grace[buffer] = 2;
          end
        end
        queue.push_back(current);
        no_abort[current] = 1'b1;
        state = D_IDLE;
        next_job_at = cycle + 2;
        continue;
      end

      // Abort in mid-fill, of this job's slot context or of the other one
      if (state == D_BEATS && beat == abort_beat && !llr_transfer) begin
        logic ctx;
        ctx = send_job[send%SENDS].tag.slot_ctx;
        if ($urandom_range(0, 3) == 0) begin
          ctx = !ctx;
          foreign_aborts++;
        end
        abort_valid <= 1'b1;
        abort_slot_ctx <= ctx;
        abort_beat = -1;
        aborts++;
        for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
          if (owner[buffer] >= 0 && owner_ctx[buffer] == ctx) begin
            // A job dropped before its buffer was full goes round again
            if (!full[buffer]) begin
              queue.push_back(send_case[owner[buffer]%SENDS]);
              no_abort[send_case[owner[buffer]%SENDS]] = 1'b1;
            end
            if (full[buffer] && $urandom_range(0, 1) == 0) begin
              late_release[buffer] = 1'b1;
              late_releases++;
            end
            owner[buffer] = -1;
            full[buffer]  = 1'b0;
            grace[buffer] = 2;
          end
        end
        if (ctx == send_job[send%SENDS].tag.slot_ctx) begin
          // The next beat is still offered in the abort cycle, as gather does
          llr <= '0;
          llr_last <= (beat == beats - 1);
          llr_valid <= 1'b1;
          withdraw_beat = 1'b1;
          state = D_IDLE;
          next_job_at = cycle + 2;
        end
        continue;
      end

      // Releases, in any order
      for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
        if (full[buffer] && grace[buffer] == 0 && cycle >= release_at[buffer]) begin
          release_buffer[buffer] <= 1'b1;
          owner[buffer] = -1;
          full[buffer]  = 1'b0;
          grace[buffer] = 2;
        end
      end

      // Next job header
      if (state == D_IDLE && queue.size() != 0 && cycle >= next_job_at) begin
        current = queue.pop_front();
        send++;
        send_case[send%SENDS] = current;
        send_job[send%SENDS]  = make_job(send, current, 1'($urandom_range(0, 1)));
        job <= send_job[send%SENDS];
        job_valid <= 1'b1;
        header_cycle = cycle;
        beat = 0;
        beats = (case_e[current] + GATHER_LLRS - 1) / GATHER_LLRS;
        abort_beat = -1;
        if (!no_abort[current] && $urandom_range(0, 99) < ABORT_PERCENT) begin
          case ($urandom_range(0, 5))
            0: abort_beat = -2;
            1, 2: abort_beat = -3;
            default: abort_beat = $urandom_range(0, beats - 1);
          endcase
        end
        state = D_HEADER;

        // Abort in the first cycle of the header, of either slot context
        if (abort_beat == -3) begin
          logic ctx;
          ctx = 1'($urandom_range(0, 1));
          abort_valid <= 1'b1;
          abort_slot_ctx <= ctx;
          abort_beat = -1;
          aborts++;
          header_aborts++;
          // A full buffer aborted here is released again in the next cycle,
          // when a header of the other slot context can take it
          for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
            if (owner[buffer] >= 0 && owner_ctx[buffer] == ctx) begin
              if (!full[buffer]) begin
                queue.push_back(send_case[owner[buffer]%SENDS]);
                no_abort[send_case[owner[buffer]%SENDS]] = 1'b1;
              end
              if (full[buffer]) begin
                late_release[buffer] = 1'b1;
                late_releases++;
              end
              owner[buffer] = -1;
              full[buffer]  = 1'b0;
              grace[buffer] = 2;
            end
          end
          if (ctx == send_job[send%SENDS].tag.slot_ctx) withdraw_header = 1'b1;
          else foreign_aborts++;
        end
      end

      // Next beat, unless one is still waiting for ready
      if (state == D_BEATS && !(llr_valid && !llr_transfer) && beat < beats) begin
        if ($urandom_range(0, 99) < GAP_PERCENT) begin
          llr_valid <= 1'b0;
        end else begin
          logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0] values;
          values = '0;
          for (int lane = 0; lane < GATHER_LLRS; lane++) begin
            if (beat * GATHER_LLRS + lane < case_e[current]) begin
              values[lane] = SUM_LLR_W'(llr_pool[case_llr_at[current]+beat*GATHER_LLRS+lane]);
            end else begin
              values[lane] = SUM_LLR_W'($urandom);
            end
          end
          llr <= values;
          llr_last <= (beat == beats - 1);
          llr_valid <= 1'b1;
        end
      end
    end

    @(posedge clk);
    release_buffer <= '0;
    abort_valid <= 1'b0;
    clear <= 1'b0;
    repeat (4) @(posedge clk);
    if (buffer_full !== '0) begin
      $error("buffers %b still full at the end", buffer_full);
      errors++;
    end
    $display(
        "tb_rate: %0d cases, %0d fills, %0d aborts (%0d of the other slot, %0d right after the header), %0d soft resets",
        case_a.size(), fills, aborts, foreign_aborts, early_aborts, clears);
    $display("tb_rate: %0d aborts with a header offered, %0d beats discarded in an abort, %0d late releases",
             header_aborts, abort_beats, late_releases);
    $display("tb_rate: first beat taken %0d cycles after the header", first_beat_latency);
    $display("tb_rate: every buffer full in %0d cycles", all_full_cycles);
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
      $display("tb_rate: buffer %0d filled %0d times", buffer, buffer_fills[buffer]);
      if (buffer_fills[buffer] == 0) begin
        $error("buffer %0d was never filled", buffer);
        errors++;
      end
    end
    if (all_full_cycles == 0) begin
      $error("the buffers were never all full at once");
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL tb_rate: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_rate");
    $finish;
  end

endmodule
