// Path metrics and active flags of one frame context.
//
// The metrics change in three ways: a frozen bit adds each path's decision
// cost and renormalises in one cycle, a sorter result replaces them, and a
// rate-0 node adds its row sums and then renormalises over three more cycles.
// A fast node's penalty takes the same way as a rate-0 node's single row.
// We report busy from the issue of a rate-0 node's last row, or from a node
// penalty, until the metrics have settled, and the frame holds every metric
// user back meanwhile.
module rsl_sc_frame_metric
  import rsl_pkg::LLR_MAX, rsl_pkg::LLR_W, rsl_pkg::PM_MAX, rsl_pkg::PM_W, rsl_pkg::NODE_SUM_W;
#(
    parameter int PENALTY_W = 15,
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    localparam int MAG_W = LLR_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_flush,

    // Frozen bit
    input logic                            i_frozen_update,
    input logic [LIST_SIZE-1:0][MAG_W-1:0] i_bit_cost,

    // Sorter result
    input logic                           i_sort_result,
    input logic [LIST_SIZE-1:0][PM_W-1:0] i_sort_metric,
    input logic [LIST_SIZE-1:0]           i_sort_active,

    // Rate-0 node and its penalties
    input logic                                i_rate0_complete,
    input logic                                i_penalty_valid,
    input logic                                i_penalty_first,
    input logic                                i_penalty_last,
    input logic [LIST_SIZE-1:0][PENALTY_W-1:0] i_penalty,
    input logic                                i_penalty_node,

    // Fast node penalty
    input logic                                 i_node_penalty_valid,
    input logic [LIST_SIZE-1:0][NODE_SUM_W-1:0] i_node_penalty,

    // Paths
    output logic [LIST_SIZE-1:0][PM_W-1:0] o_metric,
    output logic [LIST_SIZE-1:0]           o_active,
    output logic                           o_rate0_pending,
    output logic                           o_busy
);

  localparam int FROZEN_TOTAL_W = PM_W + 1;

  logic [  LIST_SIZE-1:0][   PM_W-1:0] metric_r;
  logic [  LIST_SIZE-1:0]              active_r;

  // Rate-0 penalties
  logic                                rate0_pending_r;
  logic                                rate0_pairs_r;
  logic                                rate0_low_r;
  logic [LIST_SIZE/2-1:0][PENALTY_W:0] rate0_lesser_r;
  logic                                rate0_settle_r;
  logic [  LIST_SIZE-1:0][PENALTY_W:0] rate0_total_r;
  logic [  LIST_SIZE-1:0][PENALTY_W:0] node_total_r;
  logic                                node_selected_r;
  logic [  LIST_SIZE-1:0][PENALTY_W:0] settle_total;
  logic [    PENALTY_W:0]              rate0_floor_r;

  // Best active total of a rate-0 update, over two cycles: the lesser of
  // each pair of paths first, then the least of those
  function automatic logic [LIST_SIZE/2-1:0][PENALTY_W:0] pair_lowest(
      input logic [LIST_SIZE-1:0][PENALTY_W:0] total, input logic [LIST_SIZE-1:0] active);
    logic [LIST_SIZE/2-1:0][PENALTY_W:0] lesser;
    logic [PENALTY_W:0] left;
    logic [PENALTY_W:0] right;
    for (int i = 0; i < LIST_SIZE / 2; i++) begin
      left = active[2*i] ? total[2*i] : '1;
      right = active[2*i+1] ? total[2*i+1] : '1;
      lesser[i] = (left < right) ? left : right;
    end
    return lesser;
  endfunction

  function automatic logic [PENALTY_W:0] lowest(input logic [LIST_SIZE/2-1:0][PENALTY_W:0] lesser);
    logic [LIST_SIZE-1:1][PENALTY_W:0] node;
    for (int i = 0; i < LIST_SIZE / 2; i++) node[LIST_SIZE/2+i] = lesser[i];
    for (int i = LIST_SIZE / 2 - 1; i > 0; i--) begin
      node[i] = (node[2*i] < node[2*i+1]) ? node[2*i] : node[2*i+1];
    end
    return node[1];
  endfunction

  // Subtract the best active total and clamp
  function automatic logic [LIST_SIZE-1:0][PM_W-1:0] settle(
      input logic [LIST_SIZE-1:0][PM_W-1:0] metric, input logic [LIST_SIZE-1:0][PENALTY_W:0] total,
      input logic [PENALTY_W:0] low, input logic [LIST_SIZE-1:0] active);
    logic [PENALTY_W:0] gap;
    logic [LIST_SIZE-1:0][PM_W-1:0] result;
    for (int p = 0; p < LIST_SIZE; p++) begin
      gap = total[p] - low;
      if (!active[p]) begin
        result[p] = metric[p];
      end else if (gap[PENALTY_W:PM_W] != '0) begin
        result[p] = PM_W'(PM_MAX);
      end else begin
        result[p] = gap[PM_W-1:0];
      end
    end
    return result;
  endfunction

  // Frozen-bit update in one cycle. The best active metric is always 0, so
  // the best total is at most 127 and is found on 8-bit sums. Each path's
  // full total is formed beside that search, and the best total is picked
  // as one 8-bit value and subtracted after it. We pick the value rather
  // than every path's gap to each candidate because the search's one-hot
  // result would otherwise drive all 88 gap bits. Only the low byte is
  // subtracted after the search, and its borrow picks the upper bits, less
  // one or not, which are both formed beside the search. A gap of 1,024 or
  // more shows in its top bit.
  localparam int NEAR_W = MAG_W + 1;
  localparam int UPPER_W = FROZEN_TOTAL_W - NEAR_W;

  function automatic logic [LIST_SIZE-1:0][PM_W-1:0] frozen_settle(
      input logic [LIST_SIZE-1:0][PM_W-1:0] metric, input logic [LIST_SIZE-1:0][MAG_W-1:0] cost,
      input logic [LIST_SIZE-1:0] active);
    logic [LIST_SIZE-1:0][NEAR_W-1:0] near;
    logic [LIST_SIZE-1:0] best;
    logic [LIST_SIZE-1:0][FROZEN_TOTAL_W-1:0] total;
    logic [LIST_SIZE-1:0][UPPER_W-1:0] upper_less;
    logic [NEAR_W-1:0] low;
    logic [NEAR_W:0] low_gap;
    logic [FROZEN_TOTAL_W-1:0] gap;
    logic [LIST_SIZE-1:0][PM_W-1:0] result;
    for (int p = 0; p < LIST_SIZE; p++) begin
      near[p] = (metric[p] > PM_W'(LLR_MAX)) ? '1 : NEAR_W'(metric[p]) + NEAR_W'(cost[p]);
      total[p] = FROZEN_TOTAL_W'(metric[p]) + FROZEN_TOTAL_W'(cost[p]);
      upper_less[p] = total[p][FROZEN_TOTAL_W-1:NEAR_W] - 1'b1;
    end
    for (int q = 0; q < LIST_SIZE; q++) begin
      best[q] = active[q];
      for (int r = 0; r < LIST_SIZE; r++) begin
        if (r < q && active[r] && near[r] <= near[q]) best[q] = 1'b0;
        if (r > q && active[r] && near[r] < near[q]) best[q] = 1'b0;
      end
    end
    low = '0;
    for (int q = 0; q < LIST_SIZE; q++) low = low | (best[q] ? near[q] : '0);
    for (int p = 0; p < LIST_SIZE; p++) begin
      low_gap = {1'b0, total[p][NEAR_W-1:0]} - {1'b0, low};
      gap = {
        low_gap[NEAR_W] ? upper_less[p] : total[p][FROZEN_TOTAL_W-1:NEAR_W], low_gap[NEAR_W-1:0]
      };
      if (!active[p]) begin
        result[p] = metric[p];
      end else if (gap[FROZEN_TOTAL_W-1]) begin
        result[p] = PM_W'(PM_MAX);
      end else begin
        result[p] = gap[PM_W-1:0];
      end
    end
    return result;
  endfunction

  // Path metrics
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_r <= '0;
      active_r <= '0;
    end else if (i_start) begin
      metric_r <= '0;
      active_r <= LIST_SIZE'(1);
    end else if (i_frozen_update) begin
      metric_r <= frozen_settle(metric_r, i_bit_cost, active_r);
    end else if (rate0_settle_r) begin
      metric_r <= settle(metric_r, settle_total, rate0_floor_r, active_r);
    end else if (i_sort_result) begin
      metric_r <= i_sort_metric;
      active_r <= i_sort_active;
    end
  end

  // Rate-0 rows in flight, then two cycles to find the best total and one to
  // settle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate0_pending_r <= '0;
      rate0_pairs_r   <= 1'b0;
      rate0_low_r     <= 1'b0;
      rate0_settle_r  <= 1'b0;
    end else if (i_start || i_flush) begin
      rate0_pending_r <= '0;
      rate0_pairs_r   <= 1'b0;
      rate0_low_r     <= 1'b0;
      rate0_settle_r  <= 1'b0;
    end else begin
      rate0_pairs_r  <= (i_penalty_valid && i_penalty_last && !i_penalty_node) ||
          i_node_penalty_valid;
      rate0_low_r <= rate0_pairs_r;
      rate0_settle_r <= rate0_low_r;
      if (i_rate0_complete) begin
        rate0_pending_r <= 1'b1;
      end else if (i_penalty_valid && i_penalty_last && !i_penalty_node) begin
        rate0_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rate0_pairs_r) rate0_lesser_r <= pair_lowest(settle_total, active_r);
    if (rate0_low_r) rate0_floor_r <= lowest(rate0_lesser_r);
  end

  // The metrics hold still while a rate-0 node is in flight, so its rows
  // accumulate straight onto them. A repetition node's rows land here too and
  // are never used, which keeps the row sums' late select off this adder.
  always_ff @(posedge i_clk) begin
    if (i_penalty_valid) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        rate0_total_r[p] <= (i_penalty_first ? (PENALTY_W + 1)'(metric_r[p]) : rate0_total_r[p]) +
            (PENALTY_W + 1)'(i_penalty[p]);
      end
    end
  end

  // A node penalty has a total of its own, picked by a flop in the two
  // stages after it
  always_ff @(posedge i_clk) begin
    if (i_node_penalty_valid) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        node_total_r[p] <= (PENALTY_W + 1)'(metric_r[p]) + (PENALTY_W + 1)'(i_node_penalty[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_selected_r <= 1'b0;
    end else if (i_node_penalty_valid) begin
      node_selected_r <= 1'b1;
    end else if (i_penalty_valid && i_penalty_last && !i_penalty_node) begin
      node_selected_r <= 1'b0;
    end
  end

  assign settle_total = node_selected_r ? node_total_r : rate0_total_r;

  assign o_metric = metric_r;
  assign o_active = active_r;
  assign o_rate0_pending = rate0_pending_r;
  assign o_busy          = rate0_pending_r || rate0_pairs_r || rate0_low_r || rate0_settle_r ||
                           i_node_penalty_valid;

`ifndef SYNTHESIS
  // The frozen update relies on a best active metric of 0
  logic zero_metric;

  always_comb begin
    zero_metric = 1'b0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (active_r[p] && metric_r[p] == '0) zero_metric = 1'b1;
    end
  end

  // The updates exclude each other, so their order above only serves timing,
  // the frozen update's late result going last
  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_frozen_update, rate0_settle_r, i_sort_result}
  ));

  a_best_metric_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frozen_update |-> zero_metric);

  // A rate-0 node's first row or a node penalty lands after the one before
  // has settled, and never beside a sorter result
  a_rate0_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((i_penalty_valid && i_penalty_first && !i_penalty_node) || i_node_penalty_valid) |->
                   !(rate0_pairs_r || rate0_low_r || rate0_settle_r));

  a_node_penalty_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_node_penalty_valid |-> !i_penalty_valid && !i_sort_result && !i_frozen_update);

  // The node penalty fits the total, as min(s0, s1) is at most 127 x 128 for
  // a repetition node of stage 8
  logic node_penalty_fits;

  always_comb begin
    node_penalty_fits = 1'b1;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (i_node_penalty[p] >= NODE_SUM_W'(1 << PENALTY_W)) node_penalty_fits = 1'b0;
    end
  end

  a_node_penalty_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_node_penalty_valid |-> node_penalty_fits);
`endif

endmodule
