// Proof harness for rsl_sc_node at reduced width against each frame's own copy of its row
module node_formal #(
    parameter int LIST_SIZE = 4,
    parameter int LLR_W = 4,
    parameter int NODE_LLRS = 8
) (
    input logic                                                                        clk,
    input logic                                                                        rst_n,
    input logic [ rsl_pkg::FRAMES-1:0]                                                 in_load,
    input logic [ rsl_pkg::FRAMES-1:0][rsl_pkg::N_LOG_W-1:0]                           in_stage,
    input logic [ rsl_pkg::FRAMES-1:0][       LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] in_row,
    input logic [rsl_pkg::FRAME_W-1:0]                                                 in_older,
    input logic [ rsl_pkg::FRAMES-1:0]                                                 in_flush
);

  import rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::N_LOG_W;

  localparam int T_MAX = LIST_SIZE;
  localparam int POS_W = $clog2(NODE_LLRS);
  localparam int MAG_W = LLR_W - 1;
  localparam int LATENCY_MAX = 4;

  logic                                           out_valid;
  logic [  FRAME_W-1:0]                           out_frame;
  logic [  N_LOG_W-1:0]                           out_stage;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0]            out_beta;
  logic [LIST_SIZE-1:0]                           out_parity;
  logic [LIST_SIZE-1:0][    T_MAX-1:0][POS_W-1:0] out_position;
  logic [LIST_SIZE-1:0][    T_MAX-1:0][MAG_W-1:0] out_magnitude;

  rsl_sc_node #(
      .LIST_SIZE(LIST_SIZE),
      .LLR_W    (LLR_W),
      .NODE_LLRS(NODE_LLRS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_load     (in_load),
      .i_stage    (in_stage),
      .i_row      (in_row),
      .i_older    (in_older),
      .i_flush    (in_flush),
      .o_valid    (out_valid),
      .o_frame    (out_frame),
      .o_stage    (out_stage),
      .o_beta     (out_beta),
      .o_parity   (out_parity),
      .o_position (out_position),
      .o_magnitude(out_magnitude)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Each frame's copy of its row, and the cycles since it was handed over. A
  // frame hands over its next row only once the last one came back or was
  // flushed, as the frames do.
  logic [FRAMES-1:0]                                          busy_r;
  logic [FRAMES-1:0][          2:0]                           age_r;
  logic [FRAMES-1:0][  N_LOG_W-1:0]                           stage_r;
  logic [FRAMES-1:0][LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] row_r;

  for (genvar f = 0; f < FRAMES; f++) begin : g_frame
    always_comb begin
      if (started && in_load[f]) begin
        assume (!busy_r[f]);
        assume (in_stage[f] >= N_LOG_W'(2) && (1 << in_stage[f]) <= NODE_LLRS);
        for (int p = 0; p < LIST_SIZE; p++) begin
          for (int i = 0; i < NODE_LLRS; i++) begin
            if ((i >> in_stage[f]) == 0) assume (in_row[f][p][i] != {1'b1, {(LLR_W - 1) {1'b0}}});
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_r[f] <= 1'b0;
        age_r[f]  <= '0;
      end else if (in_flush[f] || (out_valid && out_frame == FRAME_W'(f))) begin
        busy_r[f] <= 1'b0;
        age_r[f]  <= '0;
      end else if (in_load[f]) begin
        busy_r[f] <= 1'b1;
        age_r[f]  <= '0;
      end else if (busy_r[f] && age_r[f] != 3'd7) begin
        age_r[f] <= age_r[f] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (in_load[f]) begin
        stage_r[f] <= in_stage[f];
        row_r[f]   <= in_row[f];
      end
    end
  end

  // Reference of the frame in the result
  logic [  N_LOG_W-1:0]                           expect_stage;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] expect_row;
  logic [NODE_LLRS-1:0]                           in_node;
  int                                             node_size;
  int                                             chosen;
  logic                                           result_ok;

  assign expect_stage = stage_r[out_frame];
  assign expect_row   = row_r[out_frame];

  always_comb begin
    node_size = 1 << expect_stage;
    chosen = (node_size < T_MAX) ? node_size : T_MAX;
    for (int i = 0; i < NODE_LLRS; i++) in_node[i] = i < node_size;
    result_ok = busy_r[out_frame] && out_stage == expect_stage;
    for (int p = 0; p < LIST_SIZE; p++) begin
      logic [NODE_LLRS-1:0]            taken;
      logic [NODE_LLRS-1:0][MAG_W-1:0] magnitude;
      logic                            parity;
      taken  = '0;
      parity = 1'b0;
      for (int i = 0; i < NODE_LLRS; i++) begin
        logic signed [LLR_W-1:0] value;
        value = $signed(expect_row[p][i]);
        magnitude[i] = (value < 0) ? MAG_W'(-value) : MAG_W'(value);
        if (out_beta[p][i] != (in_node[i] && value < 0)) result_ok = 1'b0;
        if (in_node[i]) parity = parity ^ (value < 0);
      end
      if (out_parity[p] != parity) result_ok = 1'b0;
      for (int t = 0; t < T_MAX; t++) begin
        if (t < chosen) begin
          if (!in_node[out_position[p][t]]) result_ok = 1'b0;
          if (out_magnitude[p][t] != magnitude[out_position[p][t]]) result_ok = 1'b0;
          taken[out_position[p][t]] = 1'b1;
          if (t > 0 && !((out_magnitude[p][t-1] < out_magnitude[p][t]) ||
                         (out_magnitude[p][t-1] == out_magnitude[p][t] &&
                          out_position[p][t-1] < out_position[p][t]))) begin
            result_ok = 1'b0;
          end
        end
      end
      for (int i = 0; i < NODE_LLRS; i++) begin
        if (in_node[i] && !taken[i] &&
            ((magnitude[i] < out_magnitude[p][chosen-1]) ||
             (magnitude[i] == out_magnitude[p][chosen-1] && POS_W'(i) < out_position[p][chosen-1]))) begin
          result_ok = 1'b0;
        end
      end
    end
  end

  // A frame has exactly one row or result in the unit while it waits for
  // one, and none otherwise. This reads the unit's registers by name and
  // lets the induction rule out a second, older result of a frame.
  logic [FRAMES-1:0][1:0] held;
  logic [FRAMES-1:0]      held_ok;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      held[f] = 2'(u_dut.pending_r[f]) +
          2'(u_dut.rank_valid_r && u_dut.rank_frame_r == FRAME_W'(f)) +
          2'(out_valid && out_frame == FRAME_W'(f));
      held_ok[f] = busy_r[f] ? (held[f] == 2'd1) : (held[f] == 2'd0);
    end
  end

  // Each property is an immediate assertion, which the proof tool takes
`ifdef FORMAL
  always_comb begin
    if (started && rst_n) begin
      a_least_reliable : assert (!out_valid || result_ok);
      a_latency_0 : assert (!busy_r[0] || age_r[0] < LATENCY_MAX);
      a_latency_1 : assert (!busy_r[1] || age_r[1] < LATENCY_MAX);
      a_held : assert (&held_ok);
    end
  end
`endif

  // Both frames hand over a row in the same cycle and both results come back
  logic [3:0] both_history;
  logic       last_valid;
  logic       last_frame;

  always_ff @(posedge clk) begin
    both_history <= {both_history[2:0], started && rst_n && (&in_load) && !(|in_flush)};
    last_valid   <= out_valid;
    last_frame   <= out_frame;
  end

  c_both :
  cover property (@(posedge clk) started && rst_n && out_valid && last_valid &&
                  out_frame != last_frame && both_history[3]);

`ifndef FORMAL
  // Simulation forms of the proved properties
  a_least_reliable_sim :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> result_ok);

  a_latency_sim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!busy_r[0] || age_r[0] < LATENCY_MAX) && (!busy_r[1] || age_r[1] < LATENCY_MAX));
`endif

endmodule
