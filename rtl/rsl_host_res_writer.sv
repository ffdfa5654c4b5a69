// Result ring writer
//
// We take a record from the result writer only when the ring has room for it
// counting the writes still waiting for their response, then send it as one
// two-beat burst. Up to four records are outstanding. Responses come back in
// order, and RES_PROD moves on each good one. An error response halts the
// ring, leaves RES_PROD at the failed record and drops later responses.
module rsl_host_res_writer
  import rsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_clear_done,

    input logic [  AXI_ADDR_W-1:0] i_base,
    input logic [RING_INDEX_W-1:0] i_size,
    input logic [RING_INDEX_W-1:0] i_cons,

    // Records from the result writer
    input  logic              i_rec_valid,
    output logic              o_rec_ready,
    input  logic [DESC_W-1:0] i_rec,

    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic                  o_w_last,
    input  logic                  i_b_valid,
    input  logic [           1:0] i_b_resp,

    // One pulse per record written, with its kind and status
    output logic                         o_written,
    output rec_kind_e                    o_written_kind,
    output status_e                      o_written_status,
    output logic      [RING_INDEX_W-1:0] o_prod,
    output logic                         o_halted,
    output logic                         o_error,
    output logic                         o_idle
);

  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int MAX_OUTSTANDING = 4;
  localparam int COUNT_W = 3;
  localparam int QUEUE_PTR_W = 2;

  logic [RING_INDEX_W-1:0] prod_r;
  logic [RING_INDEX_W-1:0] issue_r;
  logic [RING_INDEX_W-1:0] issue_next;
  logic [COUNT_W-1:0] outstanding_r;
  logic halted_r;
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic w_valid_r;
  logic w_second_r;
  logic [DESC_W-1:0] rec_r;

  // Kind and status of each outstanding record, in issue order
  rec_kind_e kind_r[MAX_OUTSTANDING];
  status_e status_r[MAX_OUTSTANDING];
  logic [QUEUE_PTR_W-1:0] head_r;
  logic [QUEUE_PTR_W-1:0] tail_r;

  logic room;
  logic take;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_error;
  logic sending;

  assign issue_next = (issue_r + 1'b1 == i_size) ? '0 : issue_r + 1'b1;
  assign room = (issue_next != i_cons) && (i_size > 16'd1);
  assign sending = aw_valid_r || w_valid_r;
  assign take = i_rec_valid && o_rec_ready;
  assign o_rec_ready = room && !sending && !halted_r && !i_clear &&
      (outstanding_r < COUNT_W'(MAX_OUTSTANDING));

  assign aw_fire = aw_valid_r && i_aw_ready;
  assign w_fire = w_valid_r && i_w_ready;
  assign b_fire = i_b_valid;
  assign b_error = b_fire && (i_b_resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});

  always_ff @(posedge i_clk) begin
    if (take) begin
      rec_r            <= i_rec;
      aw_addr_r        <= i_base + (AXI_ADDR_W'(issue_r) << $clog2(DESC_BYTES));
      kind_r[tail_r]   <= rec_kind_e'(i_rec[3:0]);
      status_r[tail_r] <= status_e'(i_rec[7:4]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_done) begin
      prod_r        <= '0;
      issue_r       <= '0;
      outstanding_r <= '0;
      halted_r      <= 1'b0;
      aw_valid_r    <= 1'b0;
      w_valid_r     <= 1'b0;
      w_second_r    <= 1'b0;
      head_r        <= '0;
      tail_r        <= '0;
    end else begin
      if (take) begin
        issue_r    <= issue_next;
        aw_valid_r <= 1'b1;
        w_valid_r  <= 1'b1;
        w_second_r <= 1'b0;
        tail_r     <= tail_r + 1'b1;
      end
      if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
      if (w_fire) begin
        w_second_r <= 1'b1;
        if (w_second_r) begin
          w_valid_r <= 1'b0;
        end
      end

      case ({
        take, b_fire
      })
        2'b10:   outstanding_r <= outstanding_r + 1'b1;
        2'b01:   outstanding_r <= outstanding_r - 1'b1;
        default: ;
      endcase

      if (b_fire) begin
        head_r <= head_r + 1'b1;
        if (b_error) begin
          halted_r <= 1'b1;
        end else if (!halted_r) begin
          prod_r <= (prod_r + 1'b1 == i_size) ? '0 : prod_r + 1'b1;
        end
      end
    end
  end

  assign o_aw_valid       = aw_valid_r;
  assign o_aw_addr        = aw_addr_r;
  assign o_w_valid        = w_valid_r;
  assign o_w_data         = w_second_r ? rec_r[DESC_W-1:AXI_DATA_W] : rec_r[AXI_DATA_W-1:0];
  assign o_w_last         = w_second_r;
  assign o_written        = b_fire && !b_error && !halted_r;
  assign o_written_kind   = kind_r[head_r];
  assign o_written_status = status_r[head_r];
  assign o_prod           = prod_r;
  assign o_halted         = halted_r;
  assign o_error          = b_error;
  assign o_idle           = (outstanding_r == '0) && !sending;

  // Assertions
`ifndef SYNTHESIS
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= COUNT_W'(MAX_OUTSTANDING))
  else $error("rsl_host_res_writer: more than four records outstanding");

  a_no_response_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> outstanding_r != '0)
  else $error("rsl_host_res_writer: write response with no record outstanding");

  // A reset of one edge is seen released by the disable, so these checks
  // start only in a cycle sampled out of reset
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && aw_valid_r && !i_aw_ready |=> aw_valid_r && $stable(
      aw_addr_r
  ))
  else $error("rsl_host_res_writer: address changed while waiting");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && w_valid_r && !i_w_ready |=> w_valid_r && $stable(
      {o_w_data, o_w_last}
  ))
  else $error("rsl_host_res_writer: write data changed while waiting");

  a_never_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> issue_next != i_cons)
  else $error("rsl_host_res_writer: record taken into a full ring");
`endif

endmodule
