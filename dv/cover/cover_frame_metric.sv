// Cover points of one SC frame's path metrics
module cover_frame_metric
  import rsl_pkg::*;
#(
    parameter int PENALTY_W = 15
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              settle,
    input logic [LIST_SIZE-1:0][PENALTY_W:0] total,
    input logic [LIST_SIZE-1:0][   PM_W-1:0] metric,
    input logic [LIST_SIZE-1:0]              active
);

  // A rate-0 node costs some active path more than 1,023
  logic big_penalty;

  always_comb begin
    big_penalty = 1'b0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (active[p] && (total[p] - (PENALTY_W + 1)'(metric[p]) > (PENALTY_W + 1)'(PM_MAX))) begin
        big_penalty = 1'b1;
      end
    end
  end

  rate0_penalty_over_1023 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) settle && big_penalty);

endmodule

bind rsl_sc_frame_metric cover_frame_metric #(
    .PENALTY_W(PENALTY_W)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .settle (rate0_settle_r && !node_selected_r && !i_flush),
    .total  (rate0_total_r),
    .metric (metric_r),
    .active (active_r)
);
