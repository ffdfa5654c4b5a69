// UCI encoder front end
//
// A job's payload fetch and CRC run beside the build of its frozen and
// parity-check sets. When both are done, the block c is placed on u one word a
// cycle, and the next job is taken as soon as the walk ends. The u vector then
// moves through the two halves of the polar transform and the sub-block
// interleaver, each stage holding its job until the next stage is free.
module rsl_uci_front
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

    // Encoded job to the back end
    output logic                      o_code_valid,
    input  logic                      i_code_ready,
    output uci_code_t                 o_code,
    output logic      [UCI_N_MAX-1:0] o_code_bits
);

  localparam int BEAT_LOG2 = $clog2(AXI_DATA_W);
  localparam int BEAT_INDEX_W = $clog2(UCI_PAY_BEATS_MAX);
  localparam int PRODUCT_W = UCI_E_W + 4;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_FETCH,
    ST_PLACE
  } state_e;

  state_e                                      state_r;
  state_e                                      state_nxt;
  logic                                        active_r;
  logic                                        job_take;
  logic                                        place_start;
  logic                                        place_done;

  // Job
  rsl_seq_pkg::uci_job_t                       job_r;
  logic                  [        UCI_K_W-1:0] job_k;
  logic                  [        UCI_K_W-1:0] k_r;
  logic                                        crc_long_r;
  logic                  [ UCI_PAY_BEAT_W-1:0] job_beats_r;

  // Payload fetch
  logic                                        req_valid_r;
  logic                  [ UCI_PAY_BEAT_W-1:0] beats_left_r;
  logic                  [   BEAT_INDEX_W-1:0] beat_index_r;
  logic                                        pay_take;
  logic                                        pay_error_r;
  logic                  [     AXI_DATA_W-1:0] beat_mask;
  logic                                        beat_valid_r;
  logic                                        beat_last_r;
  logic                  [   BEAT_INDEX_W-1:0] beat_slot_r;
  logic                  [     AXI_DATA_W-1:0] beat_data_r;

  // CRC
  logic                                        crc_short_valid;
  logic                  [UCI_CRC_SHORT_W-1:0] crc_short;
  logic                                        crc_long_valid;
  logic                  [ UCI_CRC_LONG_W-1:0] crc_long;
  logic                  [ UCI_CRC_LONG_W-1:0] crc_c;
  logic                                        crc_ready_r;

  // Code build
  logic                                        job_parity;
  logic                                        job_parity_weight;
  logic                                        frozen_busy;
  logic                                        frozen_done;
  logic                                        frozen_error;
  logic                  [        N_LOG_W-1:0] frozen_n_log2;
  logic                  [      UCI_N_MAX-1:0] frozen_mask;
  logic                  [      UCI_N_MAX-1:0] parity_mask;
  logic                                        built_r;
  select_mode_e                                mode_r;
  select_mode_e                                mode_nxt;

  // Placement and transform stages
  logic                  [      UCI_N_MAX-1:0] u;
  logic                                        u_full_r;
  uci_code_t                                   u_code_r;
  logic                                        half_valid_r;
  logic                                        half_load;
  uci_code_t                                   half_code_r;
  logic                                        out_valid_r;
  logic                                        out_load;
  uci_code_t                                   out_code_r;

  // Job intake, closed from the first reset edge until the cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_job_ready = active_r && (state_r == ST_IDLE) && !i_clear;
  assign job_take = i_job_valid && o_job_ready;
  assign job_k = i_job.a + ((i_job.a >= UCI_A_W'(UCI_CRC_LONG_A_MIN)) ?
      UCI_K_W'(UCI_CRC_LONG_W) : UCI_K_W'(UCI_CRC_SHORT_W));

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_r <= i_job;
      k_r <= job_k;
      crc_long_r <= (i_job.a >= UCI_A_W'(UCI_CRC_LONG_A_MIN));
      job_beats_r <= UCI_PAY_BEAT_W'(((UCI_A_W + 1)'(i_job.a) + (UCI_A_W + 1)'(AXI_DATA_W - 1)) >> BEAT_LOG2);
    end
  end

  // Control
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE:  if (job_take) state_nxt = ST_FETCH;
      ST_FETCH: if (place_start) state_nxt = ST_PLACE;
      ST_PLACE: if (place_done) state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  assign place_start = (state_r == ST_FETCH) && built_r && crc_ready_r && !u_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r     <= ST_IDLE;
      built_r     <= 1'b0;
      crc_ready_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (job_take) begin
        built_r     <= 1'b0;
        crc_ready_r <= 1'b0;
      end else begin
        if (frozen_done) built_r <= 1'b1;
        if (crc_long_valid) crc_ready_r <= 1'b1;
      end
    end
  end

  // Payload request and beats
  assign o_pay_req_valid = req_valid_r && !i_clear;
  assign o_pay_req_addr = job_r.address;
  assign o_pay_req_beats = job_beats_r;
  assign o_pay_ready = (beats_left_r != '0) && !i_clear;
  assign pay_take = i_pay_valid && o_pay_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      req_valid_r  <= 1'b0;
      beats_left_r <= '0;
      pay_error_r  <= 1'b0;
      beat_valid_r <= 1'b0;
    end else begin
      if (job_take) begin
        req_valid_r <= 1'b1;
        pay_error_r <= 1'b0;
      end else if (o_pay_req_valid && i_pay_req_ready) begin
        req_valid_r  <= 1'b0;
        beats_left_r <= job_beats_r;
      end else if (pay_take) begin
        beats_left_r <= beats_left_r - 1'b1;
        if (i_pay_error) pay_error_r <= 1'b1;
      end
      beat_valid_r <= pay_take;
    end
  end

  // Bits at and above A are cleared as the beat is registered
  always_comb begin
    if (beat_index_r < job_r.a[UCI_A_W-1:BEAT_LOG2]) begin
      beat_mask = '1;
    end else if (beat_index_r == job_r.a[UCI_A_W-1:BEAT_LOG2]) begin
      beat_mask = ~({AXI_DATA_W{1'b1}} << job_r.a[BEAT_LOG2-1:0]);
    end else begin
      beat_mask = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      beat_index_r <= '0;
    end else if (pay_take) begin
      beat_index_r <= beat_index_r + 1'b1;
    end
    if (pay_take) begin
      beat_last_r <= (beats_left_r == UCI_PAY_BEAT_W'(1));
      beat_slot_r <= beat_index_r;
      beat_data_r <= i_pay_data & beat_mask;
    end
  end

  // CRC6 and CRC11 both run, and the job's length picks one
  rsl_uci_crc #(
      .WIDTH (UCI_CRC_SHORT_W),
      .POLY  (rsl_polar_pkg::CRC6_POLY),
      .BEAT_W(AXI_DATA_W)
  ) u_crc_short (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cancel    (i_clear),
      .i_start     (job_take),
      .i_pad       (BEAT_LOG2'(~i_job.a[BEAT_LOG2-1:0] + 1'b1)),
      .i_beat_valid(beat_valid_r),
      .i_beat_data (beat_data_r),
      .i_beat_last (beat_last_r),
      .o_valid     (crc_short_valid),
      .o_crc       (crc_short)
  );

  rsl_uci_crc #(
      .WIDTH (UCI_CRC_LONG_W),
      .POLY  (rsl_polar_pkg::CRC11_POLY),
      .BEAT_W(AXI_DATA_W)
  ) u_crc_long (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cancel    (i_clear),
      .i_start     (job_take),
      .i_pad       (BEAT_LOG2'(~i_job.a[BEAT_LOG2-1:0] + 1'b1)),
      .i_beat_valid(beat_valid_r),
      .i_beat_data (beat_data_r),
      .i_beat_last (beat_last_r),
      .o_valid     (crc_long_valid),
      .o_crc       (crc_long)
  );

  // c(A + j) is the coefficient of x^(L-1-j)
  always_comb begin
    crc_c = '0;
    for (int j = 0; j < UCI_CRC_LONG_W; j++) begin
      if (crc_long_r) crc_c[j] = crc_long[UCI_CRC_LONG_W-1-j];
      else if (j < UCI_CRC_SHORT_W) crc_c[j] = crc_short[UCI_CRC_SHORT_W-1-j];
    end
  end

  // Frozen and parity-check sets
  assign job_parity = (job_k >= UCI_K_W'(UCI_PC_K_MIN)) && (job_k <= UCI_K_W'(UCI_PC_K_MAX));
  assign job_parity_weight = PRODUCT_W'(i_job.e) + PRODUCT_W'(UCI_PC_BITS) >
      PRODUCT_W'(UCI_PC_WM_LIMIT) + PRODUCT_W'(job_k);

  rsl_code_frozen #(
      .N_MAX_LOG2(UCI_N_LOG_MAX),
      .K_WIDTH   (UCI_K_W),
      .E_WIDTH   (UCI_E_W),
      .PC_BITS   (UCI_PC_BITS)
  ) u_frozen (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cancel       (i_clear),
      .i_start        (job_take),
      .i_k            (job_k),
      .i_e            (i_job.e),
      .i_parity       (job_parity),
      .i_parity_weight(job_parity_weight),
      .o_busy         (frozen_busy),
      .o_done         (frozen_done),
      .o_n_log2       (frozen_n_log2),
      .o_error        (frozen_error),
      .o_frozen       (frozen_mask),
      .o_parity       (parity_mask)
  );

  // Bit selection mode, settled long before the walk ends
  assign mode_nxt = select_mode(frozen_n_log2, k_r, job_r.e);

  always_ff @(posedge i_clk) begin
    mode_r <= mode_nxt;
  end

  // Placement of c on u
  rsl_uci_place #(
      .N_MAX_LOG2(UCI_N_LOG_MAX),
      .BEAT_W    (AXI_DATA_W),
      .CRC_MAX_W (UCI_CRC_LONG_W)
  ) u_place (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cancel    (i_clear),
      .i_c_clear   (job_take),
      .i_beat_valid(beat_valid_r),
      .i_beat_index(beat_slot_r),
      .i_beat_data (beat_data_r),
      .i_crc_valid (crc_long_valid),
      .i_crc       (crc_c),
      .i_a         (job_r.a),
      .i_start     (place_start),
      .i_n_log2    (frozen_n_log2),
      .i_k         (k_r),
      .i_frozen    (frozen_mask),
      .i_parity    (parity_mask),
      .o_done      (place_done),
      .o_u         (u)
  );

  // Transform stages, each holding its job until the next one is free
  assign out_load  = half_valid_r && (!out_valid_r || i_code_ready);
  assign half_load = u_full_r && (!half_valid_r || out_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      u_full_r     <= 1'b0;
      half_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      u_full_r     <= place_done || (u_full_r && !half_load);
      half_valid_r <= half_load || (half_valid_r && !out_load);
      out_valid_r  <= out_load || (out_valid_r && !i_code_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_done) begin
      u_code_r.tag        <= job_r.tag;
      u_code_r.ring_index <= job_r.ring_index;
      u_code_r.admit_time <= job_r.admit_time;
      u_code_r.e          <= job_r.e;
      u_code_r.n_log2     <= frozen_n_log2;
      u_code_r.mode       <= mode_r;
      u_code_r.error      <= pay_error_r || frozen_error;
    end
    if (half_load) half_code_r <= u_code_r;
    if (out_load) out_code_r <= half_code_r;
  end

  rsl_uci_transform #(
      .N_MAX_LOG2(UCI_N_LOG_MAX)
  ) u_transform (
      .i_clk        (i_clk),
      .i_first_load (half_load),
      .i_u          (u),
      .i_second_load(out_load),
      .i_n_log2     (half_code_r.n_log2),
      .o_y          (o_code_bits)
  );

  assign o_code_valid = out_valid_r && !i_clear;
  assign o_code       = out_code_r;

  // Assertions
`ifndef SYNTHESIS
  // A reset of one edge is seen released by the disable, so these checks
  // start only in a cycle sampled out of reset
  a_pay_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_pay_req_valid && !i_pay_req_ready |=> o_pay_req_valid && $stable(
      {o_pay_req_addr, o_pay_req_beats}
  ))
  else $error("rsl_uci_front: payload request changed while waiting");

  a_code_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_code_valid && !i_code_ready |=> o_code_valid && $stable(
      {o_code, o_code_bits}
  ))
  else $error("rsl_uci_front: code changed while waiting");

  a_beat_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_pay_valid |-> beats_left_r != '0)
  else $error("rsl_uci_front: payload beat with no request outstanding");

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      pay_take |-> i_pay_last == (beats_left_r == UCI_PAY_BEAT_W'(1)))
  else $error("rsl_uci_front: payload last flag at the wrong beat");

  a_beats_before_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      place_start |-> !req_valid_r && beats_left_r == '0 && !beat_valid_r)
  else $error("rsl_uci_front: placement started before every beat arrived");

  a_build_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) job_take |-> !frozen_busy)
  else $error("rsl_uci_front: job taken while the last build runs");

  a_crc_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      crc_short_valid == crc_long_valid)
  else $error("rsl_uci_front: the two CRCs finished apart");

  a_u_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) place_done |-> !u_full_r)
  else $error("rsl_uci_front: u written over a waiting job");

  a_job_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_pay_req_valid |-> o_pay_req_beats inside {[1 : UCI_PAY_BEATS_MAX]})
  else $error("rsl_uci_front: payload request of %0d beats", o_pay_req_beats);
`endif

endmodule
