// Cover point of the result ring
module cover_result_ring (
    input logic i_clk,
    input logic i_rst_n,
    input logic waiting
);

  // A record held back because the ring has no free entry
  result_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) waiting);

endmodule

bind rsl_host_res_writer cover_result_ring u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .waiting(i_rec_valid && !room && !i_clear && (i_size > 16'd1))
);
