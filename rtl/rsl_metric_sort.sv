// List-8 metric sorter: picks the eight best of the sixteen path extensions.
//
// Stage 1 forms the candidate values for both choices of every path (the
// path's cost is added to the one choice it charges) and compares them
// pairwise, for every request source at once, and registers the values and
// comparisons of the selected source. Stage 2 counts each candidate's rank
// from those bits, muxes the survivors by rank and, in parallel with the rank
// count, subtracts the value of the best candidate and saturates. One request
// is taken every cycle and its result appears two cycles later with the frame
// id it came with. Each candidate also carries the cost of its path's next
// sort, picked by rank beside the metric, so a chained sort can start from
// this sorter's own output flops.
module rsl_metric_sort #(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int PM_W = rsl_pkg::PM_W,
    parameter int COST_W = rsl_pkg::COST_W,
    parameter int FRAME_W = rsl_pkg::FRAME_W,
    parameter int SOURCES = rsl_pkg::FRAMES + 1,
    parameter int PATH_W = (LIST_SIZE > 1) ? $clog2(LIST_SIZE) : 1
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_valid,
    input  logic [    FRAME_W-1:0]                            i_frame,
    input  logic [    SOURCES-1:0]                            i_select,
    input  logic [    SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] i_metric,
    input  logic [    SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] i_cost,
    input  logic [    SOURCES-1:0][LIST_SIZE-1:0]             i_cost_bit,
    input  logic [    SOURCES-1:0][LIST_SIZE-1:0]             i_active,
    input  logic [    SOURCES-1:0]                            i_list_two,
    input  logic [2*LIST_SIZE-1:0][   COST_W-1:0]             i_next_cost,
    input  logic [2*LIST_SIZE-1:0]                            i_next_cost_bit,
    output logic                                              o_valid,
    output logic [    FRAME_W-1:0]                            o_frame,
    output logic [  LIST_SIZE-1:0][   PATH_W-1:0]             o_parent,
    output logic [  LIST_SIZE-1:0]                            o_bit,
    output logic [  LIST_SIZE-1:0][     PM_W-1:0]             o_metric,
    output logic [  LIST_SIZE-1:0]                            o_active,
    output logic                                              o_list_two,
    output logic [  LIST_SIZE-1:0][   COST_W-1:0]             o_next_cost,
    output logic [  LIST_SIZE-1:0]                            o_next_cost_bit
);

  localparam int CANDIDATES = 2 * LIST_SIZE;
  localparam int RANK_W = $clog2(CANDIDATES);
  localparam int VALUE_W = ((PM_W > COST_W) ? PM_W : COST_W) + 1;
  localparam logic [VALUE_W-1:0] METRIC_LIMIT = VALUE_W'((1 << PM_W) - 1);

  // Stage 1 values and pairwise order of every source
  logic [SOURCES-1:0][CANDIDATES-1:0][   VALUE_W-1:0] source_value;
  logic [SOURCES-1:0][CANDIDATES-1:0]                 source_valid;
  logic [SOURCES-1:0][CANDIDATES-1:0][CANDIDATES-1:0] source_precede;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        logic [VALUE_W-1:0] charged;
        charged = VALUE_W'(i_metric[s][p]) + VALUE_W'(i_cost[s][p]);
        source_value[s][2*p] = i_cost_bit[s][p] ? VALUE_W'(i_metric[s][p]) : charged;
        source_value[s][2*p+1] = i_cost_bit[s][p] ? charged : VALUE_W'(i_metric[s][p]);
        source_valid[s][2*p] = i_active[s][p];
        source_valid[s][2*p+1] = i_active[s][p];
      end
    end
  end

  // Only the upper triangle (i < j) is used. Two inactive candidates are
  // ordered by index alone, so an X metric on an unused path cannot spread
  // into the ranks of the active ones.
  always_comb begin
    source_precede = '0;
    for (int s = 0; s < SOURCES; s++) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        for (int j = i + 1; j < CANDIDATES; j++) begin
          if (source_valid[s][i]) begin
            source_precede[s][i][j] =
                !source_valid[s][j] || (source_value[s][i] <= source_value[s][j]);
          end else begin
            source_precede[s][i][j] = !source_valid[s][j];
          end
        end
      end
    end
  end

  // Every source is ordered in full and the one-hot select picks one just
  // before the stage 1 flops, because the requester's select settles late in
  // the cycle while every source starts at flops. With the select in front of
  // the comparators, synthesis spread it through them and the path missed.
  logic [CANDIDATES-1:0][   VALUE_W-1:0] value;
  logic [CANDIDATES-1:0]                 candidate_valid;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] precede;
  logic                                  list_two;

  always_comb begin
    value = '0;
    candidate_valid = '0;
    precede = '0;
    list_two = |(i_select & i_list_two);
    for (int s = 0; s < SOURCES; s++) begin
      value = value | (i_select[s] ? source_value[s] : '0);
      candidate_valid = candidate_valid | (i_select[s] ? source_valid[s] : '0);
      precede = precede | (i_select[s] ? source_precede[s] : '0);
    end
  end

  logic                                  stage1_valid_r;
  logic [   FRAME_W-1:0]                 stage1_frame_r;
  logic [CANDIDATES-1:0][   VALUE_W-1:0] stage1_value_r;
  logic [CANDIDATES-1:0]                 stage1_candidate_valid_r;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] stage1_precede_r;
  logic [CANDIDATES-1:0][    COST_W-1:0] stage1_next_cost_r;
  logic [CANDIDATES-1:0]                 stage1_next_cost_bit_r;
  logic                                  stage1_list_two_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_frame_r           <= i_frame;
    stage1_value_r           <= value;
    stage1_candidate_valid_r <= candidate_valid;
    stage1_precede_r         <= precede;
    stage1_next_cost_r       <= i_next_cost;
    stage1_next_cost_bit_r   <= i_next_cost_bit;
    stage1_list_two_r        <= list_two;
  end

  // Stage 2 ranks and best value
  logic [CANDIDATES-1:0][CANDIDATES-1:0] ahead;
  logic [CANDIDATES-1:0][    RANK_W-1:0] rank;
  logic [CANDIDATES-1:0]                 best;
  logic [   VALUE_W-1:0]                 best_value;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        if (i < j) begin
          ahead[i][j] = stage1_precede_r[i][j];
        end else if (i > j) begin
          ahead[i][j] = !stage1_precede_r[j][i];
        end else begin
          ahead[i][j] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      rank[c] = '0;
      best[c] = 1'b1;
      for (int i = 0; i < CANDIDATES; i++) begin
        if (i != c) begin
          rank[c] = rank[c] + RANK_W'(ahead[i][c]);
          best[c] = best[c] && ahead[c][i];
        end
      end
    end
  end

  always_comb begin
    best_value = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      best_value = best_value | (best[c] ? stage1_value_r[c] : '0);
    end
  end

  // Normalise beside the rank count
  logic [CANDIDATES-1:0][PM_W-1:0] normalised;

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      logic [VALUE_W-1:0] gap;
      gap = stage1_value_r[c] - best_value;
      if (!stage1_candidate_valid_r[c]) begin
        normalised[c] = '0;
      end else if (gap > METRIC_LIMIT) begin
        normalised[c] = METRIC_LIMIT[PM_W-1:0];
      end else begin
        normalised[c] = gap[PM_W-1:0];
      end
    end
  end

  // Survivor select by rank
  logic [LIST_SIZE-1:0][PATH_W-1:0] parent_nxt;
  logic [LIST_SIZE-1:0]             bit_nxt;
  logic [LIST_SIZE-1:0][  PM_W-1:0] metric_nxt;
  logic [LIST_SIZE-1:0]             active_nxt;
  logic [LIST_SIZE-1:0][COST_W-1:0] next_cost_nxt;
  logic [LIST_SIZE-1:0]             next_cost_bit_nxt;

  always_comb begin
    for (int j = 0; j < LIST_SIZE; j++) begin
      parent_nxt[j]        = '0;
      bit_nxt[j]           = 1'b0;
      metric_nxt[j]        = '0;
      active_nxt[j]        = 1'b0;
      next_cost_nxt[j]     = '0;
      next_cost_bit_nxt[j] = 1'b0;
      for (int c = 0; c < CANDIDATES; c++) begin
        if (rank[c] == RANK_W'(j)) begin
          parent_nxt[j]        = parent_nxt[j] | PATH_W'(c >> 1);
          bit_nxt[j]           = bit_nxt[j] | c[0];
          metric_nxt[j]        = metric_nxt[j] | normalised[c];
          active_nxt[j]        = active_nxt[j] | stage1_candidate_valid_r[c];
          next_cost_nxt[j]     = next_cost_nxt[j] | stage1_next_cost_r[c];
          next_cost_bit_nxt[j] = next_cost_bit_nxt[j] | stage1_next_cost_bit_r[c];
        end
      end
    end

    // List limit of two
    for (int j = rsl_pkg::FIRST_PASS_LIST; j < LIST_SIZE; j++) begin
      if (stage1_list_two_r) active_nxt[j] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame         <= stage1_frame_r;
    o_parent        <= parent_nxt;
    o_bit           <= bit_nxt;
    o_metric        <= metric_nxt;
    o_active        <= active_nxt;
    o_list_two      <= stage1_list_two_r;
    o_next_cost     <= next_cost_nxt;
    o_next_cost_bit <= next_cost_bit_nxt;
  end

`ifndef SYNTHESIS
  // Assertion copy of the candidates that produced the current outputs. These
  // follow the stage-1 flops without a reset, like the outputs they check.
  logic [CANDIDATES-1:0][VALUE_W-1:0] check_value_r;
  logic [CANDIDATES-1:0]              check_valid_r;
  logic [CANDIDATES-1:0][ COST_W-1:0] check_next_cost_r;
  logic [CANDIDATES-1:0]              check_next_cost_bit_r;
  logic                               check_list_two_r;
  logic [CANDIDATES-1:0]              taken;
  logic [ LIST_SIZE-1:0][ RANK_W-1:0] survivor;
  int                                 valid_count;
  int                                 active_count;
  int                                 limit;
  int                                 expected_count;

  always_ff @(posedge i_clk) begin
    check_value_r         <= stage1_value_r;
    check_valid_r         <= stage1_candidate_valid_r;
    check_next_cost_r     <= stage1_next_cost_r;
    check_next_cost_bit_r <= stage1_next_cost_bit_r;
    check_list_two_r      <= stage1_list_two_r;
  end

  always_comb begin
    taken = '0;
    active_count = 0;
    valid_count = 0;
    limit = check_list_two_r ? rsl_pkg::FIRST_PASS_LIST : LIST_SIZE;
    for (int j = 0; j < LIST_SIZE; j++) begin
      survivor[j] = {o_parent[j], o_bit[j]};
      if (o_active[j]) begin
        taken[survivor[j]] = 1'b1;
        active_count++;
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      if (check_valid_r[c]) valid_count++;
    end
    expected_count = (valid_count < limit) ? valid_count : limit;
  end

  // Every check starts only in a cycle sampled out of reset, because the
  // disable sees a reset of one edge released already while the antecedent
  // still samples the flops from before it
  a_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> $onehot(
      i_select
  ));

  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> ##2 (o_valid == $past(
        i_valid, 2
    ));
  endproperty
  a_latency :
  assert property (p_latency);

  a_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_valid |-> ##2 (o_frame == $past(
      i_frame, 2
  )));

  a_list_two_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> !$isunknown(
      list_two
  ));

  a_list_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_valid |-> ##2 (o_list_two == $past(
      list_two, 2
  )));

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && o_valid |-> active_count == expected_count);

  for (genvar j = 0; j < LIST_SIZE; j++) begin : g_survivor_check
    a_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && o_valid && o_active[j] |-> (j == 0) || o_active[j-1]);

    a_real :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && o_valid && o_active[j] |-> check_valid_r[survivor[j]]);

    a_next_cost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && o_valid && o_active[j] |->
                     o_next_cost[j] == check_next_cost_r[survivor[j]] &&
                     o_next_cost_bit[j] == check_next_cost_bit_r[survivor[j]]);

    a_normalised :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && o_valid && o_active[j] |->
                     o_metric[j] == ((check_value_r[survivor[j]] - check_value_r[survivor[0]] >
                                      METRIC_LIMIT) ? METRIC_LIMIT[PM_W-1:0] :
                                     PM_W'(check_value_r[survivor[j]] - check_value_r[survivor[0]])));

    for (genvar c = 0; c < CANDIDATES; c++) begin : g_against
      a_smallest :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_rst_n && o_valid && o_active[j] && check_valid_r[c] && !taken[c] |->
                       (check_value_r[survivor[j]] < check_value_r[c]) ||
                       ((check_value_r[survivor[j]] == check_value_r[c]) &&
                        (int'(survivor[j]) < c)));
    end

    for (genvar k = j + 1; k < LIST_SIZE; k++) begin : g_order
      a_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_rst_n && o_valid && o_active[k] |->
                       (check_value_r[survivor[j]] < check_value_r[survivor[k]]) ||
                       ((check_value_r[survivor[j]] == check_value_r[survivor[k]]) &&
                        (survivor[j] < survivor[k])));
    end
  end
`endif

endmodule
