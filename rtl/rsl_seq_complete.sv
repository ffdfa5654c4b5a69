// Complete commands of finished candidates for the stage channel
//
// We take the lowest entry that the table reports finished, read its start
// time in the next cycle and offer the complete command in the cycle after
// that, until the channel takes it. The rule of the command is late unless ok
// for a candidate that was cut at expiry.
module rsl_seq_complete
  import rsl_seq_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic [ENTRIES-1:0] i_request,
    input logic [ENTRIES-1:0] i_ctx,
    input logic [ENTRIES-1:0] i_cut,
    input logic [ENTRIES-1:0] i_ok_seen,
    input logic [ENTRIES-1:0] i_started,
    input logic [ENTRIES-1:0][TIME_W-1:0] i_start_time,
    input hist_fields_t [ENTRIES-1:0] i_hist_fields,
    // Entry whose command the channel took this cycle
    output logic o_taken,
    output logic [INDEX_W-1:0] o_entry,
    // Complete command for the stage channel
    output logic o_complete_valid,
    output stage_cmd_t o_complete,
    output logic o_complete_late,
    input logic i_complete_grant
);

  import rsl_pkg::*;

  logic                       complete_valid_r;
  logic                       complete_valid_nxt;
  logic         [INDEX_W-1:0] complete_entry_r;
  logic         [INDEX_W-1:0] complete_entry_nxt;
  logic                       complete_fetch_r;
  logic                       complete_offer_r;
  logic                       complete_started_r;
  logic         [ TIME_W-1:0] complete_start_r;
  hist_fields_t               complete_hist_r;

  always_comb begin
    complete_valid_nxt = complete_valid_r;
    complete_entry_nxt = complete_entry_r;
    if (complete_valid_r && i_complete_grant) begin
      complete_valid_nxt = 1'b0;
    end
    if (!complete_valid_r && (|i_request)) begin
      complete_valid_nxt = 1'b1;
      complete_entry_nxt = INDEX_W'(first_index(entry_vector_t'(i_request)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      complete_valid_r <= 1'b0;
    end else begin
      complete_valid_r <= complete_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    complete_entry_r <= complete_entry_nxt;
  end

  // Start time of the offered record: fetch it one cycle, then offer. It is
  // fetched one lower because the writer subtracts it from a registered time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      complete_fetch_r <= 1'b0;
      complete_offer_r <= 1'b0;
    end else if (complete_offer_r) begin
      complete_offer_r <= !i_complete_grant;
    end else begin
      complete_fetch_r <= complete_valid_r && !complete_fetch_r;
      complete_offer_r <= complete_fetch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete_valid_r && !complete_fetch_r && !complete_offer_r) begin
      complete_started_r <= i_started[complete_entry_r];
      complete_start_r   <= i_start_time[complete_entry_r];
      complete_hist_r    <= i_hist_fields[complete_entry_r];
    end
  end

  // Complete command
  always_comb begin
    o_complete = '0;
    o_complete.op = STAGE_COMPLETE;
    o_complete.entry = ENTRY_W'(complete_entry_r);
    o_complete.slot_ctx = i_ctx[complete_entry_r];
    o_complete.counted = 1'b1;
    o_complete.rule = i_cut[complete_entry_r] ? RULE_LATE_UNLESS_OK : RULE_BEST;
    o_complete.started = complete_started_r;
    o_complete.start_time = complete_start_r;
    o_complete.hist = complete_hist_r;
  end

  assign o_complete_valid = complete_offer_r;
  assign o_complete_late = i_cut[complete_entry_r] && !i_ok_seen[complete_entry_r];
  assign o_taken = complete_valid_r && i_complete_grant;
  assign o_entry = complete_entry_r;

  // Assertions
`ifndef SYNTHESIS
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      complete_offer_r |-> complete_valid_r)
  else $error("rsl_seq_complete: offer with no entry");

  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (complete_valid_r && i_complete_grant) |-> complete_offer_r)
  else $error("rsl_seq_complete: entry taken before its start time was read");

  a_entry_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (i_rst_n && complete_valid_r && !i_complete_grant) |=> $stable(
      complete_entry_r
  ))
  else $error("rsl_seq_complete: entry changed while offered");

  a_still_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      complete_offer_r |-> i_request[complete_entry_r])
  else $error("rsl_seq_complete: offered entry is no longer finished");
`endif

endmodule
