// UCI polar encoder
//
// The front end fetches a job's payload, attaches its CRC, builds the frozen
// and parity-check sets and hands the sub-block interleaved codeword to the
// back end. The back end applies bit selection and the coded-bit interleaver
// into one half of a two-job buffer and streams it from there, so the next
// job is fetched and encoded while the current one leaves on the uplink.
module rsl_uci_enc
  import rsl_pkg::*;
  import rsl_uci_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Jobs from the sequencer
    input  logic                  i_job_valid,
    output logic                  o_job_ready,
    input  rsl_seq_pkg::uci_job_t i_job,

    // Payload reads through the host
    output logic                  o_pay_req_valid,
    input  logic                  i_pay_req_ready,
    output logic [AXI_ADDR_W-1:0] o_pay_req_addr,
    output logic [           3:0] o_pay_req_beats,
    input  logic                  i_pay_valid,
    output logic                  o_pay_ready,
    input  logic [AXI_DATA_W-1:0] i_pay_data,
    input  logic                  i_pay_last,
    input  logic                  i_pay_error,

    // Uplink stream
    output logic                     o_uplink_tvalid,
    input  logic                     i_uplink_tready,
    output logic [UPLINK_DATA_W-1:0] o_uplink_tdata,
    output logic [UPLINK_USER_W-1:0] o_uplink_tuser,
    output logic                     o_uplink_tlast,
    output logic                     o_uplink_busy,

    // Completions to the result writer
    output logic                   o_done_valid,
    input  logic                   i_done_ready,
    output rsl_seq_pkg::uci_done_t o_done
);

  logic                      code_valid;
  logic                      code_ready;
  uci_code_t                 code;
  logic      [UCI_N_MAX-1:0] code_bits;
  logic                      clear_r;

  // Soft reset, one register for the whole encoder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_r <= 1'b0;
    else clear_r <= i_clear;
  end

  // Fetch, CRC, code construction and transform
  rsl_uci_front u_front (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear_r),
      .i_job_valid    (i_job_valid),
      .o_job_ready    (o_job_ready),
      .i_job          (i_job),
      .o_pay_req_valid(o_pay_req_valid),
      .i_pay_req_ready(i_pay_req_ready),
      .o_pay_req_addr (o_pay_req_addr),
      .o_pay_req_beats(o_pay_req_beats),
      .i_pay_valid    (i_pay_valid),
      .o_pay_ready    (o_pay_ready),
      .i_pay_data     (i_pay_data),
      .i_pay_last     (i_pay_last),
      .i_pay_error    (i_pay_error),
      .o_code_valid   (code_valid),
      .i_code_ready   (code_ready),
      .o_code         (code),
      .o_code_bits    (code_bits)
  );

  // Bit selection, coded-bit interleaver and the uplink stream
  rsl_uci_back u_back (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear_r),
      .i_code_valid   (code_valid),
      .o_code_ready   (code_ready),
      .i_code         (code),
      .i_code_bits    (code_bits),
      .o_uplink_tvalid(o_uplink_tvalid),
      .i_uplink_tready(i_uplink_tready),
      .o_uplink_tdata (o_uplink_tdata),
      .o_uplink_tuser (o_uplink_tuser),
      .o_uplink_tlast (o_uplink_tlast),
      .o_uplink_busy  (o_uplink_busy),
      .o_done_valid   (o_done_valid),
      .i_done_ready   (i_done_ready),
      .o_done         (o_done)
  );

  // Assertions
`ifndef SYNTHESIS
  // A reset of one edge is seen released by the disable, so these checks
  // start only in a cycle sampled out of reset
  a_code_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      i_rst_n && code_valid && !code_ready |=> code_valid && $stable(
      {code, code_bits}
  ))
  else $error("rsl_uci_enc: code changed while waiting");

  a_pay_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      i_rst_n && o_pay_req_valid && !i_pay_req_ready |=> o_pay_req_valid && $stable(
      {o_pay_req_addr, o_pay_req_beats}
  ))
  else $error("rsl_uci_enc: payload request changed while waiting");

  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      i_rst_n && o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ))
  else $error("rsl_uci_enc: completion changed while waiting");
`endif

endmodule
