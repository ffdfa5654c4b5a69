// Host interface
//
// We hold the APB registers, read the job ring, write the result ring and
// fetch UCI payloads, all over one AXI4 master. Reads of the job ring and the
// payload share the AR channel through a one-entry output register, and read
// data is steered by RID. A soft reset raises clear toward the units, waits
// until no AXI response and no uplink packet is pending, then clears the
// indices, halts, status and counters.
module rsl_host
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
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // AXI4 master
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
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [   AXI_LEN_W-1:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic [             3:0] o_axi_arcache,
    output logic [             2:0] o_axi_arprot,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready,

    // Sequencer
    output logic                    o_desc_valid,
    input  logic                    i_desc_ready,
    output logic [      DESC_W-1:0] o_desc,
    output logic [RING_INDEX_W-1:0] o_desc_index,
    output logic                    o_job_halted,
    output logic                    o_early_term,
    output logic                    o_fast_nodes,
    output logic                    o_adaptive_list,
    output logic                    o_clear,
    input  logic                    i_seq_busy,
    input  logic [       ENTRY_W:0] i_table_used,
    input  logic [             1:0] i_open_slots,
    input  logic                    i_bad_desc,
    input  logic                    i_decode_start,
    input  logic                    i_decode_shared,

    // Decoder core
    input logic i_second_pass,
    input logic [HIST_ENTRIES-1:0] i_hist_valid,

    // Region registers
    output logic [REGIONS-1:0][UNIT_W-1:0] o_region_base,
    output logic [REGIONS-1:0][UNIT_W-1:0] o_region_count,

    // Result writer
    input  logic              i_rec_valid,
    output logic              o_rec_ready,
    input  logic [DESC_W-1:0] i_rec,

    // LLR gather
    input logic [1:0] i_drop,

    // UCI encoder
    input  logic                  i_pay_req_valid,
    output logic                  o_pay_req_ready,
    input  logic [AXI_ADDR_W-1:0] i_pay_req_addr,
    input  logic [           3:0] i_pay_req_beats,
    output logic                  o_pay_valid,
    input  logic                  i_pay_ready,
    output logic [AXI_DATA_W-1:0] o_pay_data,
    output logic                  o_pay_last,
    output logic                  o_pay_error,
    input  logic                  i_uplink_busy,

    output logic o_irq
);

  localparam logic [2:0] AXI_SIZE_16 = 3'b100;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int BEAT_COUNT_W = 4;

  typedef enum logic [1:0] {
    RESET_IDLE,
    RESET_START,
    RESET_DRAIN,
    RESET_FINISH
  } reset_state_e;

  logic                            active_r;
  reset_state_e                    reset_state_r;
  reset_state_e                    reset_state_nxt;
  logic                            clear;
  logic                            clear_done;

  logic                            enable;
  logic                            soft_reset_start;
  logic         [  AXI_ADDR_W-1:0] job_base;
  logic         [RING_INDEX_W-1:0] job_size;
  logic         [RING_INDEX_W-1:0] job_prod;
  logic         [RING_INDEX_W-1:0] job_cons;
  logic         [  AXI_ADDR_W-1:0] res_base;
  logic         [RING_INDEX_W-1:0] res_size;
  logic         [RING_INDEX_W-1:0] res_prod;
  logic         [RING_INDEX_W-1:0] res_cons;
  logic                            job_halted;
  logic                            job_error;
  logic                            job_idle;
  logic                            res_halted;
  logic                            res_error;
  logic                            res_idle;
  logic                            written;
  rec_kind_e                       written_kind;
  status_e                         written_status;
  logic         [    IRQ_BITS-1:0] irq_set;
  logic         [    ERR_BITS-1:0] err_set;

  logic                            job_ar_valid;
  logic                            job_ar_ready;
  logic         [  AXI_ADDR_W-1:0] job_ar_addr;
  logic         [   AXI_LEN_W-1:0] job_ar_len;

  logic                            ar_valid_r;
  logic         [    AXI_ID_W-1:0] ar_id_r;
  logic         [  AXI_ADDR_W-1:0] ar_addr_r;
  logic         [   AXI_LEN_W-1:0] ar_len_r;
  logic                            ar_free;

  logic                            pay_active_r;
  logic         [  AXI_ADDR_W-1:0] pay_addr_r;
  logic         [BEAT_COUNT_W-1:0] pay_left_r;
  logic         [BEAT_COUNT_W-1:0] pay_return_r;
  logic         [             1:0] pay_outstanding_r;
  logic         [   PAGE_BEAT_W:0] pay_page_beats;
  logic         [BEAT_COUNT_W-1:0] pay_burst;
  logic                            pay_ar_valid;
  logic                            pay_ar_fire;
  logic                            pay_req_fire;

  logic                            r_job;
  logic                            r_pay;
  logic                            r_fire;
  logic                            r_error;
  logic                            pay_beat;
  logic                            b_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Soft reset sequence
  always_comb begin
    reset_state_nxt = reset_state_r;
    unique case (reset_state_r)
      RESET_IDLE: begin
        if (soft_reset_start) reset_state_nxt = RESET_START;
      end
      // The units take the clear a cycle after us, so their busy and idle
      // flags count only from the next cycle
      RESET_START: reset_state_nxt = RESET_DRAIN;
      RESET_DRAIN: begin
        if (job_idle && res_idle && !ar_valid_r && (pay_outstanding_r == '0) && !i_uplink_busy) begin
          reset_state_nxt = RESET_FINISH;
        end
      end
      RESET_FINISH: reset_state_nxt = RESET_IDLE;
      default: reset_state_nxt = RESET_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_state_r <= RESET_IDLE;
    end else begin
      reset_state_r <= reset_state_nxt;
    end
  end

  assign clear                     = (reset_state_r != RESET_IDLE);
  assign clear_done                = (reset_state_r == RESET_FINISH);

  // Registers
  assign irq_set[IRQ_RESULT]       = written && (written_kind == REC_RESULT);
  assign irq_set[IRQ_SLOT_DONE]    = written && (written_kind == REC_SLOT_DONE);
  assign irq_set[IRQ_ERROR]        = 1'b0;
  assign irq_set[IRQ_UCI_DONE]     = written && (written_kind == REC_UCI_DONE);

  assign err_set[ERR_JOB_AXI]      = job_error;
  assign err_set[ERR_RES_AXI]      = res_error;
  assign err_set[ERR_PAYLOAD_AXI]  = r_pay && r_error;
  assign err_set[ERR_STREAM0_DROP] = i_drop[0];
  assign err_set[ERR_STREAM1_DROP] = i_drop[1];
  assign err_set[ERR_BAD_DESC]     = i_bad_desc;

  rsl_host_regs u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pready(o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_enable(enable),
      .o_early_term(o_early_term),
      .o_fast_nodes(o_fast_nodes),
      .o_adaptive_list(o_adaptive_list),
      .o_soft_reset_start(soft_reset_start),
      .i_soft_reset_busy(clear),
      .i_soft_reset_done(clear_done),
      .o_job_base(job_base),
      .o_job_size(job_size),
      .o_job_prod(job_prod),
      .i_job_cons(job_cons),
      .o_res_base(res_base),
      .o_res_size(res_size),
      .i_res_prod(res_prod),
      .o_res_cons(res_cons),
      .o_region_base(o_region_base),
      .o_region_count(o_region_count),
      .i_busy(i_seq_busy || o_desc_valid || !job_idle || !res_idle || pay_active_r),
      .i_job_halted(job_halted),
      .i_res_halted(res_halted),
      .i_table_used(i_table_used),
      .i_open_slots(i_open_slots),
      .i_irq_set(irq_set),
      .i_err_set(err_set),
      .i_cnt_decode(i_decode_start),
      .i_cnt_shared(i_decode_shared),
      .i_cnt_late(written && (written_kind == REC_RESULT) && (written_status == STATUS_LATE)),
      .i_cnt_second(i_second_pass),
      .i_hist_valid(i_hist_valid),
      .i_cnt_dropped(i_drop),
      .o_irq(o_irq)
  );

  // Job ring
  rsl_host_job_reader u_job_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_clear_done(clear_done),
      .i_enable    (enable),
      .i_base      (job_base),
      .i_size      (job_size),
      .i_prod      (job_prod),
      .o_ar_valid  (job_ar_valid),
      .i_ar_ready  (job_ar_ready),
      .o_ar_addr   (job_ar_addr),
      .o_ar_len    (job_ar_len),
      .i_r_valid   (r_fire && r_job),
      .i_r_data    (i_axi_rdata),
      .i_r_resp    (i_axi_rresp),
      .i_r_last    (i_axi_rlast),
      .o_desc_valid(o_desc_valid),
      .i_desc_ready(i_desc_ready),
      .o_desc      (o_desc),
      .o_desc_index(o_desc_index),
      .o_cons      (job_cons),
      .o_halted    (job_halted),
      .o_error     (job_error),
      .o_idle      (job_idle)
  );

  assign o_job_halted = job_halted && !o_desc_valid;

  // Result ring
  assign b_valid = i_axi_bvalid && active_r;

  rsl_host_res_writer u_res_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_clear_done    (clear_done),
      .i_base          (res_base),
      .i_size          (res_size),
      .i_cons          (res_cons),
      .i_rec_valid     (i_rec_valid),
      .o_rec_ready     (o_rec_ready),
      .i_rec           (i_rec),
      .o_aw_valid      (o_axi_awvalid),
      .i_aw_ready      (i_axi_awready),
      .o_aw_addr       (o_axi_awaddr),
      .o_w_valid       (o_axi_wvalid),
      .i_w_ready       (i_axi_wready),
      .o_w_data        (o_axi_wdata),
      .o_w_last        (o_axi_wlast),
      .i_b_valid       (b_valid),
      .i_b_resp        (i_axi_bresp),
      .o_written       (written),
      .o_written_kind  (written_kind),
      .o_written_status(written_status),
      .o_prod          (res_prod),
      .o_halted        (res_halted),
      .o_error         (res_error),
      .o_idle          (res_idle)
  );

  assign o_axi_awid = AXI_ID_RESULT;
  assign o_axi_awlen = AXI_LEN_W'(1);
  assign o_axi_awsize = AXI_SIZE_16;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = '0;
  assign o_axi_wstrb = '1;
  assign o_axi_bready = active_r;

  // UCI payload, split where it would cross a 4 KB page
  assign pay_req_fire = i_pay_req_valid && o_pay_req_ready;
  assign o_pay_req_ready = active_r && !pay_active_r && !clear;
  assign pay_page_beats = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - (PAGE_BEAT_W + 1)'(pay_addr_r[11:$clog2(
      BEAT_BYTES
  )]);
  assign pay_burst = ((PAGE_BEAT_W + 1)'(pay_left_r) > pay_page_beats) ?
      BEAT_COUNT_W'(pay_page_beats) : pay_left_r;
  assign pay_ar_valid = (pay_left_r != '0) && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_done) begin
      pay_active_r      <= 1'b0;
      pay_left_r        <= '0;
      pay_return_r      <= '0;
      pay_outstanding_r <= '0;
    end else begin
      if (pay_req_fire) begin
        pay_active_r <= (i_pay_req_beats != '0);
        pay_left_r   <= i_pay_req_beats;
        pay_return_r <= i_pay_req_beats;
      end else if (pay_ar_fire) begin
        pay_left_r <= pay_left_r - pay_burst;
      end

      if (pay_beat) begin
        pay_return_r <= pay_return_r - 1'b1;
        if (pay_return_r == BEAT_COUNT_W'(1)) begin
          pay_active_r <= 1'b0;
        end
      end

      case ({
        pay_ar_fire, pay_beat && i_axi_rlast
      })
        2'b10:   pay_outstanding_r <= pay_outstanding_r + 1'b1;
        2'b01:   pay_outstanding_r <= pay_outstanding_r - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (pay_req_fire) begin
      pay_addr_r <= {i_pay_req_addr[AXI_ADDR_W-1:$clog2(BEAT_BYTES)], 4'd0};
    end else if (pay_ar_fire) begin
      pay_addr_r <= pay_addr_r + (AXI_ADDR_W'(pay_burst) << $clog2(BEAT_BYTES));
    end
  end

  // AR channel, payload first
  assign ar_free = !ar_valid_r || i_axi_arready;
  assign pay_ar_fire = pay_ar_valid && ar_free;
  assign job_ar_ready = ar_free && !pay_ar_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_free) begin
      ar_valid_r <= pay_ar_valid || job_ar_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_free) begin
      if (pay_ar_valid) begin
        ar_id_r   <= AXI_ID_PAYLOAD;
        ar_addr_r <= pay_addr_r;
        ar_len_r  <= AXI_LEN_W'(pay_burst - 1'b1);
      end else begin
        ar_id_r   <= AXI_ID_JOB;
        ar_addr_r <= job_ar_addr;
        ar_len_r  <= job_ar_len;
      end
    end
  end

  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_arid    = ar_id_r;
  assign o_axi_araddr  = ar_addr_r;
  assign o_axi_arlen   = ar_len_r;
  assign o_axi_arsize  = AXI_SIZE_16;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot  = '0;

  // Read data by ID; payload beats are thrown away during a soft reset
  assign r_job = (i_axi_rid == AXI_ID_JOB);
  assign r_pay = (i_axi_rid == AXI_ID_PAYLOAD);
  assign o_axi_rready = active_r && (!r_pay || clear || i_pay_ready);
  assign r_fire = i_axi_rvalid && o_axi_rready;
  assign r_error = r_fire && (i_axi_rresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});
  assign pay_beat = r_fire && r_pay;

  assign o_pay_valid = i_axi_rvalid && active_r && r_pay && !clear;
  assign o_pay_data  = i_axi_rdata;
  assign o_pay_last  = (pay_return_r == BEAT_COUNT_W'(1));
  assign o_pay_error = i_axi_rresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};

  assign o_clear = clear;

  // Assertions
`ifndef SYNTHESIS
  a_no_ar_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid)
  else $error("rsl_host: AXI request in the cycle after reset");

  // A reset of one edge is seen released by the disable, so these checks
  // start only in a cycle sampled out of reset
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_arvalid && !i_axi_arready |=>
      o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst, o_axi_arcache, o_axi_arprot}
  ))
  else $error("rsl_host: AR changed while waiting");

  a_ar_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> {1'b0, o_axi_araddr[11:0]} +
      ((13'(o_axi_arlen) + 13'd1) << $clog2(
      BEAT_BYTES
  )) <= 13'd4096)
  else $error("rsl_host: read burst crosses a 4 KB page");

  a_payload_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pay_beat |-> pay_return_r != '0)
  else $error("rsl_host: payload beat with none expected");

  a_bid_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> i_axi_bid == AXI_ID_RESULT)
  else $error("rsl_host: write response with an unknown ID");

  a_payload_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pay_req_valid |-> i_pay_req_addr[$clog2(
      BEAT_BYTES
  )-1:0] == '0)
  else $error("rsl_host: payload address not 16-byte aligned");

  a_known_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> !$isunknown(
      {i_axi_rid, i_axi_rresp, i_axi_rlast}
  ))
  else $error("rsl_host: unknown read response control");

  a_pay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      i_rst_n && o_pay_valid && !i_pay_ready |=> o_pay_valid && $stable(
      {o_pay_data, o_pay_last, o_pay_error}
  ))
  else $error("rsl_host: payload beat changed while waiting");
`endif

endmodule
