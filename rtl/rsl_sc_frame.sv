// Traversal controller and path state of one frame context.
//
// The controller walks the SC tree of its decode one operation at a time and
// asks the engine for the PE group, leaf unit, sorter or final port it needs.
// Rate-0 nodes are computed but not descended, and only the next user of the
// metrics waits for their penalty. A leaf pair runs its two bits through the
// frozen update or the sorter, and its completion starts the next operation
// in the same cycle. The path metrics are kept in rsl_sc_frame_metric.
module rsl_sc_frame
  import rsl_pkg::A_MAX, rsl_pkg::A_W, rsl_pkg::K_MAX, rsl_pkg::K_W;
  import rsl_pkg::LLR_W, rsl_pkg::N_LOG_W, rsl_pkg::PM_W, rsl_pkg::RNTI_SLOTS;
  import rsl_pkg::FROZEN_NODE_STAGE_LO, rsl_pkg::frozen_node_offset;
  import rsl_pkg::code_tables_t, rsl_pkg::dec_job_t, rsl_pkg::dec_outcome_t, rsl_pkg::dec_tag_t;
  import rsl_pkg::OUTCOME_ERROR, rsl_pkg::OUTCOME_NODCI, rsl_pkg::OUTCOME_OK;
#(
    parameter int PENALTY_W = 15,
    parameter int ET_DELAY = 1,
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX,
    parameter int ROW_LLRS = 32,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int OP_ROWS = (1 << LOG_N_MAX) / (2 * ROW_LLRS),
    localparam int ROW_W = (OP_ROWS > 1) ? $clog2(OP_ROWS) : 1,
    localparam int UNIT_W = $clog2($clog2(ROW_LLRS) + 3)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Start
    input  logic         i_start,
    // Only some fields of the job and tables are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_tables_t i_tables,
    input  dec_job_t     i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         o_busy,
    output logic         o_running,
    output dec_tag_t     o_tag,
    output logic         o_owns_mother,
    output logic         o_release,

    // Requests
    output logic                            o_req_valid,
    output logic                            o_req_sort,
    output logic                            o_req_leaf,
    output logic [   UNIT_W-1:0]            o_req_unit,
    input  logic                            i_grant,
    output logic [  N_LOG_W-1:0]            o_fetch_stage,
    output logic [    ROW_W-1:0]            o_fetch_row,
    output logic                            o_fetch_kind_g,
    output logic                            o_fetch_first,
    output logic                            o_fetch_last,
    output logic                            o_fetch_rate0,
    output logic                            o_fetch_mother,
    output logic [  N_LOG_W-1:0]            o_n_log2,
    output logic [LIST_SIZE-1:0][ PM_W-1:0] o_sort_metric,
    output logic [LIST_SIZE-1:0][LLR_W-1:0] o_sort_llr,
    output logic [LIST_SIZE-1:0]            o_sort_active,
    output logic                            o_sort_chain,

    // Second-bit LLRs by sort candidate
    output logic [2*LIST_SIZE-1:0][LLR_W-1:0] o_sort_next_llr,

    // Sorter result of this frame
    input  logic                             i_sort_valid,
    input  logic [LIST_SIZE-1:0][PATH_W-1:0] i_sort_parent,
    input  logic [LIST_SIZE-1:0]             i_sort_bit,
    input  logic [LIST_SIZE-1:0][  PM_W-1:0] i_sort_metric,
    input  logic [LIST_SIZE-1:0]             i_sort_active,
    input  logic [LIST_SIZE-1:0][ LLR_W-1:0] i_sort_next_llr,
    output logic [      K_W-1:0]             o_info_index,

    // Leaf unit result of this frame
    input logic                            i_leaf_valid,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr0,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr1_zero,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr1_one,

    // Rate-0 penalty of this frame
    input logic                                i_penalty_valid,
    input logic                                i_penalty_first,
    input logic                                i_penalty_last,
    input logic [LIST_SIZE-1:0][PENALTY_W-1:0] i_penalty,

    // Path memory control
    output logic                             o_pm_init,
    output logic                             o_pm_remap_valid,
    output logic [LIST_SIZE-1:0][PATH_W-1:0] o_pm_remap_parent,
    output logic [LIST_SIZE-1:0]             o_pm_remap_active,
    output logic                             o_pm_done_valid,
    output logic [  N_LOG_W-1:0]             o_pm_done_stage,
    output logic [  N_LOG_W-1:0]             o_pm_done_target,
    output logic [LIST_SIZE-1:0][       1:0] o_pm_done_beta,

    // CRC unit
    input  logic [ LIST_SIZE-1:0]           i_alive_any,
    output logic [ LIST_SIZE-1:0][PM_W-1:0] o_final_metric,
    output logic [ LIST_SIZE-1:0]           o_final_active,
    input  logic                            i_final_valid,
    input  logic [RNTI_SLOTS-1:0]           i_final_ok_mask,
    input  logic [      PM_W-1:0]           i_final_metric,
    input  logic [     A_MAX-1:0]           i_final_payload,

    // Outcome
    output logic         o_done,
    output dec_outcome_t o_outcome,
    input  logic         i_taken
);

  localparam int N_MAX = 1 << LOG_N_MAX;
  localparam int GROUPS = $clog2(ROW_LLRS);
  localparam int ROW_STAGE = GROUPS + 1;
  localparam logic [UNIT_W-1:0] UNIT_LEAF = UNIT_W'(GROUPS);
  localparam logic [UNIT_W-1:0] UNIT_SORT = UNIT_W'(GROUPS + 1);
  localparam logic [UNIT_W-1:0] UNIT_FINAL = UNIT_W'(GROUPS + 2);
  localparam int INDEX_W = LOG_N_MAX - 1;
  localparam int FLUSH_CYCLES = 4;
  localparam int FINAL_DELAY = 2;
  localparam int MAG_W = LLR_W - 1;
  localparam int NODE_SLOTS = 1 << INDEX_W;
  localparam int INFO_SLOTS = (N_MAX < K_MAX) ? N_MAX : 1 << K_W;
  localparam int INFO_INDEX_W = $clog2(INFO_SLOTS);
  localparam int INFO_ROWS = (K_MAX < INFO_SLOTS) ? K_MAX : INFO_SLOTS;

  typedef enum logic [3:0] {
    FS_IDLE,
    FS_OP,
    FS_LEAF,
    FS_LEAF_WAIT,
    FS_BIT,
    FS_SORT_WAIT,
    FS_FINAL,
    FS_FINAL_WAIT,
    FS_STOP,
    FS_DONE,
    FS_FLUSH
  } frame_state_e;

  frame_state_e                             state_r;
  frame_state_e                             state_nxt;
  // Copies of two state decodes, kept as flops because the sort request
  // feeds the sorter's input select late in the cycle
  logic                                     in_bit_r;
  logic                                     in_sort_wait_r;
  // Waiting for a first bit whose second bit is an information bit, so its
  // result starts a chained sort
  logic                                     chain_wait_r;

  // Decode context
  logic         [   N_LOG_W-1:0]            n_log2_r;
  logic         [       A_W-1:0]            a_r;
  dec_tag_t                                 tag_r;
  logic                                     early_term_r;
  logic         [     N_MAX-1:0]            frozen_r;
  // Both tables span every value of their index, the tops read as zero
  logic         [NODE_SLOTS-1:0]            frozen_node_r;
  logic         [INFO_SLOTS-1:0][  K_W-1:0] info_index_r;

  // Traversal
  logic         [   N_LOG_W-1:0]            op_stage_r;
  logic         [   INDEX_W-1:0]            op_index_r;
  logic                                     op_kind_g_r;
  logic         [     ROW_W-1:0]            op_row_r;
  logic                                     hold_r;
  logic                                     bit_r;
  logic         [       K_W-1:0]            info_count_r;

  // Paths
  logic         [ LIST_SIZE-1:0][ PM_W-1:0] metric;
  logic         [ LIST_SIZE-1:0]            active;
  logic         [ LIST_SIZE-1:0][LLR_W-1:0] llr1_zero_r;
  logic         [ LIST_SIZE-1:0][LLR_W-1:0] llr1_one_r;
  logic         [ LIST_SIZE-1:0][LLR_W-1:0] bit_llr_r;
  logic         [ LIST_SIZE-1:0][MAG_W-1:0] bit_cost_r;
  logic         [ LIST_SIZE-1:0]            first_bit_r;

  // Rate-0 penalties
  logic                                     rate0_pending;
  logic                                     metric_busy;

  // Stop and outcome
  logic         [    ET_DELAY:0]            et_check_r;
  logic                                     owns_mother_r;
  logic                                     release_r;
  logic         [           2:0]            wait_r;
  dec_outcome_t                             outcome_r;

  // Offset of a stage in our own all-frozen node flags, which hold stages up
  // to LOG_N_MAX - 1 only
  function automatic int node_base(input int stage);
    int base;
    base = 0;
    for (int s = FROZEN_NODE_STAGE_LO; s < stage; s++) base += N_MAX >> s;
    return base;
  endfunction

  function automatic logic [INDEX_W-1:0] node_offset(input logic [N_LOG_W-1:0] stage);
    logic [INDEX_W-1:0] offset;
    offset = '0;
    for (int s = FROZEN_NODE_STAGE_LO; s < LOG_N_MAX; s++) begin
      if (stage == N_LOG_W'(s)) offset = INDEX_W'(node_base(s));
    end
    return offset;
  endfunction

  function automatic logic [N_LOG_W-1:0] trailing_ones(input logic [INDEX_W-1:0] index);
    logic [N_LOG_W-1:0] count;
    logic               run;
    count = '0;
    run   = 1'b1;
    for (int i = 0; i < INDEX_W; i++) begin
      run = run && index[i];
      if (run) count = count + 1'b1;
    end
    return count;
  endfunction

  function automatic logic [UNIT_W-1:0] group_of(input logic [N_LOG_W-1:0] stage);
    if (stage >= N_LOG_W'(ROW_STAGE)) return '0;
    return UNIT_W'(N_LOG_W'(ROW_STAGE) - stage);
  endfunction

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

  // Leaf pair
  // Frozen flags of the pair, looked up when its stage-1 node is written
  logic [          1:0] pair_frozen_r;
  logic                 bit_frozen;
  logic                 second_frozen;
  logic                 frozen_update;
  logic                 sort_result;
  logic [LIST_SIZE-1:0] first_bit_picked;

  assign bit_frozen    = bit_r ? pair_frozen_r[1] : pair_frozen_r[0];
  assign second_frozen = pair_frozen_r[1];
  assign frozen_update = in_bit_r && !metric_busy && bit_frozen;
  assign sort_result   = in_sort_wait_r && i_sort_valid;

  always_comb begin
    for (int j = 0; j < LIST_SIZE; j++) begin
      first_bit_picked[j] = first_bit_r[i_sort_parent[j]];
    end
  end

  // Node completion and the operation after it. A leaf pair climbs from
  // stage 1 and a rate-0 node from its own stage, computed apart so the leaf
  // path never depends on the operation it starts.
  logic                      complete;
  logic                      complete_leaf;
  logic [LIST_SIZE-1:0][1:0] complete_beta;
  logic [  N_LOG_W-1:0]      leaf_climb;
  logic [  N_LOG_W-1:0]      leaf_top_r;
  logic                      leaf_root_done_r;
  logic [  INDEX_W-1:0]      leaf_next_index_r;
  logic [  N_LOG_W-1:0]      leaf_top;
  logic                      leaf_root_done;
  logic [  N_LOG_W-1:0]      leaf_next_stage;
  logic [  INDEX_W-1:0]      leaf_next_index;
  logic [  N_LOG_W-1:0]      rate0_climb;
  logic [  N_LOG_W-1:0]      rate0_top;
  logic                      rate0_root_done;
  logic [  N_LOG_W-1:0]      rate0_next_stage;
  logic [  INDEX_W-1:0]      rate0_next_index;
  logic                      root_done;
  logic [  N_LOG_W-1:0]      next_stage;
  logic [  INDEX_W-1:0]      next_index;
  logic [  N_LOG_W-1:0]      top_stage;

  // Current operation, or the one a leaf completion starts in this cycle
  logic [  N_LOG_W-1:0]      view_stage;
  logic [  INDEX_W-1:0]      view_index;
  logic                      view_kind_g;
  logic [    ROW_W-1:0]      view_row;
  logic                      view_op;
  logic [  N_LOG_W-1:0]      view_child;
  logic                      view_last;
  logic                      view_rate0;
  logic                      op_grant;
  logic                      rate0_complete;

  // Where a pair climbs to, worked out when its stage-1 node is written
  assign leaf_climb = trailing_ones(view_index);

  // The last-row and rate-0 flags of the operation a leaf completion starts
  // and of the current one are both looked up from registers. The
  // completion settles late and only picks one.
  logic leaf_view;
  logic leaf_view_last;
  logic leaf_view_rate0;
  logic op_view_last;
  logic op_view_rate0;

  function automatic logic [ROW_W-1:0] rows_last(input logic [N_LOG_W-1:0] stage);
    if (stage < N_LOG_W'(ROW_STAGE)) return '0;
    return ROW_W'((1 << (stage - N_LOG_W'(ROW_STAGE))) - 1);
  endfunction

  function automatic logic node_rate0(input logic [NODE_SLOTS-1:0] flags,
                                      input logic [N_LOG_W-1:0] child,
                                      input logic [INDEX_W-1:0] index);
    return child >= N_LOG_W'(FROZEN_NODE_STAGE_LO) && flags[node_offset(child)+index];
  endfunction

  always_comb begin
    leaf_view       = complete_leaf && !leaf_root_done;
    leaf_view_last  = rows_last(leaf_next_stage) == '0;
    leaf_view_rate0 = node_rate0(frozen_node_r, leaf_top_r, leaf_next_index_r);
    op_view_last    = op_row_r == rows_last(op_stage_r);
    op_view_rate0   = node_rate0(frozen_node_r, op_stage_r - 1'b1, op_index_r);

    view_child      = view_stage - 1'b1;
    view_last       = leaf_view ? leaf_view_last : op_view_last;
    view_rate0      = leaf_view ? leaf_view_rate0 : op_view_rate0;
  end

  always_comb begin
    complete_leaf = 1'b0;
    complete_beta = '0;
    if (frozen_update && bit_r) begin
      complete_leaf = 1'b1;
      for (int j = 0; j < LIST_SIZE; j++) complete_beta[j] = {1'b0, first_bit_r[j]};
    end else if (sort_result && bit_r) begin
      complete_leaf = 1'b1;
      for (int j = 0; j < LIST_SIZE; j++) begin
        complete_beta[j] = {i_sort_bit[j], first_bit_picked[j] ^ i_sort_bit[j]};
      end
    end

    leaf_top = leaf_top_r;
    leaf_root_done = leaf_root_done_r;
    leaf_next_stage = leaf_top_r + 1'b1;
    leaf_next_index = leaf_next_index_r;
  end

  always_comb begin
    // A rate-0 node never completes with a leaf, so its climb starts from
    // the operation registers
    rate0_complete = op_grant && view_last && view_rate0;
    rate0_climb = trailing_ones(op_index_r);
    rate0_top = op_stage_r - 1'b1 + rate0_climb;
    rate0_root_done = rate0_top >= n_log2_r;
    rate0_next_stage = rate0_top + 1'b1;
    rate0_next_index = (op_index_r >> rate0_climb) | INDEX_W'(1);

    complete = complete_leaf || rate0_complete;
    root_done = complete_leaf ? leaf_root_done : rate0_root_done;
    next_stage = complete_leaf ? leaf_next_stage : rate0_next_stage;
    next_index = complete_leaf ? leaf_next_index : rate0_next_index;
    top_stage = complete_leaf ? leaf_top : rate0_top;
  end

  always_comb begin
    if (leaf_view) begin
      view_op     = 1'b1;
      view_stage  = leaf_next_stage;
      view_index  = leaf_next_index;
      view_kind_g = 1'b1;
      view_row    = '0;
    end else begin
      view_op     = (state_r == FS_OP) && !hold_r;
      view_stage  = op_stage_r;
      view_index  = op_index_r;
      view_kind_g = op_kind_g_r;
      view_row    = op_row_r;
    end
  end

  // Requests
  logic sort_chain;
  logic sort_request;
  logic leaf_request;
  logic final_request;
  logic op_request;

  assign sort_chain = chain_wait_r && i_sort_valid;
  assign sort_request = (in_bit_r && !metric_busy && !bit_frozen) || sort_chain;
  assign leaf_request = (state_r == FS_LEAF) && !hold_r;
  assign final_request = (state_r == FS_FINAL) && !metric_busy && (wait_r == '0);
  // A rate-0 node waits until the rows of the one before have come back, so
  // its own rows add onto settled metrics, and right after a leaf, as both
  // would complete at once
  assign op_request = view_op && !(view_rate0 && (complete_leaf || rate0_pending));

  always_comb begin
    o_req_valid = op_request || leaf_request || sort_request || final_request;
    o_req_sort  = sort_request;
    if (sort_request) begin
      o_req_unit = UNIT_SORT;
    end else if (leaf_request) begin
      o_req_unit = UNIT_LEAF;
    end else if (final_request) begin
      o_req_unit = UNIT_FINAL;
    end else begin
      o_req_unit = leaf_view ? group_of(leaf_next_stage) : group_of(op_stage_r);
    end
  end

  assign op_grant          = i_grant && op_request;

  assign o_req_leaf        = leaf_request;
  assign o_fetch_stage     = leaf_request ? N_LOG_W'(1) : view_stage;
  assign o_fetch_row       = leaf_request ? '0 : view_row;
  assign o_fetch_kind_g    = view_kind_g;
  assign o_fetch_first     = view_row == '0;
  assign o_fetch_last      = view_last;
  assign o_fetch_rate0     = view_rate0;
  assign o_fetch_mother    = !leaf_request && (view_stage == n_log2_r);
  assign o_n_log2          = n_log2_r;

  assign o_sort_metric     = metric;
  assign o_sort_active     = active;
  assign o_sort_llr        = bit_llr_r;
  assign o_sort_chain      = sort_chain;

  assign o_info_index      = info_index_r[INFO_INDEX_W'(info_count_r)];

  // Path memory
  assign o_pm_init         = i_start;
  assign o_pm_remap_valid  = sort_result;
  assign o_pm_remap_parent = i_sort_parent;
  assign o_pm_remap_active = i_sort_active;
  assign o_pm_done_valid   = complete && !root_done;
  assign o_pm_done_stage   = complete_leaf ? N_LOG_W'(1) : view_child;
  assign o_pm_done_target  = top_stage;
  assign o_pm_done_beta    = complete_beta;

  // A chained sort takes its metrics and its second-bit LLRs from the sorter's
  // own outputs, which picks the latter by rank from these candidates (2p +
  // first bit)
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      o_sort_next_llr[2*p]   = llr1_zero_r[p];
      o_sort_next_llr[2*p+1] = llr1_one_r[p];
    end
  end

  // Early termination looks at the alive bits once a CRC bit has landed
  logic crc_bit;
  logic et_stop;

  assign crc_bit = sort_result && (o_info_index >= K_W'(a_r));
  assign et_stop = early_term_r && et_check_r[ET_DELAY] && !(|(i_alive_any & active)) &&
                   (state_r inside {FS_OP, FS_LEAF, FS_LEAF_WAIT, FS_BIT, FS_SORT_WAIT,
                                    FS_FINAL, FS_FINAL_WAIT});

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      FS_IDLE: begin
        if (i_start) state_nxt = i_tables.error ? FS_DONE : FS_OP;
      end
      FS_OP: begin
        if (op_grant && view_last) begin
          if (view_rate0) begin
            state_nxt = root_done ? FS_FINAL : FS_OP;
          end else begin
            state_nxt = (view_child == N_LOG_W'(1)) ? FS_LEAF : FS_OP;
          end
        end
      end
      FS_LEAF: begin
        if (i_grant && leaf_request) state_nxt = FS_LEAF_WAIT;
      end
      FS_LEAF_WAIT: begin
        if (i_leaf_valid) state_nxt = FS_BIT;
      end
      FS_BIT: begin
        if (frozen_update && bit_r) begin
          state_nxt = root_done ? FS_FINAL : FS_OP;
          if (op_grant && view_last && view_child == N_LOG_W'(1)) state_nxt = FS_LEAF;
        end else if (sort_request && i_grant) begin
          state_nxt = FS_SORT_WAIT;
        end
      end
      FS_SORT_WAIT: begin
        if (sort_result) begin
          if (!bit_r) begin
            state_nxt = (sort_chain && i_grant) ? FS_SORT_WAIT : FS_BIT;
          end else begin
            state_nxt = root_done ? FS_FINAL : FS_OP;
            if (op_grant && view_last && view_child == N_LOG_W'(1)) state_nxt = FS_LEAF;
          end
        end
      end
      FS_FINAL: begin
        if (final_request && i_grant) state_nxt = FS_FINAL_WAIT;
      end
      FS_FINAL_WAIT: begin
        if (i_final_valid) state_nxt = FS_DONE;
      end
      FS_STOP: begin
        if (wait_r == '0) state_nxt = FS_DONE;
      end
      FS_DONE: begin
        if (i_taken) state_nxt = FS_IDLE;
      end
      FS_FLUSH: begin
        if (wait_r == '0) state_nxt = FS_IDLE;
      end
      default: state_nxt = FS_IDLE;
    endcase
    if (et_stop) state_nxt = FS_STOP;
    if (i_flush && !(state_r inside {FS_IDLE, FS_FLUSH})) state_nxt = FS_FLUSH;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= FS_IDLE;
      in_bit_r       <= 1'b0;
      in_sort_wait_r <= 1'b0;
      chain_wait_r   <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      in_bit_r       <= state_nxt == FS_BIT;
      in_sort_wait_r <= state_nxt == FS_SORT_WAIT;
      chain_wait_r   <= state_nxt == FS_SORT_WAIT && !sort_result && !bit_r && !second_frozen;
    end
  end

  // Decode context, copied at start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      n_log2_r      <= i_tables.n_log2;
      a_r           <= i_tables.a;
      tag_r         <= i_job.tag;
      early_term_r  <= i_job.early_term;
      frozen_r      <= i_tables.frozen[N_MAX-1:0];
      frozen_node_r <= '0;
      for (int s = FROZEN_NODE_STAGE_LO; s < LOG_N_MAX; s++) begin
        for (int j = 0; j < (N_MAX >> s); j++) begin
          frozen_node_r[node_base(s)+j] <= i_tables.frozen_node[frozen_node_offset(s)+j];
        end
      end
      info_index_r <= '0;
      for (int k = 0; k < INFO_ROWS; k++) info_index_r[k] <= i_tables.info_index[k];
    end
  end

  // Traversal registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_stage_r        <= '0;
      op_index_r        <= '0;
      op_kind_g_r       <= 1'b0;
      op_row_r          <= '0;
      hold_r            <= 1'b0;
      leaf_top_r        <= '0;
      leaf_root_done_r  <= 1'b0;
      leaf_next_index_r <= '0;
      pair_frozen_r     <= '0;
      bit_r             <= 1'b0;
      info_count_r      <= '0;
    end else if (i_start) begin
      op_stage_r   <= i_tables.n_log2;
      op_index_r   <= '0;
      op_kind_g_r  <= 1'b0;
      op_row_r     <= '0;
      hold_r       <= 1'b0;
      bit_r        <= 1'b0;
      info_count_r <= '0;
    end else begin
      hold_r <= 1'b0;

      // Operation issue
      if (op_grant) begin
        if (!view_last) begin
          op_stage_r  <= view_stage;
          op_index_r  <= view_index;
          op_kind_g_r <= view_kind_g;
          op_row_r    <= view_row + 1'b1;
        end else if (view_rate0) begin
          op_stage_r  <= next_stage;
          op_index_r  <= next_index;
          op_kind_g_r <= 1'b1;
          op_row_r    <= '0;
        end else begin
          hold_r            <= 1'b1;
          op_stage_r        <= view_child;
          op_index_r        <= view_index << 1;
          op_kind_g_r       <= 1'b0;
          op_row_r          <= '0;
          leaf_top_r        <= N_LOG_W'(1) + leaf_climb;
          leaf_root_done_r  <= N_LOG_W'(1) + leaf_climb >= n_log2_r;
          leaf_next_index_r <= (view_index >> leaf_climb) | INDEX_W'(1);
          pair_frozen_r     <= {frozen_r[{view_index, 1'b1}], frozen_r[{view_index, 1'b0}]};
        end
      end else if (complete_leaf && !root_done) begin
        op_stage_r  <= next_stage;
        op_index_r  <= next_index;
        op_kind_g_r <= 1'b1;
        op_row_r    <= '0;
      end

      // Leaf pair
      if (state_r == FS_LEAF_WAIT && i_leaf_valid) bit_r <= 1'b0;
      if (frozen_update && !bit_r) bit_r <= 1'b1;
      if (sort_result) begin
        bit_r <= 1'b1;
        info_count_r <= info_count_r + 1'b1;
      end
    end
  end

  // Path metrics
  rsl_sc_frame_metric #(
      .PENALTY_W(PENALTY_W),
      .LIST_SIZE(LIST_SIZE)
  ) u_metric (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_flush         (i_flush),
      .i_frozen_update (frozen_update),
      .i_bit_cost      (bit_cost_r),
      .i_sort_result   (sort_result),
      .i_sort_metric   (i_sort_metric),
      .i_sort_active   (i_sort_active),
      .i_rate0_complete(rate0_complete),
      .i_penalty_valid (i_penalty_valid),
      .i_penalty_first (i_penalty_first),
      .i_penalty_last  (i_penalty_last),
      .i_penalty       (i_penalty),
      .o_metric        (metric),
      .o_active        (active),
      .o_rate0_pending (rate0_pending),
      .o_busy          (metric_busy)
  );

  // Leaf LLRs and first bits
  always_ff @(posedge i_clk) begin
    if (state_r == FS_LEAF_WAIT && i_leaf_valid) begin
      bit_llr_r   <= i_llr0;
      bit_cost_r  <= zero_cost(i_llr0);
      llr1_zero_r <= i_llr1_zero;
      llr1_one_r  <= i_llr1_one;
    end
    if (frozen_update && !bit_r) begin
      bit_llr_r   <= llr1_zero_r;
      bit_cost_r  <= zero_cost(llr1_zero_r);
      first_bit_r <= '0;
    end else if (sort_result && !bit_r) begin
      bit_llr_r   <= i_sort_next_llr;
      bit_cost_r  <= zero_cost(i_sort_next_llr);
      first_bit_r <= i_sort_bit;
    end
  end

  // Mother buffer ownership, given back after the last top-stage read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owns_mother_r <= 1'b0;
      release_r     <= 1'b0;
    end else begin
      release_r <= 1'b0;
      if (i_start) begin
        owns_mother_r <= !i_tables.error;
        release_r     <= i_tables.error;
      end else if (i_flush) begin
        owns_mother_r <= 1'b0;
      end else if (owns_mother_r && ((op_grant && view_last && view_kind_g && o_fetch_mother) ||
                                     et_stop)) begin
        owns_mother_r <= 1'b0;
        release_r     <= 1'b1;
      end
    end
  end

  assign o_release     = release_r;
  assign o_owns_mother = owns_mother_r;

  // Stop checks, final delay and flush count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      et_check_r <= '0;
      wait_r     <= '0;
    end else begin
      et_check_r <= {et_check_r[ET_DELAY-1:0], crc_bit};
      if (i_start) begin
        et_check_r <= '0;
      end
      if (wait_r != '0) wait_r <= wait_r - 1'b1;
      if (state_nxt == FS_FINAL && state_r != FS_FINAL) wait_r <= 3'(FINAL_DELAY);
      if (et_stop) begin
        wait_r <= 3'(FLUSH_CYCLES);
      end
      if (i_flush && !(state_r inside {FS_IDLE, FS_FLUSH})) wait_r <= 3'(FLUSH_CYCLES);
    end
  end

  // Outcome
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      outcome_r        <= '0;
      outcome_r.tag    <= i_job.tag;
      outcome_r.status <= i_tables.error ? OUTCOME_ERROR : OUTCOME_NODCI;
    end else if (et_stop) begin
      outcome_r.status     <= OUTCOME_NODCI;
      outcome_r.ok_mask    <= '0;
      outcome_r.metric     <= '0;
      outcome_r.payload    <= '0;
      outcome_r.early_stop <= 1'b1;
    end else if (state_r == FS_FINAL_WAIT && i_final_valid) begin
      outcome_r.status  <= (i_final_ok_mask != '0) ? OUTCOME_OK : OUTCOME_NODCI;
      outcome_r.ok_mask <= i_final_ok_mask;
      outcome_r.metric  <= i_final_metric;
      outcome_r.payload <= i_final_payload;
    end
  end

  assign o_done         = state_r == FS_DONE;
  assign o_outcome      = outcome_r;
  assign o_busy         = state_r != FS_IDLE;
  assign o_running      = !(state_r inside {FS_IDLE, FS_DONE, FS_FLUSH});
  assign o_tag          = tag_r;
  assign o_final_metric = metric;
  assign o_final_active = active;

`ifndef SYNTHESIS
  a_state_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_bit_r == (state_r == FS_BIT) && in_sort_wait_r == (state_r == FS_SORT_WAIT));

  a_chain_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   chain_wait_r == (in_sort_wait_r && !bit_r && !second_frozen));

  // One completion per cycle, and metric users wait for rate-0 penalties
  a_single_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(complete_leaf && rate0_complete));

  a_leaf_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_leaf == (o_req_valid && o_req_unit == UNIT_LEAF));

  a_sort_after_penalty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_req_valid && o_req_unit == UNIT_SORT) |-> !metric_busy);

  a_penalty_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_penalty_valid && i_penalty_last && state_r != FS_FLUSH && state_r != FS_STOP)
                   |-> rate0_pending);

  a_leaf_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_leaf_valid && state_r != FS_FLUSH && state_r != FS_STOP)
                   |-> state_r == FS_LEAF_WAIT);

  a_sort_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_sort_valid && state_r != FS_FLUSH && state_r != FS_STOP)
                   |-> state_r == FS_SORT_WAIT);

  a_info_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sort_result |-> info_count_r < K_W'(K_MAX));
`endif

endmodule
