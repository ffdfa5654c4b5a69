// The sorter's two proof harnesses at full size, with the chained source wired as in the engine
module tb_sort_chain;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int CYCLES = 20000;
  localparam int CANDIDATES = 2 * LIST_SIZE;
  localparam int SOURCES = FRAMES + 1;

  logic                                             clk = 1'b0;
  logic                                             rst_n = 1'b0;
  logic                                             in_valid;
  logic                                             in_frame;
  logic [   SOURCES-1:0]                            in_select;
  logic [   SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] in_metric;
  logic [   SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] in_cost;
  logic [   SOURCES-1:0][LIST_SIZE-1:0]             in_cost_bit;
  logic [   SOURCES-1:0][LIST_SIZE-1:0]             in_active;
  logic [   SOURCES-1:0]                            in_list_two;
  logic [CANDIDATES-1:0][   COST_W-1:0]             in_next_cost;
  logic [CANDIDATES-1:0]                            in_next_cost_bit;

  int                                               errors = 0;
  int                                               checked = 0;
  int                                               chained = 0;
  int                                               chained_twice = 0;
  int                                               chained_limited = 0;
  logic [           3:0]                            chain_history;

  always #1 clk = ~clk;

  sort_formal #(
      .LIST_SIZE(LIST_SIZE),
      .PM_W     (PM_W),
      .COST_W   (COST_W),
      .SOURCES  (SOURCES),
      .CHAIN    (1'b1),
      .LIMIT    (1'b1)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_frame        (in_frame),
      .in_select       (in_select),
      .in_metric       (in_metric),
      .in_cost         (in_cost),
      .in_cost_bit     (in_cost_bit),
      .in_active       (in_active),
      .in_list_two     (in_list_two),
      .in_next_cost    (in_next_cost),
      .in_next_cost_bit(in_next_cost_bit)
  );

  sort_select_formal #(
      .LIST_SIZE(LIST_SIZE),
      .PM_W     (PM_W),
      .COST_W   (COST_W)
  ) u_select_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_frame        (in_frame),
      .in_select       (in_select),
      .in_metric       (in_metric),
      .in_cost         (in_cost),
      .in_cost_bit     (in_cost_bit),
      .in_active       (in_active),
      .in_list_two     (in_list_two),
      .in_next_cost    (in_next_cost),
      .in_next_cost_bit(in_next_cost_bit)
  );

  // A random leaf LLR in cost form: |l| charged to the choice its sign disagrees with
  task automatic random_llr(input int limit, output logic [COST_W-1:0] cost, output logic cost_bit);
    int l;
    l = $urandom_range(2 * limit) - limit;
    cost = COST_W'((l < 0) ? -l : l);
    cost_bit = (l >= 0);
  endtask

  // One frame request in one of several value mixes
  task automatic drive_frame(input int source, input int mix);
    for (int p = 0; p < LIST_SIZE; p++) begin
      case (mix)
        0: begin
          in_metric[source][p] = PM_W'($urandom_range(PM_MAX));
          random_llr(LLR_MAX, in_cost[source][p], in_cost_bit[source][p]);
          in_active[source][p] = 1'b1;
        end
        1: begin
          in_metric[source][p] = PM_W'($urandom_range(3));
          random_llr(2, in_cost[source][p], in_cost_bit[source][p]);
          in_active[source][p] = (p < 4);
        end
        2: begin
          in_metric[source][p] =
              PM_W'($urandom_range(1) ? PM_MAX - $urandom_range(20) : $urandom_range(20));
          in_cost[source][p] = LLR_MAX;
          in_cost_bit[source][p] = $urandom_range(1);
          in_active[source][p] = 1'b1;
        end
        3: begin
          in_metric[source][p] = PM_W'($urandom_range(40));
          random_llr(LLR_MAX, in_cost[source][p], in_cost_bit[source][p]);
          in_active[source][p] = $urandom_range(1);
        end
        4: begin
          // Node costs of the full width
          in_metric[source][p] = PM_W'($urandom_range(PM_MAX));
          in_cost[source][p] = COST_W'($urandom_range(COST_MAX));
          in_cost_bit[source][p] = $urandom_range(1);
          in_active[source][p] = 1'b1;
        end
        default: begin
          in_metric[source][p] = PM_W'($urandom_range(1) ? PM_MAX - $urandom_range(3) : 0);
          in_cost[source][p] = COST_W'($urandom_range(1) ? COST_MAX - $urandom_range(3) : 0);
          in_cost_bit[source][p] = $urandom_range(1);
          in_active[source][p] = $urandom_range(3) != 0;
        end
      endcase
    end
  endtask

  // The harness checks every result, and so does this count
  always @(posedge clk) begin
    if (rst_n && $isunknown(u_harness.out_valid)) begin
      $display("FAIL %0t: result valid unknown", $time);
      errors++;
    end
    if (rst_n && u_harness.out_valid === 1'b1) begin
      checked++;
      if (chain_history[1]) chained++;
      if (chain_history[1] && chain_history[3]) chained_twice++;
      if (chain_history[1] && u_harness.out_list_two === 1'b1) chained_limited++;
      if (u_harness.sort_ok !== 1'b1) begin
        $display("FAIL %0t: result of a %0s request is not the sort of its source", $time,
                 chain_history[1] ? "chained" : "frame");
        errors++;
      end

      // Unknown bits are tested here because the harness's reference compares
      // with != and lets them through
      if ($isunknown({u_harness.out_frame, u_harness.out_active})) begin
        $display("FAIL %0t: result frame %b active %b", $time, u_harness.out_frame,
                 u_harness.out_active);
        errors++;
      end
      for (int j = 0; j < LIST_SIZE; j++) begin
        if (u_harness.out_active[j] === 1'b1 &&
            $isunknown({u_harness.out_parent[j], u_harness.out_bit[j], u_harness.out_metric[j],
                        u_harness.out_next_cost[j], u_harness.out_next_cost_bit[j]})) begin
          $display("FAIL %0t: survivor %0d is %b/%b metric %b next cost %b/%b", $time, j,
                   u_harness.out_parent[j], u_harness.out_bit[j], u_harness.out_metric[j],
                   u_harness.out_next_cost[j], u_harness.out_next_cost_bit[j]);
          errors++;
        end
      end
    end
    if (rst_n && u_harness.started && u_select_harness.result_same !== 1'b1) begin
      $display("FAIL %0t: three-source and one-source results differ", $time);
      errors++;
    end
    if (rst_n && u_harness.started && u_select_harness.stage1_same !== 1'b1) begin
      $display("FAIL %0t: three-source and one-source stage-1 contents differ", $time);
      errors++;
    end
  end

  // Chained requests of the last four cycles. A result shows the request of
  // two cycles back, which sorted the result of the request two before that.
  always @(posedge clk) chain_history <= {chain_history[2:0], in_valid && in_select[0]};

  initial begin
    in_valid         = 1'b0;
    in_frame         = 1'b0;
    in_select        = '0;
    in_metric        = '0;
    in_cost          = '0;
    in_cost_bit      = '0;
    in_active        = '0;
    in_list_two      = '0;
    in_next_cost     = '0;
    in_next_cost_bit = '0;
    chain_history    = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int source;

      @(negedge clk);

      // Unselected sources and the unused chain inputs carry garbage
      for (int s = 0; s < SOURCES; s++) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          in_metric[s][p]   = ($urandom_range(3) == 0) ? 'x : PM_W'($urandom);
          in_cost[s][p]     = COST_W'($urandom);
          in_cost_bit[s][p] = $urandom_range(1);
          in_active[s][p]   = $urandom_range(1);
        end
        in_list_two[s] = $urandom_range(1);
      end
      for (int c = 0; c < CANDIDATES; c++) begin
        in_next_cost[c]     = COST_W'($urandom);
        in_next_cost_bit[c] = $urandom_range(1);
      end

      // A chained sort only follows a result, as in the engine
      if (u_harness.out_valid && $urandom_range(1)) begin
        source = 0;
      end else if ($urandom_range(9) < 7) begin
        source = 1 + $urandom_range(FRAMES - 1);
        drive_frame(source, $urandom_range(5));
      end else begin
        source = -1;
      end

      in_valid  = (source >= 0);
      in_select = (source >= 0) ? SOURCES'(1) << source : '0;
      in_frame  = (source > 0) ? 1'(source - 1) : $urandom_range(1);
    end
    @(negedge clk);
    in_valid  = 1'b0;
    in_select = '0;
    repeat (5) @(posedge clk);

    $display("tb_sort_chain: %0d results checked, %0d chained, %0d chained twice", checked,
             chained, chained_twice);
    $display("tb_sort_chain: %0d chained at a limit of two", chained_limited);
    if (chained == 0 || chained_twice == 0 || chained_limited == 0 || checked < CYCLES / 2) begin
      $display("FAIL tb_sort_chain: too few results or chained sorts");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL tb_sort_chain: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_sort_chain");
    $finish;
  end

endmodule
