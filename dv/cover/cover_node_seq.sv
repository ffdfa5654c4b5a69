// Cover point of a frame's node sequencer
module cover_node_seq (
    input logic i_clk,
    input logic i_rst_n,
    input logic end_waits
);

  // A node ends while the CRC unit's queue still holds the one before
  node_end_queue_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_waits);

endmodule

bind rsl_sc_node_seq cover_node_seq u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .end_waits(state_r == NS_END && crc_valid_r && !i_flush)
);
