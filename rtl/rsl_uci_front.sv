// UCI encoder front end
//
// A job's payload fetch and CRC run beside the build of its frozen and
// parity-check sets. When both are done, the block c is placed on u one word a
// cycle, and the next job is taken as soon as the walk ends. The u vector then
// moves through the two halves of the polar transform and the sub-block
// interleaver, each stage holding its job until the next stage is free. A
// two-segment job runs the fetch, CRC and placement once per segment on one
// build, and its segment 0 code is held back until segment 1's read is over.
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
  localparam int BEAT_BYTES_LOG2 = $clog2(AXI_DATA_W / 8);
  localparam int WORDS = UCI_N_MAX / AXI_DATA_W;
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int SPAN_W = $clog2(UCI_N_MAX);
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
  logic                                        job_two_segments;
  logic                  [         SPAN_W-1:0] job_split;
  logic                  [        UCI_K_W-1:0] job_k_single;
  logic                  [        UCI_K_W-1:0] job_k;
  logic                  [        UCI_E_W-1:0] job_e;
  logic                  [         SPAN_W-1:0] job_end;
  logic                  [        UCI_K_W-1:0] k_r;
  logic                  [        UCI_E_W-1:0] e_r;
  logic                  [         SPAN_W-1:0] c_length_r;
  logic                                        crc_long_r;
  logic                                        two_segments_r;
  logic                                        segment_r;
  logic                                        segment_start_r;
  logic                                        pay_error_r;

  // Segment 1, from the job register
  logic                  [         SPAN_W-1:0] split;
  logic                  [         SPAN_W-1:0] second_end;
  logic                  [     AXI_ADDR_W-1:0] second_addr;

  // Payload fetch
  logic                                        fetch_start;
  logic                  [     AXI_ADDR_W-1:0] fetch_addr;
  logic                  [ UCI_PAY_BEAT_W-1:0] fetch_beats;
  logic                  [      BEAT_LOG2-1:0] fetch_first;
  logic                  [         SPAN_W-1:0] fetch_end;
  logic                                        fetch_filler;
  logic                                        beat_valid;
  logic                                        beat_last;
  logic                  [     AXI_DATA_W-1:0] beat_data;
  logic                  [      BEAT_LOG2-1:0] beat_pad;
  logic                                        beat_error;
  logic                                        word_valid;
  logic                  [   WORD_INDEX_W-1:0] word_index;
  logic                  [     AXI_DATA_W-1:0] word;
  logic                                        fetch_busy;
  logic                                        read_done;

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
  logic                                        release_code;
  logic                                        drop_code;
  logic                                        code_take;
  logic                  [      UCI_N_MAX-1:0] u;
  logic                                        u_full_r;
  logic                                        u_held_r;
  uci_code_t                                   u_code_r;
  logic                                        half_valid_r;
  logic                                        half_held_r;
  logic                                        half_load;
  uci_code_t                                   half_code_r;
  logic                                        out_valid_r;
  logic                                        out_held_r;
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

  // Segments. A' / 2 is s + F, and segment 0 ends at s with the filler ahead.
  assign job_two_segments = (i_job.a >= UCI_A_W'(UCI_SEGMENT_A_ALWAYS)) ||
      ((i_job.a >= UCI_A_W'(UCI_SEGMENT_A)) && (i_job.e >= UCI_JOB_E_W'(UCI_SEGMENT_E)));
  assign job_split = i_job.a[UCI_A_W-1:1];
  assign job_k_single = UCI_K_W'(i_job.a) + ((i_job.a >= UCI_A_W'(UCI_CRC_LONG_A_MIN)) ?
      UCI_K_W'(UCI_CRC_LONG_W) : UCI_K_W'(UCI_CRC_SHORT_W));

  always_comb begin
    if (job_two_segments) begin
      job_k   = UCI_K_W'(job_split) + UCI_K_W'(i_job.a[0]) + UCI_K_W'(UCI_CRC_LONG_W);
      job_e   = i_job.e[UCI_JOB_E_W-1:1];
      job_end = job_split;
    end else begin
      job_k   = job_k_single;
      job_e   = UCI_E_W'(i_job.e);
      job_end = SPAN_W'(i_job.a);
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_r <= i_job;
      k_r <= job_k;
      e_r <= job_e;
      c_length_r <= job_two_segments ? job_split + SPAN_W'(i_job.a[0]) : SPAN_W'(i_job.a);
      crc_long_r <= (i_job.a >= UCI_A_W'(UCI_CRC_LONG_A_MIN));
      two_segments_r <= job_two_segments;
    end
  end

  // Segment 1 reads from beat floor(s / 128) up to the payload's last beat
  assign split = job_r.a[UCI_A_W-1:1];
  assign second_end = SPAN_W'(job_r.a - {split[SPAN_W-1:BEAT_LOG2], BEAT_LOG2'(0)});
  assign second_addr = job_r.address + AXI_ADDR_W'({split[SPAN_W-1:BEAT_LOG2], BEAT_BYTES_LOG2'(0)});

  // Control
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE:  if (job_take) state_nxt = ST_FETCH;
      ST_FETCH: if (place_start) state_nxt = ST_PLACE;
      ST_PLACE: if (place_done) state_nxt = (two_segments_r && !segment_r) ? ST_FETCH : ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  assign place_start = (state_r == ST_FETCH) && built_r && crc_ready_r && !u_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r         <= ST_IDLE;
      segment_r       <= 1'b0;
      segment_start_r <= 1'b0;
      built_r         <= 1'b0;
      crc_ready_r     <= 1'b0;
      pay_error_r     <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      segment_start_r <= fetch_start;
      if (job_take) begin
        segment_r <= 1'b0;
      end else if (fetch_start) begin
        segment_r <= 1'b1;
      end
      if (job_take) begin
        built_r     <= 1'b0;
        crc_ready_r <= 1'b0;
        pay_error_r <= 1'b0;
      end else begin
        if (frozen_done) built_r <= 1'b1;
        if (fetch_start) crc_ready_r <= 1'b0;
        else if (crc_long_valid) crc_ready_r <= 1'b1;
        if (beat_error) pay_error_r <= 1'b1;
      end
    end
  end

  // Payload reads, segment 0 (or the only one) with the job and segment 1 as
  // soon as segment 0 is placed
  always_comb begin
    if (job_take) begin
      fetch_addr   = i_job.address;
      fetch_first  = '0;
      fetch_end    = job_end;
      fetch_filler = job_two_segments && i_job.a[0];
    end else begin
      fetch_addr   = second_addr;
      fetch_first  = split[BEAT_LOG2-1:0];
      fetch_end    = second_end;
      fetch_filler = 1'b0;
    end
    fetch_beats = UCI_PAY_BEAT_W'(((SPAN_W + 1)'(fetch_end) + (SPAN_W + 1)'(AXI_DATA_W - 1)) >>
        BEAT_LOG2);
  end

  assign fetch_start = job_take || (place_done && two_segments_r && !segment_r);

  rsl_uci_fetch u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_start        (fetch_start),
      .i_addr         (fetch_addr),
      .i_beats        (fetch_beats),
      .i_first        (fetch_first),
      .i_end          (fetch_end),
      .i_filler       (fetch_filler),
      .o_pay_req_valid(o_pay_req_valid),
      .i_pay_req_ready(i_pay_req_ready),
      .o_pay_req_addr (o_pay_req_addr),
      .o_pay_req_beats(o_pay_req_beats),
      .i_pay_valid    (i_pay_valid),
      .o_pay_ready    (o_pay_ready),
      .i_pay_data     (i_pay_data),
      .i_pay_last     (i_pay_last),
      .i_pay_error    (i_pay_error),
      .o_beat_valid   (beat_valid),
      .o_beat_last    (beat_last),
      .o_beat_data    (beat_data),
      .o_pad          (beat_pad),
      .o_error        (beat_error),
      .o_word_valid   (word_valid),
      .o_word_index   (word_index),
      .o_word         (word),
      .o_busy         (fetch_busy)
  );

  assign read_done = beat_valid && beat_last;

  // CRC6 and CRC11 both run, and the job's length picks one
  rsl_uci_crc #(
      .WIDTH (UCI_CRC_SHORT_W),
      .POLY  (rsl_polar_pkg::CRC6_POLY),
      .BEAT_W(AXI_DATA_W)
  ) u_crc_short (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cancel    (i_clear),
      .i_start     (segment_start_r),
      .i_pad       (beat_pad),
      .i_beat_valid(beat_valid),
      .i_beat_data (beat_data),
      .i_beat_last (beat_last),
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
      .i_start     (segment_start_r),
      .i_pad       (beat_pad),
      .i_beat_valid(beat_valid),
      .i_beat_data (beat_data),
      .i_beat_last (beat_last),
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

  // Frozen and parity-check sets, once per job
  assign job_parity = !job_two_segments && (job_k_single >= UCI_K_W'(UCI_PC_K_MIN)) &&
      (job_k_single <= UCI_K_W'(UCI_PC_K_MAX));
  assign job_parity_weight = PRODUCT_W'(i_job.e) + PRODUCT_W'(UCI_PC_BITS) >
      PRODUCT_W'(UCI_PC_WM_LIMIT) + PRODUCT_W'(job_k_single);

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
      .i_e            (job_e),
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
  assign mode_nxt = select_mode(frozen_n_log2, UCI_A_W'(k_r), e_r);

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
      .i_c_clear   (segment_start_r),
      .i_beat_valid(word_valid),
      .i_beat_index(word_index),
      .i_beat_data (word),
      .i_crc_valid (crc_long_valid),
      .i_crc       (crc_c),
      .i_a         (c_length_r),
      .i_start     (place_start),
      .i_n_log2    (frozen_n_log2),
      .i_k         (k_r),
      .i_frozen    (frozen_mask),
      .i_parity    (parity_mask),
      .o_done      (place_done),
      .o_u         (u)
  );

  // Segment 0 waits, wherever it is, until segment 1's read is over, and then
  // takes that read's error. Segment 1 of an error job is dropped here.
  assign release_code = read_done && segment_r;
  assign drop_code = segment_r && (pay_error_r || frozen_error);

  // Transform stages, each holding its job until the next one is free
  assign code_take = out_valid_r && !out_held_r && i_code_ready;
  assign out_load = half_valid_r && (!out_valid_r || code_take);
  assign half_load = u_full_r && (!half_valid_r || out_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      u_full_r     <= 1'b0;
      u_held_r     <= 1'b0;
      half_valid_r <= 1'b0;
      half_held_r  <= 1'b0;
      out_valid_r  <= 1'b0;
      out_held_r   <= 1'b0;
    end else begin
      u_full_r     <= (place_done && !drop_code) || (u_full_r && !half_load);
      half_valid_r <= half_load || (half_valid_r && !out_load);
      out_valid_r  <= out_load || (out_valid_r && !code_take);
      if (place_done) u_held_r <= two_segments_r && !segment_r;
      else u_held_r <= u_held_r && !release_code;
      if (half_load) half_held_r <= u_held_r && !release_code;
      else half_held_r <= half_held_r && !release_code;
      if (out_load) out_held_r <= half_held_r && !release_code;
      else out_held_r <= out_held_r && !release_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_done) begin
      u_code_r.tag          <= job_r.tag;
      u_code_r.ring_index   <= job_r.ring_index;
      u_code_r.admit_time   <= job_r.admit_time;
      u_code_r.e            <= e_r;
      u_code_r.n_log2       <= frozen_n_log2;
      u_code_r.mode         <= mode_r;
      u_code_r.two_segments <= two_segments_r;
      u_code_r.segment      <= segment_r;
      u_code_r.e_odd        <= two_segments_r && job_r.e[0];
      u_code_r.error        <= pay_error_r || frozen_error;
    end else if (release_code && u_held_r) begin
      u_code_r.error <= u_code_r.error || pay_error_r;
    end
    if (half_load) begin
      half_code_r       <= u_code_r;
      half_code_r.error <= u_code_r.error || (release_code && u_held_r && pay_error_r);
    end else if (release_code && half_held_r) begin
      half_code_r.error <= half_code_r.error || pay_error_r;
    end
    if (out_load) begin
      out_code_r       <= half_code_r;
      out_code_r.error <= half_code_r.error || (release_code && half_held_r && pay_error_r);
    end else if (release_code && out_held_r) begin
      out_code_r.error <= out_code_r.error || pay_error_r;
    end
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

  assign o_code_valid = out_valid_r && !out_held_r && !i_clear;
  assign o_code       = out_code_r;

  // Assertions
`ifndef SYNTHESIS
  logic      pair_open_r;
  uci_code_t pair_code_r;
  uci_code_t pair_expected;
  logic      second_read_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pair_open_r <= 1'b0;
    end else if (o_code_valid && i_code_ready) begin
      pair_open_r <= o_code.two_segments && !o_code.segment && !o_code.error;
      pair_code_r <= o_code;
    end
  end

  always_comb begin
    pair_expected = pair_code_r;
    pair_expected.segment = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (job_take) second_read_done_r <= 1'b0;
    else if (release_code) second_read_done_r <= 1'b1;
  end

  // A reset of one edge is seen released by the disable, so these checks
  // start only in a cycle sampled out of reset
  a_code_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_code_valid && !i_code_ready |=> o_code_valid && $stable(
      {o_code, o_code_bits}
  ))
  else $error("rsl_uci_front: code changed while waiting");

  a_beats_before_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) place_start |-> !fetch_busy)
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

  a_job_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      job_take |-> 32'(i_job.a) inside {[UCI_A_MIN : UCI_A_MAX]} && job_e <= UCI_E_W'(UCI_E_MAX) &&
      (job_two_segments ? !job_parity && job_k >= UCI_K_W'(191) && job_k <= UCI_K_W'(864) :
      32'(i_job.e) <= UCI_E_MAX))
  else
    $error(
        "rsl_uci_front: job of A = %0d, E = %0d outside the encoder's range",
        $sampled(
            i_job.a
        ),
        $sampled(
            i_job.e
        )
    );

  a_one_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(
      {u_full_r && u_held_r, half_valid_r && half_held_r, out_valid_r && out_held_r}
  ))
  else $error("rsl_uci_front: more than one segment 0 held back");

  a_segment0_after_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_code_valid && o_code.two_segments && !o_code.segment && state_r != ST_IDLE &&
      o_code.ring_index == job_r.ring_index && o_code.tag == job_r.tag |-> second_read_done_r)
  else $error("rsl_uci_front: segment 0 offered before segment 1's read ended");

  a_segment1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_code_valid && o_code.segment |-> pair_open_r)
  else $error("rsl_uci_front: segment 1 offered without its segment 0");

  a_pair_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_code_valid && pair_open_r |-> o_code == pair_expected)
  else $error("rsl_uci_front: code after segment 0 is not its segment 1");

  a_error_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_code_valid && o_code.error |-> !o_code.segment)
  else $error("rsl_uci_front: error code offered for segment 1");

  a_one_segment_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_code_valid && !o_code.two_segments |-> !o_code.segment && !o_code.e_odd)
  else $error("rsl_uci_front: segment fields set on a one-segment code");
`endif

endmodule
