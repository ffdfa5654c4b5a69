// Cover points of the SC engine
module cover_engine
  import rsl_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [FRAMES-1:0] frames_busy,
    input logic [FRAMES-1:0] frames_aborted
);

  two_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &frames_busy);

  // A frame flushed by an abort of its slot context
  abort_in_engine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |frames_aborted);

endmodule

bind rsl_sc_engine cover_engine u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .frames_busy   (o_frames_busy),
    .frames_aborted(i_clear ? '0 : flush)
);
