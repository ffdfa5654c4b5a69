// Per-path CRC check, alive masks, early-termination flags and the winner of a decode.
//
// Every frame keeps, for each of its paths, the CRC24C accumulator of the
// payload bits decided so far, one alive bit per RNTI slot and the payload
// itself. An information bit first copies each new path from its parent, as
// the sorter chose, and then applies the bit: a payload bit adds its generator
// row, and a CRC bit clears the alive bit of every slot whose expected value it
// contradicts. At the end we pick one winner, the smallest metric among the
// paths alive for any slot.
module rsl_crc_et
  import rsl_pkg::A_MAX, rsl_pkg::A_W, rsl_pkg::CRC_ROWS, rsl_pkg::CRC_W, rsl_pkg::FRAMES;
  import rsl_pkg::FRAME_W, rsl_pkg::K_W, rsl_pkg::PM_W, rsl_pkg::RNTI_SLOTS, rsl_pkg::RNTI_W;
  import rsl_pkg::dec_kind_e, rsl_pkg::DEC_PBCH;
  import rsl_polar_pkg::CRC24C_ROW;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    localparam int PATH_W = $clog2(LIST_SIZE)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Drop a frame's work in flight
    input logic               i_abort,
    input logic [FRAME_W-1:0] i_abort_frame,

    // Frame set-up
    input logic                                   i_start,
    input logic      [   FRAME_W-1:0]             i_start_frame,
    input logic      [       A_W-1:0]             i_a,
    input dec_kind_e                              i_kind,
    input logic      [     CRC_W-1:0]             i_crc_init,
    input logic      [RNTI_SLOTS-1:0][RNTI_W-1:0] i_rnti,
    input logic      [RNTI_SLOTS-1:0]             i_rnti_valid,

    // One information bit, with the survivor map of its sort
    input logic                             i_bit_valid,
    input logic [  FRAME_W-1:0]             i_bit_frame,
    input logic [LIST_SIZE-1:0][PATH_W-1:0] i_parent,
    input logic [LIST_SIZE-1:0]             i_bit,
    input logic [LIST_SIZE-1:0]             i_active,
    input logic [      K_W-1:0]             i_index,

    output logic [FRAMES-1:0][LIST_SIZE-1:0] o_alive_any,

    // Winner
    input  logic                            i_final_valid,
    input  logic [   FRAME_W-1:0]           i_final_frame,
    input  logic [ LIST_SIZE-1:0][PM_W-1:0] i_final_metric,
    input  logic [ LIST_SIZE-1:0]           i_final_active,
    output logic                            o_final_valid,
    output logic [   FRAME_W-1:0]           o_final_frame,
    output logic [RNTI_SLOTS-1:0]           o_final_ok_mask,
    output logic [      PM_W-1:0]           o_final_metric,
    output logic [     A_MAX-1:0]           o_final_payload,
    output logic                            o_final_winner_valid,
    output logic [    PATH_W-1:0]           o_final_winner
);

  localparam int ROW_W = K_W;
  localparam int BIT_POS_W = $clog2(CRC_W);
  localparam int POS_SLOTS = 1 << BIT_POS_W;
  localparam logic [ROW_W-1:0] CRC_ROW_LAST = ROW_W'(CRC_W - 1);

  // Frame and path state
  logic [     ROW_W-1:0] first_row_r[FRAMES];
  logic [     CRC_W-1:0] pattern_r  [FRAMES] [RNTI_SLOTS];
  logic [     CRC_W-1:0] acc_r      [FRAMES] [ LIST_SIZE];
  logic [RNTI_SLOTS-1:0] alive_r    [FRAMES] [ LIST_SIZE];
  logic [     A_MAX-1:0] payload_r  [FRAMES] [ LIST_SIZE];

  logic [    FRAMES-1:0] drop;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      drop[f] = i_clear || (i_abort && (i_abort_frame == FRAME_W'(f)));
    end
  end

  // Input registers
  logic                             bit_valid_r;
  logic [  FRAME_W-1:0]             bit_frame_r;
  logic [LIST_SIZE-1:0][PATH_W-1:0] parent_r;
  logic [LIST_SIZE-1:0]             bit_r;
  logic [LIST_SIZE-1:0]             active_r;
  logic [      K_W-1:0]             index_r;
  logic                             final_valid_r;
  logic [  FRAME_W-1:0]             final_frame_r;
  logic [LIST_SIZE-1:0][  PM_W-1:0] final_metric_r;
  logic [LIST_SIZE-1:0]             final_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_valid_r   <= 1'b0;
      final_valid_r <= 1'b0;
    end else begin
      bit_valid_r   <= i_bit_valid && !drop[i_bit_frame];
      final_valid_r <= i_final_valid && !drop[i_final_frame];
    end
  end

  always_ff @(posedge i_clk) begin
    bit_frame_r    <= i_bit_frame;
    parent_r       <= i_parent;
    bit_r          <= i_bit;
    active_r       <= i_active;
    index_r        <= i_index;
    final_frame_r  <= i_final_frame;
    final_metric_r <= i_final_metric;
    final_active_r <= i_final_active;
  end

  // One subtraction gives the row A - 1 - k + 24 of payload bit k and the
  // position 23 - j of CRC bit j, as k = A + j there.
  logic [    ROW_W-1:0] row;
  logic                 payload_bit;
  logic [    CRC_W-1:0] row_value;
  logic [BIT_POS_W-1:0] crc_pos;

  assign row = first_row_r[bit_frame_r] - index_r;
  assign payload_bit = row > CRC_ROW_LAST;
  assign row_value = (32'(row) < CRC_ROWS) ? CRC24C_ROW[row] : '0;
  assign crc_pos = row[BIT_POS_W-1:0];

  // Expected CRC bit of every source path and slot. The CRC words are
  // zero-padded to every value of crc_pos, which passes 23 on payload bits,
  // where the result is not used.
  logic [ LIST_SIZE-1:0] acc_at_pos;
  logic [RNTI_SLOTS-1:0] pattern_at_pos;

  always_comb begin
    logic [POS_SLOTS-1:0] padded;
    for (int p = 0; p < LIST_SIZE; p++) begin
      padded = POS_SLOTS'(acc_r[bit_frame_r][p]);
      acc_at_pos[p] = padded[crc_pos];
    end
    for (int s = 0; s < RNTI_SLOTS; s++) begin
      padded = POS_SLOTS'(pattern_r[bit_frame_r][s]);
      pattern_at_pos[s] = padded[crc_pos];
    end
  end

  // Remap, then apply the bit
  logic [     CRC_W-1:0] acc_nxt    [LIST_SIZE];
  logic [RNTI_SLOTS-1:0] alive_nxt  [LIST_SIZE];
  logic [     A_MAX-1:0] payload_nxt[LIST_SIZE];

  always_comb begin
    for (int j = 0; j < LIST_SIZE; j++) begin
      logic [PATH_W-1:0] source;
      logic [RNTI_SLOTS-1:0] mismatch;
      source = parent_r[j];
      acc_nxt[j] = acc_r[bit_frame_r][source];
      payload_nxt[j] = payload_r[bit_frame_r][source];
      mismatch = '0;
      if (payload_bit) begin
        if (bit_r[j]) acc_nxt[j] = acc_nxt[j] ^ row_value;
        payload_nxt[j][index_r] = bit_r[j];
      end else begin
        for (int s = 0; s < RNTI_SLOTS; s++) begin
          mismatch[s] = bit_r[j] ^ acc_at_pos[source] ^ pattern_at_pos[s];
        end
      end
      alive_nxt[j] = active_r[j] ? (alive_r[bit_frame_r][source] & ~mismatch) : '0;
    end
  end

  // Frame start values
  logic [RNTI_SLOTS-1:0] start_alive;
  logic [     CRC_W-1:0] start_pattern[RNTI_SLOTS];

  always_comb begin
    for (int s = 0; s < RNTI_SLOTS; s++) begin
      start_pattern[s] = i_crc_init ^ CRC_W'(i_rnti[s]);
    end
    start_alive = i_rnti_valid;
    if (i_kind == DEC_PBCH) begin
      for (int s = 0; s < RNTI_SLOTS; s++) begin
        start_pattern[s] = '0;
      end
      start_alive = RNTI_SLOTS'(1);
    end
  end

  // A start wins over a late bit of the decode it replaces
  logic start_now;

  assign start_now = i_start && !i_clear;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      if (start_now && i_start_frame == FRAME_W'(f)) begin
        first_row_r[f] <= ROW_W'(i_a) + CRC_ROW_LAST;
        for (int s = 0; s < RNTI_SLOTS; s++) begin
          pattern_r[f][s] <= start_pattern[s];
        end
        for (int p = 0; p < LIST_SIZE; p++) begin
          acc_r[f][p]     <= '0;
          payload_r[f][p] <= '0;
        end
      end else if (bit_valid_r && bit_frame_r == FRAME_W'(f) && !drop[f]) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          acc_r[f][p]     <= acc_nxt[p];
          payload_r[f][p] <= payload_nxt[p];
        end
      end
    end
  end

  // Alive bits are reset, as early termination reads them
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      if (!i_rst_n) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          alive_r[f][p] <= '0;
        end
      end else if (start_now && i_start_frame == FRAME_W'(f)) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          alive_r[f][p] <= (p == 0) ? start_alive : '0;
        end
      end else if (bit_valid_r && bit_frame_r == FRAME_W'(f) && !drop[f]) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          alive_r[f][p] <= alive_nxt[p];
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        o_alive_any[f][p] = |alive_r[f][p];
      end
    end
  end

  // Winner by metric, lower index on ties
  logic [ LIST_SIZE-1:0] eligible;
  logic [ LIST_SIZE-1:0] winner;
  logic [RNTI_SLOTS-1:0] ok_mask_nxt;
  logic [      PM_W-1:0] metric_nxt;
  logic [     A_MAX-1:0] payload_out_nxt;
  logic [    PATH_W-1:0] winner_index;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      eligible[p] = final_active_r[p] && (|alive_r[final_frame_r][p]);
    end
    for (int p = 0; p < LIST_SIZE; p++) begin
      winner[p] = eligible[p];
      for (int q = 0; q < LIST_SIZE; q++) begin
        if (q < p && eligible[q] && final_metric_r[q] <= final_metric_r[p]) winner[p] = 1'b0;
        if (q > p && eligible[q] && final_metric_r[q] < final_metric_r[p]) winner[p] = 1'b0;
      end
    end
  end

  always_comb begin
    ok_mask_nxt     = '0;
    metric_nxt      = '0;
    payload_out_nxt = '0;
    winner_index    = '0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (winner[p]) begin
        ok_mask_nxt     = ok_mask_nxt | alive_r[final_frame_r][p];
        metric_nxt      = metric_nxt | final_metric_r[p];
        payload_out_nxt = payload_out_nxt | payload_r[final_frame_r][p];
        winner_index    = winner_index | PATH_W'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_final_valid <= 1'b0;
    end else begin
      o_final_valid <= final_valid_r && !drop[final_frame_r];
    end
  end

  always_ff @(posedge i_clk) begin
    o_final_frame        <= final_frame_r;
    o_final_ok_mask      <= ok_mask_nxt;
    o_final_metric       <= metric_nxt;
    o_final_payload      <= payload_out_nxt;
    o_final_winner_valid <= |winner;
    o_final_winner       <= winner_index;
  end

`ifndef SYNTHESIS
  a_final_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_final_valid |-> $past(
      i_final_valid, 2
  ));

  a_no_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_final_valid && !o_final_winner_valid |->
                   o_final_ok_mask == '0 && o_final_metric == '0 && o_final_payload == '0);

  a_winner_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_final_valid |-> o_final_winner_valid == (o_final_ok_mask != '0));

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_valid_r |-> $onehot0(winner));

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bit_valid_r |-> index_r <= first_row_r[bit_frame_r]);
`endif

endmodule
