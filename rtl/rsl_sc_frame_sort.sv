// Sort costs and partial sums of one frame context, from a leaf pair or a fast node.
//
// A leaf pair keeps its bit LLRs and first bits here, and a fast node has its
// node sequencer here. We give the sorter the costs of whichever of the two
// the frame is on, and the path memory the partial sums of the node or pair
// that completes. The frame decides when each of them moves.
module rsl_sc_frame_sort
  import rsl_pkg::K_W, rsl_pkg::LLR_W, rsl_pkg::N_LOG_W, rsl_pkg::COST_W, rsl_pkg::NODE_LLRS;
  import rsl_pkg::NODE_POS_W, rsl_pkg::NODE_MAG_W, rsl_pkg::NODE_SUM_W, rsl_pkg::node_type_e;
#(
    parameter int PENALTY_W = 15,
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int MAG_W = LLR_W - 1,
    localparam int COUNT_W = NODE_POS_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Leaf pair
    input  logic                            i_leaf_load,
    input  logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr0,
    input  logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr1_zero,
    input  logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr1_one,
    input  logic                            i_first_frozen,
    input  logic                            i_first_sorted,
    input  logic                            i_pair_frozen,
    input  logic                            i_pair_sorted,
    output logic [LIST_SIZE-1:0][MAG_W-1:0] o_bit_cost,

    // Fast node
    input  logic                                                       i_node_drop,
    input  logic                                                       i_node_start,
    input  node_type_e                                                 i_node_type,
    input  logic       [  N_LOG_W-1:0]                                 i_node_stage,
    input  logic       [LIST_SIZE-1:0]                                 i_active,
    input  logic                                                       i_list_two,
    input  logic       [      K_W-1:0]                                 i_info_index,
    input  logic                                                       i_node_mode,
    input  logic                                                       i_node_complete,
    output logic                                                       o_node_busy,
    output logic                                                       o_node_done,
    input  logic                                                       i_unit_valid,
    input  logic       [LIST_SIZE-1:0][ NODE_LLRS-1:0]                 i_unit_beta,
    input  logic       [LIST_SIZE-1:0]                                 i_unit_parity,
    input  logic       [LIST_SIZE-1:0][ LIST_SIZE-1:0][NODE_POS_W-1:0] i_unit_pos,
    input  logic       [LIST_SIZE-1:0][ LIST_SIZE-1:0][NODE_MAG_W-1:0] i_unit_mag,
    input  logic                                                       i_sum_valid,
    input  logic                                                       i_sum_first,
    input  logic                                                       i_sum_last,
    input  logic       [LIST_SIZE-1:0][ PENALTY_W-1:0]                 i_sum_neg,
    input  logic       [LIST_SIZE-1:0][ PENALTY_W-1:0]                 i_sum_pos,
    output logic                                                       o_penalty_valid,
    output logic       [LIST_SIZE-1:0][NODE_SUM_W-1:0]                 o_penalty,
    output logic                                                       o_sort_ready,
    output logic                                                       o_sort_more,

    // Sorter
    input  logic                               i_node_sort_valid,
    input  logic [  LIST_SIZE-1:0][PATH_W-1:0] i_sort_parent,
    input  logic [  LIST_SIZE-1:0]             i_sort_bit,
    input  logic [  LIST_SIZE-1:0]             i_sort_active,
    input  logic [  LIST_SIZE-1:0][ LLR_W-1:0] i_sort_next_llr,
    output logic [  LIST_SIZE-1:0][COST_W-1:0] o_cost,
    output logic [  LIST_SIZE-1:0]             o_cost_bit,
    output logic [2*LIST_SIZE-1:0][COST_W-1:0] o_next_cost,
    output logic [2*LIST_SIZE-1:0]             o_next_cost_bit,

    // Partial sums of a completion
    output logic [LIST_SIZE-1:0][NODE_LLRS-1:0] o_done_beta,

    // CRC hand-off of a fast node
    output logic                                o_crc_valid,
    input  logic                                i_crc_ready,
    output logic [      K_W-1:0]                o_crc_index,
    output logic [  COUNT_W-1:0]                o_crc_count,
    output logic [LIST_SIZE-1:0][NODE_LLRS-1:0] o_crc_u,
    output logic [LIST_SIZE-1:0][   PATH_W-1:0] o_crc_map,
    output logic [LIST_SIZE-1:0]                o_crc_active
);

  // Decision cost of bit 0, registered with the bit's LLR
  function automatic logic [LIST_SIZE-1:0][MAG_W-1:0] zero_cost(
      input logic [LIST_SIZE-1:0][LLR_W-1:0] llr);
    logic [LIST_SIZE-1:0][MAG_W-1:0] cost;
    logic [MAG_W-1:0] magnitude;
    for (int p = 0; p < LIST_SIZE; p++) begin
      magnitude = MAG_W'(-llr[p]);
      cost[p]   = llr[p][LLR_W-1] ? magnitude : '0;
    end
    return cost;
  endfunction

  // A leaf bit of LLR l costs |l|, charged to the choice its sign disagrees
  // with
  function automatic logic [COST_W-1:0] llr_cost(input logic [LLR_W-1:0] llr);
    return COST_W'(llr[LLR_W-1] ? LLR_W'(-llr) : llr);
  endfunction

  // Leaf LLRs and first bits
  logic [LIST_SIZE-1:0][LLR_W-1:0] llr1_zero_r;
  logic [LIST_SIZE-1:0][LLR_W-1:0] llr1_one_r;
  logic [LIST_SIZE-1:0][LLR_W-1:0] bit_llr_r;
  logic [LIST_SIZE-1:0][MAG_W-1:0] bit_cost_r;
  logic [LIST_SIZE-1:0]            first_bit_r;

  always_ff @(posedge i_clk) begin
    if (i_leaf_load) begin
      bit_llr_r   <= i_llr0;
      bit_cost_r  <= zero_cost(i_llr0);
      llr1_zero_r <= i_llr1_zero;
      llr1_one_r  <= i_llr1_one;
    end
    if (i_first_frozen) begin
      bit_llr_r   <= llr1_zero_r;
      bit_cost_r  <= zero_cost(llr1_zero_r);
      first_bit_r <= '0;
    end else if (i_first_sorted) begin
      bit_llr_r   <= i_sort_next_llr;
      bit_cost_r  <= zero_cost(i_sort_next_llr);
      first_bit_r <= i_sort_bit;
    end
  end

  assign o_bit_cost = bit_cost_r;

  // Fast node sequencer. Its sums arrive at the group's width and are
  // summed in 16 bits there.
  logic [  LIST_SIZE-1:0][NODE_SUM_W-1:0] sum_neg;
  logic [  LIST_SIZE-1:0][NODE_SUM_W-1:0] sum_pos;
  logic [  LIST_SIZE-1:0][    COST_W-1:0] node_cost;
  logic [  LIST_SIZE-1:0]                 node_cost_bit;
  logic [2*LIST_SIZE-1:0][    COST_W-1:0] node_next_cost;
  logic [2*LIST_SIZE-1:0]                 node_next_cost_bit;
  logic [  LIST_SIZE-1:0][ NODE_LLRS-1:0] node_beta;
  // The frame's own active flags equal the node's at its end
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  LIST_SIZE-1:0]                 node_active;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      sum_neg[p] = NODE_SUM_W'(i_sum_neg[p]);
      sum_pos[p] = NODE_SUM_W'(i_sum_pos[p]);
    end
  end

  rsl_sc_node_seq #(
      .LIST_SIZE(LIST_SIZE)
  ) u_node_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_node_drop),
      .i_start        (i_node_start),
      .i_type         (i_node_type),
      .i_stage        (i_node_stage),
      .i_active       (i_active),
      .i_list_two     (i_list_two),
      .i_info_index   (i_info_index),
      .o_busy         (o_node_busy),
      .i_unit_valid   (i_unit_valid),
      .i_unit_beta    (i_unit_beta),
      .i_unit_parity  (i_unit_parity),
      .i_unit_pos     (i_unit_pos),
      .i_unit_mag     (i_unit_mag),
      .i_sum_valid    (i_sum_valid),
      .i_sum_first    (i_sum_first),
      .i_sum_last     (i_sum_last),
      .i_sum_neg      (sum_neg),
      .i_sum_pos      (sum_pos),
      .o_penalty_valid(o_penalty_valid),
      .o_penalty      (o_penalty),
      .o_sort_ready   (o_sort_ready),
      .o_sort_more    (o_sort_more),
      .o_cost         (node_cost),
      .o_cost_bit     (node_cost_bit),
      .o_next_cost    (node_next_cost),
      .o_next_cost_bit(node_next_cost_bit),
      .i_sort_valid   (i_node_sort_valid),
      .i_sort_parent  (i_sort_parent),
      .i_sort_bit     (i_sort_bit),
      .i_sort_active  (i_sort_active),
      .o_done         (o_node_done),
      .o_beta         (node_beta),
      .o_active       (node_active),
      .o_crc_valid    (o_crc_valid),
      .i_crc_ready    (i_crc_ready),
      .o_crc_index    (o_crc_index),
      .o_crc_count    (o_crc_count),
      .o_crc_u        (o_crc_u),
      .o_crc_map      (o_crc_map),
      .o_crc_active   (o_crc_active)
  );

  // Sort costs. A chained sort takes its metrics and costs from the sorter's
  // own outputs, which pick the next costs by rank from these candidates
  // (2p + bit).
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (i_node_mode) begin
        o_cost[p]              = node_cost[p];
        o_cost_bit[p]          = node_cost_bit[p];
        o_next_cost[2*p]       = node_next_cost[2*p];
        o_next_cost[2*p+1]     = node_next_cost[2*p+1];
        o_next_cost_bit[2*p]   = node_next_cost_bit[2*p];
        o_next_cost_bit[2*p+1] = node_next_cost_bit[2*p+1];
      end else begin
        o_cost[p]              = llr_cost(bit_llr_r[p]);
        o_cost_bit[p]          = !bit_llr_r[p][LLR_W-1];
        o_next_cost[2*p]       = llr_cost(llr1_zero_r[p]);
        o_next_cost[2*p+1]     = llr_cost(llr1_one_r[p]);
        o_next_cost_bit[2*p]   = !llr1_zero_r[p][LLR_W-1];
        o_next_cost_bit[2*p+1] = !llr1_one_r[p][LLR_W-1];
      end
    end
  end

  // Partial sums. Each source is zero outside its own completion, so the two
  // join by an OR rather than a select in front of the path memory.
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      o_done_beta[p] = '0;
      if (i_pair_frozen) begin
        o_done_beta[p][0] = first_bit_r[p];
      end else if (i_pair_sorted) begin
        o_done_beta[p][1:0] = {i_sort_bit[p], first_bit_r[i_sort_parent[p]] ^ i_sort_bit[p]};
      end
      if (i_node_complete) o_done_beta[p] = o_done_beta[p] | node_beta[p];
    end
  end

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_pair_frozen, i_pair_sorted, i_node_complete}
  ));
`endif

endmodule
