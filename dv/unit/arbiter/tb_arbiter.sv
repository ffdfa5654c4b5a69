// Engine unit arbiter against a reference model of the SC tree engine page
module tb_arbiter;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int ROW_LLRS = 32;
  localparam int GROUPS = $clog2(ROW_LLRS);
  localparam int UNIT_W = $clog2(GROUPS + 3);
  localparam int UNITS = GROUPS + 3;
  localparam int UNIT_LEAF = GROUPS;
  localparam int UNIT_SORT = GROUPS + 1;
  localparam int UNIT_FINAL = GROUPS + 2;
  localparam int PHASES = 24;
  localparam int PHASE_CYCLES = 1000;
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic [FRAME_W-1:0]                               older;
  logic [ FRAMES-1:0]                               req_valid;
  logic [ FRAMES-1:0][  UNIT_W-1:0]                 req_unit;
  logic [ FRAMES-1:0]                               req_leaf;
  logic [ FRAMES-1:0]                               grant;
  logic                                             leaf_issue;
  logic [FRAME_W-1:0]                               leaf_frame;
  logic                                             final_issue;
  logic [FRAME_W-1:0]                               final_frame;
  logic [ FRAMES-1:0]                               restart_ready;
  logic [ FRAMES-1:0]                               restart_grant;
  logic [ FRAMES-1:0]                               fetch_last;
  logic [ FRAMES-1:0]                               fetch_rate0;
  logic [ FRAMES-1:0]                               fetch_rep;
  logic [ FRAMES-1:0][ N_LOG_W-1:0]                 n_log2;
  logic [ FRAMES-1:0]                               flush;
  logic [ FRAMES-1:0]                               init;
  logic [ FRAMES-1:0]                               done_valid;
  logic [ FRAMES-1:0][ N_LOG_W-1:0]                 done_stage;
  logic [ FRAMES-1:0][ N_LOG_W-1:0]                 done_target;
  logic [ FRAMES-1:0][LIST_SIZE-1:0][NODE_LLRS-1:0] done_beta;
  logic [ FRAMES-1:0]                               write_valid;
  logic [ FRAMES-1:0][ N_LOG_W-1:0]                 write_stage;
  logic [ FRAMES-1:0][ N_LOG_W-1:0]                 write_target;

  rsl_sc_engine_arbiter #(
      .LIST_SIZE(LIST_SIZE),
      .ROW_LLRS (ROW_LLRS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_older        (older),
      .i_req_valid    (req_valid),
      .i_req_unit     (req_unit),
      .i_req_leaf     (req_leaf),
      .o_grant        (grant),
      .o_leaf_issue   (leaf_issue),
      .o_leaf_frame   (leaf_frame),
      .o_final_issue  (final_issue),
      .o_final_frame  (final_frame),
      .i_restart_ready(restart_ready),
      .o_restart_grant(restart_grant),
      .i_fetch_last   (fetch_last),
      .i_fetch_rate0  (fetch_rate0),
      .i_fetch_rep    (fetch_rep),
      .i_n_log2       (n_log2),
      .i_flush        (flush),
      .i_init         (init),
      .i_done_valid   (done_valid),
      .i_done_stage   (done_stage),
      .i_done_target  (done_target),
      .i_done_beta    (done_beta),
      .o_done_valid   (write_valid),
      .o_done_stage   (write_stage),
      .o_done_target  (write_target)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_arbiter: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("FAIL tb_arbiter, cycle %0d: %0s", cycle, what);
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Reference state: the delayed rate-0 write of each frame
  bit                   model_known = 1'b0;
  bit   [ FRAMES-1:0]   pending;
  logic [N_LOG_W-1:0]   pending_stage  [FRAMES];
  logic [N_LOG_W-1:0]   pending_target [FRAMES];

  // Stimulus knobs
  bit leaf_pairs = 1'b0;
  int request_percent = 70;
  int same_percent = 30;
  int rate0_percent = 50;
  int restart_percent = 30;
  int flush_percent = 5;
  int done_percent = 40;

  // Figures of the run
  int count_leaf_pair        [2] = '{default: 0};
  int count_conflict         [UNITS] = '{default: 0};
  int count_final            [FRAMES] = '{default: 0};
  int count_restart_pair     [2] = '{default: 0};
  int count_rate0_write      [FRAMES] = '{default: 0};
  int count_rate0_dropped = 0;
  int count_rate0_lost = 0;
  int count_resets = 0;
  int count_after_reset = 0;

  // Reference model, from the current inputs
  function automatic bit ref_grant(input int f);
    int other = FRAMES - 1 - f;
    if (!req_valid[f]) return 1'b0;
    return !(req_valid[other] && req_unit[other] == req_unit[f] && older == FRAME_W'(other));
  endfunction

  function automatic bit ref_rate0(input int f);
    return ref_grant(f) && req_unit[f] < UNIT_LEAF && fetch_last[f] && fetch_rate0[f] &&
           !fetch_rep[f] && done_target[f] < n_log2[f];
  endfunction

  function automatic bit ref_restart(input int f);
    int other = FRAMES - 1 - f;
    return restart_ready[f] && !(restart_ready[other] && older == FRAME_W'(other));
  endfunction

  task automatic check_outputs();
    logic [FRAMES-1:0] expect_grant;
    bit                expect_leaf;
    bit                expect_final;
    int                final_owner;

    expect_leaf  = 1'b0;
    expect_final = 1'b0;
    final_owner  = 0;
    for (int f = 0; f < FRAMES; f++) begin
      expect_grant[f] = ref_grant(f);
      if (expect_grant[f] && req_unit[f] == UNIT_LEAF) expect_leaf = 1'b1;
      if (expect_grant[f] && req_unit[f] == UNIT_FINAL) begin
        expect_final = 1'b1;
        final_owner  = f;
      end
    end

    // Grants and issues
    if (grant !== expect_grant) begin
      fail($sformatf("grant %b, expected %b (valid %b, units %0d %0d, older %0d)", grant,
                     expect_grant, req_valid, req_unit[0], req_unit[1], older));
    end
    if (leaf_issue !== expect_leaf) fail($sformatf("leaf issue %b, expected %b", leaf_issue, expect_leaf));
    if (final_issue !== expect_final) begin
      fail($sformatf("final issue %b, expected %b", final_issue, expect_final));
    end

    // The frame outputs mean something only with a request behind them
    if (&req_leaf) begin
      if (leaf_frame !== older) fail($sformatf("leaf frame %b with both asking, older %0d", leaf_frame, older));
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (req_leaf[f] && leaf_frame !== FRAME_W'(f)) begin
          fail($sformatf("leaf frame %b, only frame %0d asks", leaf_frame, f));
        end
      end
    end
    if (expect_final && final_frame !== FRAME_W'(final_owner)) begin
      fail($sformatf("final frame %b, expected %0d", final_frame, final_owner));
    end

    for (int f = 0; f < FRAMES; f++) begin
      if (restart_grant[f] !== ref_restart(f)) begin
        fail($sformatf("restart grant %b of frame %0d (ready %b, older %0d)", restart_grant[f], f,
                       restart_ready, older));
      end
    end

    // Path memory writes
    if (model_known) begin
      for (int f = 0; f < FRAMES; f++) begin
        logic                expect_valid;
        logic [N_LOG_W-1:0] expect_stage;
        logic [N_LOG_W-1:0] expect_target;
        expect_valid  = done_valid[f] || pending[f];
        expect_stage  = pending[f] ? pending_stage[f] : done_stage[f];
        expect_target = pending[f] ? pending_target[f] : done_target[f];
        if (write_valid[f] !== expect_valid || (expect_valid && (write_stage[f] !== expect_stage ||
            write_target[f] !== expect_target))) begin
          fail($sformatf("frame %0d write %b %0d to %0d, expected %b %0d to %0d", f, write_valid[f],
                         write_stage[f], write_target[f], expect_valid, expect_stage, expect_target));
        end
      end
    end
  endtask

  task automatic update_model();
    if (!rst_n) begin
      pending     = '0;
      model_known = 1'b1;
      return;
    end
    for (int f = 0; f < FRAMES; f++) begin
      bit done = ref_rate0(f);
      if (done && (flush[f] || init[f])) count_rate0_dropped++;
      if (req_valid[f] && !ref_grant(f) && req_unit[f] < UNIT_LEAF && fetch_last[f] && fetch_rate0[f]) begin
        count_rate0_lost++;
      end
      pending[f]        = done && !flush[f] && !init[f];
      pending_stage[f]  = done_stage[f];
      pending_target[f] = done_target[f];
      if (pending[f]) count_rate0_write[f]++;
    end

    if (&req_leaf) count_leaf_pair[older]++;
    if (&req_valid && req_unit[0] == req_unit[1]) count_conflict[req_unit[0]]++;
    for (int f = 0; f < FRAMES; f++) begin
      if (ref_grant(f) && req_unit[f] == UNIT_FINAL) count_final[f]++;
    end
    if (&restart_ready) count_restart_pair[older]++;
  endtask

  // Inputs are set after the falling edge and checked just before the rising one
  task automatic step();
    legalise();
    #0.5;
    check_outputs();
    @(posedge clk);
    update_model();
    @(negedge clk);
  endtask

  // Keeps the inputs within what the engine's frames guarantee
  task automatic legalise();
    if (!leaf_pairs && req_valid[0] && req_valid[1] && req_unit[0] == UNIT_LEAF &&
        req_unit[1] == UNIT_LEAF) begin
      req_unit[$urandom_range(1)] = UNIT_W'($urandom_range(UNIT_LEAF - 1));
    end
    for (int f = 0; f < FRAMES; f++) req_leaf[f] = req_valid[f] && req_unit[f] == UNIT_LEAF;

    for (int f = 0; f < FRAMES; f++) begin
      if (pending[f]) begin
        done_valid[f] = 1'b0;
        done_beta[f]  = '0;
      end
      if (ref_rate0(f)) begin
        if (n_log2[f] < 3) n_log2[f] = N_LOG_W'($urandom_range(3, LOG_N_MAX));
        if (done_target[f] < 2 || done_target[f] >= n_log2[f]) begin
          done_target[f] = N_LOG_W'($urandom_range(2, n_log2[f] - 1));
        end
        if (done_stage[f] < 2 || done_stage[f] > done_target[f]) begin
          done_stage[f] = N_LOG_W'($urandom_range(2, done_target[f]));
        end
      end
    end
  endtask

  task automatic drive_random();
    if (chance(10)) older = ~older;
    for (int f = 0; f < FRAMES; f++) begin
      req_valid[f]     = chance(request_percent);
      req_unit[f]      = UNIT_W'($urandom_range(UNITS - 1));
      restart_ready[f] = chance(restart_percent);
      fetch_last[f]    = chance(50);
      fetch_rate0[f]   = chance(rate0_percent);
      fetch_rep[f]     = chance(25);
      n_log2[f]        = N_LOG_W'($urandom_range(2, LOG_N_MAX));
      flush[f]         = chance(flush_percent);
      init[f]          = chance(flush_percent);
      done_valid[f]    = chance(done_percent);
      done_stage[f]    = N_LOG_W'($urandom);
      done_target[f]   = N_LOG_W'($urandom_range(LOG_N_MAX));
      for (int p = 0; p < LIST_SIZE; p++) done_beta[f][p] = chance(50) ? '0 : NODE_LLRS'($urandom);
    end
    if (chance(same_percent)) req_unit[1] = req_unit[0];
    if (leaf_pairs && chance(10)) begin
      req_valid = '1;
      req_unit  = {UNIT_W'(UNIT_LEAF), UNIT_W'(UNIT_LEAF)};
    end
  endtask

  // Both frames ask for the leaf unit only while this is set, so the arbiter's
  // own a_leaf_alone is switched off meanwhile. Verilator switches every
  // assertion off with it, and only the model's checks remain.
  task automatic allow_leaf_pairs(input bit allow);
    leaf_pairs = allow;
    if (allow) $assertoff(0, tb_arbiter.u_dut.a_leaf_alone);
    else $asserton(0, tb_arbiter.u_dut.a_leaf_alone);
  endtask

  task automatic pulse_reset(input int length);
    count_resets++;
    rst_n = 1'b0;
    repeat (length) begin
      drive_random();
      step();
    end
    rst_n = 1'b1;

    // Both frames ask in the first cycle after reset
    drive_random();
    req_valid     = '1;
    restart_ready = '1;
    fetch_last    = '1;
    fetch_rate0   = '1;
    fetch_rep     = '0;
    flush         = '0;
    init          = '0;
    count_after_reset++;
    step();
  endtask

  // Every pair of requests, units and older frame
  task automatic run_table();
    allow_leaf_pairs(1'b1);
    for (int o = 0; o < 2; o++) begin
      for (int valid = 0; valid < 4; valid++) begin
        for (int first = 0; first < UNITS; first++) begin
          for (int second = 0; second < UNITS; second++) begin
            drive_random();
            older         = FRAME_W'(o);
            req_valid     = FRAMES'(valid);
            req_unit      = {UNIT_W'(second), UNIT_W'(first)};
            restart_ready = FRAMES'(first % 4);
            step();
          end
        end
      end
    end
    allow_leaf_pairs(1'b0);
  endtask

  // A rate-0 last row that each frame wins or loses, then the write
  task automatic run_rate0();
    for (int f = 0; f < FRAMES; f++) begin
      for (int o = 0; o < 2; o++) begin
        for (int variant = 0; variant < 6; variant++) begin
          drive_random();
          older        = FRAME_W'(o);
          req_valid[f] = 1'b1;
          req_unit[f]  = UNIT_W'($urandom_range(UNIT_LEAF - 1));
          req_valid[FRAMES-1-f] = (variant == 1);
          req_unit[FRAMES-1-f]  = req_unit[f];
          fetch_last[f]  = 1'b1;
          fetch_rate0[f] = 1'b1;
          fetch_rep[f]   = (variant == 2);
          flush[f]       = (variant == 3);
          init[f]        = (variant == 4);
          n_log2[f]      = N_LOG_W'(LOG_N_MAX);
          done_target[f] = N_LOG_W'(variant == 5 ? LOG_N_MAX : $urandom_range(2, LOG_N_MAX - 1));
          done_stage[f]  = N_LOG_W'($urandom_range(2, 4));
          step();

          // The write cycle, with other traffic
          drive_random();
          step();
        end
      end
    end
  endtask

  initial begin
    older         = '0;
    req_valid     = '0;
    req_unit      = '0;
    req_leaf      = '0;
    restart_ready = '0;
    fetch_last    = '0;
    fetch_rate0   = '0;
    fetch_rep     = '0;
    n_log2        = '0;
    flush         = '0;
    init          = '0;
    done_valid    = '0;
    done_stage    = '0;
    done_target   = '0;
    done_beta     = '0;
    pending       = '0;
    @(negedge clk);

    pulse_reset(3);
    run_table();
    run_rate0();

    // Traffic mixes, with resets in mid-traffic
    for (int phase = 0; phase < PHASES; phase++) begin
      allow_leaf_pairs(phase % 2 == 1);
      request_percent = (phase % 3 == 0) ? 95 : $urandom_range(30, 90);
      same_percent    = $urandom_range(10, 60);
      rate0_percent   = $urandom_range(30, 90);
      restart_percent = $urandom_range(10, 70);
      flush_percent   = (phase % 4 == 2) ? 25 : 4;
      done_percent    = $urandom_range(10, 70);
      for (int i = 0; i < PHASE_CYCLES; i++) begin
        if (chance(1) && i > 0) pulse_reset($urandom_range(1, 3));
        drive_random();
        step();
      end
    end
    allow_leaf_pairs(1'b0);

    // A run that missed a case proves nothing about it
    for (int o = 0; o < 2; o++) begin
      if (count_leaf_pair[o] < 20) fail($sformatf("%0d leaf pairs with older %0d", count_leaf_pair[o], o));
      if (count_restart_pair[o] < 20) fail($sformatf("%0d restart pairs with older %0d", count_restart_pair[o], o));
    end
    for (int u = 0; u < UNITS; u++) begin
      if (count_conflict[u] < 20) fail($sformatf("%0d conflicts on unit %0d", count_conflict[u], u));
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (count_final[f] < 20) fail($sformatf("%0d final issues of frame %0d", count_final[f], f));
      if (count_rate0_write[f] < 20) fail($sformatf("%0d rate-0 writes of frame %0d", count_rate0_write[f], f));
    end
    if (count_rate0_dropped < 20) fail($sformatf("%0d rate-0 writes dropped", count_rate0_dropped));
    if (count_rate0_lost < 20) fail($sformatf("%0d rate-0 rows lost to the other frame", count_rate0_lost));
    if (count_resets < 10) fail($sformatf("%0d resets", count_resets));

    $display("tb_arbiter: %0d cycles, leaf pairs %0d %0d, rate-0 writes %0d %0d (%0d dropped), %0d resets",
             cycle, count_leaf_pair[0], count_leaf_pair[1], count_rate0_write[0], count_rate0_write[1],
             count_rate0_dropped, count_resets);
    if (errors == 0) $display("PASS tb_arbiter");
    else $display("FAIL tb_arbiter: %0d errors", errors);
    $finish;
  end

endmodule
