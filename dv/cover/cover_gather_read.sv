// Cover point of the gather read side
module cover_gather_read (
    input logic i_clk,
    input logic i_rst_n,
    input logic job_dropped
);

  // A decode dropped by an abort of its slot context
  abort_in_gather :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_dropped);

endmodule

bind rsl_gather_read cover_gather_read u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .job_dropped(drop && !i_clear && state_r != GATHER_IDLE)
);
