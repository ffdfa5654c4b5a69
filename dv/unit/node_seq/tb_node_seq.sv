// Node sequencer against a behavioural frame, node unit and sorter, at lists of eight and four
module tb_node_seq;
  timeunit 1ns; timeprecision 1ps;

  logic done_full;
  logic done_reduced;
  int   errors_full;
  int   errors_reduced;

  node_seq_bench #(
      .LIST_SIZE(8),
      .NODES    (4000)
  ) u_full (
      .o_finished(done_full),
      .o_errors  (errors_full)
  );

  node_seq_bench #(
      .LIST_SIZE(4),
      .NODES    (3000)
  ) u_reduced (
      .o_finished(done_reduced),
      .o_errors  (errors_reduced)
  );

  initial begin
    // Both benches clear their flags at time 0, even from random register values
    #1;
    wait (done_full === 1'b1 && done_reduced === 1'b1);
    if (errors_full + errors_reduced == 0) begin
      $display("PASS tb_node_seq");
    end else begin
      $display("FAIL tb_node_seq: %0d errors", errors_full + errors_reduced);
    end
    $finish;
  end

  initial begin
    #4ms;
    $display("FAIL tb_node_seq: time-out");
    $finish;
  end
endmodule

module node_seq_bench
  import rsl_pkg::*;
#(
    parameter int LIST_SIZE = 8,
    parameter int NODES = 1000
) (
    output logic o_finished,
    output int   o_errors
);
  timeunit 1ns; timeprecision 1ps;

  localparam int L = LIST_SIZE;
  localparam int PATH_W = $clog2(L);
  localparam int MAX_LLRS = 256;
  localparam int WATCHDOG = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                                                      flush;
  logic                                                      start;
  node_type_e                                                node_type;
  logic       [ N_LOG_W-1:0]                                 stage;
  logic       [       L-1:0]                                 start_active;
  logic                                                      list_two;
  logic       [     K_W-1:0]                                 info_index;
  logic                                                      busy;
  logic                                                      unit_valid;
  logic       [       L-1:0][ NODE_LLRS-1:0]                 unit_beta;
  logic       [       L-1:0]                                 unit_parity;
  logic       [       L-1:0][         L-1:0][NODE_POS_W-1:0] unit_pos;
  logic       [       L-1:0][         L-1:0][NODE_MAG_W-1:0] unit_mag;
  logic                                                      sum_valid;
  logic                                                      sum_first;
  logic                                                      sum_last;
  logic       [       L-1:0][NODE_SUM_W-1:0]                 sum_neg;
  logic       [       L-1:0][NODE_SUM_W-1:0]                 sum_pos;
  logic                                                      penalty_valid;
  logic       [       L-1:0][NODE_SUM_W-1:0]                 penalty;
  logic                                                      sort_ready;
  logic                                                      sort_more;
  logic       [       L-1:0][    COST_W-1:0]                 cost;
  logic       [       L-1:0]                                 cost_bit;
  logic       [     2*L-1:0][    COST_W-1:0]                 next_cost;
  logic       [     2*L-1:0]                                 next_cost_bit;
  logic                                                      sort_valid;
  logic       [       L-1:0][    PATH_W-1:0]                 sort_parent;
  logic       [       L-1:0]                                 sort_bit;
  logic       [       L-1:0]                                 sort_active;
  logic                                                      done;
  logic       [       L-1:0][ NODE_LLRS-1:0]                 beta;
  logic       [       L-1:0]                                 active;
  logic                                                      crc_valid;
  logic                                                      crc_ready;
  logic       [     K_W-1:0]                                 crc_index;
  logic       [NODE_POS_W:0]                                 crc_count;
  logic       [       L-1:0][ NODE_LLRS-1:0]                 crc_u;
  logic       [       L-1:0][    PATH_W-1:0]                 crc_map;
  logic       [       L-1:0]                                 crc_active;

  rsl_sc_node_seq #(
      .LIST_SIZE(L)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_start        (start),
      .i_type         (node_type),
      .i_stage        (stage),
      .i_active       (start_active),
      .i_list_two     (list_two),
      .i_info_index   (info_index),
      .o_busy         (busy),
      .i_unit_valid   (unit_valid),
      .i_unit_beta    (unit_beta),
      .i_unit_parity  (unit_parity),
      .i_unit_pos     (unit_pos),
      .i_unit_mag     (unit_mag),
      .i_sum_valid    (sum_valid),
      .i_sum_first    (sum_first),
      .i_sum_last     (sum_last),
      .i_sum_neg      (sum_neg),
      .i_sum_pos      (sum_pos),
      .o_penalty_valid(penalty_valid),
      .o_penalty      (penalty),
      .o_sort_ready   (sort_ready),
      .o_sort_more    (sort_more),
      .o_cost         (cost),
      .o_cost_bit     (cost_bit),
      .o_next_cost    (next_cost),
      .o_next_cost_bit(next_cost_bit),
      .i_sort_valid   (sort_valid),
      .i_sort_parent  (sort_parent),
      .i_sort_bit     (sort_bit),
      .i_sort_active  (sort_active),
      .o_done         (done),
      .o_beta         (beta),
      .o_active       (active),
      .o_crc_valid    (crc_valid),
      .i_crc_ready    (crc_ready),
      .o_crc_index    (crc_index),
      .o_crc_count    (crc_count),
      .o_crc_u        (crc_u),
      .o_crc_map      (crc_map),
      .o_crc_active   (crc_active)
  );

  int   errors = 0;
  logic finished = 1'b0;
  assign o_errors   = errors;
  assign o_finished = finished;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("FAIL list %0d, %0t: %0s", L, $time, what);
  endtask

  // Node under test, per lane
  node_type_e        kind;
  int                node_size;
  int                splits;
  int                alpha                   [L]                 [MAX_LLRS];
  int                order                   [L]                 [MAX_LLRS];

  // Reference paths
  int                ref_metric              [L];
  bit                ref_active              [L];
  int                ref_entry               [L];
  bit         [15:0] ref_beta                [L];
  bit                ref_flip                [L];
  int                split_index;

  // Figures of the run
  int                count_type              [3] = '{default: 0};
  int                count_stage             [9] = '{default: 0};
  int                count_flush = 0;
  int                count_retry = 0;
  int                count_chain = 0;
  int                count_odd = 0;
  int                count_even = 0;
  int                count_partial = 0;
  int                count_pinned = 0;
  int                count_zero = 0;
  int                count_crc_wait = 0;
  int                count_rep_saturated = 0;
  int                count_rep_equal = 0;

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  // Least reliable first, lower position on ties, by insertion
  task automatic sort_positions(input int lane);
    for (int i = 0; i < node_size; i++) order[lane][i] = i;
    for (int i = 1; i < node_size; i++) begin
      int j;
      int moving;
      moving = order[lane][i];
      j = i - 1;
      while (j >= 0 && magnitude(
          alpha[lane][order[lane][j]]
      ) > magnitude(
          alpha[lane][moving]
      )) begin
        order[lane][j+1] = order[lane][j];
        j--;
      end
      order[lane][j+1] = moving;
    end
  endtask

  function automatic int rep_sum(input int lane, input bit positive);
    int sum = 0;
    for (int i = 0; i < node_size; i++) begin
      if (positive && alpha[lane][i] > 0) sum += alpha[lane][i];
      if (!positive && alpha[lane][i] < 0) sum -= alpha[lane][i];
    end
    return sum;
  endfunction

  // Cost of split t for path p with i_1 in the given state, from the LLRs
  function automatic int ref_cost(input int p, input int t, input bit flipped);
    int lane;
    int own;
    int first;
    lane = ref_entry[p];
    if (kind == NODE_REP) begin
      int difference = rep_sum(lane, 1) - rep_sum(lane, 0);
      difference = magnitude(difference);
      return difference > COST_MAX ? COST_MAX : difference;
    end
    own   = magnitude(alpha[lane][order[lane][t-1]]);
    first = magnitude(alpha[lane][order[lane][0]]);
    if (kind == NODE_RATE1) return own;
    return flipped ? own - first : own + first;
  endfunction

  function automatic bit ref_cost_bit(input int p);
    if (kind != NODE_REP) return 1'b1;
    return rep_sum(ref_entry[p], 1) > rep_sum(ref_entry[p], 0);
  endfunction

  // u = beta times the Kronecker power of [[1,0],[1,1]], built by blocks
  function automatic bit [15:0] ref_transform(input bit [15:0] x, input int size);
    bit generator[16][16];
    bit [15:0] u;
    generator[0][0] = 1'b1;
    for (int n = 1; n < size; n = 2 * n) begin
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          generator[i][j+n]   = 1'b0;
          generator[i+n][j]   = generator[i][j];
          generator[i+n][j+n] = generator[i][j];
        end
      end
    end
    u = '0;
    for (int j = 0; j < size; j++) begin
      for (int i = 0; i < size; i++) u[j] ^= x[i] & generator[i][j];
    end
    return u;
  endfunction

  // Sorter: the L smallest candidates, inactive paths last, ties to the lower index
  typedef struct {
    int parent[L];
    bit choice[L];
    int metric[L];
    bit active[L];
    int carried_cost[L];
  } sort_result_t;

  function automatic sort_result_t sort_model(input int metric[L], input bit valid[L],
                                              input int costs[L], input bit bits[L],
                                              input int next_costs[2*L]);
    sort_result_t result;
    int value[2*L];
    int rank[2*L];
    int best;
    for (int c = 0; c < 2 * L; c++) begin
      value[c] = metric[c/2] + (((c % 2) == bits[c/2]) ? costs[c/2] : 0);
    end
    for (int c = 0; c < 2 * L; c++) begin
      rank[c] = 0;
      for (int d = 0; d < 2 * L; d++) begin
        if (d == c) continue;
        if (valid[d/2] && !valid[c/2]) rank[c]++;
        else if (valid[d/2] == valid[c/2]) begin
          if (!valid[c/2] && d < c) rank[c]++;
          else if (valid[c/2] && (value[d] < value[c] || (value[d] == value[c] && d < c)))
            rank[c]++;
        end
      end
    end
    for (int c = 0; c < 2 * L; c++) begin
      if (rank[c] < L) begin
        result.parent[rank[c]] = c / 2;
        result.choice[rank[c]] = c % 2;
        result.active[rank[c]] = valid[c/2];
        result.carried_cost[rank[c]] = next_costs[c];
        if (rank[c] == 0) best = value[c];
      end
    end
    for (int c = 0; c < 2 * L; c++) begin
      if (rank[c] < L) begin
        int normalised = value[c] - best;
        result.metric[rank[c]] = normalised > PM_MAX ? PM_MAX : normalised;
      end
    end
    return result;
  endfunction

  // Random node, its lanes and its paths
  task automatic make_node(output int mode);
    int pick;
    int paths;
    pick = $urandom_range(2);
    kind = pick == 0 ? NODE_REP : (pick == 1 ? NODE_RATE1 : NODE_SPC);
    if (kind == NODE_REP) begin
      node_size = 1 << $urandom_range(FROZEN_NODE_STAGE_HI, FAST_STAGE_LO);
    end else begin
      node_size = 1 << $urandom_range(FAST_STAGE_HI, FAST_STAGE_LO);
    end
    count_type[pick]++;
    count_stage[$clog2(node_size)]++;

    paths = ($urandom_range(2) == 0) ? $urandom_range(L, 1) : L;
    if (paths < L) count_partial++;
    for (int p = 0; p < L; p++) begin
      ref_active[p] = ($urandom_range(5) == 0) ? (p == 0 || $urandom_range(1)) : (p < paths);
      ref_metric[p] = ($urandom_range(3) == 0) ? 0 : $urandom_range(PM_MAX);
      ref_entry[p]  = p;
      ref_flip[p]   = 1'b0;
    end
    ref_metric[0] = 0;

    // 0 random, 1 small with many ties and zeros, 2 pinned at the limits, 3 all zero
    mode = $urandom_range(7);
    mode = mode < 4 ? 0 : (mode < 6 ? 1 : mode - 4);
    if (mode == 2) count_pinned++;
    if (mode == 3) count_zero++;
    for (int lane = 0; lane < L; lane++) begin
      for (int i = 0; i < node_size; i++) begin
        case (mode)
          0: alpha[lane][i] = $urandom_range(2 * LLR_MAX) - LLR_MAX;
          1: alpha[lane][i] = $urandom_range(6) - 3;
          2: alpha[lane][i] = $urandom_range(1) ? LLR_MAX : -LLR_MAX;
          default: alpha[lane][i] = 0;
        endcase
      end
      sort_positions(lane);
      ref_beta[lane] = '0;
      for (int i = 0; i < node_size && i < 16; i++) ref_beta[lane][i] = alpha[lane][i] < 0;
    end

    case (kind)
      NODE_RATE1: splits = (node_size < L - 1) ? node_size : L - 1;
      NODE_SPC:   splits = ((node_size < L) ? node_size : L) - 1;
      default:    splits = 1;
    endcase
  endtask

  // The two worked examples of the decoding rules, an SPC node with odd
  // parity (1) and a rate-1 node (2), both of 4 LLRs with two paths
  task automatic make_example(input int example);
    int values[2][4];
    kind = example == 1 ? NODE_SPC : NODE_RATE1;
    node_size = 4;
    splits = example == 1 ? 3 : 4;
    values = example == 1 ? '{'{5, -2, 7, 1}, '{-4, -6, 3, 2}} : '{'{6, -3, 1, 4}, '{-5, 2, 2, -7}};
    for (int p = 0; p < L; p++) begin
      ref_active[p] = p < 2;
      ref_metric[p] = p == 1 ? (example == 1 ? 3 : 2) : 0;
      ref_entry[p]  = p;
      ref_flip[p]   = 1'b0;
      for (int i = 0; i < node_size; i++) alpha[p][i] = p < 2 ? values[p][i] : 0;
      sort_positions(p);
      ref_beta[p] = '0;
      for (int i = 0; i < node_size; i++) ref_beta[p][i] = alpha[p][i] < 0;
    end
  endtask

  // Figures that the rules page gives for its examples
  task automatic check_example(input int example);
    int        metrics   [8];
    bit [15:0] path_beta;
    bit [15:0] path_u;
    int        path;
    metrics = example == 1 ? '{0, 1, 2, 4, 6, 7, 7, 8} : '{0, 1, 2, 3, 4, 4, 4, 4};
    for (int p = 0; p < L; p++) begin
      if (ref_metric[p] != metrics[p])
        fail($sformatf(
             "example %0d path %0d metric %0d, expected %0d", example, p, ref_metric[p], metrics[p]
             ));
    end
    // SPC: path 4 is path 0 with positions 2 and 3 flipped; path 0 keeps
    // 0 1 0 1 and gives u(1) to u(3) = 0, 1, 1. Rate-1: path 0 keeps 0 1 0 0
    // and gives u = 1, 1, 0, 0.
    if (example == 1) begin
      if (beta[4] !== 16'b0110) fail($sformatf("example 1 path 4 beta %b", beta[4]));
      path_beta = 16'b1010;
      path_u = 16'b110;
    end else begin
      path_beta = 16'b0010;
      path_u = 16'b0011;
    end
    if (beta[0] !== path_beta) fail($sformatf("example %0d path 0 beta %b", example, beta[0]));
    if (expected_crc[$].u[0] !== path_u) begin
      fail($sformatf("example %0d path 0 u %b", example, expected_crc[$].u[0]));
    end
  endtask

  // Reference frame update: t = m + c, then normalised and saturated
  task automatic apply_penalty(input int costs[L]);
    int best = 1 << 30;
    for (int p = 0; p < L; p++) begin
      if (ref_active[p] && ref_metric[p] + costs[p] < best) best = ref_metric[p] + costs[p];
    end
    for (int p = 0; p < L; p++) begin
      if (ref_active[p]) begin
        int total = ref_metric[p] + costs[p] - best;
        ref_metric[p] = total > PM_MAX ? PM_MAX : total;
      end
    end
  endtask

  // Reference paths after a sort
  task automatic follow_sort(input sort_result_t result);
    int        entry    [L];
    bit [15:0] node_beta[L];
    bit        flipped  [L];
    for (int j = 0; j < L; j++) begin
      int q;
      int lane;
      q = result.parent[j];
      lane = ref_entry[q];
      entry[j] = lane;
      flipped[j] = ref_flip[q];
      node_beta[j] = ref_beta[q];
      if (kind == NODE_REP) begin
        node_beta[j] = '0;
        for (int i = 0; i < node_size && i < 16; i++) node_beta[j][i] = result.choice[j];
      end else if (result.choice[j]) begin
        node_beta[j][order[lane][split_index-1]] ^= 1'b1;
        if (kind == NODE_SPC) begin
          node_beta[j][order[lane][0]] ^= 1'b1;
          flipped[j] = !flipped[j];
        end
      end
    end
    for (int j = 0; j < L; j++) begin
      ref_entry[j]  = entry[j];
      ref_beta[j]   = node_beta[j];
      ref_flip[j]   = flipped[j];
      ref_metric[j] = result.metric[j];
      ref_active[j] = result.active[j];
    end
  endtask

  // Drive idle inputs
  task automatic idle_inputs();
    flush        = 1'b0;
    start        = 1'b0;
    unit_valid   = 1'b0;
    sum_valid    = 1'b0;
    sum_first    = 1'b0;
    sum_last     = 1'b0;
    sort_valid   = 1'b0;
    unit_beta    = 'x;
    unit_parity  = 'x;
    unit_pos     = 'x;
    unit_mag     = 'x;
    sum_neg      = 'x;
    sum_pos      = 'x;
    sort_parent  = 'x;
    sort_bit     = 'x;
    sort_active  = 'x;
    node_type    = node_type_e'('x);
    stage        = 'x;
    start_active = 'x;
    list_two     = 'x;
    info_index   = 'x;
  endtask

  task automatic step();
    @(negedge clk);
    idle_inputs();
  endtask

  // Every active path's request costs against the reference, own or chained form
  task automatic check_request(input int t, input bit chained);
    #0.1;
    for (int p = 0; p < L; p++) begin
      if (!ref_active[p]) continue;
      if (!chained && cost[p] !== COST_W'(ref_cost(p, t, ref_flip[p]))) begin
        fail($sformatf(
             "split %0d path %0d cost %0d, expected %0d", t, p, cost[p], ref_cost(p, t, ref_flip[p])
             ));
      end
      if (!chained && cost_bit[p] !== ref_cost_bit(p)) begin
        fail($sformatf("split %0d path %0d cost bit %b", t, p, cost_bit[p]));
      end
      if (t + 1 <= splits + (kind == NODE_SPC)) begin
        for (int b = 0; b < 2; b++) begin
          int expected;
          expected = ref_cost(p, t + 1, ref_flip[p] ^ (kind == NODE_SPC && b == 1));
          if (next_cost[2*p+b] !== COST_W'(expected) || next_cost_bit[2*p+b] !== 1'b1) begin
            fail($sformatf(
                 "%0s split %0d candidate %0d next cost %0d, expected %0d",
                 chained ? "chained" : "own",
                 t,
                 2 * p + b,
                 next_cost[2*p+b],
                 expected
                 ));
          end
        end
      end
    end
  endtask

  // CRC hand-offs the consumer still expects, in order
  typedef struct {
    int        index;
    int        count;
    bit [15:0] u[L];
    int        map[L];
    bit        active[L];
  } crc_record_t;

  crc_record_t expected_crc  [$];
  int          crc_delay = 0;

  task automatic expect_crc(input int index);
    crc_record_t record;
    record.index = index;
    for (int p = 0; p < L; p++) begin
      bit [15:0] u;
      u = ref_transform(ref_beta[p], node_size > 16 ? 16 : node_size);
      record.map[p] = ref_entry[p];
      record.active[p] = ref_active[p];
      case (kind)
        NODE_RATE1: begin
          record.count = node_size;
          record.u[p]  = u;
        end
        NODE_SPC: begin
          record.count = node_size - 1;
          record.u[p]  = u >> 1;
          if (ref_active[p] && u[0]) fail($sformatf("reference SPC path %0d has u0 = 1", p));
        end
        default: begin
          record.count = 1;
          record.u[p]  = ref_beta[p][0];
        end
      endcase
    end
    expected_crc.push_back(record);
  endtask

  // CRC consumer with random back-pressure
  always @(negedge clk) begin
    crc_ready <= 1'b0;
    if (rst_n && crc_valid === 1'b1 && !flush) begin
      if (crc_delay > 0) begin
        crc_delay--;
        count_crc_wait++;
      end else if (expected_crc.size() == 0) begin
        fail("CRC hand-off with none expected");
        crc_ready <= 1'b1;
      end else begin
        crc_record_t record;
        record = expected_crc.pop_front();
        crc_ready <= 1'b1;
        crc_delay = ($urandom_range(3) == 0) ? $urandom_range(12) : 0;
        if (crc_index !== K_W'(record.index) || crc_count !== (NODE_POS_W + 1)'(record.count)) begin
          fail($sformatf(
               "CRC index %0d count %0d, expected %0d %0d",
               crc_index,
               crc_count,
               record.index,
               record.count
               ));
        end
        for (int p = 0; p < L; p++) begin
          if (crc_active[p] !== record.active[p]) fail($sformatf("CRC active of path %0d", p));
          if (!record.active[p]) continue;
          if (crc_map[p] !== PATH_W'(record.map[p]) || crc_u[p] !== record.u[p]) begin
            fail($sformatf(
                 "CRC path %0d map %0d u %h, expected %0d %h",
                 p,
                 crc_map[p],
                 crc_u[p],
                 record.map[p],
                 record.u[p]
                 ));
          end
        end
      end
    end
  end

  // Rate-1 nodes give no penalty
  logic penalty_allowed = 1'b0;
  always @(posedge clk) begin
    if (rst_n && penalty_valid === 1'b1 && !penalty_allowed) begin
      fail("penalty pulse with none expected");
    end
  end

  // Known handshakes
  always @(posedge clk) begin
    if (rst_n && $isunknown({busy, penalty_valid, sort_ready, done, crc_valid})) begin
      fail($sformatf("busy %b penalty %b sort ready %b done %b CRC valid %b", busy, penalty_valid,
                     sort_ready, done, crc_valid));
    end
  end

  // Waits for the penalty, sort-ready or done output within the watchdog
  typedef enum int {
    WAIT_PENALTY,
    WAIT_SORT,
    WAIT_DONE
  } wait_e;

  function automatic logic waited(input wait_e which);
    case (which)
      WAIT_PENALTY: return penalty_valid;
      WAIT_SORT:    return sort_ready;
      default:      return done;
    endcase
  endfunction

  task automatic wait_for(input wait_e which);
    int cycles = 0;
    #0.1;
    while (waited(
        which
    ) !== 1'b1) begin
      step();
      #0.1;
      if (++cycles > WATCHDOG) begin
        fail($sformatf("watchdog waiting for %0s", which.name()));
        return;
      end
    end
  endtask

  // Flush in the middle of the node and check that it is gone
  task automatic do_flush(input bit result_in_flight);
    flush = 1'b1;
    expected_crc.delete();
    crc_delay = 0;
    count_flush++;
    step();
    #0.1;
    if (busy !== 1'b0 || crc_valid !== 1'b0 || sort_ready !== 1'b0 || penalty_valid !== 1'b0) begin
      fail("node still seen after a flush");
    end
    if (result_in_flight) begin
      sort_valid  = 1'b1;
      sort_parent = '0;
      sort_bit    = '0;
      sort_active = '1;
    end
    repeat (5) step();
    #0.1;
    if (busy !== 1'b0 || sort_ready !== 1'b0) fail("a result after the flush restarted the node");
  endtask

  // One node from start to hand-off
  task automatic run_node(input int number, input int example = 0);
    int mode;
    int flush_at;
    int index;
    int results;
    sort_result_t pending;
    int pending_in;
    int request_costs[L];
    bit request_bits[L];
    int request_next[2*L];
    int request_metric[L];
    bit request_valid[L];
    bit chained;

    if (example == 0) make_node(mode);
    else make_example(example);
    index = $urandom_range(K_MAX - 1);
    // 0 none, 1 after start, 2 after the node data, then 3 + k after k results
    flush_at = ($urandom_range(9) == 0 && example == 0) ? $urandom_range(3 + splits - 1, 1) : 0;

    repeat ($urandom_range(2)) step();
    start      = 1'b1;
    node_type  = kind;
    stage      = N_LOG_W'($clog2(node_size));
    info_index = K_W'(index);
    list_two   = 1'b0;
    for (int p = 0; p < L; p++) start_active[p] = ref_active[p];
    step();
    repeat ($urandom_range(3)) step();
    if (flush_at == 1) begin
      do_flush(0);
      return;
    end

    // Node data: the unit's lists or the row sums
    if (kind == NODE_REP) begin
      int row_size = node_size < 32 ? node_size : 32;
      for (int row = 0; row < node_size / row_size; row++) begin
        sum_valid = 1'b1;
        sum_first = row == 0;
        sum_last  = row == node_size / row_size - 1;
        for (int lane = 0; lane < L; lane++) begin
          int neg = 0;
          int pos = 0;
          for (int i = row * row_size; i < (row + 1) * row_size; i++) begin
            if (alpha[lane][i] < 0) neg -= alpha[lane][i];
            else pos += alpha[lane][i];
          end
          sum_neg[lane] = NODE_SUM_W'(neg);
          sum_pos[lane] = NODE_SUM_W'(pos);
        end
        step();
        if ($urandom_range(3) == 0) step();
      end
    end else begin
      unit_valid = 1'b1;
      for (int lane = 0; lane < L; lane++) begin
        if (!ref_active[lane] && $urandom_range(1)) continue;
        unit_beta[lane]   = '0;
        unit_parity[lane] = 1'b0;
        for (int i = 0; i < node_size; i++) begin
          unit_beta[lane][i] = alpha[lane][i] < 0;
          unit_parity[lane] ^= alpha[lane][i] < 0;
        end
        for (int k = 0; k < L; k++) begin
          if (k < node_size) begin
            unit_pos[lane][k] = NODE_POS_W'(order[lane][k]);
            unit_mag[lane][k] = NODE_MAG_W'(magnitude(alpha[lane][order[lane][k]]));
          end else begin
            unit_pos[lane][k] = NODE_POS_W'($urandom);
            unit_mag[lane][k] = NODE_MAG_W'(LLR_MAX);
          end
        end
      end
      step();
    end
    if (flush_at == 2) begin
      penalty_allowed = 1'b1;
      do_flush(0);
      penalty_allowed = 1'b0;
      return;
    end

    // Penalty and the reference's own metric update
    if (kind != NODE_RATE1) begin
      int costs[L];
      penalty_allowed = 1'b1;
      wait_for(WAIT_PENALTY);
      for (int p = 0; p < L; p++) begin
        int lane = ref_entry[p];
        if (kind == NODE_REP) begin
          int s0 = rep_sum(lane, 0);
          int s1 = rep_sum(lane, 1);
          costs[p] = s0 < s1 ? s0 : s1;
          if (ref_active[p] && (s0 - s1 > COST_MAX || s1 - s0 > COST_MAX)) count_rep_saturated++;
          if (ref_active[p] && s0 == s1) count_rep_equal++;
        end else begin
          bit odd = 1'b0;
          for (int i = 0; i < node_size; i++) odd ^= alpha[lane][i] < 0;
          costs[p] = odd ? magnitude(alpha[lane][order[lane][0]]) : 0;
          if (odd) begin
            ref_beta[p][order[lane][0]] ^= 1'b1;
            ref_flip[p] = 1'b1;
          end
          if (ref_active[p]) begin
            if (odd) count_odd++;
            else count_even++;
          end
        end
        if (ref_active[p] && penalty[p] !== NODE_SUM_W'(costs[p])) begin
          fail($sformatf(
               "node %0d path %0d penalty %0d, expected %0d", number, p, penalty[p], costs[p]));
        end
      end
      apply_penalty(costs);
      step();
      penalty_allowed = 1'b0;
    end

    // First sort from the frame's registers, after the metrics settle
    wait_for(WAIT_SORT);
    repeat ($urandom_range(3)) step();
    split_index = (kind == NODE_SPC) ? 2 : 1;
    chained = 1'b0;
    results = 0;
    forever begin
      #0.1;
      if (sort_ready !== 1'b1) fail("no sort ready during the chain");
      check_request(split_index, chained);
      if (chained) count_chain++;
      for (int p = 0; p < L; p++) begin
        request_valid[p] = ref_active[p];
        request_metric[p] = ref_metric[p];
        request_costs[p] = chained ? pending.carried_cost[p] :
            ref_cost(p, split_index, ref_flip[p]);
        request_bits[p] = ref_cost_bit(p);
        for (int b = 0; b < 2; b++) begin
          request_next[2*p+b] = (split_index < splits + (kind == NODE_SPC)) ?
              ref_cost(p, split_index + 1, ref_flip[p] ^ (kind == NODE_SPC && b == 1)) : 0;
        end
      end
      pending =
          sort_model(request_metric, request_valid, request_costs, request_bits, request_next);
      step();
      if (flush_at == 3 + results) begin
        do_flush(1);
        return;
      end
      step();

      // Result of split t: the frame applies the map and we follow it
      sort_valid = 1'b1;
      for (int j = 0; j < L; j++) begin
        sort_parent[j] = PATH_W'(pending.parent[j]);
        sort_bit[j]    = pending.choice[j];
        sort_active[j] = pending.active[j];
      end
      #0.1;
      if (sort_more !== (results + 1 < splits))
        fail($sformatf("more %b after split %0d", sort_more, split_index));
      follow_sort(pending);
      results++;
      split_index++;
      if (results == splits) break;
      if ($urandom_range(3) == 0 && example == 0) begin
        // The chained request lost its turn and is asked again from the frame's registers
        step();
        repeat ($urandom_range(2)) step();
        chained = 1'b0;
        count_retry++;
      end else begin
        chained = 1'b1;
      end
    end
    step();

    // Partial sums and the CRC hand-off
    wait_for(WAIT_DONE);
    for (int p = 0; p < L; p++) begin
      if (active[p] !== ref_active[p]) fail($sformatf("node %0d active of path %0d", number, p));
      if (ref_active[p] && beta[p] !== ref_beta[p]) begin
        fail($sformatf(
             "node %0d type %0d size %0d path %0d beta %h, expected %h",
             number,
             kind,
             node_size,
             p,
             beta[p],
             ref_beta[p]
             ));
      end
    end
    expect_crc(index);
    if (example != 0) check_example(example);
    step();
  endtask

  initial begin
    crc_ready = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();
    if (L == 8) begin
      run_node(0, 1);
      run_node(0, 2);
    end
    for (int n = 0; n < NODES; n++) run_node(n);
    wait_for_crc();
    $display(
        "list %0d: %0d repetition, %0d rate-1, %0d SPC nodes; %0d flushes, %0d chained and %0d retried sorts",
        L, count_type[0], count_type[1], count_type[2], count_flush, count_chain, count_retry);
    $display(
        "list %0d: %0d partial lists, %0d pinned and %0d zero nodes, SPC paths %0d odd and %0d even, %0d CRC waits",
        L, count_partial, count_pinned, count_zero, count_odd, count_even, count_crc_wait);
    $display("list %0d: %0d repetition costs saturated and %0d with equal sums", L,
             count_rep_saturated, count_rep_equal);
    for (int s = FAST_STAGE_LO; s <= FROZEN_NODE_STAGE_HI; s++) begin
      if (count_stage[s] == 0) fail($sformatf("no node of stage %0d", s));
    end
    if (count_flush == 0 || count_chain == 0 || count_retry == 0 || count_partial == 0 ||
        count_pinned == 0 || count_zero == 0 || count_odd == 0 || count_even == 0 ||
        count_crc_wait == 0 || count_rep_saturated == 0 || count_rep_equal == 0) begin
      fail("a case of the plan was not reached");
    end
    finished = 1'b1;
  end

  task automatic wait_for_crc();
    int cycles = 0;
    while (expected_crc.size() != 0 && cycles < 100) begin
      step();
      cycles++;
    end
    if (expected_crc.size() != 0) fail("CRC hand-offs left over");
  endtask
endmodule
