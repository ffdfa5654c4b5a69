// Gate-level check that the control outputs of rsl_top are known from the end of reset on, and
// every payload while its valid is high
module tb_gls_reset (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_apb_psel,
    input logic         i_apb_penable,
    input logic         i_apb_pwrite,
    input logic [ 31:0] o_apb_prdata,
    input logic         o_apb_pready,
    input logic         o_apb_pslverr,
    input logic [  1:0] o_axi_awid,
    input logic [ 39:0] o_axi_awaddr,
    input logic [  7:0] o_axi_awlen,
    input logic [  2:0] o_axi_awsize,
    input logic [  1:0] o_axi_awburst,
    input logic [  3:0] o_axi_awcache,
    input logic [  2:0] o_axi_awprot,
    input logic         o_axi_awvalid,
    input logic [127:0] o_axi_wdata,
    input logic [ 15:0] o_axi_wstrb,
    input logic         o_axi_wlast,
    input logic         o_axi_wvalid,
    input logic         o_axi_bready,
    input logic [  1:0] o_axi_arid,
    input logic [ 39:0] o_axi_araddr,
    input logic [  7:0] o_axi_arlen,
    input logic [  2:0] o_axi_arsize,
    input logic [  1:0] o_axi_arburst,
    input logic [  3:0] o_axi_arcache,
    input logic [  2:0] o_axi_arprot,
    input logic         o_axi_arvalid,
    input logic         o_axi_rready,
    input logic         o_demod0_tready,
    input logic         o_demod1_tready,
    input logic         o_uplink_tvalid,
    input logic [  7:0] o_uplink_tdata,
    input logic [ 11:0] o_uplink_tuser,
    input logic         o_uplink_tlast,
    input logic         o_irq
);

  localparam int SHOWN_MAX = 10;

  logic   reset_seen = 1'b0;
  longint checked = 0;
  longint unknown_cycles = 0;

  // Payload checks, by channel
  typedef enum int {
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_AR,
    CHANNEL_UPLINK,
    CHANNEL_APB_READ,
    CHANNELS
  } channel_e;

  string channel_name[CHANNELS] = '{"AW", "W", "AR", "uplink", "APB read"};
  longint payload_checked[CHANNELS] = '{default: 0};
  longint payload_unknown[CHANNELS] = '{default: 0};

  wire aw_unknown = $isunknown(
      {
        o_axi_awid,
        o_axi_awaddr,
        o_axi_awlen,
        o_axi_awsize,
        o_axi_awburst,
        o_axi_awcache,
        o_axi_awprot
      }
  );
  wire w_unknown = $isunknown({o_axi_wdata, o_axi_wstrb});
  wire ar_unknown = $isunknown(
      {
        o_axi_arid,
        o_axi_araddr,
        o_axi_arlen,
        o_axi_arsize,
        o_axi_arburst,
        o_axi_arcache,
        o_axi_arprot
      }
  );
  wire uplink_unknown = $isunknown({o_uplink_tdata, o_uplink_tuser});

  // Counts one payload check, and tells whether its failure is still to be shown
  function automatic bit payload_fails(input channel_e channel, input logic valid,
                                       input bit unknown);
    if (valid !== 1'b1) return 1'b0;
    payload_checked[channel]++;
    if (!unknown) return 1'b0;
    payload_unknown[channel]++;
    return payload_unknown[channel] <= SHOWN_MAX;
  endfunction

  function automatic void show_payload(input channel_e channel, input string bits);
    $error("FAIL gls: %s payload has unknown bits %0d cycles after reset: %s",
           channel_name[channel], checked, bits);
  endfunction

  // Sampled at the falling edge, after the outputs have settled
  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      checked++;

      // Control outputs, every cycle
      if ($isunknown(
              {
                o_apb_pready,
                o_apb_pslverr,
                o_axi_awvalid,
                o_axi_wvalid,
                o_axi_wlast,
                o_axi_bready,
                o_axi_arvalid,
                o_axi_rready,
                o_demod0_tready,
                o_demod1_tready,
                o_uplink_tvalid,
                o_uplink_tlast,
                o_irq
              }
          )) begin
        unknown_cycles++;
        if (unknown_cycles <= SHOWN_MAX)
          $error(
              "FAIL gls: a control output is unknown %0d cycles after reset: PREADY %b PSLVERR %b AWVALID %b WVALID %b WLAST %b BREADY %b ARVALID %b RREADY %b TREADY %b%b uplink TVALID %b TLAST %b IRQ %b",
              checked,
              o_apb_pready,
              o_apb_pslverr,
              o_axi_awvalid,
              o_axi_wvalid,
              o_axi_wlast,
              o_axi_bready,
              o_axi_arvalid,
              o_axi_rready,
              o_demod0_tready,
              o_demod1_tready,
              o_uplink_tvalid,
              o_uplink_tlast,
              o_irq
          );
      end

      // Payloads while their valid is high
      if (payload_fails(CHANNEL_AW, o_axi_awvalid, aw_unknown))
        show_payload(CHANNEL_AW, $sformatf("ID %b address %h length %h", o_axi_awid, o_axi_awaddr,
                                           o_axi_awlen));
      if (payload_fails(CHANNEL_W, o_axi_wvalid, w_unknown))
        show_payload(CHANNEL_W, $sformatf("data %h strobes %h", o_axi_wdata, o_axi_wstrb));
      if (payload_fails(CHANNEL_AR, o_axi_arvalid, ar_unknown))
        show_payload(CHANNEL_AR, $sformatf("ID %b address %h length %h", o_axi_arid, o_axi_araddr,
                                           o_axi_arlen));
      if (payload_fails(CHANNEL_UPLINK, o_uplink_tvalid, uplink_unknown))
        show_payload(CHANNEL_UPLINK, $sformatf("TDATA %h TUSER %h", o_uplink_tdata,
                                               o_uplink_tuser));
    end
  end

  // Read data is taken at the rising edge that ends the access, as the APB master does
  always @(posedge i_clk) begin
    if (reset_seen && i_rst_n === 1'b1) begin
      if (payload_fails(CHANNEL_APB_READ,
                        i_apb_psel && i_apb_penable && !i_apb_pwrite && o_apb_pready === 1'b1,
                        $isunknown(o_apb_prdata)))
        show_payload(CHANNEL_APB_READ, $sformatf("PRDATA %h", o_apb_prdata));
    end
  end

  final begin
    $display("gls: control outputs checked in %0d cycles after reset, unknown in %0d", checked,
             unknown_cycles);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      $display("gls: %s payload checked in %0d cycles, unknown in %0d", channel_name[channel],
               payload_checked[channel], payload_unknown[channel]);
    end
    if (checked == 0) $error("FAIL gls: reset never ended, so no output was checked");
    if (unknown_cycles > SHOWN_MAX)
      $error("FAIL gls: a control output was unknown in %0d cycles after reset", unknown_cycles);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (payload_unknown[channel] > SHOWN_MAX)
        $error(
            "FAIL gls: %s payload was unknown in %0d cycles",
            channel_name[channel],
            payload_unknown[channel]
        );
    end
  end

endmodule

bind rsl_top tb_gls_reset u_gls_reset (.*);
