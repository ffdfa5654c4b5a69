// Merges of an accepted decode outcome into the candidates it answers
//
// The table tells us which candidate sizes the outcome's decode answers and
// whether it takes the outcome. When it does, each of those sizes whose own
// RNTIs include one that passed gets a merge flag. We
// hold the outcome, with the decode's RNTI set and A, until every flag has
// gone out as a merge command, and take no other outcome meanwhile. A merge
// command names the candidate's lowest RNTI slot that passed.
module rsl_seq_merge
  import rsl_seq_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic [ENTRIES-1:0] i_busy,
    input logic [ENTRIES-1:0] i_ctx,
    input logic [ENTRIES-1:0][2:0] i_rnti_count,
    input rnti_map_t [ENTRIES-1:0][DEC_SIZES-1:0] i_map,
    // Outcome, whether it is taken, and the candidate sizes it answers
    input rsl_pkg::dec_outcome_t i_outcome,
    input rnti_set_t i_outcome_rnti,
    input logic [rsl_pkg::A_W-1:0] i_outcome_a,
    input logic i_take,
    input logic [ENTRIES-1:0][DEC_SIZES-1:0] i_answered,
    output logic o_held,
    // Entries with a merge still to send, and entries that merged an ok
    output logic [ENTRIES-1:0] o_merge_due,
    output logic [ENTRIES-1:0] o_ok_seen,
    input logic i_commit,
    input logic [INDEX_W-1:0] i_commit_entry,
    // Merge commands for the stage channel
    output logic o_merge_valid,
    output stage_cmd_t o_merge,
    input logic i_merge_grant
);

  import rsl_pkg::*;

  logic         [ENTRIES-1:0][DEC_SIZES-1:0] merge_r;
  logic         [ENTRIES-1:0][DEC_SIZES-1:0] merge_nxt;
  logic         [ENTRIES-1:0][DEC_SIZES-1:0] merge_hit;
  logic         [ENTRIES-1:0]                merge_request;
  logic         [ENTRIES-1:0]                ok_seen_r;
  logic         [ENTRIES-1:0]                ok_seen_nxt;
  logic                                      held_valid_r;
  logic                                      held_valid_nxt;
  dec_outcome_t                              held_r;
  dec_outcome_t                              held_nxt;
  rnti_set_t                                 held_rnti_r;
  rnti_set_t                                 held_rnti_nxt;
  logic         [    A_W-1:0]                held_a_r;
  logic         [    A_W-1:0]                held_a_nxt;
  logic                                      merge_valid_r;
  logic                                      merge_valid_nxt;
  logic         [INDEX_W-1:0]                merge_entry_r;
  logic         [INDEX_W-1:0]                merge_entry_nxt;
  logic                                      merge_size_r;
  logic                                      merge_size_nxt;

  // Candidates for which one of their own RNTIs passed
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < DEC_SIZES; s++) begin
        logic candidate_ok;
        candidate_ok = 1'b0;
        for (int k = 0; k < RNTI_SLOTS; k++) begin
          if ((3'(k) < i_rnti_count[i]) && i_outcome.ok_mask[i_map[i][s][k]]) begin
            candidate_ok = 1'b1;
          end
        end
        merge_hit[i][s] = i_answered[i][s] && (i_outcome.status == OUTCOME_OK) && candidate_ok;
      end
      merge_request[i] = |merge_r[i];
      o_merge_due[i]   = (|merge_r[i]) || (merge_valid_r && (merge_entry_r == INDEX_W'(i)));
    end
  end

  // Next state
  always_comb begin
    merge_nxt       = i_take ? (merge_r | merge_hit) : merge_r;
    ok_seen_nxt     = ok_seen_r;
    held_valid_nxt  = held_valid_r;
    held_nxt        = held_r;
    held_rnti_nxt   = held_rnti_r;
    held_a_nxt      = held_a_r;
    merge_valid_nxt = merge_valid_r;
    merge_entry_nxt = merge_entry_r;
    merge_size_nxt  = merge_size_r;

    // The held fields follow the port while nothing is held, which keeps the
    // tag check out of their enables. They are read only while held.
    if (!held_valid_r) begin
      held_nxt = i_outcome;
      held_rnti_nxt = i_outcome_rnti;
      held_a_nxt = i_outcome_a;
    end

    if (i_take && (|merge_hit)) begin
      held_valid_nxt = 1'b1;
    end

    if (merge_valid_r && i_merge_grant) begin
      merge_nxt[merge_entry_r][merge_size_r] = 1'b0;
      ok_seen_nxt[merge_entry_r] = 1'b1;
      merge_valid_nxt = 1'b0;
    end

    if (!merge_valid_r && (|merge_request)) begin
      merge_valid_nxt = 1'b1;
      merge_entry_nxt = INDEX_W'(first_index(entry_vector_t'(merge_request)));
      merge_size_nxt  = !merge_r[merge_entry_nxt][0];
    end

    if (held_valid_r && !(|merge_nxt)) begin
      held_valid_nxt = 1'b0;
    end

    if (i_commit) begin
      merge_nxt[i_commit_entry]   = '0;
      ok_seen_nxt[i_commit_entry] = 1'b0;
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      merge_r       <= '0;
      ok_seen_r     <= '0;
      held_valid_r  <= 1'b0;
      merge_valid_r <= 1'b0;
    end else begin
      merge_r       <= merge_nxt;
      ok_seen_r     <= ok_seen_nxt;
      held_valid_r  <= held_valid_nxt;
      merge_valid_r <= merge_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    held_r        <= held_nxt;
    held_rnti_r   <= held_rnti_nxt;
    held_a_r      <= held_a_nxt;
    merge_entry_r <= merge_entry_nxt;
    merge_size_r  <= merge_size_nxt;
  end

  assign o_held = held_valid_r;
  assign o_ok_seen = ok_seen_r;

  // Merge command for one candidate: lowest RNTI slot of the candidate that passed
  always_comb begin
    logic found;
    o_merge = '0;
    o_merge.op = STAGE_MERGE;
    o_merge.entry = ENTRY_W'(merge_entry_r);
    o_merge.slot_ctx = i_ctx[merge_entry_r];
    o_merge.status = STATUS_OK;
    o_merge.a = held_a_r;
    o_merge.metric = held_r.metric;
    o_merge.list_size = held_r.list_size;
    o_merge.payload = held_r.payload;
    o_merge.size_index = merge_size_r;
    found = 1'b0;
    for (int k = 0; k < RNTI_SLOTS; k++) begin
      logic [RNTI_SLOT_W-1:0] slot;
      slot = i_map[merge_entry_r][merge_size_r][k];
      if (!found && (3'(k) < i_rnti_count[merge_entry_r]) && held_r.ok_mask[slot]) begin
        found = 1'b1;
        o_merge.rnti_slot = RNTI_SLOT_W'(k);
        o_merge.rnti = held_rnti_r[slot];
      end
    end
  end

  assign o_merge_valid = merge_valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_merge_into_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (merge_valid_r && i_merge_grant) |-> i_busy[merge_entry_r])
  else $error("rsl_seq_merge: merge into a free entry");

  a_set_while_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_take |-> !held_valid_r)
  else $error("rsl_seq_merge: outcome accepted while another is held");

  a_offer_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      merge_valid_r |-> merge_r[merge_entry_r][merge_size_r])
  else $error("rsl_seq_merge: merge offered for a size with no flag");

  a_held_while_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) (|merge_r) |-> held_valid_r)
  else $error("rsl_seq_merge: merge flag set with no held outcome");

  a_merge_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (merge_valid_r && i_merge_grant) |-> held_r.ok_mask != '0)
  else $error("rsl_seq_merge: merge of an outcome with no RNTI passed");
`endif

endmodule
