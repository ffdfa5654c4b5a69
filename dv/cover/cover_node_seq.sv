// Cover points of a frame's node sequencer
module cover_node_seq
  import rsl_pkg::node_type_e, rsl_pkg::NODE_REP, rsl_pkg::NODE_RATE1, rsl_pkg::NODE_SPC;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       end_waits,
    input logic       start_two,
    input node_type_e start_type
);

  // A node ends while the CRC unit's queue still holds the one before
  node_end_queue_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_waits);

  // A node of each type starts at the list limit of two
  node_limit_two_rep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_two && start_type == NODE_REP);

  node_limit_two_rate1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_two && start_type == NODE_RATE1);

  node_limit_two_spc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_two && start_type == NODE_SPC);

endmodule

bind rsl_sc_node_seq cover_node_seq u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .end_waits (state_r == NS_END && crc_valid_r && !i_flush),
    .start_two (state_r == NS_IDLE && i_start && i_list_two),
    .start_type(i_type)
);
