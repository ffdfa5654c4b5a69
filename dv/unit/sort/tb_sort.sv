// rsl_metric_sort against a behavioural sort of the sixteen candidates
module tb_sort;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int REQUESTS = 20000;
  localparam int CANDIDATES = 2 * LIST_SIZE;
  localparam int SOURCES = FRAMES + 1;

  typedef struct {
    int                               frame;
    logic [LIST_SIZE-1:0]             active;
    logic [LIST_SIZE-1:0][PATH_W-1:0] parent;
    logic [LIST_SIZE-1:0]             bits;
    logic [LIST_SIZE-1:0][PM_W-1:0]   metric;
    logic [LIST_SIZE-1:0][COST_W-1:0] next_cost;
    logic [LIST_SIZE-1:0]             next_cost_bit;
    int                               due;
  } expect_t;

  logic                                                clk = 1'b0;
  logic                                                rst_n = 1'b0;
  int                                                  cycle = 0;
  int                                                  errors = 0;
  int                                                  checked = 0;
  int                                                  saturated = 0;
  int                                                  partial = 0;
  int                                                  wide = 0;

  logic                                                in_valid;
  logic    [   FRAME_W-1:0]                            in_frame;
  logic    [ LIST_SIZE-1:0][     PM_W-1:0]             in_metric;
  logic    [ LIST_SIZE-1:0][   COST_W-1:0]             in_cost;
  logic    [ LIST_SIZE-1:0]                            in_cost_bit;
  logic    [ LIST_SIZE-1:0]                            in_active;
  logic    [CANDIDATES-1:0][   COST_W-1:0]             in_next_cost;
  logic    [CANDIDATES-1:0]                            in_next_cost_bit;
  logic                                                out_valid;
  logic    [   FRAME_W-1:0]                            out_frame;
  logic    [ LIST_SIZE-1:0][   PATH_W-1:0]             out_parent;
  logic    [ LIST_SIZE-1:0]                            out_bit;
  logic    [ LIST_SIZE-1:0][     PM_W-1:0]             out_metric;
  logic    [ LIST_SIZE-1:0]                            out_active;
  logic                                                out_list_two;
  logic    [ LIST_SIZE-1:0][   COST_W-1:0]             out_next_cost;
  logic    [ LIST_SIZE-1:0]                            out_next_cost_bit;
  expect_t                                             pending           [      $];

  // The request goes to one source of the sorter, and the others carry garbage
  logic    [   SOURCES-1:0]                            in_select;
  logic    [   SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] source_metric;
  logic    [   SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] source_cost;
  logic    [   SOURCES-1:0][LIST_SIZE-1:0]             source_cost_bit;
  logic    [   SOURCES-1:0][LIST_SIZE-1:0]             source_active;
  int                                                  source_used       [SOURCES];

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rsl_metric_sort u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (in_valid),
      .i_frame        (in_frame),
      .i_select       (in_select),
      .i_metric       (source_metric),
      .i_cost         (source_cost),
      .i_cost_bit     (source_cost_bit),
      .i_active       (source_active),
      .i_list_two     ('0),
      .i_next_cost    (in_next_cost),
      .i_next_cost_bit(in_next_cost_bit),
      .o_valid        (out_valid),
      .o_frame        (out_frame),
      .o_parent       (out_parent),
      .o_bit          (out_bit),
      .o_metric       (out_metric),
      .o_active       (out_active),
      .o_list_two     (out_list_two),
      .o_next_cost    (out_next_cost),
      .o_next_cost_bit(out_next_cost_bit)
  );

  // Reference ranking
  function automatic expect_t reference(
      input logic [LIST_SIZE-1:0][PM_W-1:0] metric, input logic [LIST_SIZE-1:0][COST_W-1:0] cost,
      input logic [LIST_SIZE-1:0] cost_bit, input logic [LIST_SIZE-1:0] active,
      input logic [CANDIDATES-1:0][COST_W-1:0] next_cost,
      input logic [CANDIDATES-1:0] next_cost_bit);
    expect_t result;
    int value[CANDIDATES];
    bit used[CANDIDATES];
    int order[LIST_SIZE];
    int valid_count;

    valid_count = 0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      value[2*p]   = metric[p] + (cost_bit[p] ? 0 : cost[p]);
      value[2*p+1] = metric[p] + (cost_bit[p] ? cost[p] : 0);
      used[2*p]    = 1'b0;
      used[2*p+1]  = 1'b0;
      if (active[p]) valid_count += 2;
    end

    for (int j = 0; j < LIST_SIZE; j++) begin
      int pick;
      pick = -1;
      for (int c = 0; c < CANDIDATES; c++) begin
        if (!used[c] && active[c/2]) begin
          if (pick < 0 || value[c] < value[pick]) pick = c;
        end
      end
      order[j] = pick;
      if (pick >= 0) used[pick] = 1'b1;
    end

    result.active = '0;
    result.parent = '0;
    result.bits = '0;
    result.metric = '0;
    result.next_cost = '0;
    result.next_cost_bit = '0;
    for (int j = 0; j < LIST_SIZE; j++) begin
      if (order[j] >= 0) begin
        int gap;
        gap = value[order[j]] - value[order[0]];
        result.active[j] = 1'b1;
        result.parent[j] = PATH_W'(order[j] / 2);
        result.bits[j] = order[j][0];
        result.metric[j] = PM_W'((gap > PM_MAX) ? PM_MAX : gap);
        result.next_cost[j] = next_cost[order[j]];
        result.next_cost_bit[j] = next_cost_bit[order[j]];
      end
    end
    return result;
  endfunction

  // A random leaf LLR in cost form: |l| charged to the choice its sign disagrees with
  task automatic random_llr(input int limit, output logic [COST_W-1:0] cost, output logic cost_bit);
    int l;
    l = $urandom_range(2 * limit) - limit;
    cost = COST_W'((l < 0) ? -l : l);
    cost_bit = (l >= 0);
  endtask

  // One request in one of several value mixes
  task automatic drive_request(input int mix);
    int paths;
    int source;
    expect_t expected;

    case ($urandom_range(
        3
    ))
      0: paths = 1;
      1: paths = 2;
      2: paths = 4;
      default: paths = LIST_SIZE;
    endcase
    for (int p = 0; p < LIST_SIZE; p++) begin
      in_active[p] = (p < paths);
      case (mix)
        0: begin
          in_metric[p] = PM_W'($urandom_range(PM_MAX));
          random_llr(LLR_MAX, in_cost[p], in_cost_bit[p]);
        end
        1: begin
          in_metric[p] = PM_W'($urandom_range(3));
          random_llr(2, in_cost[p], in_cost_bit[p]);
        end
        2: begin
          in_metric[p] =
              PM_W'($urandom_range(1) ? PM_MAX - $urandom_range(20) : $urandom_range(20));
          in_cost[p] = LLR_MAX;
          in_cost_bit[p] = $urandom_range(1);
        end
        3: begin
          in_metric[p] = PM_W'($urandom_range(40));
          random_llr(LLR_MAX, in_cost[p], in_cost_bit[p]);
          in_active[p] = $urandom_range(1);
        end
        4: begin
          // Node costs of the full width
          in_metric[p] = PM_W'($urandom_range(PM_MAX));
          in_cost[p] = COST_W'($urandom_range(COST_MAX));
          in_cost_bit[p] = $urandom_range(1);
        end
        default: begin
          // Values near 0 and near 2,046, with many ties
          in_metric[p] = PM_W'($urandom_range(1) ? PM_MAX - $urandom_range(2) : $urandom_range(2));
          in_cost[p] =
              COST_W'($urandom_range(1) ? COST_MAX - $urandom_range(2) : $urandom_range(2));
          in_cost_bit[p] = $urandom_range(1);
        end
      endcase
    end

    // Inactive paths carry garbage, which must not matter
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (!in_active[p]) begin
        in_metric[p]   = ($urandom_range(3) == 0) ? 'x : PM_W'($urandom);
        in_cost[p]     = COST_W'($urandom);
        in_cost_bit[p] = $urandom_range(1);
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      in_next_cost[c]     = COST_W'($urandom);
      in_next_cost_bit[c] = $urandom_range(1);
    end

    source = $urandom_range(SOURCES - 1);
    source_used[source]++;
    for (int s = 0; s < SOURCES; s++) begin
      in_select[s] = (s == source);
      if (s == source) begin
        source_metric[s]   = in_metric;
        source_cost[s]     = in_cost;
        source_cost_bit[s] = in_cost_bit;
        source_active[s]   = in_active;
      end else begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          source_metric[s][p]   = ($urandom_range(3) == 0) ? 'x : PM_W'($urandom);
          source_cost[s][p]     = COST_W'($urandom);
          source_cost_bit[s][p] = $urandom_range(1);
          source_active[s][p]   = $urandom_range(1);
        end
      end
    end

    in_valid = 1'b1;
    in_frame = FRAME_W'($urandom_range(FRAMES - 1));
    expected =
        reference(in_metric, in_cost, in_cost_bit, in_active, in_next_cost, in_next_cost_bit);
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (in_active[p] && in_cost[p] > LLR_MAX) begin
        wide++;
        break;
      end
    end
    expected.frame = in_frame;
    expected.due   = cycle + 2;
    pending.push_back(expected);
  endtask

  // Output check
  always @(posedge clk) begin
    if (rst_n && $isunknown(out_valid)) begin
      $display("FAIL cycle %0d: result valid unknown", cycle);
      errors++;
    end
    if (rst_n && out_valid) begin
      expect_t expected;
      if (pending.size() == 0) begin
        $display("FAIL cycle %0d: result without a request", cycle);
        errors++;
      end else begin
        expected = pending.pop_front();
        if (expected.due != cycle) begin
          $display("FAIL cycle %0d: result due at cycle %0d", cycle, expected.due);
          errors++;
        end
        if (out_frame !== expected.frame || out_active !== expected.active) begin
          $display("FAIL cycle %0d: frame %0d active %b, expected frame %0d active %b", cycle,
                   out_frame, out_active, expected.frame, expected.active);
          errors++;
        end
        for (int j = 0; j < LIST_SIZE; j++) begin
          if (expected.active[j] &&
              (out_parent[j] !== expected.parent[j] || out_bit[j] !== expected.bits[j] ||
               out_metric[j] !== expected.metric[j])) begin
            $display("FAIL cycle %0d: survivor %0d is %0d/%0d metric %0d, expected %0d/%0d %0d",
                     cycle, j, out_parent[j], out_bit[j], out_metric[j], expected.parent[j],
                     expected.bits[j], expected.metric[j]);
            errors++;
          end
          if (expected.active[j] && (out_next_cost[j] !== expected.next_cost[j] ||
                                      out_next_cost_bit[j] !== expected.next_cost_bit[j])) begin
            $display("FAIL cycle %0d: survivor %0d next cost %0d/%0d, expected %0d/%0d", cycle, j,
                     out_next_cost[j], out_next_cost_bit[j], expected.next_cost[j],
                     expected.next_cost_bit[j]);
            errors++;
          end
          if (expected.active[j] && expected.metric[j] == PM_MAX) saturated++;
        end
        if (expected.active != '1) partial++;
        checked++;
      end
    end else if (rst_n && pending.size() != 0 && pending[0].due <= cycle) begin
      $display("FAIL cycle %0d: result due at cycle %0d is missing", cycle, pending[0].due);
      errors++;
      void'(pending.pop_front());
    end
  end

  initial begin
    int sent;
    int gap_percent;

    in_valid = 1'b0;
    in_frame = '0;
    in_metric = '0;
    in_cost = '0;
    in_cost_bit = '0;
    in_active = '0;
    in_next_cost = '0;
    in_next_cost_bit = '0;
    in_select = '0;
    source_metric = '0;
    source_cost = '0;
    source_cost_bit = '0;
    source_active = '0;
    for (int s = 0; s < SOURCES; s++) source_used[s] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    sent = 0;
    while (sent < REQUESTS) begin
      @(negedge clk);
      gap_percent = ((sent / 1000) % 2 == 0) ? 0 : 40;
      if ($urandom_range(99) < gap_percent) begin
        in_valid         = 1'b0;
        in_metric        = 'x;
        in_cost          = 'x;
        in_cost_bit      = 'x;
        in_next_cost     = 'x;
        in_next_cost_bit = 'x;
        in_select        = '0;
        source_metric    = 'x;
        source_cost      = 'x;
        source_cost_bit  = 'x;
        source_active    = 'x;
      end else begin
        drive_request(sent % 6);
        sent++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (5) @(posedge clk);

    $display("tb_sort: %0d results checked, %0d with fewer than %0d paths, %0d saturated metrics",
             checked, partial, LIST_SIZE, saturated);
    $display("tb_sort: %0d requests with costs above %0d", wide, LLR_MAX);
    for (int s = 0; s < SOURCES; s++) begin
      if (source_used[s] == 0) begin
        $display("FAIL tb_sort: no request through source %0d", s);
        $fatal(1);
      end
    end
    if (checked != REQUESTS || saturated == 0 || partial == 0 || wide == 0) begin
      $display("FAIL tb_sort: %0d of %0d results seen", checked, REQUESTS);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL tb_sort: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_sort");
    $finish;
  end

endmodule
