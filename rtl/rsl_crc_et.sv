// Per-path CRC check, alive masks, early-termination flags and the winner of a decode.
//
// Every frame keeps, for each of its paths, the CRC24C accumulator of the
// payload bits decided so far, one alive bit per RNTI slot and the payload
// itself. Leaf bits and fast nodes go through a queue per frame
// (rsl_crc_et_queue), which hands us one step a cycle: every new path first
// copies its parent, as the sorter chose, and then up to two bits are applied
// in order. A payload bit adds its generator row, and a CRC bit clears the
// alive bit of every slot whose expected value it contradicts. A PBCH decode
// with the SFN check on also compares payload bits 6 and 24 with the expected
// SFN bits and clears every alive bit of a path that differs. At the end we
// pick one winner, the smallest metric among the paths alive for any slot.
// A node's bit indices are looked up in the frame's own interleaver table,
// two a cycle, through a read port of the frame. A restart clears a frame's
// paths and queue as a start does but keeps the decode's code and RNTIs.
module rsl_crc_et
  import rsl_pkg::A_MAX, rsl_pkg::A_W, rsl_pkg::CRC_ROWS, rsl_pkg::CRC_W, rsl_pkg::FRAMES;
  import rsl_pkg::FRAME_W, rsl_pkg::K_W, rsl_pkg::NODE_LLRS, rsl_pkg::PBCH_A, rsl_pkg::PM_W;
  import rsl_pkg::RNTI_SLOTS, rsl_pkg::RNTI_W, rsl_pkg::SFN_INDEX_LOW, rsl_pkg::SFN_INDEX_HIGH;
  import rsl_pkg::dec_kind_e, rsl_pkg::DEC_PBCH;
  import rsl_polar_pkg::CRC24C_ROW;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int NODE_COUNT_W = $clog2(NODE_LLRS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Drop a frame's work in flight
    input logic               i_abort,
    input logic [FRAME_W-1:0] i_abort_frame,
    input logic [ FRAMES-1:0] i_flush,

    // Frame set-up
    input logic                                   i_start,
    input logic      [   FRAME_W-1:0]             i_start_frame,
    input logic      [       A_W-1:0]             i_a,
    input dec_kind_e                              i_kind,
    input logic      [     CRC_W-1:0]             i_crc_init,
    input logic      [RNTI_SLOTS-1:0][RNTI_W-1:0] i_rnti,
    input logic      [RNTI_SLOTS-1:0]             i_rnti_valid,
    input logic                                   i_sfn_check,
    input logic      [           1:0]             i_sfn_bits,

    // Second pass of a frame's decode
    input logic [FRAMES-1:0] i_restart,

    // One information bit, with the survivor map of its sort
    input logic                             i_bit_valid,
    input logic [  FRAME_W-1:0]             i_bit_frame,
    input logic [LIST_SIZE-1:0][PATH_W-1:0] i_parent,
    input logic [LIST_SIZE-1:0]             i_bit,
    input logic [LIST_SIZE-1:0]             i_active,
    input logic [      K_W-1:0]             i_index,

    // One fast node: its bits in decoding order and the map over its splits
    input  logic                                   i_node_valid,
    input  logic [     FRAME_W-1:0]                i_node_frame,
    input  logic [         K_W-1:0]                i_node_first,
    input  logic [NODE_COUNT_W-1:0]                i_node_count,
    input  logic [   LIST_SIZE-1:0][NODE_LLRS-1:0] i_node_bits,
    input  logic [   LIST_SIZE-1:0][   PATH_W-1:0] i_node_parent,
    input  logic [   LIST_SIZE-1:0]                i_node_active,
    output logic [      FRAMES-1:0]                o_node_ready,

    // Each frame's interleaver table, read at the node's next two bits
    output logic [FRAMES-1:0][    1:0]          o_lookup_valid,
    output logic [FRAMES-1:0][K_W-1:0]          o_lookup_first,
    input  logic [FRAMES-1:0][    1:0][K_W-1:0] i_lookup_index,

    output logic [FRAMES-1:0][LIST_SIZE-1:0] o_alive_any,
    output logic [FRAMES-1:0]                o_applied,
    output logic [FRAMES-1:0]                o_idle,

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
  localparam logic [K_W-1:0] SFN_LOW = K_W'(SFN_INDEX_LOW);
  localparam logic [K_W-1:0] SFN_HIGH = K_W'(SFN_INDEX_HIGH);

  // Frame and path state
  logic [     ROW_W-1:0] first_row_r[FRAMES];
  logic [     CRC_W-1:0] pattern_r  [FRAMES] [RNTI_SLOTS];
  logic [     CRC_W-1:0] acc_r      [FRAMES] [ LIST_SIZE];
  logic [RNTI_SLOTS-1:0] alive_r    [FRAMES] [ LIST_SIZE];
  logic [     A_MAX-1:0] payload_r  [FRAMES] [ LIST_SIZE];
  logic [RNTI_SLOTS-1:0] start_alive_r[FRAMES];

  // SFN check of each frame's decode
  logic                  sfn_check_r  [FRAMES];
  logic [           1:0] sfn_bits_r   [FRAMES];

  logic [    FRAMES-1:0] drop;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      drop[f] = i_clear || (i_abort && (i_abort_frame == FRAME_W'(f))) || i_flush[f];
    end
  end

  // Frame queues, each ending in its step register
  logic                                final_valid_r;
  logic [  FRAME_W-1:0]                final_frame_r;
  logic [LIST_SIZE-1:0][     PM_W-1:0] final_metric_r;
  logic [LIST_SIZE-1:0]                final_active_r;

  logic [   FRAMES-1:0]                start_now;
  logic [   FRAMES-1:0]                restart_now;
  logic [   FRAMES-1:0]                pass_now;
  logic [   FRAMES-1:0]                step_valid;
  logic [   FRAMES-1:0]                step_last;
  logic [   FRAMES-1:0]                step_second;
  logic [          1:0][      K_W-1:0] step_index     [FRAMES];
  logic [          1:0][LIST_SIZE-1:0] step_bit       [FRAMES];
  logic [LIST_SIZE-1:0][   PATH_W-1:0] step_parent    [FRAMES];
  logic [LIST_SIZE-1:0]                step_active    [FRAMES];
  logic [   FRAMES-1:0]                queue_busy;

  // A start wins over a late bit of the decode it replaces
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      start_now[f] = i_start && !i_clear && i_start_frame == FRAME_W'(f);
      restart_now[f] = i_restart[f] && !i_clear;
      pass_now[f] = start_now[f] || restart_now[f];
    end
  end

  for (genvar f = 0; f < FRAMES; f++) begin : g_queue
    rsl_crc_et_queue #(
        .LIST_SIZE(LIST_SIZE)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_drop        (drop[f] || pass_now[f]),
        .i_node_valid  (i_node_valid && i_node_frame == FRAME_W'(f)),
        .i_node_first  (i_node_first),
        .i_node_count  (i_node_count),
        .i_node_bits   (i_node_bits),
        .i_node_parent (i_node_parent),
        .i_node_active (i_node_active),
        .o_node_ready  (o_node_ready[f]),
        .o_lookup_valid(o_lookup_valid[f]),
        .o_lookup_first(o_lookup_first[f]),
        .i_lookup_index(i_lookup_index[f]),
        .i_bit_valid   (i_bit_valid && i_bit_frame == FRAME_W'(f)),
        .i_bit_parent  (i_parent),
        .i_bit         (i_bit),
        .i_bit_active  (i_active),
        .i_bit_index   (i_index),
        .o_step_valid  (step_valid[f]),
        .o_step_last   (step_last[f]),
        .o_step_second (step_second[f]),
        .o_step_index  (step_index[f]),
        .o_step_bit    (step_bit[f]),
        .o_step_parent (step_parent[f]),
        .o_step_active (step_active[f]),
        .o_busy        (queue_busy[f])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= i_final_valid && !drop[i_final_frame];
    end
  end

  always_ff @(posedge i_clk) begin
    final_frame_r  <= i_final_frame;
    final_metric_r <= i_final_metric;
    final_active_r <= i_final_active;
  end

  // Rows and CRC positions of a step's two bits. One subtraction gives the row
  // A - 1 - k + 24 of payload bit k and the position 23 - j of CRC bit j, as
  // k = A + j there.
  logic [    ROW_W-1:0] row        [FRAMES] [2];
  logic                 payload_bit[FRAMES] [2];
  logic [    CRC_W-1:0] row_value  [FRAMES] [2];
  logic [BIT_POS_W-1:0] crc_pos    [FRAMES] [2];
  logic                 first_flips[FRAMES];

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      logic [POS_SLOTS-1:0] padded;
      for (int b = 0; b < 2; b++) begin
        row[f][b] = first_row_r[f] - step_index[f][b];
        payload_bit[f][b] = row[f][b] > CRC_ROW_LAST;
        row_value[f][b] = (32'(row[f][b]) < CRC_ROWS) ? CRC24C_ROW[row[f][b]] : '0;
        crc_pos[f][b] = row[f][b][BIT_POS_W-1:0];
      end
      // Whether the first bit's generator row changes the second bit's CRC position
      padded = POS_SLOTS'(row_value[f][0]);
      first_flips[f] = payload_bit[f][0] && padded[crc_pos[f][1]];
    end
  end

  // Expected CRC bit of every source path and slot. The CRC words are
  // zero-padded to every value of crc_pos, which passes 23 on payload bits,
  // where the result is not used.
  logic [ LIST_SIZE-1:0] acc_at_pos    [FRAMES][2];
  logic [RNTI_SLOTS-1:0] pattern_at_pos[FRAMES][2];

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      for (int b = 0; b < 2; b++) begin
        logic [POS_SLOTS-1:0] padded;
        for (int p = 0; p < LIST_SIZE; p++) begin
          padded = POS_SLOTS'(acc_r[f][p]);
          acc_at_pos[f][b][p] = padded[crc_pos[f][b]];
        end
        for (int s = 0; s < RNTI_SLOTS; s++) begin
          padded = POS_SLOTS'(pattern_r[f][s]);
          pattern_at_pos[f][b][s] = padded[crc_pos[f][b]];
        end
      end
    end
  end

  // SFN bits. Only the step's own bits and index take part, so the compare
  // stays beside the CRC logic and meets it at the alive bits.
  logic [LIST_SIZE-1:0] sfn_clear[FRAMES];

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      logic [1:0] checked;
      logic [1:0] expected;
      for (int b = 0; b < 2; b++) begin
        checked[b] = sfn_check_r[f] && (step_index[f][b] == SFN_LOW || step_index[f][b] == SFN_HIGH);
        expected[b] = (step_index[f][b] == SFN_LOW) ? sfn_bits_r[f][0] : sfn_bits_r[f][1];
      end
      checked[1] = checked[1] && step_second[f];
      for (int j = 0; j < LIST_SIZE; j++) begin
        sfn_clear[f][j] = (checked[0] && (step_bit[f][0][j] != expected[0])) ||
                          (checked[1] && (step_bit[f][1][j] != expected[1]));
      end
    end
  end

  // Remap, then apply the first bit and the second
  logic [     CRC_W-1:0] acc_nxt    [FRAMES][LIST_SIZE];
  logic [RNTI_SLOTS-1:0] alive_nxt  [FRAMES][LIST_SIZE];
  logic [     A_MAX-1:0] payload_nxt[FRAMES][LIST_SIZE];

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      for (int j = 0; j < LIST_SIZE; j++) begin
        logic [PATH_W-1:0] source;
        logic [RNTI_SLOTS-1:0] mismatch;
        logic first_bit;
        logic second_bit;
        source = step_parent[f][j];
        first_bit = step_bit[f][0][j];
        second_bit = step_bit[f][1][j];
        acc_nxt[f][j] = acc_r[f][source];
        payload_nxt[f][j] = payload_r[f][source];
        mismatch = '0;
        if (payload_bit[f][0]) begin
          if (first_bit) acc_nxt[f][j] = acc_nxt[f][j] ^ row_value[f][0];
          payload_nxt[f][j][step_index[f][0]] = first_bit;
        end else begin
          for (int s = 0; s < RNTI_SLOTS; s++) begin
            mismatch[s] = first_bit ^ acc_at_pos[f][0][source] ^ pattern_at_pos[f][0][s];
          end
        end
        if (step_second[f]) begin
          if (payload_bit[f][1]) begin
            if (second_bit) acc_nxt[f][j] = acc_nxt[f][j] ^ row_value[f][1];
            payload_nxt[f][j][step_index[f][1]] = second_bit;
          end else begin
            for (int s = 0; s < RNTI_SLOTS; s++) begin
              mismatch[s] = mismatch[s] | (second_bit ^ acc_at_pos[f][1][source] ^
                                           (first_bit && first_flips[f]) ^
                                           pattern_at_pos[f][1][s]);
            end
          end
        end
        if (sfn_clear[f][j]) mismatch = '1;
        alive_nxt[f][j] = step_active[f][j] ? (alive_r[f][source] & ~mismatch) : '0;
      end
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

  logic [FRAMES-1:0] apply;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      apply[f] = step_valid[f] && !drop[f] && !pass_now[f];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      if (start_now[f]) begin
        first_row_r[f]   <= ROW_W'(i_a) + CRC_ROW_LAST;
        start_alive_r[f] <= start_alive;
        sfn_bits_r[f]    <= i_sfn_bits;
        for (int s = 0; s < RNTI_SLOTS; s++) begin
          pattern_r[f][s] <= start_pattern[s];
        end
      end
      if (pass_now[f]) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          acc_r[f][p]     <= '0;
          payload_r[f][p] <= '0;
        end
      end else if (apply[f]) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          acc_r[f][p]     <= acc_nxt[f][p];
          payload_r[f][p] <= payload_nxt[f][p];
        end
      end
    end
  end

  // The check is kept over a restart, as the code and RNTIs are
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      if (!i_rst_n) begin
        sfn_check_r[f] <= 1'b0;
      end else if (start_now[f]) begin
        sfn_check_r[f] <= i_sfn_check && i_kind == DEC_PBCH;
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
      end else if (start_now[f]) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          alive_r[f][p] <= (p == 0) ? start_alive : '0;
        end
      end else if (restart_now[f]) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          alive_r[f][p] <= (p == 0) ? start_alive_r[f] : '0;
        end
      end else if (apply[f]) begin
        for (int p = 0; p < LIST_SIZE; p++) begin
          alive_r[f][p] <= alive_nxt[f][p];
        end
      end
    end
  end

  // Completion pulse of a leaf bit or a whole node, with the alive bits after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_applied <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        o_applied[f] <= apply[f] && step_last[f];
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      o_idle[f] = !queue_busy[f] && !step_valid[f];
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

  for (genvar f = 0; f < FRAMES; f++) begin : g_checks
    a_index_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     step_valid[f] |-> step_index[f][0] <= first_row_r[f] &&
                                       (!step_second[f] || step_index[f][1] <= first_row_r[f]));
  end

  // The SFN check compares payload bits, so only a decode of PBCH size takes it
  for (genvar f = 0; f < FRAMES; f++) begin : g_sfn_checks
    a_sfn_payload :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     sfn_check_r[f] |-> first_row_r[f] == ROW_W'(PBCH_A) + CRC_ROW_LAST)
    else $error("rsl_crc_et: frame %0d has the SFN check with A other than %0d", f, PBCH_A);
  end

  // Every index looked up is a bit of the decode's K
  for (genvar f = 0; f < FRAMES; f++) begin : g_lookup_checks
    a_lookup_in_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lookup_valid[f][0] |-> i_lookup_index[f][0] <= first_row_r[f] &&
                                              (!o_lookup_valid[f][1] ||
                                               i_lookup_index[f][1] <= first_row_r[f]))
    else $error("rsl_crc_et: frame %0d looked up an index outside its code", f);
  end

  // A frame restarts only while no start of its own and no winner of it is
  // under way
  for (genvar f = 0; f < FRAMES; f++) begin : g_restart_checks
    a_restart_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_restart[f] |-> !start_now[f] &&
                     !(final_valid_r && final_frame_r == FRAME_W'(f)) &&
                     !(i_final_valid && i_final_frame == FRAME_W'(f)));
  end

  a_final_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   final_valid_r |-> !queue_busy[final_frame_r] && !step_valid[final_frame_r])
  else $error("rsl_crc_et: winner requested with CRC work still queued");
`endif

endmodule
