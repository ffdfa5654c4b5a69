// Cover points at the block's ports: AXI errors, resets, the first access after each, and adaptive records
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
    input logic [         1:0] write_resp,
    input logic                write_beat,
    input logic [AXI_DATA_W-1:0] write_data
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

  // Record fields from the first beat of each record
  // Result writes are the only AXI writes and every record is two beats, so
  // the beat parity since reset finds the first beat of each record.
  logic record_start;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) record_start <= 1'b1;
    else if (write_beat) record_start <= !record_start;
  end

  logic                     first_beat;
  logic                     result_record;
  logic                     done_record;
  logic [              3:0] status;
  logic [       SLOT_W-1:0] slot;
  logic                     record_adaptive;
  logic [LIST_FIELD_W-1:0]  list_size;
  logic [             23:0] cycles;
  assign first_beat      = write_beat && record_start;
  assign result_record   = first_beat && write_data[3:0] == 4'd1;
  assign done_record     = first_beat && write_data[3:0] == 4'd2;
  assign status          = write_data[7:4];
  assign slot            = write_data[31:16];
  assign record_adaptive = done_record ? write_data[49] : write_data[83];
  assign list_size       = write_data[87:84];
  assign cycles          = write_data[111:88];

  adaptive_first_pass_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      result_record && record_adaptive && status == 4'd0 && list_size == LIST_FIELD_W'(2));
  adaptive_second_pass_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      result_record && record_adaptive && status == 4'd0 && list_size == LIST_FIELD_W'(8));
  adaptive_late_after_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      result_record && record_adaptive && status == 4'd2 && cycles != '0);

  // Both list sizes in one slot
  // Slots are told apart by the low bit of their number, which differs for
  // the two open slots of every case that aims at this point.
  logic [1:0][SLOT_W-1:0] sized_slot;
  logic [1:0]             seen_two;
  logic [1:0]             seen_eight;
  logic                   parity;
  assign parity = slot[0];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sized_slot <= '0;
      seen_two   <= '0;
      seen_eight <= '0;
    end else if (result_record && record_adaptive && status == 4'd0) begin
      sized_slot[parity] <= slot;
      seen_two[parity]   <= (sized_slot[parity] == slot && seen_two[parity]) || list_size == LIST_FIELD_W'(2);
      seen_eight[parity] <= (sized_slot[parity] == slot && seen_eight[parity]) || list_size == LIST_FIELD_W'(8);
    end else if (done_record) begin
      seen_two[parity]   <= 1'b0;
      seen_eight[parity] <= 1'b0;
    end
  end

  adaptive_slot_with_both_list_sizes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_record && record_adaptive && sized_slot[parity] == slot && seen_two[parity] && seen_eight[parity]);

  // An adaptive and a standard slot open together
  // A slot counts as open from its first result record to its slot_done.
  logic                 adaptive_open;
  logic                 plain_open;
  logic [SLOT_W-1:0]    adaptive_slot;
  logic [SLOT_W-1:0]    plain_slot;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adaptive_open <= 1'b0;
      plain_open    <= 1'b0;
      adaptive_slot <= '0;
      plain_slot    <= '0;
    end else if (result_record && slot != '0) begin
      if (record_adaptive) begin
        adaptive_open <= 1'b1;
        adaptive_slot <= slot;
      end else begin
        plain_open <= 1'b1;
        plain_slot <= slot;
      end
    end else if (done_record) begin
      if (adaptive_open && adaptive_slot == slot) adaptive_open <= 1'b0;
      if (plain_open && plain_slot == slot) plain_open <= 1'b0;
    end
  end

  adaptive_and_standard_slots_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      result_record && slot != '0 &&
      ((record_adaptive && plain_open && plain_slot != slot) ||
       (!record_adaptive && adaptive_open && adaptive_slot != slot)));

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
    .write_resp    (i_axi_bresp),
    .write_beat    (o_axi_wvalid && i_axi_wready),
    .write_data    (o_axi_wdata)
);
