// The engine testbench at the reduced size that is laid out (make pnr)
module tb_engine_reduced;

  tb_engine #(
      .LIST_SIZE(4),
      .LOG_N_MAX(7)
  ) u_bench ();

endmodule
