// Cover point of the code constructor
module cover_construct (
    input logic i_clk,
    input logic i_rst_n,
    input logic abort_build
);

  // A build or a queued start dropped by an abort of its slot context
  abort_in_constructor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_build);

endmodule

bind rsl_code_construct cover_construct u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .abort_build((abort_build || (pending_r & ~pending_kept) != '0) && !clear_r)
);
