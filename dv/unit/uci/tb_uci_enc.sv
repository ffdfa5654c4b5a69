// rsl_uci_enc unit test: model jobs through the encoder, soft and hard resets
module tb_uci_enc;
  import rsl_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int PAYLOAD_BITS = AXI_DATA_W * ((UCI_A_MAX + AXI_DATA_W - 1) / AXI_DATA_W);
  localparam int CODED_BITS = 2 * UCI_E_MAX + UPLINK_DATA_W;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int IDLE_WAIT_MAX = 40000;
  localparam int JOBS_PER_ROUND = 5;
  localparam int SOFT_ROUNDS = 3;
  localparam int HARD_ROUNDS = 3;
  localparam int REPORT_LIMIT = 20;
  localparam int COMPLETION_QUEUE = 4;
  localparam int HOLD_WAIT_MAX = 20000;
  localparam int ERROR_SETTLE = 400;

  typedef struct {
    int                      line;
    int                      a;
    int                      e;
    bit                      two;
    int                      e_r;
    int                      n;
    int                      mode;
    int                      weight;
    logic [TAG_W-1:0]        tag;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [31:0]             admit_time;
    logic [AXI_ADDR_W-1:0]   address;
    int                      error_beat;
    logic [PAYLOAD_BITS-1:0] payload;
    logic [CODED_BITS-1:0]   coded;
  } case_t;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  logic                                       clear = 1'b0;
  logic                                       unit_clear = 1'b0;
  logic                                       job_valid = 1'b0;
  logic                                       job_ready;
  rsl_seq_pkg::uci_job_t                      job = '0;
  logic                                       pay_req_valid;
  logic                                       pay_req_ready;
  logic                   [   AXI_ADDR_W-1:0] pay_req_addr;
  logic                   [              3:0] pay_req_beats;
  logic                                       pay_valid;
  logic                                       pay_ready;
  logic                   [   AXI_DATA_W-1:0] pay_data;
  logic                                       pay_last;
  logic                                       pay_error;
  logic                                       uplink_tvalid;
  logic                                       uplink_tready;
  logic                   [UPLINK_DATA_W-1:0] uplink_tdata;
  logic                   [UPLINK_USER_W-1:0] uplink_tuser;
  logic                                       uplink_tlast;
  logic                                       uplink_busy;
  logic                                       done_valid;
  logic                                       done_ready;
  rsl_seq_pkg::uci_done_t                     done;

  case_t                                      cases                 [$];
  int                                         handoff_cycle         [int];
  int                                         jobs = 0;
  int                                         cycle = 0;
  int                                         errors = 0;
  bit                                         stop_sending = 1'b0;
  bit                                         round_sent = 1'b0;
  bit                                         previous_rst_n = 1'b1;
  bit                                         previous_clear = 1'b0;
  bit                                         offering = 1'b0;
  bit                                         offer_taken = 1'b0;
  case_t                                      offer_case;
  int                                         offer_id;
  int                                         offer_cycle;
  int                                         reset_end_cycle = -1;
  int                                         clear_end_cycle = -1;
  bit                                         uplink_idle = 1'b0;
  bit                                         check_reset = 1'b0;
  case_t                                      runs                  [$];
  case_t                                      held                  [$];
  case_t                                      mixed                 [$];
  int                                         boundary_stall = 50;

  always #1 clk = ~clk;

  // The encoder registers the host's clear, so its logic sees it one cycle later
  always @(posedge clk) unit_clear <= rst_n && clear;

  rsl_uci_enc u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_job_valid    (job_valid),
      .o_job_ready    (job_ready),
      .i_job          (job),
      .o_pay_req_valid(pay_req_valid),
      .i_pay_req_ready(pay_req_ready),
      .o_pay_req_addr (pay_req_addr),
      .o_pay_req_beats(pay_req_beats),
      .i_pay_valid    (pay_valid),
      .o_pay_ready    (pay_ready),
      .i_pay_data     (pay_data),
      .i_pay_last     (pay_last),
      .i_pay_error    (pay_error),
      .o_uplink_tvalid(uplink_tvalid),
      .i_uplink_tready(uplink_tready),
      .o_uplink_tdata (uplink_tdata),
      .o_uplink_tuser (uplink_tuser),
      .o_uplink_tlast (uplink_tlast),
      .o_uplink_busy  (uplink_busy),
      .o_done_valid   (done_valid),
      .i_done_ready   (done_ready),
      .o_done         (done)
  );

  tb_uci_pay_mem u_memory (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .req_valid(pay_req_valid),
      .req_ready(pay_req_ready),
      .req_addr (pay_req_addr),
      .req_beats(pay_req_beats),
      .pay_valid(pay_valid),
      .pay_ready(pay_ready),
      .pay_data (pay_data),
      .pay_last (pay_last),
      .pay_error(pay_error)
  );

  tb_uci_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(uplink_tvalid),
      .tready(uplink_tready),
      .tdata (uplink_tdata),
      .tuser (uplink_tuser),
      .tlast (uplink_tlast),
      .busy  (uplink_busy)
  );

  tb_uci_done_check u_done (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (unit_clear),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done         (done),
      .packets_taken(u_sink.packets_registered)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("FAIL tb_uci_enc: %s (cycle %0d)", message, cycle);
  endfunction

  // Job hand-offs, and the job port in reset and soft reset. Hand-offs are
  // taken and withdrawn here rather than in the tasks, because Verilator may
  // resume a task after the clock edge has updated the design's outputs.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_uci_enc: watchdog at cycle %0d", cycle);
      $fatal(1);
    end

    // The sweep leaves the job port in reset to the reset test
    if (!previous_rst_n && check_reset) begin
      if (job_ready !== 1'b0) fail($sformatf("job ready %b in reset", job_ready));
      if (pay_req_valid !== 1'b0) fail("payload request in reset");
    end else if (rst_n && unit_clear && job_ready !== 1'b0) begin
      fail("job ready during a soft reset");
    end

    // A job taken at the edge that ends a reset is still followed, so that
    // one such fault does not upset every later check
    if (rst_n && job_valid && job_ready === 1'b1 && offering && !unit_clear) begin
      if (!previous_rst_n) fail("job taken at the clock edge that ends the reset");
      offer_id = hand_off(offer_case);
      offer_cycle = cycle;
      offer_taken = 1'b1;
      withdraw();
    end

    if (rst_n && !previous_rst_n) reset_end_cycle = cycle;
    if (rst_n && !unit_clear && previous_clear) clear_end_cycle = cycle;
    uplink_idle = (uplink_busy === 1'b0);
    previous_rst_n = rst_n;
    previous_clear = unit_clear;
  end

  function automatic bit two_segments(input int a, input int e);
    return a >= UCI_SEGMENT_A_ALWAYS || (a >= UCI_SEGMENT_A && e >= UCI_SEGMENT_E);
  endfunction

  task automatic load_cases(input string path, ref case_t cases[$]);
    int fd;
    int line_number;
    string line;
    int a, e, n, mode, weight, tag, ring_index, error_beat;
    logic [31:0] admit_time;
    logic [AXI_ADDR_W-1:0] address;
    logic [PAYLOAD_BITS-1:0] payload;
    logic [CODED_BITS-1:0] coded;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_uci_enc: cannot open %s", path);
      $fatal(1);
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %h %d %h %h",
              a,
              e,
              n,
              mode,
              weight,
              tag,
              ring_index,
              admit_time,
              address,
              error_beat,
              payload,
              coded
          ) != 12) begin
        $display("FAIL tb_uci_enc: %s line %0d does not parse", path, line_number);
        $fatal(1);
      end
      cases.push_back('{line: line_number, a: a, e: e, two: two_segments(a, e),
                      e_r: two_segments(a, e) ? e / 2 : e, n: n, mode: mode, weight: weight,
                      tag: TAG_W'(tag), ring_index: RING_INDEX_W'(ring_index),
                      admit_time: admit_time, address: address, error_beat: error_beat,
                      payload: payload, coded: coded});
      u_memory.load(address, a, payload, error_beat);
    end
    $fclose(fd);
    if (cases.size() == 0) begin
      $display("FAIL tb_uci_enc: no cases in %s", path);
      $fatal(1);
    end
  endtask

  function automatic rsl_seq_pkg::uci_job_t job_of(input case_t job_case);
    rsl_seq_pkg::uci_job_t value;
    value.tag        = job_case.tag;
    value.ring_index = job_case.ring_index;
    value.a          = UCI_A_W'(job_case.a);
    value.e          = UCI_JOB_E_W'(job_case.e);
    value.address    = job_case.address;
    value.admit_time = job_case.admit_time;
    return value;
  endfunction

  function automatic rsl_seq_pkg::uci_job_t noise_job();
    rsl_seq_pkg::uci_job_t value;
    value.tag        = TAG_W'($urandom);
    value.ring_index = RING_INDEX_W'($urandom);
    value.a          = UCI_A_W'($urandom);
    value.e          = UCI_JOB_E_W'($urandom);
    value.address    = {8'($urandom), 32'($urandom)};
    value.admit_time = $urandom;
    return value;
  endfunction

  // Expected beats and completion of a job from its hand-off on
  function automatic int hand_off(input case_t job_case);
    rsl_seq_pkg::uci_done_t completion;
    int id;
    id = jobs++;
    handoff_cycle[id] = cycle;
    completion.tag = job_case.tag;
    completion.ring_index = job_case.ring_index;
    completion.admit_time = job_case.admit_time;
    u_memory.expect_job(id, job_case.address, job_case.a, job_case.e);
    if (job_case.error_beat < 0) begin
      completion.status = STATUS_OK;
      u_done.expect_done(id, completion, u_sink.packets + u_sink.expected.size());
      u_sink.expect_packet(id, job_case.tag, job_case.e,
                           job_case.two ? job_case.e_r / UPLINK_DATA_W : -1, job_case.coded);
    end else begin
      completion.status = STATUS_ERROR;
      u_done.expect_done(id, completion, -1);
    end
    return id;
  endfunction

  function automatic void offer(input case_t job_case);
    offer_case = job_case;
    offer_taken = 1'b0;
    offering = 1'b1;
    job_valid <= 1'b1;
    job <= job_of(job_case);
  endfunction

  function automatic void withdraw();
    offering = 1'b0;
    job_valid <= 1'b0;
    job <= noise_job();
  endfunction

  // Offers a job until it is taken, or until stop_sending is set
  task automatic send_job(input case_t job_case, output int id);
    offer(job_case);
    do @(posedge clk); while (!offer_taken && !stop_sending);
    if (!offer_taken) withdraw();
    id = offer_taken ? offer_id : -1;
  endtask

  task automatic wait_until_set(ref bit flag);
    while (!flag) @(posedge clk);
  endtask

  task automatic wait_idle(input string what);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(u_sink.idle() && u_done.idle()) && waited < IDLE_WAIT_MAX);
    if (waited >= IDLE_WAIT_MAX) begin
      fail($sformatf(
           "%s: %0d packets and %0d completions still due after %0d cycles",
           what,
           u_sink.expected.size(),
           u_done.expected.size(),
           IDLE_WAIT_MAX
           ));
    end
  endtask

  function automatic void set_traffic(input int tready, input int done_ready_percent,
                                      input int pay_ready_percent, input int pay_latency,
                                      input int pay_gap);
    u_sink.ready_percent = tready;
    u_sink.always_ready = tready >= 100;
    u_sink.boundary_stall_percent = (tready >= 100) ? 0 : boundary_stall;
    u_done.ready_percent = done_ready_percent;
    u_done.always_ready = done_ready_percent >= 100;
    u_memory.ready_percent = pay_ready_percent;
    u_memory.latency_max = pay_latency;
    u_memory.gap_percent = pay_gap;
  endfunction

  task automatic reset_cycles(input int count);
    rst_n <= 1'b0;
    repeat (count) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Walk cycles W of the back end: 16 cells of a triangle column a cycle
  function automatic int walk_cycles(input int e);
    int rows;
    int cells;
    int walk;
    rows = 0;
    while (rows * (rows + 1) / 2 < e) rows++;
    walk = 0;
    for (int column = 0; column < rows; column++) begin
      cells = 0;
      for (int row = 0; row < rows - column; row++) begin
        if (row * rows - row * (row - 1) / 2 + column < e) cells++;
      end
      walk += (cells + 15) / 16;
    end
    return walk;
  endfunction

  // Stated timing: the front end offers the code max(82, M + B + 10) + N/32
  // cycles after the hand-off and hands over a job every
  // max(80, M + B + 8) + N/32 cycles, and the back end presents the first
  // beat W + 9 cycles after it takes the code and needs W + 6 cycles a job,
  // or two more when its half is still being streamed.
  //
  // A two-segment job, with P = max(77, M0 + B0 + 5), has segment 0's code
  // offered at P + N/32 + M1 + B1 + 4 and segment 1's at
  // P + 2N/32 + M1 + B1 + 12. The back end takes segment 1 W + 6 cycles
  // after segment 0 at the earliest and presents the first beat W + 7
  // cycles after it, W being the walk of E_r. The front end takes such jobs
  // every P + 2N/32 + M1 + B1 + 10 cycles.
  function automatic int beats_of(input int e);
    return (e + UPLINK_DATA_W - 1) / UPLINK_DATA_W;
  endfunction

  function automatic int payload_beats(input int a);
    return (a + AXI_DATA_W - 1) / AXI_DATA_W;
  endfunction

  function automatic int max2(input int first, input int second);
    return (first > second) ? first : second;
  endfunction

  // Cycles from a two-segment job's hand-off to the start of segment 0's
  // placement (P), and to its segment 1 code, -1 without both reads seen
  function automatic int placement_start(input int id);
    if (!u_memory.read_delay.exists(2 * id) || !u_memory.read_delay.exists(2 * id + 1)) return -1;
    return max2(77, u_memory.read_delay[2*id] + u_memory.read_beats[2*id] + 5);
  endfunction

  function automatic int second_read(input int id);
    return u_memory.read_delay[2*id+1] + u_memory.read_beats[2*id+1];
  endfunction

  // -1 where no figure applies
  function automatic int latency_bound(input case_t job_case, input int id);
    int front;
    int walk;
    int first_code;
    int second_code;
    if (job_case.two) begin
      if (placement_start(id) < 0) return -1;
      walk = walk_cycles(job_case.e_r);
      first_code = placement_start(id) + job_case.n / 32 + second_read(id) + 4;
      second_code = placement_start(id) + 2 * job_case.n / 32 + second_read(id) + 12;
      return max2(first_code + walk + 6, second_code) + walk + 7;
    end
    if (!u_memory.read_delay.exists(2 * id)) return -1;
    front = u_memory.read_delay[2*id] + payload_beats(job_case.a) + 10;
    if (front < 82) front = 82;
    return front + job_case.n / 32 + walk_cycles(job_case.e) + 9;
  endfunction

  // S, the beats after the one that ends segment 0
  function automatic int segment_1_beats(input case_t job_case);
    return beats_of(job_case.e) - beats_of(job_case.e_r);
  endfunction

  // Gap after the TLAST of the job before, of the same A and E
  function automatic int gap_bound(input case_t job_case, input int id);
    int front;
    int bound;
    int walk;
    if (job_case.two) begin
      if (placement_start(id) < 0) return -1;
      walk = walk_cycles(job_case.e_r);
      bound = max2(walk + 6, 2 * walk + 12 - segment_1_beats(job_case));
      front = placement_start(id) + 2 * job_case.n / 32 + second_read(id) + 10;
      return max2(bound, front - beats_of(job_case.e));
    end
    if (!u_memory.read_delay.exists(2 * id)) return -1;
    front = u_memory.read_delay[2*id] + payload_beats(job_case.a) + 8;
    if (front < 80) front = 80;
    bound = front + job_case.n / 32 - beats_of(job_case.e);
    if (walk_cycles(job_case.e) + 8 - beats_of(job_case.e) > bound) begin
      bound = walk_cycles(job_case.e) + 8 - beats_of(job_case.e);
    end
    return (bound > 0) ? bound : 0;
  endfunction

  function automatic void show_cover();
    int short_crc[2];
    int modes[3];
    int sizes[int];
    int largest;
    int equal;
    int two;
    int odd_a;
    int odd_e;
    int byte_edge;
    int word_edge;
    int two_modes[3];
    int two_errors;
    foreach (cases[index]) begin
      if (cases[index].two) begin
        if (cases[index].error_beat >= 0) begin
          two_errors++;
          continue;
        end
        two++;
        odd_a += cases[index].a % 2;
        odd_e += cases[index].e % 2;
        if (cases[index].e_r % 8 == 0) byte_edge++;
        if (cases[index].e_r % 64 == 0) word_edge++;
        two_modes[cases[index].mode]++;
      end
      if (cases[index].error_beat >= 0) continue;
      if (cases[index].a < 20) short_crc[cases[index].weight]++;
      modes[cases[index].mode]++;
      sizes[cases[index].a]++;
      if (cases[index].e == UCI_E_MAX) largest++;
      if (cases[index].e == cases[index].n) equal++;
    end
    $display("tb_uci_enc: cover: A 12, 19, 20, 1012: %0d %0d %0d %0d jobs",
             sizes.exists(12) ? sizes[12] : 0, sizes.exists(19) ? sizes[19] : 0,
             sizes.exists(20) ? sizes[20] : 0, sizes.exists(1012) ? sizes[1012] : 0);
    $display("tb_uci_enc: cover: CRC6 without and with the row-weight parity bit: %0d %0d",
             short_crc[0], short_crc[1]);
    $display("tb_uci_enc: cover: repetition, puncturing, shortening: %0d %0d %0d", modes[0],
             modes[1], modes[2]);
    $display("tb_uci_enc: cover: E = N: %0d, E = 8192: %0d", equal, largest);
    $display("tb_uci_enc: cover: two segments: %0d jobs, A odd %0d, E odd %0d, read errors %0d",
             two, odd_a, odd_e, two_errors);
    $display("tb_uci_enc: cover: two segments with E_r a multiple of 8, of 64: %0d %0d",
             byte_edge, word_edge);
    $display("tb_uci_enc: cover: two segments in repetition, puncturing, shortening: %0d %0d %0d",
             two_modes[0], two_modes[1], two_modes[2]);
    $display("tb_uci_enc: cover: %0d beats read by both segments, %0d boundary beats, %0d stalled",
             u_memory.shared_beats, u_sink.boundary_beats, u_sink.boundary_stalls);
  endfunction

  // Each job alone, with the payload returned at once, for its latency
  task automatic run_alone();
    int id;
    int latency;
    int bound;
    foreach (cases[index]) begin
      send_job(cases[index], id);
      wait_idle($sformatf("line %0d", cases[index].line));
      if (cases[index].error_beat >= 0) continue;
      if (!u_sink.first_beat_cycle.exists(id)) begin
        fail($sformatf("line %0d: no first beat seen", cases[index].line));
        continue;
      end
      latency = u_sink.first_beat_cycle[id] - handoff_cycle[id];
      bound   = latency_bound(cases[index], id);
      $display("uci latency A=%0d E=%0d N=%0d cycles=%0d stated=%0d", cases[index].a,
               cases[index].e, cases[index].n, latency, bound);
      if (bound < 0) begin
        fail($sformatf("line %0d: no stated latency for A = %0d, E = %0d", cases[index].line,
                       cases[index].a, cases[index].e));
      end else if (latency > bound) begin
        fail($sformatf(
             "line %0d: latency %0d cycles, above the stated %0d", cases[index].line, latency, bound
             ));
      end
    end
  endtask

  // Every job back to back, some with idle cycles between
  task automatic run_queued();
    int id;
    foreach (cases[index]) begin
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 30) : 0) @(posedge clk);
      send_job(cases[index], id);
    end
    wait_idle("queued jobs");
  endtask

  // Runs of equal jobs back to back, for the gap after each TLAST
  task automatic run_equal();
    int ids[$];
    int id;
    int gap;
    int bound;
    foreach (runs[index]) begin
      if (index > 0 && (runs[index].a != runs[index-1].a || runs[index].e != runs[index-1].e)) begin
        wait_idle("equal jobs");
      end
      send_job(runs[index], id);
      ids.push_back(id);
    end
    wait_idle("equal jobs");

    for (int index = 1; index < runs.size(); index++) begin
      if (runs[index].a != runs[index-1].a || runs[index].e != runs[index-1].e) continue;
      if (!u_sink.first_beat_cycle.exists(
              ids[index]
          ) || !u_sink.last_beat_cycle.exists(
              ids[index-1]
          )) begin
        fail($sformatf("line %0d: packet missing", runs[index].line));
        continue;
      end
      gap   = u_sink.first_beat_cycle[ids[index]] - u_sink.last_beat_cycle[ids[index-1]] - 1;
      bound = gap_bound(runs[index], ids[index]);
      $display("uci gap A=%0d E=%0d N=%0d cycles=%0d stated=%0d", runs[index].a, runs[index].e,
               runs[index].n, gap, bound);
      if (bound < 0) begin
        fail($sformatf("line %0d: no stated gap for A = %0d, E = %0d", runs[index].line,
                       runs[index].a, runs[index].e));
      end else if (gap > bound) begin
        fail($sformatf(
             "line %0d: gap %0d cycles after the previous TLAST, above the stated %0d",
             runs[index].line,
             gap,
             bound
             ));
      end
    end
  endtask

  // Gap between a job and the one before it when one of them has two
  // segments, -1 where no figure applies. After a two-segment packet, a
  // one-segment job waits max(0, W' + 8 - S). After a one-segment packet, a
  // two-segment job waits W + 6 when its segment 1 code was taken by that
  // TLAST. We take the code to be taken W + 6 cycles after segment 0's code
  // is offered or the earlier packet's first beat, whichever is later, or
  // when it is offered itself, and skip the check when that is after the
  // TLAST.
  function automatic int mixed_gap_bound(input case_t earlier, input case_t later,
                                         input int earlier_id, input int later_id);
    int walk;
    int first_code;
    int second_code;
    int taken;
    if (earlier.two && later.two) return (earlier.e == later.e) ? gap_bound(later, later_id) : -1;
    if (earlier.two) return max2(0, walk_cycles(later.e) + 8 - segment_1_beats(earlier));
    if (!later.two || placement_start(later_id) < 0) return -1;
    walk = walk_cycles(later.e_r);
    first_code = handoff_cycle[later_id] + placement_start(later_id) + later.n / 32 +
        second_read(later_id) + 4;
    second_code = handoff_cycle[later_id] + placement_start(later_id) + 2 * later.n / 32 +
        second_read(later_id) + 12;
    taken = max2(max2(first_code, u_sink.first_beat_cycle[earlier_id]) + walk + 6, second_code);
    return (u_sink.last_beat_cycle[earlier_id] >= taken) ? walk + 6 : -1;
  endfunction

  // One- and two-segment jobs back to back, for the gap after each TLAST
  task automatic run_mixed(ref case_t jobs_in_order[$]);
    int ids[$];
    int id;
    int gap;
    int bound;
    int checked;
    foreach (jobs_in_order[index]) begin
      send_job(jobs_in_order[index], id);
      ids.push_back(id);
    end
    wait_idle("mixed jobs");

    checked = 0;
    for (int index = 1; index < jobs_in_order.size(); index++) begin
      if (!jobs_in_order[index].two && !jobs_in_order[index-1].two) continue;
      if (!u_sink.first_beat_cycle.exists(ids[index]) ||
          !u_sink.last_beat_cycle.exists(ids[index-1])) begin
        fail($sformatf("line %0d: packet missing", jobs_in_order[index].line));
        continue;
      end
      gap = u_sink.first_beat_cycle[ids[index]] - u_sink.last_beat_cycle[ids[index-1]] - 1;
      bound = mixed_gap_bound(jobs_in_order[index-1], jobs_in_order[index], ids[index-1],
                              ids[index]);
      $display("uci mixed gap E=%0d (%0d segments) then E=%0d (%0d segments) cycles=%0d stated=%0d",
               jobs_in_order[index-1].e, jobs_in_order[index-1].two ? 2 : 1,
               jobs_in_order[index].e, jobs_in_order[index].two ? 2 : 1, gap, bound);
      if (bound < 0) begin
        fail($sformatf("line %0d: no stated gap after line %0d", jobs_in_order[index].line,
                       jobs_in_order[index-1].line));
      end else if (gap > bound) begin
        fail($sformatf("line %0d: gap %0d cycles after the previous TLAST, above the stated %0d",
                       jobs_in_order[index].line, gap, bound));
      end
      checked++;
    end
    if (checked == 0) fail("no gap next to a two-segment job was checked");
  endtask

  // The job offered through a reset must be taken by the clock edge that ends
  // the first cycle after the reset, end_cycle being the edge that ends it
  task automatic take_after_reset(input int end_cycle, input string what);
    int waited;
    waited = 0;
    while (!offer_taken && waited < IDLE_WAIT_MAX) begin
      @(posedge clk);
      waited++;
    end
    if (!offer_taken) begin
      fail($sformatf("%s: job not taken", what));
      withdraw();
    end else if (offer_cycle > end_cycle + 1) begin
      fail($sformatf(
           "%s: job taken %0d cycles after the reset ended, not in the first",
           what,
           offer_cycle - end_cycle
           ));
    end
  endtask

  task automatic wait_for_stall();
    int waited;
    waited = 0;
    while (!u_sink.stalled && waited < IDLE_WAIT_MAX) begin
      @(posedge clk);
      waited++;
    end
    if (!u_sink.stalled) begin
      $display("FAIL tb_uci_enc: beat %0d of the long packet never came", u_sink.stall_beat);
      $fatal(1);
    end
  endtask

  // Four jobs, the second a long one, offered back to back until stopped
  task automatic send_round(input int first);
    int id;
    for (int index = first; index < first + JOBS_PER_ROUND - 1; index++) begin
      if (stop_sending) break;
      send_job(cases[index], id);
      if (index == first) u_sink.stall_job = jobs;
    end
    round_sent = 1'b1;
  endtask

  // A two-segment packet stalls on its boundary beat in even rounds
  function automatic int stall_beat_of(input case_t job_case, input int round);
    if (job_case.two && round % 2 == 0) return job_case.e_r / UPLINK_DATA_W;
    return $urandom_range(1, beats_of(job_case.e) - 1);
  endfunction

  // Jobs of one reset round, up to the stall of its long packet
  task automatic start_round(input int first, input int round, input bit holds);
    set_traffic(60, 60, 80, 8, 20);
    stop_sending = 1'b0;
    round_sent = 1'b0;
    u_sink.stalled = 1'b0;
    u_sink.stall_job = -1;
    u_sink.stall_beat = stall_beat_of(cases[first+1], round);
    u_sink.stall_holds = holds;
    fork
      send_round(first);
    join_none
    wait_for_stall();
  endtask

  task automatic soft_reset_round(input int round);
    int first;
    int started;
    int dropped;
    int clear_cycles;
    first = round * JOBS_PER_ROUND;
    start_round(first, round, 1'b1);
    repeat ($urandom_range(0, 20)) @(posedge clk);

    // Soft reset while the long packet waits on TREADY. The books are kept
    // once the edge that ends the encoder's first clear cycle has run.
    clear <= 1'b1;
    stop_sending = 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    started = u_sink.packets + (u_sink.open_packet ? 1 : 0);
    dropped = u_sink.expected.size() - (u_sink.open_packet ? 1 : 0);
    u_sink.drop_waiting();
    u_done.soft_reset(started);
    wait_until_set(round_sent);
    offer(cases[first+JOBS_PER_ROUND-1]);
    clear_cycles = 2;
    repeat ($urandom_range(
        4, 40
    )) begin
      @(posedge clk);
      clear_cycles++;
    end
    u_sink.hold_low = 1'b0;
    while (clear_cycles < 2 || !uplink_idle) begin
      @(posedge clk);
      clear_cycles++;
    end
    clear_end_cycle = -1;
    clear <= 1'b0;
    while (clear_end_cycle < 0) @(posedge clk);
    take_after_reset(clear_end_cycle, "soft reset");
    wait_idle($sformatf("soft reset round %0d", round));
    $display("tb_uci_enc: soft reset round %0d, clear high for %0d cycles, %0d jobs dropped",
             round, clear_cycles, dropped);
  endtask

  task automatic hard_reset_round(input int round);
    int first;
    first = round * JOBS_PER_ROUND;
    start_round(first, round, 1'b0);
    repeat ($urandom_range(0, 3)) @(posedge clk);

    // Reset in mid-packet, with the next job offered throughout
    rst_n <= 1'b0;
    stop_sending = 1'b1;
    @(posedge clk);
    wait_until_set(round_sent);
    offer(cases[first+JOBS_PER_ROUND-1]);
    repeat ($urandom_range(1, 4)) @(posedge clk);
    set_traffic(100, 100, 100, 0, 0);
    reset_end_cycle = -1;
    rst_n <= 1'b1;
    while (reset_end_cycle < 0) @(posedge clk);
    take_after_reset(reset_end_cycle, "hard reset");
    wait_idle($sformatf("hard reset round %0d", round));
    $display("tb_uci_enc: hard reset round %0d, %0d packets cut so far", round, u_sink.cut_packets);
  endtask

  // One-cycle soft reset on a stalled completion (the back end stops for that
  // cycle alone) or on a stalled packet (it stops until the packet ends). The
  // clear is driven at the clock edge, as the host's register drives it.
  task automatic stop_pulse(input bit in_packet);
    int index;
    int id;
    int waited;
    int started;
    index = 0;
    while (index < cases.size() - 1 && (cases[index].error_beat >= 0 || cases[index].e > 1024))
      index++;
    set_traffic(in_packet ? 0 : 100, 0, 100, 0, 0);
    stop_sending = 1'b0;
    send_job(cases[index], id);
    waited = 0;
    while (!(in_packet ? uplink_tvalid === 1'b1 : (done_valid === 1'b1 && u_sink.idle())) &&
           waited < IDLE_WAIT_MAX) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= IDLE_WAIT_MAX) fail($sformatf("stop pulse %0d: nothing stalled", in_packet));
    repeat (3) @(posedge clk);

    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    started = u_sink.packets + (u_sink.open_packet ? 1 : 0);
    u_sink.drop_waiting();
    u_done.soft_reset(started);
    repeat (5) @(posedge clk);
    set_traffic(100, 100, 100, 0, 0);
    wait_idle($sformatf("stop pulse %0d", in_packet));
    $display("tb_uci_enc: one-cycle soft reset on a stalled %0s", in_packet ? "packet" :
                                                                            "completion");
  endtask

  // Soft reset at one point of a job's way from its hand-off to the uplink,
  // with the next job offered through the reset
  task automatic clear_at(input case_t victim, input case_t follower, input int delay,
                         output bit sent);
    int id;
    int started;
    int clear_cycles;
    set_traffic(100, 100, 100, 0, 0);
    stop_sending = 1'b0;
    send_job(victim, id);
    while (cycle < handoff_cycle[id] + delay) @(posedge clk);

    // The books are kept at the falling edge, when every check of the
    // rising edge that ends the encoder's first clear cycle has run
    clear <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    started = u_sink.packets + (u_sink.open_packet ? 1 : 0);
    sent = u_sink.open_packet;
    u_sink.drop_waiting();
    u_done.soft_reset(started);
    offer(follower);
    clear_cycles = 2;
    repeat ($urandom_range(1, 5)) begin
      @(posedge clk);
      clear_cycles++;
    end
    while (!uplink_idle) begin
      @(posedge clk);
      clear_cycles++;
    end
    clear_end_cycle = -1;
    clear <= 1'b0;
    while (clear_end_cycle < 0) @(posedge clk);
    take_after_reset(clear_end_cycle, $sformatf("soft reset %0d cycles after line %0d", delay,
                                                victim.line));
    wait_idle($sformatf("soft reset %0d cycles after line %0d", delay, victim.line));
  endtask

  // Soft resets from the hand-off to the first beat, one every few cycles
  // where the segments are walked, and one every cycle around segment 1's
  // read, where segment 1's walk should begin and around the first beat
  task automatic clear_sweep();
    case_t victims[$];
    int id;
    int latency;
    int walk;
    int fine_start;
    int step;
    int boundary;
    int request;
    int delays[$];
    int dropped;
    int sent_whole;
    bit sent;
    foreach (cases[index]) begin
      if (cases[index].two && cases[index].error_beat < 0 && cases[index].e <= 4000) begin
        victims.push_back(cases[index]);
      end
    end
    if (victims.size() < 3) begin
      fail($sformatf("%0d two-segment jobs for the soft reset sweep, three needed",
                     victims.size()));
      return;
    end
    for (int index = 0; index < 2; index++) begin
      set_traffic(100, 100, 100, 0, 0);
      stop_sending = 1'b0;
      send_job(victims[index], id);
      wait_idle($sformatf("line %0d", victims[index].line));
      if (!u_sink.first_beat_cycle.exists(id)) begin
        fail($sformatf("line %0d: no first beat seen", victims[index].line));
        continue;
      end
      latency = u_sink.first_beat_cycle[id] - handoff_cycle[id];
      walk = 2 * walk_cycles(victims[index].e_r);
      fine_start = latency - walk - 24;
      if (fine_start < 0) fine_start = 0;
      step = 1 + walk / 24;
      boundary = latency - 12 - walk_cycles(victims[index].e_r);
      delays.delete();
      for (int delay = 0; delay < fine_start; delay += 1 + fine_start / 12) delays.push_back(delay);
      for (int delay = fine_start; delay <= latency + 2; delay += step) delays.push_back(delay);
      for (int delay = boundary - 12; delay <= boundary + 12; delay++) delays.push_back(delay);
      for (int delay = latency - 3; delay <= latency + 3; delay++) delays.push_back(delay);
      if (placement_start(id) >= 0) begin
        request = placement_start(id) + victims[index].n / 32 + 3;
        for (int delay = request - 3; delay <= request + second_read(id) + 6; delay++) begin
          delays.push_back(delay);
        end
      end
      dropped = 0;
      sent_whole = 0;
      foreach (delays[point]) begin
        clear_at(victims[index], victims[index+1], delays[point], sent);
        if (sent) sent_whole++;
        else dropped++;
      end
      $display("tb_uci_enc: soft reset at %0d points of line %0d (first beat at %0d)",
               delays.size(), victims[index].line, latency);
      $display("tb_uci_enc: %0d jobs dropped, %0d packets run to TLAST", dropped, sent_whole);
    end
  endtask

  // One job behind fill completions that are held back. With delay below 0
  // the job must be sent while they are held, else ready returns delay
  // cycles after the hand-off.
  task automatic hold_trial(input case_t filler, input int fill, input case_t target,
                            input int delay);
    int id;
    int waited;
    wait_idle("before held completions");
    set_traffic(100, 0, 100, 0, 0);
    stop_sending = 1'b0;
    repeat (fill) send_job(filler, id);
    waited = 0;
    while (!u_sink.idle() && waited < HOLD_WAIT_MAX) begin
      @(posedge clk);
      waited++;
    end
    send_job(target, id);
    if (delay < 0) begin
      waited = 0;
      while ((!u_sink.idle() || cycle < handoff_cycle[id] + ERROR_SETTLE) &&
             waited < HOLD_WAIT_MAX) begin
        @(posedge clk);
        waited++;
      end
      if (!u_sink.idle()) begin
        fail($sformatf("line %0d: packet not sent with %0d completions held back", target.line,
                       fill));
      end
    end else begin
      while (cycle < handoff_cycle[id] + delay) @(posedge clk);
    end
    set_traffic(100, 100, 100, 0, 0);
    wait_idle($sformatf("line %0d behind %0d held completions", target.line, fill));
  endtask

  task automatic run_held();
    int id;
    int latency;
    int points;
    if (held.size() < 2 || held[0].two || held[0].error_beat >= 0 || held[1].error_beat >= 0) begin
      $display("FAIL tb_uci_enc: the held-completion file needs a short job and a good job first");
      $fatal(1);
    end
    latency = 0;
    for (int index = 1; index < held.size(); index++) begin
      if (held[index].error_beat < 0) begin
        set_traffic(100, 100, 100, 0, 0);
        send_job(held[index], id);
        wait_idle($sformatf("line %0d", held[index].line));
        if (u_sink.first_beat_cycle.exists(id)) begin
          latency = u_sink.first_beat_cycle[id] - handoff_cycle[id];
        end
      end
      hold_trial(held[0], COMPLETION_QUEUE - 1, held[index], -1);
      points = 0;
      for (int delay = 0; delay <= latency + 8; delay += 1 + latency / 24) begin
        hold_trial(held[0], COMPLETION_QUEUE, held[index], delay);
        points++;
      end
      $display("tb_uci_enc: line %0d (error beat %0d) behind %0d and %0d held completions",
               held[index].line, held[index].error_beat, COMPLETION_QUEUE - 1, COMPLETION_QUEUE);
      $display("tb_uci_enc: ready back at %0d points", points);
    end
  endtask

  initial begin
    string path;
    string mode;
    int tready;
    int done_ready_percent;

    if (!$value$plusargs("mode=%s", mode)) mode = "sweep";
    if (!$value$plusargs("tready=%d", tready)) tready = 70;
    if (!$value$plusargs("done_ready=%d", done_ready_percent)) done_ready_percent = 70;
    if (!$value$plusargs("boundary_stall=%d", boundary_stall)) boundary_stall = 50;
    if (!$value$plusargs("cases=%s", path)) begin
      path = (mode == "resets") ? "dv/tests/cases/uci/resets.txt" : "dv/tests/cases/uci/sweep.txt";
    end
    load_cases(path, cases);
    reset_cycles(4);
    @(posedge clk);

    if (mode == "resets") begin
      check_reset = 1'b1;
      if (cases.size() < (SOFT_ROUNDS + HARD_ROUNDS) * JOBS_PER_ROUND) begin
        $display("FAIL tb_uci_enc: %s holds %0d jobs, too few for the reset rounds", path,
                 cases.size());
        $fatal(1);
      end
      for (int round = 0; round < SOFT_ROUNDS; round++) soft_reset_round(round);
      for (int round = SOFT_ROUNDS; round < SOFT_ROUNDS + HARD_ROUNDS; round++) begin
        hard_reset_round(round);
      end
      if (u_sink.cut_packets != HARD_ROUNDS)
        fail($sformatf("%0d packets cut by %0d resets", u_sink.cut_packets, HARD_ROUNDS));
      stop_pulse(1'b0);
      stop_pulse(1'b1);
      if ($test$plusargs("clear_sweep")) clear_sweep();
    end else if (mode == "errors") begin
      set_traffic(tready, done_ready_percent, 100, 0, 0);
      run_alone();
      set_traffic(tready, done_ready_percent, 70, 12, 25);
      run_queued();
      if (!$value$plusargs("held=%s", path)) path = "dv/tests/cases/uci/held.txt";
      load_cases(path, held);
      run_held();
      show_cover();
    end else begin
      if (!$value$plusargs("runs=%s", path)) path = "dv/tests/cases/uci/runs.txt";
      load_cases(path, runs);
      set_traffic(tready, done_ready_percent, 100, 0, 0);
      run_alone();
      set_traffic(tready, done_ready_percent, 70, 12, 25);
      run_queued();
      set_traffic(100, 100, 100, 0, 0);
      run_equal();
      if ($value$plusargs("mixed=%s", path)) begin
        load_cases(path, mixed);
        run_mixed(mixed);
      end
      show_cover();
    end

    errors += u_memory.errors + u_sink.errors + u_done.errors;
    $display("tb_uci_enc: %0d beats, %0d packets, %0d completions, %0d payload reads",
             u_sink.beats_taken, u_sink.packets, u_done.taken, u_memory.requests);
    if (errors != 0) begin
      $display("FAIL tb_uci_enc: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_uci_enc");
    $finish;
  end

endmodule
