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
    input logic [FRAME_W-1:0] sorted_frame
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
    .sorted_frame  (sorted_frame)
);
