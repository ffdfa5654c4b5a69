// Cover points of the PBCH history in the candidate table: start order and pass reports
module cover_seq_hist #(
    parameter int ENTRIES = 64
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [ENTRIES-1:0]              history,
    input logic [ENTRIES-1:0]              pending,
    input logic [ENTRIES-1:0][        1:0] ready,
    input logic [ENTRIES-1:0]              ctx,
    input logic [ENTRIES-1:0][ENTRIES-1:0] older,
    input logic [                     1:0] slot_eligible,
    input logic                            report_valid,
    input logic                            report_live
);

  // A history candidate that could start but for an older one of the other slot
  logic waits_other_slot;

  always_comb begin
    waits_other_slot = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (history[i] && pending[i] && ready[i][0] && slot_eligible[ctx[i]] && history[j] &&
            pending[j] && older[j][i] && (ctx[j] != ctx[i])) begin
          waits_other_slot = 1'b1;
        end
      end
    end
  end

  history_waits_other_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) waits_other_slot);
  history_report_stale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) report_valid && !report_live);

endmodule

bind rsl_seq_table cover_seq_hist #(
    .ENTRIES(TABLE_ENTRIES)
) u_cover_hist (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n && !i_clear),
    .history      (history),
    .pending      (start_open),
    .ready        (entry_ready),
    .ctx          (ctx_r),
    .older        (older_r),
    .slot_eligible(i_slot_eligible),
    .report_valid (i_hist_report_valid),
    .report_live  (report_live)
);
