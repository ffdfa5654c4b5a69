// Cover points of the SC engine
module cover_engine
  import rsl_pkg::*;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    localparam int PATH_W = $clog2(LIST_SIZE)
) (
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
    input logic       [FRAMES-1:0]              node_load,

    // Adaptive list
    input logic [    FRAMES-1:0]                 list_two,
    input logic [    FRAMES-1:0]                 in_pass,
    input logic [    FRAMES-1:0]                 restart_wait,
    input logic [    FRAMES-1:0]                 restart,
    input logic [    FRAMES-1:0]                 first_stop,
    input logic [    FRAMES-1:0]                 node_pending,
    input logic [    FRAMES-1:0]                 crc_idle,
    input logic                                  final_valid,
    input logic [   FRAME_W-1:0]                 final_frame,
    input logic [RNTI_SLOTS-1:0]                 final_ok_mask,
    input logic [    FRAMES-1:0][RNTI_SLOTS-1:0] slots_valid,

    // SFN check
    input logic [FRAMES-1:0]                            start,
    input logic [FRAMES-1:0]                            et_stop,
    input logic [FRAMES-1:0]                            crc_apply,
    input logic [FRAMES-1:0]                            crc_applied,
    input logic [FRAMES-1:0][LIST_SIZE-1:0]             crc_sfn_clear,
    input logic [FRAMES-1:0][LIST_SIZE-1:0]             crc_step_active,
    input logic [FRAMES-1:0][LIST_SIZE-1:0][PATH_W-1:0] crc_step_parent,
    input logic [FRAMES-1:0][LIST_SIZE-1:0]             crc_alive_any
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

  // Restarts in each frame, and both frames in first passes at once
  restart_frame0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) restart[0]);

  restart_frame1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) restart[1]);

  first_pass_both_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &(list_two & in_pass));

  // First-pass work in flight when the pass stops early or while its frame
  // waits to restart: a leaf sort or split in the sorter, a split chain, a
  // node row and CRC queue work
  logic [FRAMES-1:0] sort_in_wait;
  logic [FRAMES-1:0] chain_at_stop;
  logic [FRAMES-1:0] row_at_stop;
  logic [FRAMES-1:0] crc_at_stop;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      sort_in_wait[f]  = restart_wait[f] && ((stage1_valid && stage1_frame == FRAME_W'(f)) ||
                                             (sorted_valid && sorted_frame == FRAME_W'(f)));
      chain_at_stop[f] = first_stop[f] && node_sort[f];
      row_at_stop[f]   = first_stop[f] && (node_load[f] || node_pending[f]);
      crc_at_stop[f]   = (first_stop[f] || (restart_wait[f] && !restart[f])) && !crc_idle[f];
    end
  end

  restart_sort_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |sort_in_wait);

  restart_split_chain_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |chain_at_stop);

  restart_node_row_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |row_at_stop);

  restart_crc_queue_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |crc_at_stop);

  // Aborts in a first pass, in the wait before a restart, in the restart
  // cycle and in a second pass
  abort_in_first_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(frames_aborted & list_two & in_pass));

  abort_in_restart_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  |(frames_aborted & restart_wait & ~restart));

  abort_in_restart_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(frames_aborted & restart));

  logic [FRAMES-1:0] second_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_pass_r <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (restart[f]) second_pass_r[f] <= 1'b1;
        else if (!frames_busy[f]) second_pass_r[f] <= 1'b0;
      end
    end
  end

  abort_in_second_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  |(frames_aborted & second_pass_r & in_pass));

  // One frame in its first pass while the other runs its second
  frames_in_both_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  (list_two[0] && in_pass[0] && second_pass_r[1] && in_pass[1]) ||
                  (list_two[1] && in_pass[1] && second_pass_r[0] && in_pass[0]));

  // A first pass that passes for some RNTI slots of a shared decode only
  first_pass_partial_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  final_valid && list_two[final_frame] && final_ok_mask != '0 &&
                  final_ok_mask != slots_valid[final_frame]);

  // An early stop on the alive bits after a leaf bit or node in which the SFN
  // check cleared a path that was still alive
  logic [FRAMES-1:0] sfn_cleared;
  logic [FRAMES-1:0] sfn_cleared_r;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      sfn_cleared[f] = 1'b0;
      for (int j = 0; j < LIST_SIZE; j++) begin
        if (crc_apply[f] && crc_sfn_clear[f][j] && crc_step_active[f][j] &&
            crc_alive_any[f][crc_step_parent[f][j]]) begin
          sfn_cleared[f] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfn_cleared_r <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (start[f] || flush[f] || restart[f]) sfn_cleared_r[f] <= 1'b0;
        else if (sfn_cleared[f]) sfn_cleared_r[f] <= 1'b1;
        else if (crc_applied[f]) sfn_cleared_r[f] <= 1'b0;
      end
    end
  end

  early_stop_by_sfn_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(et_stop & sfn_cleared_r));

endmodule

bind rsl_sc_engine cover_engine #(
    .LIST_SIZE(LIST_SIZE)
) u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .frames_busy     (o_frames_busy),
    .frames_aborted  (i_clear ? '0 : flush),
    .flush           (flush),
    .req_sort        (req_sort),
    .sort_chain      (sort_chain),
    .sort_issue      (sort_issue),
    .sort_select     (sort_select),
    .stage1_valid    (u_sort.stage1_valid_r),
    .stage1_frame    (u_sort.stage1_frame_r),
    .sorted_valid    (sorted_valid),
    .sorted_frame    (sorted_frame),
    .node_start      ({g_frame[1].u_frame.node_start, g_frame[0].u_frame.node_start}),
    .node_type       ({g_frame[1].u_frame.node_type, g_frame[0].u_frame.node_type}),
    .node_stage      ({g_frame[1].u_frame.node_stage, g_frame[0].u_frame.node_stage}),
    .node_sort       ({g_frame[1].u_frame.in_node_sort_r, g_frame[0].u_frame.in_node_sort_r}),
    .node_load       (node_load),
    .list_two        (list_two),
    .in_pass         (in_pass),
    .restart_wait    (restart_wait),
    .restart         (restart),
    .first_stop      ({g_frame[1].u_frame.et_stop && list_two[1],
                       g_frame[0].u_frame.et_stop && list_two[0]}),
    .node_pending    (u_node.pending_r),
    .crc_idle        (crc_idle),
    .final_valid     (crc_final_valid),
    .final_frame     (crc_final_frame),
    .final_ok_mask   (crc_final_ok_mask),
    .slots_valid     ({u_crc.start_alive_r[1], u_crc.start_alive_r[0]}),
    .start           (start),
    .et_stop         ({g_frame[1].u_frame.et_stop, g_frame[0].u_frame.et_stop}),
    .crc_apply       (u_crc.apply),
    .crc_applied     (crc_applied),
    .crc_sfn_clear   ({u_crc.sfn_clear[1], u_crc.sfn_clear[0]}),
    .crc_step_active ({u_crc.step_active[1], u_crc.step_active[0]}),
    .crc_step_parent ({u_crc.step_parent[1], u_crc.step_parent[0]}),
    .crc_alive_any   (crc_alive_any)
);
