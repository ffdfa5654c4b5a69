// The node unit testbench at a list of four, the reduced engine's size
module tb_node_list4;

  tb_node #(
      .LIST_SIZE(4)
  ) u_bench ();

endmodule
