// Cover points of the UCI encoder, from its job ports and its front-to-back hand-off
module cover_uci
  import rsl_pkg::*;
  import rsl_uci_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  job_take,
    input rsl_seq_pkg::uci_job_t job,
    input logic                  code_take,
    input uci_code_t             code,
    input logic                  clear,
    input logic                  uplink_busy
);

  // Parity-check bits are used for A of 12 to 19, with the minimum-row-weight
  // bit when E - K + 3 > 192 (K = A + 6)
  logic parity_check;
  logic weight_bit;

  assign parity_check = job_take && job.a >= UCI_A_W'(UCI_A_MIN) && job.a < UCI_A_W'(UCI_CRC_LONG_A_MIN);
  assign weight_bit = 32'(job.e) + 32'd3 > 32'(job.a) + 32'(UCI_CRC_SHORT_W) + 32'(UCI_PC_WM_LIMIT);

  uci_a_12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && job.a == 12);
  uci_a_19 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && job.a == 19);
  uci_a_20 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && job.a == 20);
  uci_a_1012 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && job.a == 1012);
  uci_weight_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) parity_check && weight_bit);
  uci_no_weight_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) parity_check && !weight_bit);
  uci_repetition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) code_take && !code.error && code.mode == SELECT_REPEAT);
  uci_puncturing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) code_take && !code.error && code.mode == SELECT_PUNCTURE);
  uci_shortening :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) code_take && !code.error && code.mode == SELECT_SHORTEN);
  uci_e_8192 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && job.e == 8192);
  uci_soft_reset_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) uplink_busy && !clear ##1 clear);

endmodule

bind rsl_uci_enc cover_uci u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .job_take   (i_job_valid && o_job_ready),
    .job        (i_job),
    .code_take  (code_valid && code_ready),
    .code       (code),
    .clear      (clear_r),
    .uplink_busy(o_uplink_busy)
);
