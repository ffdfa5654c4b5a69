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
    input logic                                        init_two,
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

  // A pass of an adaptive decode. An init with init_two starts a first pass,
  // whose sorts keep at most two paths, and an init without it is a start or
  // the restart of the same decode at the full list. Init may come in any
  // cycle, so a restart from any state of a first pass is in the proof.
  logic list_two_r;
  logic restarted_r;
  logic shared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_two_r  <= 1'b0;
      restarted_r <= 1'b0;
    end else if (init) begin
      list_two_r  <= init_two;
      restarted_r <= list_two_r && !init_two;
    end
  end

  always_comb begin
    if (remap_valid && list_two_r) assume (remap_active[LIST_SIZE-1:2] == '0);
    shared = 1'b0;
    for (int s = 0; s < STAGES; s++) begin
      for (int b = 0; b < LIST_SIZE; b++) begin
        if (u_dut.count_r[s][b] > 1) shared = 1'b1;
      end
    end
  end

  // Reachability of a full list, of a move on a written stage, of a restart
  // while two paths of a first pass share a buffer, and of a full list after it
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (&active);
      cover (wr_valid && wr_first && (&active) && u_dut.mover[LIST_SIZE-1]);
      cover (init && !init_two && list_two_r && active[1] && shared);
      cover (restarted_r && (&active));
    end
  end

endmodule
