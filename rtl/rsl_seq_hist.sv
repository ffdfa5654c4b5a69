// PBCH history state of the candidate table
//
// We keep per entry whether the candidate is a history candidate or solo, its
// keep entry and the report of its history pass, and hold the history request
// with the SFN check in a RAM that the dispatcher reads for the job. A history
// candidate is held back while an older one of either slot is still pending,
// which we find through the table's age matrix, so history passes run in
// admission order.
module rsl_seq_hist
  import rsl_seq_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    // Commit of a new candidate
    input logic i_commit,
    input logic [INDEX_W-1:0] i_commit_entry,
    input logic i_commit_history,
    input logic i_commit_solo,
    input hist_job_t i_commit_job,
    // Start order
    input logic [ENTRIES-1:0] i_start_open,
    input logic [ENTRIES-1:0][ENTRIES-1:0] i_older,
    output logic [ENTRIES-1:0] o_history,
    output logic [ENTRIES-1:0] o_solo,
    output logic [ENTRIES-1:0] o_start_hold,
    // Request of the picked entry, one cycle after the read
    input logic i_read,
    input logic [INDEX_W-1:0] i_read_entry,
    output hist_job_t o_read_job,
    // Report of a history pass, already checked against the entry
    input logic i_report_take,
    input logic [INDEX_W-1:0] i_report_entry,
    input rsl_pkg::hist_report_t i_report,
    // Record fields per entry
    output hist_fields_t [ENTRIES-1:0] o_fields
);

  import rsl_pkg::*;

  logic         [ENTRIES-1:0]                   history_r;
  logic         [ENTRIES-1:0]                   solo_r;
  logic         [ENTRIES-1:0]                   keep_r;
  logic         [ENTRIES-1:0][HIST_ENTRY_W-1:0] keep_entry_r;
  hist_report_t [ENTRIES-1:0]                   report_r;
  logic         [ENTRIES-1:0]                   history_open;

  // Flags and report. Kept means nothing without a keep, so we clear it there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      history_r <= '0;
      solo_r    <= '0;
    end else if (i_commit) begin
      history_r[i_commit_entry] <= i_commit_history;
      solo_r[i_commit_entry]    <= i_commit_solo;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      keep_r[i_commit_entry] <= i_commit_job.request.keep;
      keep_entry_r[i_commit_entry] <=
          i_commit_job.request.keep ? i_commit_job.request.keep_entry : '0;
      report_r[i_commit_entry] <= '0;
    end
    if (i_report_take) begin
      report_r[i_report_entry].kept <= i_report.kept && keep_r[i_report_entry];
      report_r[i_report_entry].combined_mask <= i_report.combined_mask;
    end
  end

  // Start order: a history candidate waits for every older history candidate
  // that is still pending, in either slot
  assign history_open = history_r & i_start_open;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_start_hold[i] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (history_open[j] && i_older[j][i]) o_start_hold[i] = 1'b1;
      end
      o_start_hold[i] = o_start_hold[i] && history_r[i];
    end
  end

  // Request store
  rsl_ram_1r1w #(
      .WIDTH($bits(hist_job_t)),
      .DEPTH(ENTRIES)
  ) u_request_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (i_commit),
      .i_wr_addr(i_commit_entry),
      .i_wr_data(i_commit_job),
      .i_rd_en  (i_read),
      .i_rd_addr(i_read_entry),
      .o_rd_data(o_read_job)
  );

  // Record fields
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_fields[i].history = history_r[i];
      o_fields[i].keep_entry = keep_entry_r[i];
      o_fields[i].report = report_r[i];
    end
  end

  assign o_history = history_r;
  assign o_solo = solo_r;

  // Assertions
`ifndef SYNTHESIS
  a_history_is_solo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_commit |-> (!i_commit_history || i_commit_solo))
  else $error("rsl_seq_hist: history candidate committed as shareable");

  a_report_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_report_take |-> history_r[i_report_entry])
  else $error("rsl_seq_hist: history report taken for an entry that is no history candidate");
`endif

endmodule
