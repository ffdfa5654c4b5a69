// Traversal controller and path state of one frame context.
//
// The controller walks the SC tree of its decode one operation at a time
// (rsl_sc_frame_walk) and asks the engine for the PE group, leaf unit, sorter
// or final port it needs. A leaf pair runs its two bits through the frozen
// update or the sorter. In fast mode a repetition, rate-1 or SPC node goes to
// the node sequencer (in rsl_sc_frame_sort), which gives us its penalty and
// split costs, and we run its chain of splits and hand its bits to the CRC
// unit at the end. In adaptive mode a first pass runs at a list limit of two
// and, if no path passes, we wait for its work to leave the shared units and
// restart the decode at the full list.
module rsl_sc_frame
  import rsl_pkg::A_MAX, rsl_pkg::A_W, rsl_pkg::K_MAX, rsl_pkg::K_W;
  import rsl_pkg::LLR_W, rsl_pkg::N_LOG_W, rsl_pkg::PM_W, rsl_pkg::RNTI_SLOTS;
  import rsl_pkg::COST_W, rsl_pkg::NODE_LLRS, rsl_pkg::NODE_POS_W, rsl_pkg::NODE_MAG_W;
  import rsl_pkg::node_type_e, rsl_pkg::NODE_REP, rsl_pkg::NODE_RATE1, rsl_pkg::NODE_SPC;
  import rsl_pkg::code_tables_t, rsl_pkg::dec_job_t, rsl_pkg::dec_outcome_t, rsl_pkg::dec_tag_t;
  import rsl_pkg::OUTCOME_ERROR, rsl_pkg::OUTCOME_NODCI, rsl_pkg::OUTCOME_OK;
  import rsl_pkg::LIST_FIELD_W, rsl_pkg::FIRST_PASS_LIST;
  import rsl_pkg::DEC_PBCH, rsl_pkg::SFN_INDEX_LOW, rsl_pkg::SFN_INDEX_HIGH;
#(
    parameter int PENALTY_W = 15,
    parameter int ET_DELAY = 1,
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX,
    parameter int ROW_LLRS = 32,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int OP_ROWS = (1 << LOG_N_MAX) / (2 * ROW_LLRS),
    localparam int ROW_W = (OP_ROWS > 1) ? $clog2(OP_ROWS) : 1,
    localparam int UNIT_W = $clog2($clog2(ROW_LLRS) + 3),
    localparam int COUNT_W = NODE_POS_W + 1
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

    // Restart of an adaptive decode at the full list
    output logic o_list_two,
    output logic o_in_pass,
    output logic o_restart_wait,
    output logic o_restart_ready,
    input  logic i_restart_grant,
    output logic o_restart,

    // Requests
    output logic                             o_req_valid,
    output logic                             o_req_sort,
    output logic                             o_req_leaf,
    output logic [   UNIT_W-1:0]             o_req_unit,
    input  logic                             i_grant,
    output logic [  N_LOG_W-1:0]             o_fetch_stage,
    output logic [    ROW_W-1:0]             o_fetch_row,
    output logic                             o_fetch_kind_g,
    output logic                             o_fetch_first,
    output logic                             o_fetch_last,
    output logic                             o_fetch_rate0,
    output logic                             o_fetch_node,
    output logic                             o_fetch_rep,
    output logic                             o_fetch_mother,
    output logic [  N_LOG_W-1:0]             o_n_log2,
    output logic [LIST_SIZE-1:0][  PM_W-1:0] o_sort_metric,
    output logic [LIST_SIZE-1:0][COST_W-1:0] o_sort_cost,
    output logic [LIST_SIZE-1:0]             o_sort_cost_bit,
    output logic [LIST_SIZE-1:0]             o_sort_active,
    output logic                             o_sort_chain,

    // Next sort's cost by candidate of this sort
    output logic [2*LIST_SIZE-1:0][COST_W-1:0] o_sort_next_cost,
    output logic [2*LIST_SIZE-1:0]             o_sort_next_cost_bit,

    // Sorter result of this frame
    input  logic                             i_sort_valid,
    input  logic [LIST_SIZE-1:0][PATH_W-1:0] i_sort_parent,
    input  logic [LIST_SIZE-1:0]             i_sort_bit,
    input  logic [LIST_SIZE-1:0][  PM_W-1:0] i_sort_metric,
    input  logic [LIST_SIZE-1:0]             i_sort_active,
    input  logic [LIST_SIZE-1:0][ LLR_W-1:0] i_sort_next_llr,
    output logic [      K_W-1:0]             o_info_index,
    output logic                             o_leaf_sort,

    // Leaf unit result of this frame
    input logic                            i_leaf_valid,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr0,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr1_zero,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_llr1_one,

    // Row sums of this frame: rate-0 penalties, or a repetition node's sums
    input logic                                i_penalty_valid,
    input logic                                i_penalty_first,
    input logic                                i_penalty_last,
    input logic [LIST_SIZE-1:0][PENALTY_W-1:0] i_penalty,
    input logic [LIST_SIZE-1:0][PENALTY_W-1:0] i_penalty_pos,

    // Node unit result of this frame, and a drop of its row
    input  logic                                                i_unit_valid,
    input  logic [LIST_SIZE-1:0][NODE_LLRS-1:0]                 i_unit_beta,
    input  logic [LIST_SIZE-1:0]                                i_unit_parity,
    input  logic [LIST_SIZE-1:0][LIST_SIZE-1:0][NODE_POS_W-1:0] i_unit_pos,
    input  logic [LIST_SIZE-1:0][LIST_SIZE-1:0][NODE_MAG_W-1:0] i_unit_mag,
    output logic                                                o_node_drop,

    // Path memory control
    output logic                                o_pm_init,
    output logic                                o_pm_remap_valid,
    output logic [LIST_SIZE-1:0][   PATH_W-1:0] o_pm_remap_parent,
    output logic [LIST_SIZE-1:0]                o_pm_remap_active,
    output logic                                o_pm_done_valid,
    output logic [  N_LOG_W-1:0]                o_pm_done_stage,
    output logic [  N_LOG_W-1:0]                o_pm_done_target,
    output logic [LIST_SIZE-1:0][NODE_LLRS-1:0] o_pm_done_beta,

    // CRC unit
    input  logic [ LIST_SIZE-1:0]                i_alive_any,
    input  logic                                 i_crc_applied,
    input  logic                                 i_crc_idle,
    output logic                                 o_crc_valid,
    input  logic                                 i_crc_ready,
    output logic [       K_W-1:0]                o_crc_index,
    output logic [   COUNT_W-1:0]                o_crc_count,
    output logic [ LIST_SIZE-1:0][NODE_LLRS-1:0] o_crc_u,
    output logic [ LIST_SIZE-1:0][   PATH_W-1:0] o_crc_map,
    output logic [ LIST_SIZE-1:0]                o_crc_active,
    output logic [ LIST_SIZE-1:0][     PM_W-1:0] o_final_metric,
    output logic [ LIST_SIZE-1:0]                o_final_active,
    input  logic                                 i_final_valid,
    input  logic [RNTI_SLOTS-1:0]                i_final_ok_mask,
    input  logic [      PM_W-1:0]                i_final_metric,
    input  logic [     A_MAX-1:0]                i_final_payload,

    // CRC unit's lookups of a node's next two bits in the interleaver table
    input  logic [    1:0]          i_crc_lookup_valid,
    input  logic [K_W-1:0]          i_crc_lookup_first,
    output logic [    1:0][K_W-1:0] o_crc_lookup_index,

    // Outcome
    output logic         o_done,
    output dec_outcome_t o_outcome,
    input  logic         i_taken
);

  localparam int N_MAX = 1 << LOG_N_MAX;
  localparam int GROUPS = $clog2(ROW_LLRS);
  localparam logic [UNIT_W-1:0] UNIT_LEAF = UNIT_W'(GROUPS);
  localparam logic [UNIT_W-1:0] UNIT_SORT = UNIT_W'(GROUPS + 1);
  localparam logic [UNIT_W-1:0] UNIT_FINAL = UNIT_W'(GROUPS + 2);
  localparam int FLUSH_CYCLES = 4;
  localparam int RESTART_CYCLES = 4;
  localparam int FINAL_DELAY = 2;
  localparam int MAG_W = LLR_W - 1;
  localparam int INFO_SLOTS = (N_MAX < K_MAX) ? N_MAX : 1 << K_W;
  localparam int INFO_INDEX_W = $clog2(INFO_SLOTS);
  localparam int INFO_ROWS = (K_MAX < INFO_SLOTS) ? K_MAX : INFO_SLOTS;
  localparam int INFO_PAIRS = INFO_SLOTS / 2;
  localparam int SUM_W = rsl_pkg::NODE_SUM_W;

  typedef enum logic [3:0] {
    FS_IDLE,
    FS_OP,
    FS_LEAF,
    FS_LEAF_WAIT,
    FS_BIT,
    FS_SORT_WAIT,
    FS_NODE,
    FS_NODE_SORT,
    FS_FINAL,
    FS_FINAL_WAIT,
    FS_STOP,
    FS_DONE,
    FS_FLUSH,
    FS_RESTART
  } frame_state_e;

  frame_state_e                             state_r;
  frame_state_e                             state_nxt;
  // Copies of state decodes, kept as flops because the sort request feeds
  // the sorter's input select late in the cycle
  logic                                     in_bit_r;
  logic                                     in_sort_wait_r;
  logic                                     in_node_r;
  logic                                     in_node_sort_r;
  logic                                     in_pass_r;
  logic                                     in_restart_r;
  // Waiting for a first bit whose second bit is an information bit, so its
  // result starts a chained sort
  logic                                     chain_wait_r;

  // Decode context
  logic         [       A_W-1:0]            a_r;
  dec_tag_t                                 tag_r;
  logic                                     early_term_r;
  logic                                     fast_r;
  logic                                     sfn_check_r;

  // Pass. A first pass stops once no path is alive, whatever the job's
  // early termination says, as a restart is all that can follow.
  logic                                     list_two_r;
  logic                                     stop_dead_r;
  logic                                     restart_r;
  logic                                     restart_ready;
  logic                                     pass_start;
  logic                                     first_pass_ok;
  logic                                     first_pass_fail;
  logic         [INFO_SLOTS-1:0][  K_W-1:0] info_index_r;

  // Leaf pair and information count
  logic                                     bit_r;
  logic         [       K_W-1:0]            info_count_r;
  logic         [ LIST_SIZE-1:0][MAG_W-1:0] bit_cost;

  // Paths
  logic         [ LIST_SIZE-1:0][ PM_W-1:0] metric;
  logic         [ LIST_SIZE-1:0]            active;
  logic                                     rate0_pending;
  logic                                     metric_busy;

  // Fast node
  logic                                     sums_to_node_r;
  logic                                     node_start;
  logic                                     node_complete;
  logic         [       K_W-1:0]            node_count;
  logic                                     node_penalty_valid;
  logic         [ LIST_SIZE-1:0][SUM_W-1:0] node_penalty;
  logic                                     node_sort_ready;
  logic                                     node_sort_more;
  logic                                     node_done;
  logic                                     node_busy;

  // Stop and outcome
  logic                                     crc_bit;
  logic                                     sfn_bit;
  logic                                     et_check;
  logic                                     et_window;
  logic                                     et_stop;
  logic         [    ET_DELAY:0]            et_check_r;
  logic         [           2:0]            wait_r;
  dec_outcome_t                             outcome_r;

  // Tree walk
  logic                                     leaf_request;
  logic                                     op_request;
  logic                                     op_grant;
  logic         [    UNIT_W-1:0]            walk_group;
  logic                                     view_last;
  logic                                     view_kind_g;
  logic                                     leaf_next;
  logic                                     view_rate0;
  logic                                     view_fast;
  logic                                     view_rep;
  node_type_e                               node_type;
  logic         [   N_LOG_W-1:0]            node_stage;
  logic         [           1:0]            pair_frozen;
  logic                                     root_done;
  logic                                     complete_leaf;
  logic                                     hold;

  rsl_sc_frame_walk #(
      .LOG_N_MAX(LOG_N_MAX),
      .ROW_LLRS (ROW_LLRS)
  ) u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_restart      (restart_r),
      .i_tables       (i_tables),
      .i_fast         (i_job.fast_nodes),
      .i_flush        (i_flush),
      .i_stop         (et_stop),
      .i_hold_mother  (list_two_r),
      .i_give_back    (first_pass_ok),
      .o_owns_mother  (o_owns_mother),
      .o_release      (o_release),
      .i_op_state     (state_r == FS_OP),
      .i_leaf_request (leaf_request),
      .i_rate0_pending(rate0_pending),
      .i_metric_busy  (metric_busy),
      .i_complete_leaf(complete_leaf),
      .i_node_complete(node_complete),
      .i_grant        (i_grant),
      .o_op_request   (op_request),
      .o_op_grant     (op_grant),
      .o_hold         (hold),
      .o_group        (walk_group),
      .o_fetch_stage  (o_fetch_stage),
      .o_fetch_row    (o_fetch_row),
      .o_fetch_kind_g (view_kind_g),
      .o_fetch_first  (o_fetch_first),
      .o_fetch_last   (view_last),
      .o_fetch_rate0  (o_fetch_rate0),
      .o_fetch_node   (o_fetch_node),
      .o_fetch_mother (o_fetch_mother),
      .o_n_log2       (o_n_log2),
      .o_leaf_next    (leaf_next),
      .o_rate0        (view_rate0),
      .o_fast         (view_fast),
      .o_rep          (view_rep),
      .o_node_type    (node_type),
      .o_node_stage   (node_stage),
      .o_node_count   (node_count),
      .o_pair_frozen  (pair_frozen),
      .o_root_done    (root_done),
      .o_done_valid   (o_pm_done_valid),
      .o_done_stage   (o_pm_done_stage),
      .o_done_target  (o_pm_done_target)
  );

  assign o_fetch_kind_g = view_kind_g;
  assign o_fetch_rep    = view_rep;
  assign o_fetch_last   = view_last;

  // Leaf pair
  logic bit_frozen;
  logic second_frozen;
  logic frozen_update;
  logic sort_result;
  logic leaf_result;

  assign bit_frozen    = bit_r ? pair_frozen[1] : pair_frozen[0];
  assign second_frozen = pair_frozen[1];
  assign frozen_update = in_bit_r && !metric_busy && bit_frozen;
  assign leaf_result   = in_sort_wait_r && i_sort_valid;
  assign sort_result   = (in_sort_wait_r || in_node_sort_r) && i_sort_valid;

  // Leaf pair completion, which starts the next operation in the same cycle
  assign complete_leaf = (frozen_update || leaf_result) && bit_r;

  // Requests
  logic leaf_chain;
  logic node_chain;
  logic sort_chain;
  logic leaf_sort_request;
  logic node_sort_request;
  logic sort_request;
  logic final_request;
  logic crc_settled;

  // A leaf bit reaches the CRC unit behind a node's bits, so it waits while
  // the node's hand-off does
  assign leaf_chain = chain_wait_r && i_sort_valid;
  assign node_chain = in_node_sort_r && i_sort_valid && node_sort_more;
  assign sort_chain = leaf_chain || node_chain;
  assign leaf_sort_request = in_bit_r && !metric_busy && !bit_frozen && !o_crc_valid;
  assign node_sort_request = in_node_r && node_sort_ready && !metric_busy;
  assign sort_request = leaf_sort_request || node_sort_request || sort_chain;
  assign leaf_request = (state_r == FS_LEAF) && !hold;
  assign crc_settled = !fast_r || (i_crc_idle && !o_crc_valid && !i_crc_applied);
  assign final_request = (state_r == FS_FINAL) && !metric_busy && (wait_r == '0) && crc_settled;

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
      o_req_unit = walk_group;
    end
  end

  assign o_req_leaf = leaf_request;
  assign o_sort_metric = metric;
  assign o_sort_active = active;
  assign o_sort_chain = sort_chain;
  assign o_info_index = info_index_r[INFO_INDEX_W'(info_count_r)];

  // Path memory
  assign o_pm_init = pass_start;
  assign o_pm_remap_valid = sort_result;
  assign o_pm_remap_parent = i_sort_parent;
  assign o_pm_remap_active = i_sort_active;

  // Early termination looks at the alive bits once a CRC bit, or a payload bit
  // that the SFN check compares, has landed. In fast mode bits can wait in the
  // CRC unit's queue, which says when each leaf bit or node has been applied.
  assign crc_bit = leaf_result && (o_info_index >= K_W'(a_r));
  assign sfn_bit = leaf_result && sfn_check_r &&
      (o_info_index == K_W'(SFN_INDEX_LOW) || o_info_index == K_W'(SFN_INDEX_HIGH));
  assign et_check = fast_r ? i_crc_applied : et_check_r[ET_DELAY];
  assign et_window = in_pass_r;
  assign et_stop = stop_dead_r && et_check && !(|(i_alive_any & active)) && et_window;

  // End of a first pass. Its forced early stop leads to the restart, so a
  // first pass that reaches its winner always has one.
  assign first_pass_ok = list_two_r && state_r == FS_FINAL_WAIT && i_final_valid;
  assign first_pass_fail = list_two_r && et_stop;
  assign restart_ready = in_restart_r && wait_r == '0 && !restart_r;
  assign pass_start = i_start || restart_r;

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
          end else if (view_fast) begin
            state_nxt = FS_NODE;
          end else begin
            state_nxt = leaf_next ? FS_LEAF : FS_OP;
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
          if (op_grant && view_last && leaf_next) state_nxt = FS_LEAF;
        end else if (sort_request && i_grant) begin
          state_nxt = FS_SORT_WAIT;
        end
      end
      FS_SORT_WAIT: begin
        if (leaf_result) begin
          if (!bit_r) begin
            state_nxt = (sort_chain && i_grant) ? FS_SORT_WAIT : FS_BIT;
          end else begin
            state_nxt = root_done ? FS_FINAL : FS_OP;
            if (op_grant && view_last && leaf_next) state_nxt = FS_LEAF;
          end
        end
      end
      FS_NODE: begin
        if (node_complete) begin
          state_nxt = root_done ? FS_FINAL : FS_OP;
        end else if (node_sort_request && i_grant) begin
          state_nxt = FS_NODE_SORT;
        end
      end
      FS_NODE_SORT: begin
        if (sort_result) state_nxt = (node_chain && i_grant) ? FS_NODE_SORT : FS_NODE;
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
      FS_RESTART: begin
        if (restart_r) state_nxt = FS_OP;
      end
      default: state_nxt = FS_IDLE;
    endcase
    if (et_stop) state_nxt = list_two_r ? FS_RESTART : FS_STOP;
    if (i_flush && !(state_r inside {FS_IDLE, FS_FLUSH})) state_nxt = FS_FLUSH;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= FS_IDLE;
      in_bit_r       <= 1'b0;
      in_sort_wait_r <= 1'b0;
      in_node_r      <= 1'b0;
      in_node_sort_r <= 1'b0;
      in_pass_r      <= 1'b0;
      in_restart_r   <= 1'b0;
      chain_wait_r   <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      in_bit_r       <= state_nxt == FS_BIT;
      in_sort_wait_r <= state_nxt == FS_SORT_WAIT;
      in_node_r      <= state_nxt == FS_NODE;
      in_node_sort_r <= state_nxt == FS_NODE_SORT;
      in_pass_r      <= state_nxt inside {FS_OP, FS_LEAF, FS_LEAF_WAIT, FS_BIT, FS_SORT_WAIT, FS_NODE,
                                          FS_NODE_SORT, FS_FINAL, FS_FINAL_WAIT};
      in_restart_r   <= state_nxt == FS_RESTART;
      chain_wait_r   <= state_nxt == FS_SORT_WAIT && !leaf_result && !bit_r && !second_frozen;
    end
  end

  // Decode context, copied at start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r          <= i_tables.a;
      tag_r        <= i_job.tag;
      early_term_r <= i_job.early_term;
    end
  end

  // Interleaver table. A start with a code error leaves it alone, as the CRC
  // unit does not take that start and can still be working through nodes of
  // the previous decode.
  always_ff @(posedge i_clk) begin
    if (i_start && !i_tables.error) begin
      info_index_r <= '0;
      for (int k = 0; k < INFO_ROWS; k++) info_index_r[k] <= i_tables.info_index[k];
    end
  end

  // Two read ports for the CRC unit's queue, at an index and the next. One of
  // the two is even and the other odd, so each port reads only its half of the
  // table and the results are swapped on an odd first index.
  logic [INFO_PAIRS-1:0][K_W-1:0] info_even;
  logic [INFO_PAIRS-1:0][K_W-1:0] info_odd;
  logic [       K_W-1:0]          even_pair;
  logic [       K_W-2:0]          odd_pair;
  logic [       K_W-1:0]          even_index;
  logic [       K_W-1:0]          odd_index;

  always_comb begin
    for (int pair = 0; pair < INFO_PAIRS; pair++) begin
      info_even[pair] = info_index_r[2*pair];
      info_odd[pair]  = info_index_r[2*pair+1];
    end
  end

  assign odd_pair    = i_crc_lookup_first[K_W-1:1];
  assign even_pair   = {1'b0, odd_pair} + K_W'(i_crc_lookup_first[0]);
  assign even_index  = (32'(even_pair) < INFO_PAIRS) ? info_even[even_pair] : '0;
  assign odd_index   = (32'(odd_pair) < INFO_PAIRS) ? info_odd[odd_pair] : '0;

  always_comb begin
    if (i_crc_lookup_first[0]) begin
      o_crc_lookup_index = {even_index, odd_index};
    end else begin
      o_crc_lookup_index = {odd_index, even_index};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_r      <= 1'b0;
      sfn_check_r <= 1'b0;
    end else if (i_start) begin
      fast_r      <= i_job.fast_nodes;
      sfn_check_r <= i_job.sfn_check && i_tables.kind == DEC_PBCH;
    end
  end

  // List limit and restart. Restarts of the two frames are granted one at a
  // time, so the engine's second-pass pulse counts each.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_two_r  <= 1'b0;
      stop_dead_r <= 1'b0;
      restart_r   <= 1'b0;
    end else begin
      restart_r <= restart_ready && i_restart_grant && !i_flush;
      if (i_start) begin
        list_two_r  <= i_job.adaptive_list && !i_tables.error;
        stop_dead_r <= i_job.early_term || i_job.adaptive_list;
      end else if (restart_r) begin
        list_two_r  <= 1'b0;
        stop_dead_r <= early_term_r;
      end
    end
  end

  assign o_list_two      = list_two_r;
  assign o_in_pass       = in_pass_r;
  assign o_restart_wait  = in_restart_r;
  assign o_restart_ready = restart_ready;
  assign o_restart       = restart_r;

  // Leaf pair and information count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_r        <= 1'b0;
      info_count_r <= '0;
    end else if (pass_start) begin
      bit_r        <= 1'b0;
      info_count_r <= '0;
    end else begin
      if (state_r == FS_LEAF_WAIT && i_leaf_valid) bit_r <= 1'b0;
      if (frozen_update && !bit_r) bit_r <= 1'b1;
      if (leaf_result) begin
        bit_r <= 1'b1;
        info_count_r <= info_count_r + 1'b1;
      end
      if (node_start) info_count_r <= info_count_r + node_count;
    end
  end

  // Path metrics
  rsl_sc_frame_metric #(
      .PENALTY_W(PENALTY_W),
      .LIST_SIZE(LIST_SIZE)
  ) u_metric (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (pass_start),
      .i_flush             (i_flush),
      .i_frozen_update     (frozen_update),
      .i_bit_cost          (bit_cost),
      .i_sort_result       (sort_result),
      .i_sort_metric       (i_sort_metric),
      .i_sort_active       (i_sort_active),
      .i_rate0_complete    (op_grant && view_last && view_rate0),
      .i_penalty_valid     (i_penalty_valid),
      .i_penalty_first     (i_penalty_first),
      .i_penalty_last      (i_penalty_last),
      .i_penalty           (i_penalty),
      .i_penalty_node      (sums_to_node_r),
      .i_node_penalty_valid(node_penalty_valid),
      .i_node_penalty      (node_penalty),
      .o_metric            (metric),
      .o_active            (active),
      .o_rate0_pending     (rate0_pending),
      .o_busy              (metric_busy)
  );

  // Fast node. It starts with the grant of its first row, since a
  // repetition node's row sums go to the node sequencer as they come, and
  // it ends when the sequencer is done.
  assign node_start    = op_grant && o_fetch_first && view_fast;
  assign node_complete = in_node_r && node_done;
  // A restart holds the drop through its wait, so that a node row of the
  // first pass that reaches the node unit late is dropped too
  assign o_node_drop   = i_flush || et_stop || in_restart_r;
  assign o_leaf_sort   = in_sort_wait_r;

  // Leaf pair and fast node sort sources
  rsl_sc_frame_sort #(
      .PENALTY_W(PENALTY_W),
      .LIST_SIZE(LIST_SIZE)
  ) u_sort_source (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_leaf_load      (state_r == FS_LEAF_WAIT && i_leaf_valid),
      .i_llr0           (i_llr0),
      .i_llr1_zero      (i_llr1_zero),
      .i_llr1_one       (i_llr1_one),
      .i_first_frozen   (frozen_update && !bit_r),
      .i_first_sorted   (leaf_result && !bit_r),
      .i_pair_frozen    (frozen_update && bit_r),
      .i_pair_sorted    (leaf_result && bit_r),
      .o_bit_cost       (bit_cost),
      .i_node_drop      (o_node_drop),
      .i_node_start     (node_start),
      .i_node_type      (node_type),
      .i_node_stage     (node_stage),
      .i_active         (active),
      .i_list_two       (list_two_r),
      .i_info_index     (info_count_r),
      .i_node_mode      (in_node_r || in_node_sort_r),
      .i_node_complete  (node_complete),
      .o_node_busy      (node_busy),
      .o_node_done      (node_done),
      .i_unit_valid     (i_unit_valid),
      .i_unit_beta      (i_unit_beta),
      .i_unit_parity    (i_unit_parity),
      .i_unit_pos       (i_unit_pos),
      .i_unit_mag       (i_unit_mag),
      .i_sum_valid      (i_penalty_valid && sums_to_node_r),
      .i_sum_first      (i_penalty_first),
      .i_sum_last       (i_penalty_last),
      .i_sum_neg        (i_penalty),
      .i_sum_pos        (i_penalty_pos),
      .o_penalty_valid  (node_penalty_valid),
      .o_penalty        (node_penalty),
      .o_sort_ready     (node_sort_ready),
      .o_sort_more      (node_sort_more),
      .i_node_sort_valid(in_node_sort_r && i_sort_valid),
      .i_sort_parent    (i_sort_parent),
      .i_sort_bit       (i_sort_bit),
      .i_sort_active    (i_sort_active),
      .i_sort_next_llr  (i_sort_next_llr),
      .o_cost           (o_sort_cost),
      .o_cost_bit       (o_sort_cost_bit),
      .o_next_cost      (o_sort_next_cost),
      .o_next_cost_bit  (o_sort_next_cost_bit),
      .o_done_beta      (o_pm_done_beta),
      .o_crc_valid      (o_crc_valid),
      .i_crc_ready      (i_crc_ready),
      .o_crc_index      (o_crc_index),
      .o_crc_count      (o_crc_count),
      .o_crc_u          (o_crc_u),
      .o_crc_map        (o_crc_map),
      .o_crc_active     (o_crc_active)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sums_to_node_r <= 1'b0;
    end else if (pass_start || i_flush || et_stop || node_complete) begin
      sums_to_node_r <= 1'b0;
    end else if (op_grant && view_rep) begin
      sums_to_node_r <= 1'b1;
    end
  end

  // Stop checks, final delay and flush count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      et_check_r <= '0;
      wait_r     <= '0;
    end else begin
      et_check_r <= {et_check_r[ET_DELAY-1:0], crc_bit || sfn_bit};
      if (pass_start) begin
        et_check_r <= '0;
      end
      if (wait_r != '0) wait_r <= wait_r - 1'b1;
      if (state_nxt == FS_FINAL && state_r != FS_FINAL) wait_r <= 3'(FINAL_DELAY);
      if (et_stop) begin
        wait_r <= 3'(FLUSH_CYCLES);
      end
      if (first_pass_fail) wait_r <= 3'(RESTART_CYCLES);
      if (i_flush && !(state_r inside {FS_IDLE, FS_FLUSH})) wait_r <= 3'(FLUSH_CYCLES);
    end
  end

  // Outcome
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      outcome_r        <= '0;
      outcome_r.tag    <= i_job.tag;
      outcome_r.status <= i_tables.error ? OUTCOME_ERROR : OUTCOME_NODCI;
      outcome_r.list_size <= (i_job.adaptive_list && !i_tables.error) ?
          LIST_FIELD_W'(FIRST_PASS_LIST) : LIST_FIELD_W'(LIST_SIZE);
    end else if (restart_r) begin
      outcome_r.status     <= OUTCOME_NODCI;
      outcome_r.ok_mask    <= '0;
      outcome_r.metric     <= '0;
      outcome_r.payload    <= '0;
      outcome_r.early_stop <= 1'b0;
      outcome_r.list_size  <= LIST_FIELD_W'(LIST_SIZE);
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
                   in_bit_r == (state_r == FS_BIT) && in_sort_wait_r == (state_r == FS_SORT_WAIT) &&
                   in_node_r == (state_r == FS_NODE) && in_node_sort_r == (state_r == FS_NODE_SORT) &&
                   in_restart_r == (state_r == FS_RESTART));

  a_chain_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   chain_wait_r == (in_sort_wait_r && !bit_r && !second_frozen));

  a_leaf_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_leaf == (o_req_valid && o_req_unit == UNIT_LEAF));

  // The engine's arbiter knows a rate-0 completion from the grant and the
  // fetch flags alone, and writes its partial sums
  a_rate0_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (op_grant && view_last && view_rate0) == (i_grant && o_req_unit < UNIT_LEAF &&
                   o_fetch_last && o_fetch_rate0 && !o_fetch_rep));

  // Metric users wait for rate-0 penalties and a node's penalty
  a_sort_after_penalty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_req_valid && o_req_unit == UNIT_SORT && !sort_chain) |-> !metric_busy);

  a_penalty_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_penalty_valid && i_penalty_last && in_pass_r) |-> rate0_pending || sums_to_node_r);

  a_leaf_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_leaf_valid && in_pass_r) |-> state_r == FS_LEAF_WAIT);

  a_sort_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_sort_valid && in_pass_r) |-> state_r inside {FS_SORT_WAIT, FS_NODE_SORT});

  a_unit_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_unit_valid && in_pass_r) |-> in_node_r);

  a_info_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   leaf_result |-> info_count_r < K_W'(K_MAX));

  // The CRC unit looks up only bits of nodes already handed over in this pass
  a_crc_lookup_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (in_pass_r && i_crc_lookup_valid[0]) |->
                   32'(i_crc_lookup_first) + 32'(i_crc_lookup_valid[1]) < 32'(info_count_r))
  else $error("rsl_sc_frame: CRC lookup of an information bit not yet handed over");

  a_node_info_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   node_start |-> 32'(info_count_r) + 32'(node_count) <= K_MAX);

  // The CRC unit gets a frame's bits in decoding order: a leaf bit never
  // lands while a node's hand-off waits, and a node starts only in fast mode
  a_leaf_after_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaf_result |-> !o_crc_valid);

  a_node_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_node_r || in_node_sort_r) |-> node_busy);

  a_fast_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_start |-> fast_r);

  // Early termination masks the CRC unit's alive bits with our active paths,
  // although in fast mode the CRC unit can be a node and some leaf bits
  // behind, with its paths numbered as they were then. The mask is exact
  // only if every path alive there is active here, and that holds because
  // our active paths are always a prefix that only grows during a decode.
  a_active_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((active + 1'b1) & active) == '0)
  else $error("rsl_sc_frame: active paths are not a prefix");

  // The sampled reset in the antecedent keeps a reset of one edge, which
  // the disable sees released already, from starting a check
  a_active_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !pass_start |=> ($past(
      active
  ) & ~active) == '0)
  else $error("rsl_sc_frame: an active path was dropped during a decode");

  // Restart and list limit. A first pass keeps the mother-code buffer, a
  // restart happens only in a first pass of a decode with no code error,
  // and no work of the first pass reaches the second.
  a_first_pass_owns_mother :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (list_two_r && (in_pass_r || in_restart_r)) |-> o_owns_mother)
  else $error("rsl_sc_frame: first pass without its mother-code buffer");

  a_first_pass_two_paths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   list_two_r |-> active[LIST_SIZE-1:FIRST_PASS_LIST] == '0)
  else $error("rsl_sc_frame: more than two active paths in a first pass");

  a_first_pass_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_pass_ok |-> i_final_ok_mask != '0)
  else $error("rsl_sc_frame: a first pass reached its end with no path alive");

  a_restart_first_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_r |-> list_two_r && in_restart_r);

  a_restart_wait_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_restart_r |-> !o_req_valid && !o_crc_valid && !o_pm_done_valid &&
                   !o_pm_remap_valid);

  // The second pass issues nothing before the cycle after the restart, so
  // a result in that cycle or the one before belongs to the first pass. The
  // metric pipeline can still be settling, and the restart clears it.
  a_restart_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   restart_r |-> !i_penalty_valid && !i_leaf_valid && !i_unit_valid && !node_busy &&
                   !i_sort_valid ##1 !i_penalty_valid && !i_leaf_valid && !i_unit_valid &&
                   !i_sort_valid)
  else $error("rsl_sc_frame: first-pass work still arriving at the restart");

  a_outcome_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done |-> (o_outcome.status == OUTCOME_OK) || !list_two_r ||
                   o_outcome.status == OUTCOME_ERROR);

  a_alive_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   et_window |-> (i_alive_any & ~active) == '0)
  else $error("rsl_sc_frame: the CRC unit holds a path alive that is not active");
`endif

endmodule
