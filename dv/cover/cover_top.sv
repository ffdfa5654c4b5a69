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
    input logic [AXI_DATA_W-1:0] write_data,
    input logic [AXI_DATA_W-1:0] read_data,
    input logic                apb_access,
    input logic                apb_write,
    input logic [APB_ADDR_W-1:0] apb_address,
    input logic [          31:0] apb_read_data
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

  // PBCH history
  // Descriptors are taken from the job ring's read data, first beats only,
  // and matched with records by slot and tag in a small table. Tags may
  // repeat in other slots, so the newest descriptor of a slot and tag wins.
  localparam int DESC_SLOTS = 16;

  logic                         descriptor_half;
  logic [15:0]                  ring_slot;
  logic [DESC_SLOTS-1:0]        desc_valid;
  logic [DESC_SLOTS-1:0][15:0]  desc_slot;
  logic [DESC_SLOTS-1:0][7:0]   desc_tag;
  logic [DESC_SLOTS-1:0][3:0]   desc_mask;
  logic [DESC_SLOTS-1:0][7:0]   desc_keep_tag;
  logic [$clog2(DESC_SLOTS)-1:0] desc_next;
  logic                         job_beat;
  assign job_beat = read_response && read_id == AXI_ID_JOB;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      descriptor_half <= 1'b0;
      ring_slot       <= '0;
      desc_valid      <= '0;
      desc_next       <= '0;
    end else if (job_beat) begin
      descriptor_half <= !descriptor_half;
      if (!descriptor_half && read_data[3:0] == 4'd1) ring_slot <= read_data[31:16];
      if (!descriptor_half && read_data[3:0] == 4'd3) begin
        desc_valid[desc_next]    <= 1'b1;
        desc_slot[desc_next]     <= ring_slot;
        desc_tag[desc_next]      <= read_data[15:8];
        desc_mask[desc_next]     <= read_data[51:48];
        desc_keep_tag[desc_next] <= read_data[47:40];
        desc_next                <= desc_next + 1'b1;
      end
    end
  end

  // Record fields of the pbch history sit in the second beat
  logic [15:0] record_slot;
  logic [7:0]  record_tag;
  logic        record_decided;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_decided <= 1'b0;
    end else if (first_beat) begin
      record_slot    <= slot;
      record_tag     <= write_data[15:8];
      record_decided <= result_record && status < 4'd2 && write_data[71:64] == 8'(PBCH_A) &&
                        write_data[63:48] == '0;
    end
  end

  logic       second_beat;
  logic [1:0] record_keep_entry;
  logic       record_kept;
  logic [3:0] record_mask;
  assign second_beat       = write_beat && !record_start && record_decided;
  assign record_keep_entry = write_data[17:16];
  assign record_kept       = write_data[18];
  assign record_mask       = write_data[23:20];

  logic       desc_found;
  logic [3:0] requested_mask;
  logic [7:0] requested_keep_tag;
  always_comb begin
    desc_found         = 1'b0;
    requested_mask     = '0;
    requested_keep_tag = '0;
    for (int i = 0; i < DESC_SLOTS; i++) begin
      if (desc_valid[i] && desc_slot[i] == record_slot && desc_tag[i] == record_tag) begin
        desc_found         = 1'b1;
        requested_mask     = desc_mask[i];
        requested_keep_tag = desc_keep_tag[i];
      end
    end
  end

  pbch_combine_skips_an_entry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      second_beat && desc_found && |(requested_mask & ~record_mask));

  // Tag each entry was last reported kept with, from the records
  logic [3:0]      holder_valid;
  logic [3:0][7:0] holder_tag;
  logic            keep_into_same_tag;
  assign keep_into_same_tag = second_beat && desc_found && record_kept &&
                              holder_valid[record_keep_entry] &&
                              holder_tag[record_keep_entry] == requested_keep_tag;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      holder_valid <= '0;
    end else if (second_beat && desc_found && record_kept) begin
      holder_valid[record_keep_entry] <= 1'b1;
      holder_tag[record_keep_entry]   <= requested_keep_tag;
    end
  end

  pbch_keep_into_valid_same_tag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) keep_into_same_tag);

  // HIST_VALID read nonzero, a soft reset, then read as 0
  logic hist_read;
  logic hist_seen_set;
  logic hist_soft_reset;
  assign hist_read = apb_access && !apb_write && apb_address == REG_HIST_VALID;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_seen_set   <= 1'b0;
      hist_soft_reset <= 1'b0;
    end else begin
      if (hist_read && apb_read_data[3:0] != '0) begin
        hist_seen_set   <= 1'b1;
        hist_soft_reset <= 1'b0;
      end else if (clear && hist_seen_set) begin
        hist_soft_reset <= 1'b1;
      end
    end
  end

  hist_valid_cleared_by_soft_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      hist_read && hist_soft_reset && apb_read_data[3:0] == '0);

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
    .write_data    (o_axi_wdata),
    .read_data     (i_axi_rdata),
    .apb_access    (i_apb_psel && i_apb_penable && o_apb_pready),
    .apb_write     (i_apb_pwrite),
    .apb_address   (i_apb_paddr),
    .apb_read_data (o_apb_prdata)
);
