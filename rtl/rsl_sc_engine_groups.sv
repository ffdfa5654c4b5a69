// PE groups A to E of the SC engine and their hookup to the frames.
//
// Each granted operation goes to the group of its stage with its frame's
// fetch, read from the frame's path memory or, for the top stage, straight
// from the mother-code buffer. We merge the groups' results back by frame:
// the row to write, the row sums of rate-0 and repetition nodes, and the
// rows of rate-1 and SPC nodes, which go to the node unit instead.
module rsl_sc_engine_groups
  import rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::LLR_W, rsl_pkg::LOG_N_MIN;
  import rsl_pkg::MOTHER_BUFFERS, rsl_pkg::N_LOG_W, rsl_pkg::NODE_LLRS;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX,
    parameter int ROW_LLRS = 32,
    parameter int PENALTY_W = 15,
    localparam int N_MAX = 1 << LOG_N_MAX,
    localparam int OP_ROWS = N_MAX / (2 * ROW_LLRS),
    localparam int ROW_W = (OP_ROWS > 1) ? $clog2(OP_ROWS) : 1,
    localparam int UNIT_W = $clog2($clog2(ROW_LLRS) + 3),
    localparam int BUFFER_W = $clog2(MOTHER_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Grants and fetch fields of each frame
    input logic [FRAMES-1:0]               i_grant,
    input logic [FRAMES-1:0][  UNIT_W-1:0] i_req_unit,
    input logic [FRAMES-1:0][ N_LOG_W-1:0] i_fetch_stage,
    input logic [FRAMES-1:0][   ROW_W-1:0] i_fetch_row,
    input logic [FRAMES-1:0]               i_fetch_kind_g,
    input logic [FRAMES-1:0]               i_fetch_first,
    input logic [FRAMES-1:0]               i_fetch_last,
    input logic [FRAMES-1:0]               i_fetch_rate0,
    input logic [FRAMES-1:0]               i_fetch_node,
    input logic [FRAMES-1:0]               i_fetch_rep,
    input logic [FRAMES-1:0]               i_fetch_mother,
    input logic [FRAMES-1:0][ N_LOG_W-1:0] i_n_log2,
    input logic [FRAMES-1:0][BUFFER_W-1:0] i_buffer,

    // Operands
    input logic [MOTHER_BUFFERS-1:0][N_MAX-1:0][LLR_W-1:0] i_mother_llr,
    input logic [FRAMES-1:0][LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] i_rd_low,
    input logic [FRAMES-1:0][LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] i_rd_high,
    input logic [FRAMES-1:0][LIST_SIZE-1:0][ROW_LLRS-1:0] i_ps_bits,

    // Write-back of each frame
    output logic [FRAMES-1:0]                                         o_wr_valid,
    output logic [FRAMES-1:0]                                         o_wr_first,
    output logic [FRAMES-1:0][  N_LOG_W-1:0]                          o_wr_stage,
    output logic [FRAMES-1:0][    ROW_W-1:0]                          o_wr_row,
    output logic [FRAMES-1:0][LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] o_wr_data,

    // Row sums of each frame
    output logic [FRAMES-1:0]                               o_penalty_valid,
    output logic [FRAMES-1:0]                               o_penalty_first,
    output logic [FRAMES-1:0]                               o_penalty_last,
    output logic [FRAMES-1:0][LIST_SIZE-1:0][PENALTY_W-1:0] o_penalty,
    output logic [FRAMES-1:0][LIST_SIZE-1:0][PENALTY_W-1:0] o_penalty_pos,

    // Node rows of each frame, in the compute cycle
    output logic [FRAMES-1:0]                                          o_node_load,
    output logic [FRAMES-1:0][  N_LOG_W-1:0]                           o_node_stage,
    output logic [FRAMES-1:0][LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] o_node_row
);

  localparam int GROUPS = $clog2(ROW_LLRS);

  typedef logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] row_t;

  // Top-stage rows straight from the mother-code buffer
  function automatic row_t mother_row(input logic [N_MAX-1:0][LLR_W-1:0] llr,
                                      input logic [N_LOG_W-1:0] n, input logic [ROW_W-1:0] row,
                                      input logic high);
    row_t result;
    int   half;
    int   base;
    result = '0;
    for (int size = LOG_N_MIN; size <= LOG_N_MAX; size++) begin
      if (n == N_LOG_W'(size)) begin
        half = 1 << (size - 1);
        for (int k = 0; k < ROW_LLRS; k++) begin
          if (half >= ROW_LLRS || k < half) begin
            base = (half >= ROW_LLRS) ? ROW_LLRS * int'(row) + k : k;
            for (int p = 0; p < LIST_SIZE; p++) result[p][k] = llr[(high?half : 0)+base];
          end
        end
      end
    end
    return result;
  endfunction

  row_t [FRAMES-1:0] fetch_low;
  row_t [FRAMES-1:0] fetch_high;
  logic [FRAMES-1:0][N_MAX-1:0][LLR_W-1:0] mother_llr;

  // Each frame's buffer, selected by comparison rather than by index,
  // because with three buffers an index read could pass the last one
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      mother_llr[f] = i_mother_llr[0];
      for (int b = 1; b < MOTHER_BUFFERS; b++) begin
        if (i_buffer[f] == BUFFER_W'(b)) mother_llr[f] = i_mother_llr[b];
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      if (i_fetch_mother[f]) begin
        fetch_low[f]  = mother_row(mother_llr[f], i_n_log2[f], i_fetch_row[f], 1'b0);
        fetch_high[f] = mother_row(mother_llr[f], i_n_log2[f], i_fetch_row[f], 1'b1);
      end else begin
        fetch_low[f]  = i_rd_low[f];
        fetch_high[f] = i_rd_high[f];
      end
    end
  end

  // Groups
  logic [GROUPS-1:0]                               group_issue;
  logic [GROUPS-1:0][  FRAME_W-1:0]                group_frame;
  logic [GROUPS-1:0]                               group_valid;
  logic [GROUPS-1:0][  FRAME_W-1:0]                group_out_frame;
  logic [GROUPS-1:0][  N_LOG_W-1:0]                group_child_stage;
  logic [GROUPS-1:0][    ROW_W-1:0]                group_row;
  logic [GROUPS-1:0]                               group_first;
  logic [GROUPS-1:0]                               group_write;
  logic [GROUPS-1:0][LIST_SIZE-1:0][ ROW_LLRS-1:0] group_ps_bits;
  row_t [GROUPS-1:0]                               group_data;
  logic [GROUPS-1:0]                               group_node_valid;
  logic [GROUPS-1:0]                               group_penalty_valid;
  logic [GROUPS-1:0][  FRAME_W-1:0]                group_penalty_frame;
  logic [GROUPS-1:0]                               group_penalty_first;
  logic [GROUPS-1:0]                               group_penalty_last;
  logic [GROUPS-1:0][LIST_SIZE-1:0][PENALTY_W-1:0] group_penalty;
  logic [GROUPS-1:0][LIST_SIZE-1:0][PENALTY_W-1:0] group_penalty_pos;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_issue[g] = 1'b0;
      group_frame[g] = '0;
      for (int f = 0; f < FRAMES; f++) begin
        if (i_grant[f] && i_req_unit[f] == UNIT_W'(g)) begin
          group_issue[g] = 1'b1;
          group_frame[g] = FRAME_W'(f);
        end
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    rsl_sc_pe_group #(
        .WIDTH    (ROW_LLRS >> g),
        .ROW_LLRS (ROW_LLRS),
        .PENALTY_W(PENALTY_W),
        .LIST_SIZE(LIST_SIZE),
        .LOG_N_MAX(LOG_N_MAX)
    ) u_group (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_issue        (group_issue[g]),
        .i_frame        (group_frame[g]),
        .i_kind_g       (i_fetch_kind_g[group_frame[g]]),
        .i_child_stage  (i_fetch_stage[group_frame[g]] - 1'b1),
        .i_row          (i_fetch_row[group_frame[g]]),
        .i_first        (i_fetch_first[group_frame[g]]),
        .i_last         (i_fetch_last[group_frame[g]]),
        .i_rate0        (i_fetch_rate0[group_frame[g]]),
        .i_node         (i_fetch_node[group_frame[g]]),
        .i_low          (fetch_low[group_frame[g]]),
        .i_high         (fetch_high[group_frame[g]]),
        .o_valid        (group_valid[g]),
        .o_frame        (group_out_frame[g]),
        .o_child_stage  (group_child_stage[g]),
        .o_row          (group_row[g]),
        .o_first        (group_first[g]),
        .o_write        (group_write[g]),
        .i_ps_bits      (group_ps_bits[g]),
        .o_data         (group_data[g]),
        .o_node_valid   (group_node_valid[g]),
        .o_penalty_valid(group_penalty_valid[g]),
        .o_penalty_frame(group_penalty_frame[g]),
        .o_penalty_first(group_penalty_first[g]),
        .o_penalty_last (group_penalty_last[g]),
        .o_penalty      (group_penalty[g]),
        .o_penalty_pos  (group_penalty_pos[g])
    );

    assign group_ps_bits[g] = i_ps_bits[group_out_frame[g]];
  end

  // Write-back fields of each frame, merged from the groups' issue and
  // registered beside the groups' own fetch registers. The path memory's write
  // and partial-sum selects then start at a flop instead of behind the merge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= '0;
      o_wr_first <= '0;
      o_wr_stage <= '0;
      o_wr_row   <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        logic               valid;
        logic               first;
        logic [N_LOG_W-1:0] stage;
        logic [  ROW_W-1:0] row;
        valid = 1'b0;
        first = 1'b0;
        stage = '0;
        row   = '0;
        for (int g = 0; g < GROUPS; g++) begin
          if (group_issue[g] && group_frame[g] == FRAME_W'(f)) begin
            valid = valid | !(i_fetch_rate0[f] || i_fetch_node[f]);
            first = first | i_fetch_first[f];
            stage = stage | (i_fetch_stage[f] - 1'b1);
            row   = row | i_fetch_row[f];
          end
        end
        o_wr_valid[f] <= valid;
        o_wr_first[f] <= first;
        o_wr_stage[f] <= stage;
        o_wr_row[f]   <= row;
      end
    end
  end

  // Row-sum selects by group and frame, registered from the issue beside the
  // groups' own three-cycle sum pipeline. The sums then fan out to the frames
  // from flops, with a copy of their own for the positive sums, which only
  // a repetition node reads.
  logic [2:0][GROUPS-1:0][FRAMES-1:0] sum_for_r;
  logic [2:0][GROUPS-1:0][FRAMES-1:0] pos_for_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_for_r <= '0;
      pos_for_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int f = 0; f < FRAMES; f++) begin
          sum_for_r[0][g][f] <= group_issue[g] && group_frame[g] == FRAME_W'(f) && i_fetch_rate0[f];
          pos_for_r[0][g][f] <= group_issue[g] && group_frame[g] == FRAME_W'(f) && i_fetch_rep[f];
        end
      end
      sum_for_r[2:1] <= sum_for_r[1:0];
      pos_for_r[2:1] <= pos_for_r[1:0];
    end
  end

  // Write data, row sums and node rows, at most one group per frame and
  // cycle, so an OR of the hits rather than a priority chain
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      o_wr_data[f]       = '0;
      o_penalty_valid[f] = 1'b0;
      o_penalty_first[f] = 1'b0;
      o_penalty_last[f]  = 1'b0;
      o_penalty[f]       = '0;
      o_penalty_pos[f]   = '0;
      o_node_load[f]     = 1'b0;
      o_node_stage[f]    = '0;
      o_node_row[f]      = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_valid[g] && group_out_frame[g] == FRAME_W'(f)) begin
          o_wr_data[f] = o_wr_data[f] | group_data[g];
        end
        if (group_node_valid[g] && group_out_frame[g] == FRAME_W'(f)) begin
          o_node_load[f]  = 1'b1;
          o_node_stage[f] = o_node_stage[f] | group_child_stage[g];
          for (int p = 0; p < LIST_SIZE; p++) begin
            for (int k = 0; k < NODE_LLRS; k++) begin
              o_node_row[f][p][k] = o_node_row[f][p][k] | group_data[g][p][k];
            end
          end
        end
        if (sum_for_r[2][g][f]) begin
          o_penalty_valid[f] = 1'b1;
          o_penalty_first[f] = o_penalty_first[f] | group_penalty_first[g];
          o_penalty_last[f]  = o_penalty_last[f] | group_penalty_last[g];
          o_penalty[f]       = o_penalty[f] | group_penalty[g];
        end
        if (pos_for_r[2][g][f]) o_penalty_pos[f] = o_penalty_pos[f] | group_penalty_pos[g];
      end
    end
  end

`ifndef SYNTHESIS
  // One write-back, one node row and one row sum per frame and cycle
  logic [FRAMES-1:0] writers_ok;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      int writers;
      int nodes;
      int penalties;
      writers   = 0;
      nodes     = 0;
      penalties = 0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_valid[g] && group_out_frame[g] == FRAME_W'(f)) writers++;
        if (group_node_valid[g] && group_out_frame[g] == FRAME_W'(f)) nodes++;
        if (group_penalty_valid[g] && group_penalty_frame[g] == FRAME_W'(f)) penalties++;
      end
      writers_ok[f] = writers <= 1 && nodes <= 1 && penalties <= 1;
    end
  end

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &writers_ok);

  // The registered sum selects match the groups' own sum outputs
  for (genvar g = 0; g < GROUPS; g++) begin : g_sum_check
    for (genvar f = 0; f < FRAMES; f++) begin : g_frame
      a_sum_select :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       sum_for_r[2][g][f] ==
                       (group_penalty_valid[g] && group_penalty_frame[g] == FRAME_W'(f)));

      a_pos_select :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       pos_for_r[2][g][f] |-> sum_for_r[2][g][f]);
    end
  end

  // Node rows come only from groups whose row fits the node unit
  for (genvar g = 0; g < GROUPS; g++) begin : g_node_check
    if ((ROW_LLRS >> g) > NODE_LLRS) begin : g_wide
      a_no_node_row :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !group_node_valid[g]);
    end
  end

  // The write-back fields registered at issue match what the groups present
  logic [FRAMES-1:0]              group_wr_valid;
  logic [FRAMES-1:0]              group_wr_first;
  logic [FRAMES-1:0][N_LOG_W-1:0] group_wr_stage;
  logic [FRAMES-1:0][  ROW_W-1:0] group_wr_row;

  always_comb begin
    group_wr_valid = '0;
    group_wr_first = '0;
    group_wr_stage = '0;
    group_wr_row   = '0;
    for (int f = 0; f < FRAMES; f++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (group_valid[g] && group_out_frame[g] == FRAME_W'(f)) begin
          group_wr_valid[f] = group_wr_valid[f] | group_write[g];
          group_wr_first[f] = group_wr_first[f] | group_first[g];
          group_wr_stage[f] = group_wr_stage[f] | group_child_stage[g];
          group_wr_row[f]   = group_wr_row[f] | group_row[g];
        end
      end
    end
  end

  a_write_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   {o_wr_valid, o_wr_first, o_wr_stage, o_wr_row} ==
                   {group_wr_valid, group_wr_first, group_wr_stage, group_wr_row});
`endif

endmodule
