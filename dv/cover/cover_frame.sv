// Cover points of one SC frame: early termination and the rate-0 penalty
module cover_frame
  import rsl_pkg::*;
#(
    parameter int PENALTY_W = 15,
    parameter int ET_DELAY  = 1
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              start,
    input logic                              crc_bit,
    input logic                              et_stop,
    input logic                              settle,
    input logic [LIST_SIZE-1:0][PENALTY_W:0] total,
    input logic [LIST_SIZE-1:0][   PM_W-1:0] metric,
    input logic [LIST_SIZE-1:0]              active
);

  // Which CRC bit in decoding order each early-termination check looks at
  logic [K_W-1:0] crc_bits_r;
  logic [ET_DELAY:0] first_check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      crc_bits_r    <= '0;
      first_check_r <= '0;
    end else begin
      if (crc_bit) crc_bits_r <= crc_bits_r + 1'b1;
      first_check_r <= {first_check_r[ET_DELAY-1:0], crc_bit && crc_bits_r == '0};
    end
  end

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

  early_termination :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) et_stop);

  all_paths_fail_first_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) et_stop && first_check_r[ET_DELAY]);

  rate0_penalty_over_1023 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) settle && big_penalty);

endmodule

bind rsl_sc_frame cover_frame #(
    .PENALTY_W(PENALTY_W),
    .ET_DELAY (ET_DELAY)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .start  (i_start),
    .crc_bit(crc_bit),
    .et_stop(et_stop && !i_flush),
    .settle (rate0_settle_r && !i_flush),
    .total  (rate0_total_r),
    .metric (metric_r),
    .active (active_r)
);
