// Sequencer of one frame's fast nodes (repetition, rate-1 and SPC).
//
// A node starts when the frame reaches it, and we collect either the node
// unit's least reliable positions or the repetition row sums. We then give
// the frame a metric penalty and the costs of every split, follow each
// survivor map in our own path registers one cycle after the frame applies it,
// and at the end hand the frame each path's partial sums and the CRC unit the
// node's information bits with the survivor map composed over the node.
module rsl_sc_node_seq
  import rsl_pkg::K_W, rsl_pkg::N_LOG_W, rsl_pkg::COST_W, rsl_pkg::COST_MAX;
  import rsl_pkg::FIRST_PASS_LIST;
  import rsl_pkg::NODE_LLRS, rsl_pkg::NODE_POS_W, rsl_pkg::NODE_MAG_W, rsl_pkg::NODE_SUM_W;
  import rsl_pkg::FAST_STAGE_LO, rsl_pkg::FAST_STAGE_HI, rsl_pkg::FROZEN_NODE_STAGE_HI;
  import rsl_pkg::node_type_e, rsl_pkg::NODE_REP, rsl_pkg::NODE_RATE1, rsl_pkg::NODE_SPC;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int CANDIDATES = 2 * LIST_SIZE,
    localparam int COUNT_W = NODE_POS_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Node start
    input  logic                       i_start,
    input  node_type_e                 i_type,
    input  logic       [  N_LOG_W-1:0] i_stage,
    input  logic       [LIST_SIZE-1:0] i_active,
    input  logic                       i_list_two,
    input  logic       [      K_W-1:0] i_info_index,
    output logic                       o_busy,

    // Node unit result, per lane
    input logic                                                i_unit_valid,
    input logic [LIST_SIZE-1:0][NODE_LLRS-1:0]                 i_unit_beta,
    input logic [LIST_SIZE-1:0]                                i_unit_parity,
    input logic [LIST_SIZE-1:0][LIST_SIZE-1:0][NODE_POS_W-1:0] i_unit_pos,
    input logic [LIST_SIZE-1:0][LIST_SIZE-1:0][NODE_MAG_W-1:0] i_unit_mag,

    // Repetition row sums, per lane
    input logic                                 i_sum_valid,
    input logic                                 i_sum_first,
    input logic                                 i_sum_last,
    input logic [LIST_SIZE-1:0][NODE_SUM_W-1:0] i_sum_neg,
    input logic [LIST_SIZE-1:0][NODE_SUM_W-1:0] i_sum_pos,

    // Metric penalty
    output logic                                 o_penalty_valid,
    output logic [LIST_SIZE-1:0][NODE_SUM_W-1:0] o_penalty,

    // Sort requests
    output logic                              o_sort_ready,
    output logic                              o_sort_more,
    output logic [ LIST_SIZE-1:0][COST_W-1:0] o_cost,
    output logic [ LIST_SIZE-1:0]             o_cost_bit,
    output logic [CANDIDATES-1:0][COST_W-1:0] o_next_cost,
    output logic [CANDIDATES-1:0]             o_next_cost_bit,

    // Sorter result of this frame
    input logic                             i_sort_valid,
    input logic [LIST_SIZE-1:0][PATH_W-1:0] i_sort_parent,
    input logic [LIST_SIZE-1:0]             i_sort_bit,
    input logic [LIST_SIZE-1:0]             i_sort_active,

    // Node end
    output logic                                o_done,
    output logic [LIST_SIZE-1:0][NODE_LLRS-1:0] o_beta,
    output logic [LIST_SIZE-1:0]                o_active,

    // CRC hand-off
    output logic                                o_crc_valid,
    input  logic                                i_crc_ready,
    output logic [      K_W-1:0]                o_crc_index,
    output logic [  COUNT_W-1:0]                o_crc_count,
    output logic [LIST_SIZE-1:0][NODE_LLRS-1:0] o_crc_u,
    output logic [LIST_SIZE-1:0][   PATH_W-1:0] o_crc_map,
    output logic [LIST_SIZE-1:0]                o_crc_active
);

  localparam int SPLIT_W = $clog2(LIST_SIZE + 3) + 1;
  localparam int FLUSH_CYCLES = 4;
  localparam int FLUSH_W = $clog2(FLUSH_CYCLES + 1);
  localparam int NODE_STAGE_W = $clog2(NODE_LLRS);
  localparam int SPLIT_SELECTS = 3;

  typedef enum logic [2:0] {
    NS_IDLE,
    NS_WAIT,
    NS_LOAD,
    NS_SORT,
    NS_END
  } node_state_e;

  typedef logic [LIST_SIZE-1:0][NODE_MAG_W-1:0] mag_list_t;
  typedef logic [LIST_SIZE-1:0][NODE_POS_W-1:0] pos_list_t;

  // Split index decode
  function automatic logic split_valid(input logic [SPLIT_W-1:0] split,
                                       input logic [SPLIT_W-1:0] last);
    return split != '0 && split <= last;
  endfunction

  function automatic logic [LIST_SIZE-1:0] split_select(input logic [SPLIT_W-1:0] split,
                                                        input logic [SPLIT_W-1:0] last);
    if (!split_valid(split, last)) return '0;
    return LIST_SIZE'(1) << PATH_W'(split - 1'b1);
  endfunction

  // Cost of a split for a path whose entry lane has magnitudes mags, with its
  // i_1 flipped or not before the split. The split comes as its validity and
  // the one-hot select of its magnitude.
  function automatic logic [COST_W-1:0] split_cost(input logic spc, input logic valid,
                                                   input logic [LIST_SIZE-1:0] select,
                                                   input mag_list_t mags, input logic flipped);
    logic [NODE_MAG_W-1:0] picked;
    logic [    COST_W-1:0] own;
    logic [    COST_W-1:0] first;
    if (!valid) return '0;
    picked = '0;
    for (int k = 0; k < LIST_SIZE; k++) picked = picked | (select[k] ? mags[k] : '0);
    own   = COST_W'(picked);
    first = COST_W'(mags[0]);
    if (!spc) return own;
    return flipped ? own - first : own + first;
  endfunction

  function automatic logic [NODE_LLRS-1:0] one_hot(input logic [NODE_POS_W-1:0] position);
    return NODE_LLRS'(1) << position;
  endfunction

  // G is its own inverse, so u = beta G
  function automatic logic [NODE_LLRS-1:0] polar_transform(input logic [NODE_LLRS-1:0] x);
    logic [NODE_LLRS-1:0] v;
    v = x;
    for (int span = 1; span < NODE_LLRS; span = 2 * span) begin
      for (int i = 0; i < NODE_LLRS; i++) begin
        if ((i & span) == 0) v[i] = v[i] ^ v[i+span];
      end
    end
    return v;
  endfunction

  node_state_e                                              state_r;
  node_state_e                                              state_nxt;
  logic        [   FLUSH_W-1:0]                             flush_count_r;

  // Node
  node_type_e                                               type_r;
  logic        [       K_W-1:0]                             info_index_r;
  logic        [   SPLIT_W-1:0]                             split_r;
  // Copies of two state decodes, kept as flops because the frame's sort
  // request depends on them late in the cycle
  logic                                                     in_sort_r;
  logic                                                     more_r;
  logic        [   SPLIT_W-1:0]                             last_r;
  logic        [ NODE_LLRS-1:0]                             node_mask_r;
  logic        [   COUNT_W-1:0]                             count_r;

  // Node-entry lanes
  mag_list_t   [ LIST_SIZE-1:0]                             mag_r;
  pos_list_t   [ LIST_SIZE-1:0]                             pos_r;
  logic        [ LIST_SIZE-1:0][NODE_SUM_W-1:0]             sum_neg_r;
  logic        [ LIST_SIZE-1:0][NODE_SUM_W-1:0]             sum_pos_r;

  // Current paths
  logic        [ LIST_SIZE-1:0][    PATH_W-1:0]             entry_r;
  logic        [ LIST_SIZE-1:0][ NODE_LLRS-1:0]             beta_r;
  logic        [ LIST_SIZE-1:0]                             flip_r;
  logic        [ LIST_SIZE-1:0]                             active_r;

  // Precomputed split costs and flips
  logic        [ LIST_SIZE-1:0][    COST_W-1:0]             cost_r;
  logic        [ LIST_SIZE-1:0]                             cost_bit_r;
  logic        [CANDIDATES-1:0][    COST_W-1:0]             next_cost_r;
  logic        [ LIST_SIZE-1:0][           1:0][COST_W-1:0] chain_cost_r;
  logic        [ LIST_SIZE-1:0][ NODE_LLRS-1:0]             toggle_r;

  // Outputs
  logic                                                     penalty_valid_r;
  logic        [ LIST_SIZE-1:0][NODE_SUM_W-1:0]             penalty_r;
  logic                                                     crc_valid_r;
  logic        [       K_W-1:0]                             crc_index_r;
  logic        [   COUNT_W-1:0]                             crc_count_r;
  logic        [ LIST_SIZE-1:0][ NODE_LLRS-1:0]             crc_u_r;
  logic        [ LIST_SIZE-1:0][    PATH_W-1:0]             crc_map_r;
  logic        [ LIST_SIZE-1:0]                             crc_active_r;

  logic                                                     is_rep;
  logic                                                     is_spc;
  logic                                                     unit_load;
  logic                                                     sum_take;
  logic                                                     split_done;
  logic                                                     hand_off;

  assign is_rep     = type_r == NODE_REP;
  assign is_spc     = type_r == NODE_SPC;
  assign unit_load  = state_r == NS_WAIT && !is_rep && i_unit_valid;
  assign sum_take   = state_r == NS_WAIT && is_rep && i_sum_valid;
  assign split_done = state_r == NS_SORT && i_sort_valid;
  assign hand_off   = state_r == NS_END && !crc_valid_r;

  // Node shape at start
  logic [  SPLIT_W-1:0] start_split;
  logic [  SPLIT_W-1:0] start_last;
  logic [NODE_LLRS-1:0] start_mask;
  logic [  COUNT_W-1:0] start_count;

  always_comb begin
    logic [SPLIT_W:0] node_size;
    logic [SPLIT_W:0] limit;
    node_size = (i_stage >= N_LOG_W'(NODE_STAGE_W)) ? (SPLIT_W + 1)'(NODE_LLRS) :
        (SPLIT_W + 1)'(1) << i_stage;
    start_mask = NODE_LLRS'(((NODE_LLRS + 1)'(1) << node_size) - 1'b1);
    limit = i_list_two ? (SPLIT_W + 1)'(FIRST_PASS_LIST) : (SPLIT_W + 1)'(LIST_SIZE);
    case (i_type)
      NODE_RATE1:
      start_last = (node_size < limit - 1'b1) ? SPLIT_W'(node_size) : SPLIT_W'(limit - 1'b1);
      NODE_SPC: start_last = (node_size < limit) ? SPLIT_W'(node_size) : SPLIT_W'(limit);
      default: start_last = SPLIT_W'(1);
    endcase
    case (i_type)
      NODE_RATE1: start_count = COUNT_W'(node_size);
      NODE_SPC:   start_count = COUNT_W'(node_size - 1'b1);
      default:    start_count = COUNT_W'(1);
    endcase
    start_split = (i_type == NODE_SPC) ? SPLIT_W'(2) : SPLIT_W'(1);
  end

  // State
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      NS_IDLE: if (i_start) state_nxt = NS_WAIT;
      NS_WAIT: if (unit_load || (sum_take && i_sum_last)) state_nxt = NS_LOAD;
      NS_LOAD: state_nxt = NS_SORT;
      NS_SORT: if (split_done && split_r == last_r) state_nxt = NS_END;
      NS_END:  if (hand_off) state_nxt = NS_IDLE;
      default: state_nxt = NS_IDLE;
    endcase
    if (i_flush) state_nxt = NS_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= NS_IDLE;
      flush_count_r   <= '0;
      split_r         <= '0;
      in_sort_r       <= 1'b0;
      more_r          <= 1'b0;
      penalty_valid_r <= 1'b0;
      crc_valid_r     <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      penalty_valid_r <= !i_flush && state_r == NS_LOAD && type_r != NODE_RATE1;
      in_sort_r       <= state_nxt == NS_SORT;
      more_r          <= state_nxt == NS_SORT && (split_done ? split_r + 1'b1 : split_r) != last_r;

      if (i_flush) begin
        flush_count_r <= FLUSH_W'(FLUSH_CYCLES);
      end else if (flush_count_r != '0) begin
        flush_count_r <= flush_count_r - 1'b1;
      end

      if (state_r == NS_IDLE && i_start) begin
        split_r <= start_split;
      end else if (split_done) begin
        split_r <= split_r + 1'b1;
      end

      if (i_flush) begin
        crc_valid_r <= 1'b0;
      end else if (hand_off) begin
        crc_valid_r <= 1'b1;
      end else if (i_crc_ready) begin
        crc_valid_r <= 1'b0;
      end
    end
  end

  // Decodes of split_r, split_r + 1 and split_r + 2 against last_r, kept as
  // flops to take the index arithmetic off the cost paths. The reset value
  // still follows last_r, so they match split_r and last_r in every cycle.
  logic [SPLIT_SELECTS-1:0]                split_valid_r;
  logic [SPLIT_SELECTS-1:0][LIST_SIZE-1:0] split_select_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SPLIT_SELECTS; j++) begin
      if (!i_rst_n) begin
        split_valid_r[j]  <= split_valid(SPLIT_W'(j), last_r);
        split_select_r[j] <= split_select(SPLIT_W'(j), last_r);
      end else if (state_r == NS_IDLE && i_start) begin
        split_valid_r[j]  <= split_valid(start_split + SPLIT_W'(j), start_last);
        split_select_r[j] <= split_select(start_split + SPLIT_W'(j), start_last);
      end else if (split_done) begin
        split_valid_r[j]  <= split_valid(split_r + SPLIT_W'(j + 1), last_r);
        split_select_r[j] <= split_select(split_r + SPLIT_W'(j + 1), last_r);
      end
    end
  end

  // Node start
  always_ff @(posedge i_clk) begin
    if (state_r == NS_IDLE && i_start) begin
      type_r       <= i_type;
      info_index_r <= i_info_index;
      last_r       <= start_last;
      node_mask_r  <= start_mask;
      count_r      <= start_count;
    end
  end

  // Node unit result and repetition sums
  always_ff @(posedge i_clk) begin
    if (unit_load) begin
      mag_r <= i_unit_mag;
      pos_r <= i_unit_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_take) begin
      for (int lane = 0; lane < LIST_SIZE; lane++) begin
        sum_neg_r[lane] <= (i_sum_first ? '0 : sum_neg_r[lane]) + i_sum_neg[lane];
        sum_pos_r[lane] <= (i_sum_first ? '0 : sum_pos_r[lane]) + i_sum_pos[lane];
      end
    end
  end

  // Repetition costs from the finished sums
  logic [LIST_SIZE-1:0][NODE_SUM_W-1:0] rep_common;
  logic [LIST_SIZE-1:0][    COST_W-1:0] rep_cost;
  logic [LIST_SIZE-1:0]                 rep_bit;

  always_comb begin
    for (int lane = 0; lane < LIST_SIZE; lane++) begin
      logic [NODE_SUM_W-1:0] difference;
      rep_bit[lane] = sum_pos_r[lane] > sum_neg_r[lane];
      rep_common[lane] = rep_bit[lane] ? sum_neg_r[lane] : sum_pos_r[lane];
      difference = rep_bit[lane] ? sum_pos_r[lane] - sum_neg_r[lane] :
          sum_neg_r[lane] - sum_pos_r[lane];
      rep_cost[lane] = (difference > NODE_SUM_W'(COST_MAX)) ? COST_W'(COST_MAX) :
          COST_W'(difference);
    end
  end

  // Penalty
  always_ff @(posedge i_clk) begin
    if (state_r == NS_LOAD) begin
      for (int lane = 0; lane < LIST_SIZE; lane++) begin
        if (is_rep) begin
          penalty_r[lane] <= rep_common[lane];
        end else begin
          penalty_r[lane] <= flip_r[lane] ? NODE_SUM_W'(mag_r[lane][0]) : '0;
        end
      end
    end
  end

  // Paths
  always_ff @(posedge i_clk) begin
    if (state_r == NS_IDLE && i_start) begin
      for (int p = 0; p < LIST_SIZE; p++) entry_r[p] <= PATH_W'(p);
      active_r <= i_active;
      flip_r   <= '0;
    end else if (unit_load) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        logic odd;
        odd = is_spc && i_unit_parity[p];
        beta_r[p] <= (i_unit_beta[p] & node_mask_r) ^ (odd ? one_hot(i_unit_pos[p][0]) : '0);
        flip_r[p] <= odd;
      end
    end else if (split_done) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        logic [PATH_W-1:0] parent;
        parent = i_sort_parent[p];
        entry_r[p] <= entry_r[parent];
        flip_r[p]  <= flip_r[parent] ^ (is_spc && i_sort_bit[p]);
        if (is_rep) begin
          beta_r[p] <= i_sort_bit[p] ? node_mask_r : '0;
        end else begin
          beta_r[p] <= beta_r[parent] ^ (i_sort_bit[p] ? toggle_r[parent] : '0);
        end
      end
      active_r <= i_sort_active;
    end
  end

  // Split costs from our own registers. The chained costs and flips are
  // recomputed every cycle and lag a survivor map by one cycle, which is
  // fine because sorter results of one chain are at least two cycles apart.
  logic [ LIST_SIZE-1:0][   COST_W-1:0]             own_cost;
  logic [CANDIDATES-1:0][   COST_W-1:0]             own_next_cost;
  logic [ LIST_SIZE-1:0][          1:0][COST_W-1:0] own_chain_cost;
  logic [ LIST_SIZE-1:0][NODE_LLRS-1:0]             own_toggle;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      mag_list_t mags;
      pos_list_t positions;
      mags = mag_r[entry_r[p]];
      positions = pos_r[entry_r[p]];

      own_cost[p] = is_rep ? rep_cost[p] :
          split_cost(is_spc, split_valid_r[0], split_select_r[0], mags, flip_r[p]);
      for (int b = 0; b < 2; b++) begin
        own_next_cost[2*p+b] = is_rep ? '0 :
            split_cost(is_spc, split_valid_r[1], split_select_r[1], mags, flip_r[p] ^ b[0]);
        own_chain_cost[p][b] =
            split_cost(is_spc, split_valid_r[2], split_select_r[2], mags, flip_r[p] ^ b[0]);
      end

      own_toggle[p] = '0;
      if (split_r != '0 && split_r <= last_r && !is_rep) begin
        own_toggle[p] = one_hot(positions[PATH_W'(split_r-1'b1)]) |
            (is_spc ? one_hot(positions[0]) : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chain_cost_r <= own_chain_cost;
    toggle_r     <= own_toggle;
    cost_bit_r   <= is_rep ? rep_bit : '1;
    if (split_done) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        cost_r[p] <= next_cost_r[2*i_sort_parent[p]+i_sort_bit[p]];
        for (int b = 0; b < 2; b++) begin
          next_cost_r[2*p+b] <= chain_cost_r[i_sort_parent[p]][i_sort_bit[p]^b[0]];
        end
      end
    end else begin
      cost_r      <= own_cost;
      next_cost_r <= own_next_cost;
    end
  end

  // A chained request takes its next costs straight from the sorter result
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int b = 0; b < 2; b++) begin
        if (i_sort_valid) begin
          o_next_cost[2*p+b] = chain_cost_r[i_sort_parent[p]][i_sort_bit[p]^b[0]];
        end else begin
          o_next_cost[2*p+b] = next_cost_r[2*p+b];
        end
      end
    end
  end

  // CRC hand-off
  always_ff @(posedge i_clk) begin
    if (hand_off) begin
      crc_index_r  <= info_index_r;
      crc_map_r    <= entry_r;
      crc_active_r <= active_r;
      crc_count_r  <= count_r;
      for (int p = 0; p < LIST_SIZE; p++) begin
        case (type_r)
          NODE_RATE1: crc_u_r[p] <= polar_transform(beta_r[p]);
          NODE_SPC:   crc_u_r[p] <= polar_transform(beta_r[p]) >> 1;
          default:    crc_u_r[p] <= NODE_LLRS'(beta_r[p][0]);
        endcase
      end
    end
  end

  assign o_busy          = state_r != NS_IDLE;
  assign o_penalty_valid = penalty_valid_r;
  assign o_penalty       = penalty_r;
  assign o_sort_ready    = in_sort_r;
  assign o_sort_more     = more_r;
  assign o_cost          = cost_r;
  assign o_cost_bit      = cost_bit_r;
  assign o_next_cost_bit = '1;
  assign o_done          = hand_off;
  assign o_beta          = beta_r;
  assign o_active        = active_r;
  assign o_crc_valid     = crc_valid_r;
  assign o_crc_index     = crc_index_r;
  assign o_crc_count     = crc_count_r;
  assign o_crc_u         = crc_u_r;
  assign o_crc_map       = crc_map_r;
  assign o_crc_active    = crc_active_r;

`ifndef SYNTHESIS
  logic settled;
  logic list_two_r;

  assign settled = flush_count_r == '0 && !i_flush;

  always_ff @(posedge i_clk) begin
    if (state_r == NS_IDLE && i_start) list_two_r <= i_list_two;
  end

  // Every check starts only in a cycle sampled out of reset and, where the
  // flush disables it, sampled out of flush. The disable sees a reset or
  // flush of one cycle released already, while the antecedent still samples
  // the registers from before it.
  a_state_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n |-> in_sort_r == (state_r == NS_SORT) &&
                   more_r == (state_r == NS_SORT && split_r != last_r));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_start |-> state_r == NS_IDLE);

  a_start_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_start |-> i_active != '0 && i_stage >= N_LOG_W'(FAST_STAGE_LO) &&
                   ((i_type == NODE_REP && i_stage <= N_LOG_W'(FROZEN_NODE_STAGE_HI)) ||
                    (i_type inside {NODE_RATE1, NODE_SPC} && i_stage <= N_LOG_W'(FAST_STAGE_HI))));

  // A pass at the limit of two has only paths 0 and 1
  a_start_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_start && i_list_two |->
                   (i_active >> FIRST_PASS_LIST) == '0);

  a_limit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_start |-> !$isunknown(
      i_list_two
  ));

  a_limit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && o_busy && !i_flush |-> i_list_two == list_two_r);

  // One split per node at the limit of two
  a_limit_splits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && in_sort_r && list_two_r |->
                   last_r == (is_spc ? SPLIT_W'(2) : SPLIT_W'(1)));

  a_unit_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && i_unit_valid && settled) |-> state_r == NS_WAIT && !is_rep);

  a_sum_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && i_sum_valid && settled) |-> state_r == NS_WAIT && is_rep);

  a_sort_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && i_sort_valid && settled) |-> state_r == NS_SORT);

  // The chained costs lag a map by one cycle
  a_sort_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && split_done |=> !i_sort_valid);

  a_crc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   (i_rst_n && !i_flush && o_crc_valid && !i_crc_ready) |=> o_crc_valid && $stable(
      {o_crc_index, o_crc_count, o_crc_u, o_crc_map, o_crc_active}
  ));

  a_flush_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_flush |=> state_r == NS_IDLE && !o_crc_valid && !o_penalty_valid);

  // Costs loaded by parent select equal those worked out from the new path
  // registers, and the chained ones once they have caught up
  logic split_done_r;
  logic costs_agree;
  logic chain_agrees;

  always_ff @(posedge i_clk) split_done_r <= split_done;

  always_comb begin
    costs_agree  = 1'b1;
    chain_agrees = 1'b1;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (active_r[p]) begin
        if (cost_r[p] != own_cost[p] || next_cost_r[2*p+:2] != own_next_cost[2*p+:2]) begin
          costs_agree = 1'b0;
        end
        if (chain_cost_r[p] != own_chain_cost[p] || toggle_r[p] != own_toggle[p]) begin
          chain_agrees = 1'b0;
        end
      end
    end
  end

  // Split selects equal the decode of the index they replace
  logic selects_agree;

  always_comb begin
    selects_agree = 1'b1;
    for (int j = 0; j < SPLIT_SELECTS; j++) begin
      logic [SPLIT_W-1:0] split;
      logic               valid;
      split = split_r + SPLIT_W'(j);
      valid = split != '0 && split <= last_r;
      if (split_valid_r[j] != valid) selects_agree = 1'b0;
      for (int k = 0; k < LIST_SIZE; k++) begin
        if (split_select_r[j][k] != (valid && PATH_W'(split - SPLIT_W'(1)) == PATH_W'(k))) begin
          selects_agree = 1'b0;
        end
      end
    end
  end

  a_selects_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_busy |-> selects_agree);

  a_costs_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && in_sort_r |-> costs_agree);

  a_chain_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && in_sort_r && !split_done_r) |-> chain_agrees);

  // Split costs rely on ascending magnitudes
  logic unit_ordered;

  always_comb begin
    unit_ordered = 1'b1;
    for (int lane = 0; lane < LIST_SIZE; lane++) begin
      for (int k = 1; k < LIST_SIZE; k++) begin
        if (active_r[lane] && SPLIT_W'(k) < last_r &&
            i_unit_mag[lane][k] < i_unit_mag[lane][k-1]) begin
          unit_ordered = 1'b0;
        end
      end
    end
  end

  a_unit_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && unit_load |-> unit_ordered);

  // An SPC node ends with even parity on every path, so its frozen bit is 0
  logic parity_even;

  always_comb begin
    parity_even = 1'b1;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (active_r[p] && ^beta_r[p]) parity_even = 1'b0;
    end
  end

  a_spc_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_rst_n && o_done && is_spc) |-> parity_even);
`endif

endmodule
