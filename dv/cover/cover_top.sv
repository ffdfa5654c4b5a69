// Cover points at the block's ports: AXI errors, resets and the first access after each
module cover_top
  import rsl_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                busy,
    input logic                clear,
    input logic                apb_select,
    input logic                read_response,
    input logic [AXI_ID_W-1:0] read_id,
    input logic [         1:0] read_resp,
    input logic                write_response,
    input logic [AXI_ID_W-1:0] write_id,
    input logic [         1:0] write_resp
);

  // SLVERR and DECERR both have bit 1 set
  axi_error_job_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_response && read_resp[1] && read_id == AXI_ID_JOB);
  axi_error_payload_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_response && read_resp[1] && read_id == AXI_ID_PAYLOAD);
  axi_error_result_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      write_response && write_resp[1] && write_id == AXI_ID_RESULT);

  // Resets while the sequencer holds work
  hard_reset_mid_traffic :
  cover property (@(posedge i_clk) i_rst_n && busy ##1 !i_rst_n);
  access_after_hard_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 i_rst_n && apb_select);
  soft_reset_mid_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) busy && !clear ##1 clear);
  access_after_soft_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clear ##1 !clear && apb_select);

endmodule

bind rsl_top cover_top u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .busy          (seq_busy),
    .clear         (clear),
    .apb_select    (i_apb_psel),
    .read_response (i_axi_rvalid && o_axi_rready),
    .read_id       (i_axi_rid),
    .read_resp     (i_axi_rresp),
    .write_response(i_axi_bvalid && o_axi_bready),
    .write_id      (i_axi_bid),
    .write_resp    (i_axi_bresp)
);
