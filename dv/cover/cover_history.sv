// Cover points of the PBCH history pass: combined sets, skips, keeps, saturation and stops
module cover_history
  import rsl_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             start,
    input hist_request_t                    request,
    input logic          [HIST_ENTRIES-1:0] valid,
    input logic          [HIST_ENTRIES-1:0] combined,
    input logic                             writes,
    input logic                             row_done,
    input logic signed   [  HIST_SUM_W-1:0] total   [32],
    input logic                             busy,
    input logic                             abort,
    input logic                             clear,
    input logic                             finish
);

  logic [HIST_ENTRIES-1:0] named_invalid;
  logic [HIST_ENTRIES-1:0] named_mistagged;
  logic                    sum_over;
  logic                    sum_under;
  logic                    sum_ten_bits;

  always_comb begin
    for (int entry = 0; entry < HIST_ENTRIES; entry++) begin
      named_invalid[entry]   = request.combine_mask[entry] && !valid[entry];
      named_mistagged[entry] = request.combine_mask[entry] && valid[entry] && !combined[entry];
    end
    sum_over = 1'b0;
    sum_under = 1'b0;
    sum_ten_bits = 1'b0;
    for (int lane = 0; lane < 32; lane++) begin
      if ($signed(total[lane]) > $signed(HIST_SUM_W'(LLR_MAX))) sum_over = 1'b1;
      if ($signed(total[lane]) < -$signed(HIST_SUM_W'(LLR_MAX))) sum_under = 1'b1;
      if ($signed(total[lane]) > 511 || $signed(total[lane]) < -512) sum_ten_bits = 1'b1;
    end
  end

  // Combined sets, counted in the cycle after the start
  history_combined_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      start
  ) && $countones(
      combined
  ) == 1);
  history_combined_three_with_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      start
  ) && $countones(
      combined
  ) == 3 && writes);
  history_combined_four :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(start) && combined == '1);

  // Entries of the mask left out at the start
  history_skip_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && named_invalid != '0);
  history_skip_mistagged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && named_mistagged != '0);

  // Keeps that write and keeps that find their entry already valid with the tag
  history_keep_writes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(start) && writes);
  history_keep_already_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      start
  ) && $past(
      request.keep
  ) && !writes);

  // The one saturation, on each side, and sums that need the eleventh bit
  history_saturate_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_done && sum_over);
  history_saturate_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_done && sum_under);
  history_sum_eleven_bits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_done && sum_ten_bits);

  // Stops in a pass, by an abort and by soft reset, and a pass with keep ending
  history_abort_in_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) busy && abort && !clear && writes);
  history_clear_in_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) busy && clear);
  history_keep_completed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) finish && writes);

endmodule

bind rsl_rate_history cover_history u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .start(state_r == PASS_IDLE && i_start),
    .request(i_request),
    .valid(valid_r),
    .combined(combined_r),
    .writes(writes_r),
    .row_done(row_done_r && !stop),
    .total(total_r),
    .busy(state_r != PASS_IDLE),
    .abort(i_abort),
    .clear(i_clear),
    .finish(finish)
);
