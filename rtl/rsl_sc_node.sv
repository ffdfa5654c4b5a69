// Node unit: hard decisions, parity and least reliable positions of a rate-1 or SPC node row.
//
// Each frame loads one node row (every lane, up to NODE_LLRS LLRs) into a
// register of its own, because both frames can hand over a row in the same
// cycle and the row exists nowhere else. The rank stage takes the older
// frame's waiting row first and the other one a cycle later, and forms per
// lane the hard decisions, their parity and each position's rank among the
// node's magnitudes. The select stage then picks the T_MAX least reliable
// positions by rank, so a result leaves three cycles after its row was shown
// to the unit, or four if the other frame's row went first.
module rsl_sc_node
  import rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::N_LOG_W;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LLR_W = rsl_pkg::LLR_W,
    parameter int NODE_LLRS = rsl_pkg::NODE_LLRS,
    localparam int T_MAX = LIST_SIZE,
    localparam int POS_W = $clog2(NODE_LLRS),
    localparam int MAG_W = LLR_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Rows from the PE groups' compute stage
    input logic [ FRAMES-1:0]                                          i_load,
    input logic [ FRAMES-1:0][  N_LOG_W-1:0]                           i_stage,
    input logic [ FRAMES-1:0][LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] i_row,
    input logic [FRAME_W-1:0]                                          i_older,
    input logic [ FRAMES-1:0]                                          i_flush,

    // Result
    output logic                                           o_valid,
    output logic [  FRAME_W-1:0]                           o_frame,
    output logic [  N_LOG_W-1:0]                           o_stage,
    output logic [LIST_SIZE-1:0][NODE_LLRS-1:0]            o_beta,
    output logic [LIST_SIZE-1:0]                           o_parity,
    output logic [LIST_SIZE-1:0][    T_MAX-1:0][POS_W-1:0] o_position,
    output logic [LIST_SIZE-1:0][    T_MAX-1:0][MAG_W-1:0] o_magnitude
);

  localparam int RANK_W = POS_W;

  typedef logic [LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] row_t;

  // Input row of each frame
  logic [ FRAMES-1:0]                pending_r;
  logic [ FRAMES-1:0][  N_LOG_W-1:0] stage_r;
  logic [ FRAMES-1:0][NODE_LLRS-1:0] in_node_r;
  row_t [ FRAMES-1:0]                row_r;

  // A row that already waited a cycle goes first, and of two new rows the
  // older frame's. The waiting flag keeps a frame that reloads at once from
  // holding the other one back.
  logic [ FRAMES-1:0]                waited_r;
  logic                              serve_valid;
  logic [FRAME_W-1:0]                serve_frame;
  logic [ FRAMES-1:0]                served;

  always_comb begin
    serve_valid = |pending_r;
    if (waited_r[0]) begin
      serve_frame = FRAME_W'(0);
    end else if (waited_r[1]) begin
      serve_frame = FRAME_W'(1);
    end else begin
      serve_frame = pending_r[i_older] ? i_older : ~i_older;
    end
    for (int f = 0; f < FRAMES; f++) served[f] = serve_valid && serve_frame == FRAME_W'(f);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      waited_r  <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (i_flush[f]) begin
          pending_r[f] <= 1'b0;
        end else if (i_load[f]) begin
          pending_r[f] <= 1'b1;
        end else if (served[f]) begin
          pending_r[f] <= 1'b0;
        end
        waited_r[f] <= pending_r[f] && !served[f] && !i_flush[f];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      if (i_load[f]) begin
        stage_r[f] <= i_stage[f];
        row_r[f]   <= i_row[f];
        for (int i = 0; i < NODE_LLRS; i++) in_node_r[f][i] <= (i >> i_stage[f]) == 0;
      end
    end
  end

  // Rank stage
  row_t                                            row;
  logic [NODE_LLRS-1:0]                            in_node;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0][ MAG_W-1:0] magnitude;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0]             beta;
  logic [LIST_SIZE-1:0]                            parity;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0][RANK_W-1:0] rank;

  assign row    = row_r[serve_frame];
  assign in_node = in_node_r[serve_frame];

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int i = 0; i < NODE_LLRS; i++) begin
        logic [LLR_W-1:0] value;
        value = row[p][i];
        magnitude[p][i] = value[LLR_W-1] ? MAG_W'(-value) : value[MAG_W-1:0];
        beta[p][i] = in_node[i] && value[LLR_W-1];
      end
      parity[p] = ^beta[p];
    end
  end

  // A position's rank counts the positions of the node that come before it,
  // those of smaller magnitude and those of equal magnitude at a lower index
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int i = 0; i < NODE_LLRS; i++) begin
        rank[p][i] = '0;
        for (int j = 0; j < NODE_LLRS; j++) begin
          if (j < i) begin
            rank[p][i] = rank[p][i] + RANK_W'(in_node[j] && magnitude[p][j] <= magnitude[p][i]);
          end else if (j > i) begin
            rank[p][i] = rank[p][i] + RANK_W'(in_node[j] && magnitude[p][j] < magnitude[p][i]);
          end
        end
      end
    end
  end

  logic                                            rank_valid_r;
  logic [  FRAME_W-1:0]                            rank_frame_r;
  logic [  N_LOG_W-1:0]                            rank_stage_r;
  logic [NODE_LLRS-1:0]                            rank_in_node_r;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0][ MAG_W-1:0] rank_magnitude_r;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0]             rank_beta_r;
  logic [LIST_SIZE-1:0]                            rank_parity_r;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0][RANK_W-1:0] rank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_valid_r <= 1'b0;
    end else begin
      rank_valid_r <= serve_valid && !i_flush[serve_frame];
    end
  end

  always_ff @(posedge i_clk) begin
    rank_frame_r     <= serve_frame;
    rank_stage_r     <= stage_r[serve_frame];
    rank_in_node_r   <= in_node;
    rank_magnitude_r <= magnitude;
    rank_beta_r      <= beta;
    rank_parity_r    <= parity;
    rank_r           <= rank;
  end

  // Select stage. Entries at or past the node size select nothing and are zero.
  logic [LIST_SIZE-1:0][T_MAX-1:0][POS_W-1:0] position_nxt;
  logic [LIST_SIZE-1:0][T_MAX-1:0][MAG_W-1:0] magnitude_nxt;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int t = 0; t < T_MAX; t++) begin
        position_nxt[p][t]  = '0;
        magnitude_nxt[p][t] = '0;
        for (int i = 0; i < NODE_LLRS; i++) begin
          if (rank_in_node_r[i] && rank_r[p][i] == RANK_W'(t)) begin
            position_nxt[p][t]  = position_nxt[p][t] | POS_W'(i);
            magnitude_nxt[p][t] = magnitude_nxt[p][t] | rank_magnitude_r[p][i];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= rank_valid_r && !i_flush[rank_frame_r];
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame     <= rank_frame_r;
    o_stage     <= rank_stage_r;
    o_beta      <= rank_beta_r;
    o_parity    <= rank_parity_r;
    o_position  <= position_nxt;
    o_magnitude <= magnitude_nxt;
  end

`ifndef SYNTHESIS
  // Copy of the rank stage's inputs behind the current result. It follows the
  // rank stage without a reset, like the result it checks.
  logic [NODE_LLRS-1:0]                           check_in_node_r;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0][MAG_W-1:0] check_magnitude_r;
  logic [LIST_SIZE-1:0]                           check_ok;
  int                                             node_size;
  int                                             chosen;

  always_ff @(posedge i_clk) begin
    check_in_node_r   <= rank_in_node_r;
    check_magnitude_r <= rank_magnitude_r;
  end

  // The chosen entries are inside the node, carry their position's magnitude,
  // rise in (magnitude, position) order, and no other position comes before
  // the last of them
  always_comb begin
    node_size = 0;
    for (int i = 0; i < NODE_LLRS; i++) node_size += int'(check_in_node_r[i]);
    chosen = (node_size < T_MAX) ? node_size : T_MAX;
    for (int p = 0; p < LIST_SIZE; p++) begin
      logic [NODE_LLRS-1:0] taken;
      check_ok[p] = 1'b1;
      taken = '0;
      for (int t = 0; t < T_MAX; t++) begin
        if (t < chosen) begin
          if (!check_in_node_r[o_position[p][t]]) check_ok[p] = 1'b0;
          if (o_magnitude[p][t] != check_magnitude_r[p][o_position[p][t]]) check_ok[p] = 1'b0;
          taken[o_position[p][t]] = 1'b1;
          if (t > 0 && !((o_magnitude[p][t-1] < o_magnitude[p][t]) ||
                         (o_magnitude[p][t-1] == o_magnitude[p][t] &&
                          o_position[p][t-1] < o_position[p][t]))) begin
            check_ok[p] = 1'b0;
          end
        end
      end
      for (int i = 0; i < NODE_LLRS; i++) begin
        if (chosen > 0 && check_in_node_r[i] && !taken[i]) begin
          if ((check_magnitude_r[p][i] < o_magnitude[p][chosen-1]) ||
              (check_magnitude_r[p][i] == o_magnitude[p][chosen-1] &&
               POS_W'(i) < o_position[p][chosen-1])) begin
            check_ok[p] = 1'b0;
          end
        end
      end
    end
  end

  // Every check starts only in a cycle sampled out of reset, because the
  // disable sees a reset of one edge released already while the antecedent
  // still samples the flops from before it
  a_least_reliable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_valid |-> &check_ok);

  for (genvar f = 0; f < FRAMES; f++) begin : g_frame_check
    a_no_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && i_load[f] |-> !pending_r[f] || served[f] || i_flush[f]);

    a_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && i_load[f] |-> i_stage[f] >= N_LOG_W'(rsl_pkg::FAST_STAGE_LO) &&
                     (1 << i_stage[f]) <= NODE_LLRS);

    a_served_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && pending_r[f] && !served[f] |=> !pending_r[f] || served[f]);

    a_waited_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && waited_r[f] |-> pending_r[f]);

    for (genvar p = 0; p < LIST_SIZE; p++) begin : g_lane
      for (genvar i = 0; i < NODE_LLRS; i++) begin : g_llr
        a_symmetric :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
                         i_rst_n && i_load[f] && (i >> i_stage[f]) == 0 |->
                         i_row[f][p][i] != {1'b1, {(LLR_W - 1) {1'b0}}});
      end
    end
  end

  a_one_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !(&waited_r));

  // Ranks and the select index share the position width
  initial begin
    a_list_fits :
    assert (LIST_SIZE <= NODE_LLRS);
  end

  a_package_widths :
  assert property (@(posedge i_clk)
                   NODE_LLRS != rsl_pkg::NODE_LLRS || LLR_W != rsl_pkg::LLR_W ||
                   (POS_W == rsl_pkg::NODE_POS_W && MAG_W == rsl_pkg::NODE_MAG_W));
`endif

endmodule
