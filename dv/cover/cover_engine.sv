// Cover points of the SC engine
module cover_engine
  import rsl_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [ FRAMES-1:0] frames_busy,
    input logic [ FRAMES-1:0] frames_aborted,
    input logic [ FRAMES-1:0] flush,
    input logic [ FRAMES-1:0] req_sort,
    input logic [ FRAMES-1:0] sort_chain,
    input logic               sort_issue,
    input logic [   FRAMES:0] sort_select,
    input logic               stage1_valid,
    input logic [FRAME_W-1:0] stage1_frame,
    input logic               sorted_valid,
    input logic [FRAME_W-1:0] sorted_frame,

    // Fast nodes
    input logic       [FRAMES-1:0]              node_start,
    input node_type_e [FRAMES-1:0]              node_type,
    input logic       [FRAMES-1:0][N_LOG_W-1:0] node_stage,
    input logic       [FRAMES-1:0]              node_sort,
    input logic       [FRAMES-1:0]              node_load
);

  // Chained sort against the other frame's sort request
  logic chain_meets_sort;

  always_comb begin
    chain_meets_sort = 1'b0;
    for (int f = 0; f < FRAMES; f++) begin
      if (sort_chain[f] && req_sort[FRAMES-1-f]) chain_meets_sort = 1'b1;
    end
  end

  // Chained sorts in the sorter's two stages. Source 0 of the sorter's select
  // is the chained request, and the sorter carries no such flag of its own.
  logic chain_stage1_r;
  logic chain_output_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_stage1_r <= 1'b0;
      chain_output_r <= 1'b0;
    end else begin
      chain_stage1_r <= sort_issue && sort_select[0];
      chain_output_r <= chain_stage1_r;
    end
  end

  logic flush_hits_chain;

  assign flush_hits_chain = (stage1_valid && chain_stage1_r && flush[stage1_frame]) ||
                            (sorted_valid && chain_output_r && flush[sorted_frame]);

  two_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &frames_busy);

  // A frame flushed by an abort of its slot context
  abort_in_engine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |frames_aborted);

  chain_meets_frame_sort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) chain_meets_sort);

  // An abort or a clear of the frame whose chained sort is in stage 1 or
  // in the sorter's output flops
  flush_hits_chain_in_sorter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_hits_chain);

  // Each fast node type at each stage it is decoded at, in each frame
  logic [FRAMES-1:0][NODE_SPC:0][FROZEN_NODE_STAGE_HI:0] node_seen;

  always_comb begin
    node_seen = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (node_start[f]) node_seen[f][node_type[f]][node_stage[f]] = 1'b1;
    end
  end

  node_f0_rep_s2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_REP][2]);

  node_f0_rep_s3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_REP][3]);

  node_f0_rep_s4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_REP][4]);

  node_f0_rep_s5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_REP][5]);

  node_f0_rep_s6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_REP][6]);

  node_f0_rep_s7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_REP][7]);

  node_f0_rep_s8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_REP][8]);

  node_f0_rate1_s2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_RATE1][2]);

  node_f0_rate1_s3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_RATE1][3]);

  node_f0_rate1_s4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_RATE1][4]);

  node_f0_spc_s2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_SPC][2]);

  node_f0_spc_s3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_SPC][3]);

  node_f0_spc_s4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[0][NODE_SPC][4]);

  node_f1_rep_s2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_REP][2]);

  node_f1_rep_s3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_REP][3]);

  node_f1_rep_s4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_REP][4]);

  node_f1_rep_s5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_REP][5]);

  node_f1_rep_s6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_REP][6]);

  node_f1_rep_s7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_REP][7]);

  node_f1_rep_s8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_REP][8]);

  node_f1_rate1_s2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_RATE1][2]);

  node_f1_rate1_s3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_RATE1][3]);

  node_f1_rate1_s4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_RATE1][4]);

  node_f1_spc_s2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_SPC][2]);

  node_f1_spc_s3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_SPC][3]);

  node_f1_spc_s4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_seen[1][NODE_SPC][4]);

  // A chained split against the other frame's sort request, an abort of a
  // frame with a split in the sorter, and node rows of both frames at once
  logic node_chain_meets_sort;
  logic abort_hits_node_chain;

  always_comb begin
    node_chain_meets_sort = 1'b0;
    abort_hits_node_chain = 1'b0;
    for (int f = 0; f < FRAMES; f++) begin
      if (node_sort[f] && sort_chain[f] && req_sort[FRAMES-1-f]) node_chain_meets_sort = 1'b1;
      if (node_sort[f] && frames_aborted[f]) abort_hits_node_chain = 1'b1;
    end
  end

  node_chain_meets_frame_sort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) node_chain_meets_sort);

  abort_hits_node_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_hits_node_chain);

  node_rows_both_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &node_load);

endmodule

bind rsl_sc_engine cover_engine u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .frames_busy   (o_frames_busy),
    .frames_aborted(i_clear ? '0 : flush),
    .flush         (flush),
    .req_sort      (req_sort),
    .sort_chain    (sort_chain),
    .sort_issue    (sort_issue),
    .sort_select   (sort_select),
    .stage1_valid  (u_sort.stage1_valid_r),
    .stage1_frame  (u_sort.stage1_frame_r),
    .sorted_valid  (sorted_valid),
    .sorted_frame  (sorted_frame),
    .node_start    ({g_frame[1].u_frame.node_start, g_frame[0].u_frame.node_start}),
    .node_type     ({g_frame[1].u_frame.node_type, g_frame[0].u_frame.node_type}),
    .node_stage    ({g_frame[1].u_frame.node_stage, g_frame[0].u_frame.node_stage}),
    .node_sort     ({g_frame[1].u_frame.in_node_sort_r, g_frame[0].u_frame.in_node_sort_r}),
    .node_load     (node_load)
);
