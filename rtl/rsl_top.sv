// Realgar-SCL top level
module rsl_top
  import rsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // AXI4 master, write
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic [             3:0] o_axi_awcache,
    output logic [             2:0] o_axi_awprot,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,

    // AXI4 master, read
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // Demodulator stream 0
    input  logic                    i_demod0_tvalid,
    output logic                    o_demod0_tready,
    input  logic [DEMOD_DATA_W-1:0] i_demod0_tdata,
    input  logic [DEMOD_USER_W-1:0] i_demod0_tuser,
    input  logic                    i_demod0_tlast,

    // Demodulator stream 1
    input  logic                    i_demod1_tvalid,
    output logic                    o_demod1_tready,
    input  logic [DEMOD_DATA_W-1:0] i_demod1_tdata,
    input  logic [DEMOD_USER_W-1:0] i_demod1_tuser,
    input  logic                    i_demod1_tlast,

    // Uplink stream
    output logic                     o_uplink_tvalid,
    input  logic                     i_uplink_tready,
    output logic [UPLINK_DATA_W-1:0] o_uplink_tdata,
    output logic [UPLINK_USER_W-1:0] o_uplink_tuser,
    output logic                     o_uplink_tlast,

    output logic o_irq
);

  logic                                                             clear;
  logic                                                             desc_valid;
  logic                                                             desc_ready;
  logic                    [             DESC_W-1:0]                desc;
  logic                    [       RING_INDEX_W-1:0]                desc_index;
  logic                                                             job_halted;
  logic                                                             early_term;
  logic                                                             fast_nodes;
  logic                                                             adaptive_list;
  logic                                                             second_pass;
  logic                    [       HIST_ENTRIES-1:0]                hist_valid;
  logic                                                             hist_report_valid;
  dec_tag_t                                                         hist_report_tag;
  hist_report_t                                                     hist_report;
  logic                    [            REGIONS-1:0][   UNIT_W-1:0] region_base;
  logic                    [            REGIONS-1:0][   UNIT_W-1:0] region_count;
  logic                                                             seq_busy;
  logic                    [              ENTRY_W:0]                entries_used;
  logic                    [                    1:0]                open_slots;
  logic                                                             bad_desc;
  logic                                                             count_decode;
  logic                                                             count_shared;
  logic                                                             rec_valid;
  logic                                                             rec_ready;
  logic                    [             DESC_W-1:0]                rec;
  logic                    [                    1:0]                drop;

  logic                                                             claim_valid;
  logic                    [            REGIONS-1:0]                claim_regions;
  logic                    [         SLOT_TAG_W-1:0]                claim_tag;
  logic                                                             release_valid;
  logic                    [            REGIONS-1:0]                release_regions;
  logic                                                             range_valid;
  logic                    [             UNIT_W-1:0]                range_base;
  logic                    [               AL_W-1:0]                range_count;
  logic                    [         SLOT_TAG_W-1:0]                range_tag;
  logic                                                             range_ok;
  logic                                                             job_valid;
  logic                                                             job_ready;
  dec_job_t                                                         job;
  logic                                                             abort_valid;
  logic                                                             abort_slot_ctx;
  logic                                                             abort_busy;

  logic                                                             core_job_valid;
  logic                                                             core_job_ready;
  dec_job_t                                                         core_job;
  logic                                                             llr_valid;
  logic                                                             llr_ready;
  logic signed             [        GATHER_LLRS-1:0][SUM_LLR_W-1:0] llr;
  logic                                                             llr_last;
  logic                                                             outcome_valid;
  logic                                                             outcome_ready;
  dec_outcome_t                                                     outcome;

  logic                                                             stage_valid;
  logic                                                             stage_ready;
  rsl_seq_pkg::stage_cmd_t                                          stage;
  logic                                                             handoff_valid;
  rsl_seq_pkg::handoff_t                                            handoff;
  logic                                                             direct_room;
  logic                    [rsl_seq_pkg::TIME_W-1:0]                time_now;
  logic                                                             uci_valid;
  logic                                                             uci_ready;
  rsl_seq_pkg::uci_job_t                                            uci;
  logic                                                             uci_done_valid;
  logic                                                             uci_done_ready;
  rsl_seq_pkg::uci_done_t                                           uci_done;
  logic                                                             pay_req_valid;
  logic                                                             pay_req_ready;
  logic                    [         AXI_ADDR_W-1:0]                pay_req_addr;
  logic                    [                    3:0]                pay_req_beats;
  logic                                                             pay_valid;
  logic                                                             pay_ready;
  logic                    [         AXI_DATA_W-1:0]                pay_data;
  logic                                                             pay_last;
  logic                                                             pay_error;
  logic                                                             uplink_busy;

  // Late results are counted by the host from the records it writes
  logic                                                             unused_count_late;
  logic                    [             FRAMES-1:0]                unused_frames_busy;
  logic                                                             unused_pprot;


  assign unused_pprot = ^i_apb_pprot;

  // Host interface
  rsl_host u_host (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .i_apb_pstrb    (i_apb_pstrb),
      .o_apb_prdata   (o_apb_prdata),
      .o_apb_pready   (o_apb_pready),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .o_desc_valid   (desc_valid),
      .i_desc_ready   (desc_ready),
      .o_desc         (desc),
      .o_desc_index   (desc_index),
      .o_job_halted   (job_halted),
      .o_early_term   (early_term),
      .o_fast_nodes   (fast_nodes),
      .o_adaptive_list(adaptive_list),
      .o_clear        (clear),
      .i_seq_busy     (seq_busy),
      .i_table_used   (entries_used),
      .i_open_slots   (open_slots),
      .i_bad_desc     (bad_desc),
      .i_decode_start (count_decode),
      .i_decode_shared(count_shared),
      .i_second_pass  (second_pass),
      .i_hist_valid   (hist_valid),
      .o_region_base  (region_base),
      .o_region_count (region_count),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .i_drop         (drop),
      .i_pay_req_valid(pay_req_valid),
      .o_pay_req_ready(pay_req_ready),
      .i_pay_req_addr (pay_req_addr),
      .i_pay_req_beats(pay_req_beats),
      .o_pay_valid    (pay_valid),
      .i_pay_ready    (pay_ready),
      .o_pay_data     (pay_data),
      .o_pay_last     (pay_last),
      .o_pay_error    (pay_error),
      .i_uplink_busy  (uplink_busy),
      .o_irq          (o_irq)
  );

  // Slot sequencer
  rsl_slot_seq u_slot_seq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_desc_valid       (desc_valid),
      .o_desc_ready       (desc_ready),
      .i_desc             (desc),
      .i_desc_index       (desc_index),
      .i_job_halted       (job_halted),
      .i_early_term       (early_term),
      .i_fast_nodes       (fast_nodes),
      .i_adaptive_list    (adaptive_list),
      .i_region_base      (region_base),
      .i_region_count     (region_count),
      .o_claim_valid      (claim_valid),
      .o_claim_regions    (claim_regions),
      .o_claim_tag        (claim_tag),
      .o_release_valid    (release_valid),
      .o_release_regions  (release_regions),
      .o_range_valid      (range_valid),
      .o_range_base       (range_base),
      .o_range_count      (range_count),
      .o_range_tag        (range_tag),
      .i_range_ok         (range_ok),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .o_abort_valid      (abort_valid),
      .o_abort_slot_ctx   (abort_slot_ctx),
      .i_abort_busy       (abort_busy),
      .i_outcome_valid    (outcome_valid),
      .o_outcome_ready    (outcome_ready),
      .i_outcome          (outcome),
      .i_hist_report_valid(hist_report_valid),
      .i_hist_report_tag  (hist_report_tag),
      .i_hist_report      (hist_report),
      .o_stage_valid      (stage_valid),
      .i_stage_ready      (stage_ready),
      .o_stage            (stage),
      .i_handoff_valid    (handoff_valid),
      .i_handoff          (handoff),
      .i_direct_room      (direct_room),
      .o_uci_valid        (uci_valid),
      .i_uci_ready        (uci_ready),
      .o_uci              (uci),
      .o_count_decode     (count_decode),
      .o_count_shared     (count_shared),
      .o_count_late       (unused_count_late),
      .o_bad_desc         (bad_desc),
      .o_entries_used     (entries_used),
      .o_open_slots       (open_slots),
      .o_busy             (seq_busy),
      .o_time             (time_now)
  );

  // LLR buffer and gather
  rsl_llr_gather u_llr_gather (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (clear),
      .i_region_base    (region_base),
      .i_region_count   (region_count),
      .i_stream_tvalid  ({i_demod1_tvalid, i_demod0_tvalid}),
      .o_stream_tready  ({o_demod1_tready, o_demod0_tready}),
      .i_stream_tdata   ({i_demod1_tdata, i_demod0_tdata}),
      .i_stream_tuser   ({i_demod1_tuser, i_demod0_tuser}),
      .i_stream_tlast   ({i_demod1_tlast, i_demod0_tlast}),
      .o_drop           (drop),
      .i_claim_valid    (claim_valid),
      .i_claim_regions  (claim_regions),
      .i_claim_tag      (claim_tag),
      .i_release_valid  (release_valid),
      .i_release_regions(release_regions),
      .i_range_valid    (range_valid),
      .i_range_base     (range_base),
      .i_range_count    (range_count),
      .i_range_tag      (range_tag),
      .o_range_ok       (range_ok),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .i_abort_valid    (abort_valid),
      .i_abort_slot_ctx (abort_slot_ctx),
      .o_core_job_valid (core_job_valid),
      .i_core_job_ready (core_job_ready),
      .o_core_job       (core_job),
      .o_llr_valid      (llr_valid),
      .i_llr_ready      (llr_ready),
      .o_llr            (llr),
      .o_llr_last       (llr_last)
  );

  // Decoder core
  rsl_dec_core u_dec_core (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_job_valid        (core_job_valid),
      .o_job_ready        (core_job_ready),
      .i_job              (core_job),
      .i_llr_valid        (llr_valid),
      .o_llr_ready        (llr_ready),
      .i_llr              (llr),
      .i_llr_last         (llr_last),
      .i_abort_valid      (abort_valid),
      .i_abort_slot_ctx   (abort_slot_ctx),
      .o_abort_busy       (abort_busy),
      .o_outcome_valid    (outcome_valid),
      .i_outcome_ready    (outcome_ready),
      .o_outcome          (outcome),
      .o_frames_busy      (unused_frames_busy),
      .o_second_pass      (second_pass),
      .o_hist_valid       (hist_valid),
      .o_hist_report_valid(hist_report_valid),
      .o_hist_report_tag  (hist_report_tag),
      .o_hist_report      (hist_report)
  );

  // Result writer
  rsl_result_writer u_result_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_time          (time_now),
      .i_stage_valid   (stage_valid),
      .o_stage_ready   (stage_ready),
      .i_stage         (stage),
      .i_uci_done_valid(uci_done_valid),
      .o_uci_done_ready(uci_done_ready),
      .i_uci_done      (uci_done),
      .o_rec_valid     (rec_valid),
      .i_rec_ready     (rec_ready),
      .o_rec           (rec),
      .o_handoff_valid (handoff_valid),
      .o_handoff       (handoff),
      .o_direct_room   (direct_room)
  );

  // UCI encoder
  rsl_uci_enc u_uci_enc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_job_valid    (uci_valid),
      .o_job_ready    (uci_ready),
      .i_job          (uci),
      .o_pay_req_valid(pay_req_valid),
      .i_pay_req_ready(pay_req_ready),
      .o_pay_req_addr (pay_req_addr),
      .o_pay_req_beats(pay_req_beats),
      .i_pay_valid    (pay_valid),
      .o_pay_ready    (pay_ready),
      .i_pay_data     (pay_data),
      .i_pay_last     (pay_last),
      .i_pay_error    (pay_error),
      .o_uplink_tvalid(o_uplink_tvalid),
      .i_uplink_tready(i_uplink_tready),
      .o_uplink_tdata (o_uplink_tdata),
      .o_uplink_tuser (o_uplink_tuser),
      .o_uplink_tlast (o_uplink_tlast),
      .o_uplink_busy  (uplink_busy),
      .o_done_valid   (uci_done_valid),
      .i_done_ready   (uci_done_ready),
      .o_done         (uci_done)
  );

endmodule
