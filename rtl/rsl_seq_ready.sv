// Readiness of the table's decodes, from rotating range queries to gather
//
// Every entry has a ready bit for its own units and one for its partner
// units. Each cycle we pick the next part after the last one that still waits
// and has a pending decode, read its fields a cycle later and send one range
// query, whose answer sets the ready bit if the entry still holds the same
// candidate. A bit stays set until the entry is committed again.
module rsl_seq_ready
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
    input logic [ENTRIES-1:0][rsl_pkg::GEN_W-1:0] i_gen,
    input geometry_t [ENTRIES-1:0] i_geometry,
    input logic [ENTRIES-1:0][DEC_SIZES-1:0] i_pending,
    input logic [rsl_pkg::REGIONS-1:0][rsl_pkg::UNIT_W-1:0] i_region_base,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0][rsl_pkg::SLOT_TAG_W-1:0] i_slot_tag,
    input logic i_commit,
    input logic [INDEX_W-1:0] i_commit_entry,
    output logic [ENTRIES-1:0][1:0] o_ready,
    // Range query to gather
    output logic o_range_valid,
    output logic [rsl_pkg::UNIT_W-1:0] o_range_base,
    output logic [rsl_pkg::AL_W-1:0] o_range_count,
    output logic [rsl_pkg::SLOT_TAG_W-1:0] o_range_tag,
    input logic i_range_ok
);

  import rsl_pkg::*;

  localparam int QUERY_W = INDEX_W + 1;
  localparam int QUERIES = 2 * ENTRIES;
  localparam int QUERY_GROUP = (QUERIES < 8) ? QUERIES : 8;
  localparam int QUERY_GROUPS = QUERIES / QUERY_GROUP;

  // Every position above the lowest set bit, in groups of eight to keep
  // both the depth and the area of the OR small
  function automatic logic [QUERIES-1:0] above_lowest(input logic [QUERIES-1:0] vector);
    logic [QUERY_GROUPS-1:0] group_any;
    logic [QUERY_GROUPS-1:0] group_below;
    logic [     QUERIES-1:0] mask;
    for (int g = 0; g < QUERY_GROUPS; g++) begin
      group_any[g] = |vector[QUERY_GROUP*g+:QUERY_GROUP];
    end
    for (int g = 0; g < QUERY_GROUPS; g++) begin
      group_below[g] = |(group_any & ((QUERY_GROUPS'(1) << g) - 1'b1));
      for (int k = 0; k < QUERY_GROUP; k++) begin
        mask[QUERY_GROUP*g+k] = group_below[g] ||
            (|(vector[QUERY_GROUP*g+:QUERY_GROUP] & ((QUERY_GROUP'(1) << k) - 1'b1)));
      end
    end
    return mask;
  endfunction

  logic [   ENTRIES-1:0][1:0] ready_r;
  logic [   ENTRIES-1:0][1:0] ready_nxt;
  logic [   QUERIES-1:0]      query_above_r;
  logic [   QUERIES-1:0]      query_above_nxt;
  logic [   QUERIES-1:0]      query_need;
  logic [   QUERIES-1:0]      query_ahead;
  logic                       query_found;
  logic [   QUERY_W-1:0]      query_pick;
  logic                       pick_valid_r;
  logic                       pick_valid_nxt;
  logic [   QUERY_W-1:0]      pick_r;
  logic [   QUERY_W-1:0]      pick_nxt;
  logic                       range_valid_r;
  logic                       range_valid_nxt;
  logic [    UNIT_W-1:0]      range_base_r;
  logic [    UNIT_W-1:0]      range_base_nxt;
  logic [      AL_W-1:0]      range_count_r;
  logic [      AL_W-1:0]      range_count_nxt;
  logic [SLOT_TAG_W-1:0]      range_tag_r;
  logic [SLOT_TAG_W-1:0]      range_tag_nxt;
  logic [   QUERY_W-1:0]      range_query_r;
  logic [   QUERY_W-1:0]      range_query_nxt;
  logic [     GEN_W-1:0]      range_gen_r;
  logic [     GEN_W-1:0]      range_gen_nxt;
  logic                       answer_valid_r;
  logic [   QUERY_W-1:0]      answer_query_r;
  logic [     GEN_W-1:0]      answer_gen_r;

  // Queries still needed, one per entry and part
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int p = 0; p < 2; p++) begin
        query_need[2*i+p] = !ready_r[i][p] && (|i_pending[i]) &&
            ((p == 0) || i_geometry[i].link_en);
      end
    end
    for (int q = 0; q < QUERIES; q++) begin
      query_ahead[q] = query_need[q] && query_above_r[q];
    end
    query_found = |query_need;
    query_pick  = '0;
    if (|query_ahead) begin
      for (int q = QUERIES - 1; q >= 0; q--) begin
        if (query_ahead[q]) query_pick = QUERY_W'(q);
      end
    end else begin
      for (int q = QUERIES - 1; q >= 0; q--) begin
        if (query_need[q]) query_pick = QUERY_W'(q);
      end
    end
  end

  // Next state
  always_comb begin
    logic      [INDEX_W-1:0] query_entry;
    /* verilator lint_off UNUSEDSIGNAL */
    geometry_t               query_geometry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      [INDEX_W-1:0] answer_entry;

    query_entry     = pick_r[QUERY_W-1:1];
    query_geometry  = i_geometry[query_entry];
    answer_entry    = answer_query_r[QUERY_W-1:1];

    ready_nxt       = ready_r;
    query_above_nxt = query_above_r;
    range_valid_nxt = 1'b0;
    range_base_nxt  = range_base_r;
    range_count_nxt = range_count_r;
    range_tag_nxt   = range_tag_r;
    range_query_nxt = range_query_r;
    range_gen_nxt   = range_gen_r;

    // Answers count only for the candidate that was asked about
    if (answer_valid_r && i_range_ok) begin
      if (i_busy[answer_entry] && (i_gen[answer_entry] == answer_gen_r)) begin
        ready_nxt[answer_entry][answer_query_r[0]] = 1'b1;
      end
    end

    // Pick one cycle, read its fields the next
    pick_valid_nxt = query_found;
    pick_nxt = query_pick;
    // The sweep position is kept as a mask of the queries after the last pick.
    // We build it from the request vectors rather than the encoded pick, so the
    // 128-way encoder and a compare are not in series on the busy path.
    if (query_found) begin
      query_above_nxt = (|query_ahead) ? above_lowest(query_ahead) : above_lowest(query_need);
    end

    if (pick_valid_r) begin
      range_valid_nxt = 1'b1;
      range_query_nxt = pick_r;
      range_gen_nxt   = i_gen[query_entry];
      range_count_nxt = query_geometry.level;
      range_tag_nxt   = i_slot_tag[i_ctx[query_entry]];
      if (pick_r[0]) begin
        range_base_nxt = i_region_base[query_geometry.link_region] +
            UNIT_W'(query_geometry.link_unit);
      end else begin
        range_base_nxt = i_region_base[query_geometry.region] + UNIT_W'(query_geometry.first_unit);
      end
    end

    if (i_commit) ready_nxt[i_commit_entry] = '0;
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ready_r        <= '0;
      query_above_r  <= {{(QUERIES - 1) {1'b1}}, 1'b0};
      range_valid_r  <= 1'b0;
      pick_valid_r   <= 1'b0;
      answer_valid_r <= 1'b0;
    end else begin
      ready_r        <= ready_nxt;
      query_above_r  <= query_above_nxt;
      range_valid_r  <= range_valid_nxt;
      pick_valid_r   <= pick_valid_nxt;
      answer_valid_r <= range_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_r         <= pick_nxt;
    range_base_r   <= range_base_nxt;
    range_count_r  <= range_count_nxt;
    range_tag_r    <= range_tag_nxt;
    range_query_r  <= range_query_nxt;
    range_gen_r    <= range_gen_nxt;
    answer_query_r <= range_query_r;
    answer_gen_r   <= range_gen_r;
  end

  assign o_ready = ready_r;
  assign o_range_valid = range_valid_r;
  assign o_range_base = range_base_r;
  assign o_range_count = range_count_r;
  assign o_range_tag = range_tag_r;

  // Assertions
`ifndef SYNTHESIS
  a_query_has_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      pick_valid_nxt |-> query_need[pick_nxt])
  else $error("rsl_seq_ready: query picked for a part that needs none");

  a_commit_clears_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_commit |-> !i_busy[i_commit_entry])
  else $error("rsl_seq_ready: ready bits cleared under a busy entry");

  // The sampled reset and clear in the antecedent keep a reset or clear of
  // one edge, which the disable sees released already, from starting a check
  for (genvar i = 0; i < ENTRIES; i++) begin : g_ready_check
    for (genvar p = 0; p < 2; p++) begin : g_part
      a_ready_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
          (i_rst_n && !i_clear && ready_r[i][p] && !(i_commit && (i_commit_entry == INDEX_W'(i)))) |=>
          ready_r[i][p])
      else $error("rsl_seq_ready: ready bit of entry %0d part %0d lost", i, p);
    end
  end
`endif

endmodule
