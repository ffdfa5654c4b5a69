// Gate-level check that the control outputs of rsl_top are known from the end of reset on
module tb_gls_reset (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_apb_pready,
    input logic o_axi_awvalid,
    input logic o_axi_wvalid,
    input logic o_axi_bready,
    input logic o_axi_arvalid,
    input logic o_axi_rready,
    input logic o_demod0_tready,
    input logic o_demod1_tready,
    input logic o_uplink_tvalid,
    input logic o_irq
);

  logic   reset_seen = 1'b0;
  longint checked = 0;

  // Sampled at the falling edge, after the outputs have settled
  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      checked++;
      if ($isunknown(
              {
                o_apb_pready,
                o_axi_awvalid,
                o_axi_wvalid,
                o_axi_bready,
                o_axi_arvalid,
                o_axi_rready,
                o_demod0_tready,
                o_demod1_tready,
                o_uplink_tvalid,
                o_irq
              }
          )) begin
        $error(
            "FAIL gls: a control output is unknown %0d cycles after reset: PREADY %b AWVALID %b WVALID %b BREADY %b ARVALID %b RREADY %b TREADY %b%b uplink TVALID %b IRQ %b",
            checked, o_apb_pready, o_axi_awvalid, o_axi_wvalid, o_axi_bready, o_axi_arvalid,
            o_axi_rready, o_demod0_tready, o_demod1_tready, o_uplink_tvalid, o_irq);
      end
    end
  end

  final begin
    $display("gls: control outputs checked in %0d cycles after reset", checked);
    if (checked == 0) $error("FAIL gls: reset never ended, so no output was checked");
  end

endmodule

bind rsl_top tb_gls_reset u_gls_reset (.*);
