// Deduplication of a new candidate against the pending decodes of the table
//
// Each size of the candidate is compared with every pending decode of its
// slot context in the first cycle. The second picks the oldest match, the
// third reads that decode's RNTI set, the fourth compares RNTIs and the fifth
// forms the union with the candidate's RNTIs. A size attaches when there is a match and the union has
// at most four members, otherwise it gets the candidate's own RNTI set. A
// solo candidate (a PBCH history candidate or one with the SFN check) matches
// nothing and no other candidate matches a solo decode.
module rsl_seq_dedup
  import rsl_seq_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input  logic                                                                i_clk,
    input  logic                                                                i_rst_n,
    input  logic                                                                i_clear,
    input  logic                                                                i_start,
    input  candidate_t                                                          i_candidate,
    input  logic        [  ENTRIES-1:0][DEC_SIZES-1:0]                          i_pending,
    input  logic        [  ENTRIES-1:0]                                         i_ctx,
    input  logic        [  ENTRIES-1:0]                                         i_solo,
    input  geometry_t   [  ENTRIES-1:0]                                         i_geometry,
    input  logic        [  ENTRIES-1:0][DEC_SIZES-1:0][       rsl_pkg::A_W-1:0] i_a,
    input  logic        [  ENTRIES-1:0][  ENTRIES-1:0]                          i_older,
    input  rnti_set_t   [  ENTRIES-1:0][DEC_SIZES-1:0]                          i_dec_rnti,
    input  logic        [  ENTRIES-1:0][DEC_SIZES-1:0][rsl_pkg::RNTI_SLOTS-1:0] i_dec_valid,
    output logic                                                                o_done,
    output candidate_t                                                          o_candidate,
    output logic        [DEC_SIZES-1:0]                                         o_attach,
    output logic        [DEC_SIZES-1:0][  INDEX_W-1:0]                          o_target_entry,
    output logic        [DEC_SIZES-1:0]                                         o_target_size,
    output rnti_union_t [DEC_SIZES-1:0]                                         o_union
);

  import rsl_pkg::*;

  typedef logic [RNTI_SLOTS-1:0][RNTI_SLOTS-1:0] equal_t;

  // A decode's RNTI set grown by the candidate's RNTIs in order. set_equal[k][m]
  // tells whether candidate RNTI k equals set member m, own_equal[k][j] whether
  // candidate RNTIs k and j are equal. A candidate RNTI that is neither in the
  // set nor equal to an earlier one is fresh, and the r-th fresh RNTI takes the
  // r-th free slot. We count instead of placing one RNTI after the other,
  // because the chained placement was too slow for one cycle.
  function automatic rnti_union_t union_of(
      input rnti_set_t set_rnti, input logic [RNTI_SLOTS-1:0] set_valid, input equal_t set_equal,
      input equal_t own_equal, input rnti_set_t candidate_rnti,
      input logic [RNTI_SLOTS-1:0] in_use);
    localparam int RANK_W = RNTI_SLOT_W + 1;
    rnti_union_t result;
    logic [RNTI_SLOTS-1:0] set_hit;
    logic [RNTI_SLOTS-1:0][RNTI_SLOT_W-1:0] set_slot;
    logic [RNTI_SLOTS-1:0] own_repeat;
    logic [RNTI_SLOTS-1:0][RNTI_SLOT_W-1:0] own_first;
    logic [RNTI_SLOTS-1:0] fresh;
    logic [RNTI_SLOTS-1:0][RANK_W-1:0] rank;
    logic [RNTI_SLOTS-1:0] free_exists;
    logic [RNTI_SLOTS-1:0][RNTI_SLOT_W-1:0] free_slot;
    logic [RNTI_SLOTS-1:0] placed;
    logic [RNTI_SLOTS-1:0][RNTI_SLOT_W-1:0] slot;
    logic [RANK_W-1:0] count;

    // Free slots in order
    count = '0;
    free_exists = '0;
    free_slot = '0;
    for (int m = 0; m < RNTI_SLOTS; m++) begin
      if (!set_valid[m]) begin
        for (int r = 0; r < RNTI_SLOTS; r++) begin
          if (count == RANK_W'(r)) begin
            free_exists[r] = 1'b1;
            free_slot[r] = RNTI_SLOT_W'(m);
          end
        end
        count = count + 1'b1;
      end
    end

    // Matches in the set and among earlier candidate RNTIs
    for (int k = 0; k < RNTI_SLOTS; k++) begin
      set_hit[k] = 1'b0;
      set_slot[k] = '0;
      for (int m = RNTI_SLOTS - 1; m >= 0; m--) begin
        if (set_valid[m] && set_equal[k][m]) begin
          set_hit[k] = 1'b1;
          set_slot[k] = RNTI_SLOT_W'(m);
        end
      end
      own_repeat[k] = 1'b0;
      own_first[k] = '0;
      for (int j = k - 1; j >= 0; j--) begin
        if (in_use[j] && own_equal[k][j]) begin
          own_repeat[k] = 1'b1;
          own_first[k] = RNTI_SLOT_W'(j);
        end
      end
      fresh[k] = in_use[k] && !set_hit[k] && !own_repeat[k];
    end

    // Rank of each fresh RNTI and its slot
    count = '0;
    for (int k = 0; k < RNTI_SLOTS; k++) begin
      rank[k] = count;
      if (fresh[k]) count = count + 1'b1;
    end
    for (int k = 0; k < RNTI_SLOTS; k++) begin
      placed[k] = fresh[k] && free_exists[rank[k][RNTI_SLOT_W-1:0]] && rank[k] < RANK_W'(RNTI_SLOTS);
      slot[k] = free_slot[rank[k][RNTI_SLOT_W-1:0]];
    end

    // Union
    result.fits = 1'b1;
    result.rnti = set_rnti;
    result.valid = set_valid;
    result.map = '0;
    for (int k = 0; k < RNTI_SLOTS; k++) begin
      if (fresh[k] && !placed[k]) result.fits = 1'b0;
      if (placed[k]) begin
        result.valid[slot[k]] = 1'b1;
        result.rnti[slot[k]] = candidate_rnti[k];
        result.map[k] = slot[k];
      end else if (in_use[k] && set_hit[k]) begin
        result.map[k] = set_slot[k];
      end else if (in_use[k] && own_repeat[k] && placed[own_first[k]]) begin
        result.map[k] = slot[own_first[k]];
      end
    end
    return result;
  endfunction

  logic        [          4:0]                                stage_r;
  candidate_t                                                 candidate_r;
  logic        [DEC_SIZES-1:0][   ENTRIES-1:0][DEC_SIZES-1:0] match_r;
  logic        [DEC_SIZES-1:0][   ENTRIES-1:0]                any_match;
  logic        [DEC_SIZES-1:0]                                oldest_found;
  logic        [DEC_SIZES-1:0][   INDEX_W-1:0]                oldest_index;
  logic        [DEC_SIZES-1:0]                                found_r;
  logic        [DEC_SIZES-1:0][   INDEX_W-1:0]                entry_r;
  logic        [DEC_SIZES-1:0]                                size_r;
  rnti_set_t   [DEC_SIZES-1:0]                                set_rnti_r;
  logic        [DEC_SIZES-1:0][RNTI_SLOTS-1:0]                set_valid_r;
  logic        [DEC_SIZES-1:0]                                attach_r;
  rnti_union_t [DEC_SIZES-1:0]                                union_r;
  equal_t      [DEC_SIZES-1:0]                                set_equal_r;
  equal_t      [DEC_SIZES-1:0]                                own_equal_r;
  rnti_set_t   [DEC_SIZES-1:0]                                own_rnti_r;
  logic        [DEC_SIZES-1:0][RNTI_SLOTS-1:0]                in_use_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[3:0], i_start};
    end
  end

  // Compare
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      candidate_r <= i_candidate;
      for (int n = 0; n < DEC_SIZES; n++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          for (int s = 0; s < DEC_SIZES; s++) begin
            match_r[n][i][s] <= i_pending[i][s] && !i_solo[i] && !i_candidate.solo &&
                (i_ctx[i] == i_candidate.slot_ctx) &&
                (i_geometry[i] == i_candidate.geometry) && (i_a[i][s] == i_candidate.a[n]) &&
                ((n == 0) || i_candidate.two_sizes);
          end
        end
      end
    end
  end

  // Oldest match
  for (genvar n = 0; n < DEC_SIZES; n++) begin : g_size
    for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
      assign any_match[n][i] = |match_r[n][i];
    end
    assign oldest_found[n] = |any_match[n];

    rsl_seq_oldest #(
        .ENTRIES(ENTRIES),
        .INDEX_W(INDEX_W)
    ) u_oldest (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_check  (stage_r[0]),
        .i_request(any_match[n]),
        .i_older  (i_older),
        .o_index  (oldest_index[n])
    );
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      found_r <= oldest_found;
      entry_r <= oldest_index;
      for (int n = 0; n < DEC_SIZES; n++) begin
        size_r[n] <= !match_r[n][oldest_index[n]][0];
      end
    end
  end

  // Read the matched decode's RNTI set
  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      for (int n = 0; n < DEC_SIZES; n++) begin
        set_rnti_r[n]  <= i_dec_rnti[entry_r[n]][size_r[n]];
        set_valid_r[n] <= found_r[n] ? i_dec_valid[entry_r[n]][size_r[n]] : '0;
      end
    end
  end

  // RNTI equalities, so the union below needs no comparator. Every size
  // gets its own copy of the candidate's RNTIs and slots in use, because
  // their fan-out into both unions was too slow from one register.
  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      for (int n = 0; n < DEC_SIZES; n++) begin
        own_rnti_r[n] <= candidate_r.rnti;
        for (int k = 0; k < RNTI_SLOTS; k++) begin
          in_use_r[n][k] <= 3'(k) < candidate_r.rnti_count;
          for (int m = 0; m < RNTI_SLOTS; m++) begin
            own_equal_r[n][k][m] <= candidate_r.rnti[k] == candidate_r.rnti[m];
            set_equal_r[n][k][m] <= set_rnti_r[n][m] == candidate_r.rnti[k];
          end
        end
      end
    end
  end

  // Union, or the candidate's own set
  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      for (int n = 0; n < DEC_SIZES; n++) begin
        rnti_union_t joined;
        joined = union_of(set_rnti_r[n], set_valid_r[n], set_equal_r[n], own_equal_r[n],
                          own_rnti_r[n], in_use_r[n]);
        attach_r[n] <= found_r[n] && joined.fits;
        union_r[n] <= (found_r[n] && joined.fits) ? joined : union_of(
            '0, '0, '0, own_equal_r[n], own_rnti_r[n], in_use_r[n]
        );
      end
    end
  end

  assign o_done = stage_r[4];
  assign o_candidate = candidate_r;
  assign o_attach = attach_r;
  assign o_target_entry = entry_r;
  assign o_target_size = size_r;
  assign o_union = union_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> (stage_r == '0))
  else $error("rsl_seq_dedup: new candidate while one is in progress");

  for (genvar n = 0; n < DEC_SIZES; n++) begin : g_check
    a_attach_same_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        (o_done && o_attach[n]) |->
        ((i_ctx[entry_r[n]] == candidate_r.slot_ctx) &&
         (i_geometry[entry_r[n]] == candidate_r.geometry) &&
         (i_a[entry_r[n]][size_r[n]] == candidate_r.a[n])))
    else $error("rsl_seq_dedup: size %0d attached to a decode of another key or context", n);

    a_solo_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        (o_done && o_attach[n]) |-> (!candidate_r.solo && !i_solo[entry_r[n]]))
    else $error("rsl_seq_dedup: size %0d of a solo candidate or decode shared", n);

    a_second_size_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        (o_done && o_attach[n] && (n != 0)) |-> candidate_r.two_sizes)
    else $error("rsl_seq_dedup: second size attached for a one-size candidate");

    a_union_keeps_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        (o_done && o_attach[n]) |-> ((union_r[n].valid & set_valid_r[n]) == set_valid_r[n]))
    else $error("rsl_seq_dedup: union dropped an RNTI of the shared decode");
  end
`endif

endmodule
