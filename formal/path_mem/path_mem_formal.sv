// Proof harness for rsl_path_mem at list size 4 and 4-bit LLRs
module path_mem_formal
  import rsl_pkg::*;
#(
    parameter int LIST_SIZE = 4,
    parameter int LLR_W = 4,
    parameter int ROW_LLRS = 32
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        init,
    input logic                                        remap_valid,
    input logic [LIST_SIZE-1:0][$clog2(LIST_SIZE)-1:0] remap_parent,
    input logic [LIST_SIZE-1:0]                        remap_active,
    input logic                                        wr_valid,
    input logic                                        wr_first,
    input logic [  N_LOG_W-1:0]                        wr_stage,
    input logic [          2:0]                        wr_row
);

  localparam int STAGES = LOG_N_MAX;

  logic [LIST_SIZE-1:0] active;

  // Data, reads and partial sums do not reach the checked state, so they are tied off
  rsl_path_mem #(
      .ROW_LLRS (ROW_LLRS),
      .LIST_SIZE(LIST_SIZE),
      .LLR_W    (LLR_W)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_init        (init),
      .i_rd_stage    (N_LOG_W'(1)),
      .i_rd_row      ('0),
      .i_remap_valid (remap_valid),
      .i_remap_parent(remap_parent),
      .i_remap_active(remap_active),
      .o_rd_low      (),
      .o_rd_high     (),
      .i_wr_valid    (wr_valid),
      .i_wr_first    (wr_first),
      .i_wr_stage    (wr_stage),
      .i_wr_row      (wr_row),
      .i_wr_data     ('0),
      .i_ps_stage    (N_LOG_W'(1)),
      .i_ps_row      ('0),
      .o_ps_bits     (),
      .i_done_valid  (1'b0),
      .i_done_stage  (N_LOG_W'(1)),
      .i_done_target (N_LOG_W'(1)),
      .i_done_beta   ('0),
      .o_active      (active)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // The frame's rules, which the memory's own input assertions check in
  // simulation: no sort during a write row, the later rows of an operation on
  // its stage with no sort or start since the first, stages 1 to 8, and
  // survivors on the lowest paths
  always_comb begin
    if (!started) assume (!rst_n);
    assume (!(remap_valid && wr_valid));
    if (wr_valid && !wr_first) assume (u_dut.write_open_r && (u_dut.write_stage_r == wr_stage));
    if (wr_valid) assume ((wr_stage != '0) && (wr_stage < N_LOG_W'(STAGES)));
    if (remap_valid) assume ((remap_active & (remap_active + 1'b1)) == '0);
  end

  // Reachability of a full list and of a move on a written stage
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (&active);
      cover (wr_valid && wr_first && (&active) && u_dut.mover[LIST_SIZE-1]);
    end
  end

endmodule
