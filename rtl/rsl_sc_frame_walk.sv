// Tree walk of one frame context: the current operation and where each node climbs to.
//
// We hold the operation the frame issues next and show it, or the one that a
// leaf pair's completion starts in the same cycle, to the engine. A node that
// is not descended (rate-0, or a fast node in fast mode) is computed and not
// written, and its completion climbs to the next operation from the operation
// registers, while a leaf pair climbs from stage 1 by its own registers. We
// also give the mother-code buffer back after its last top-stage read.
module rsl_sc_frame_walk
  import rsl_pkg::K_W, rsl_pkg::N_LOG_W, rsl_pkg::FROZEN_NODE_STAGE_LO, rsl_pkg::frozen_node_offset;
  import rsl_pkg::FAST_STAGE_LO, rsl_pkg::FAST_STAGE_HI, rsl_pkg::NODE_TYPE_W;
  import rsl_pkg::node_type_e, rsl_pkg::NODE_MIXED, rsl_pkg::NODE_REP, rsl_pkg::NODE_RATE1;
  import rsl_pkg::NODE_SPC, rsl_pkg::code_tables_t;
#(
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX,
    parameter int ROW_LLRS = 32,
    localparam int OP_ROWS = (1 << LOG_N_MAX) / (2 * ROW_LLRS),
    localparam int ROW_W = (OP_ROWS > 1) ? $clog2(OP_ROWS) : 1,
    localparam int UNIT_W = $clog2($clog2(ROW_LLRS) + 3)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Start
    input logic         i_start,
    // Only the code shape and the node tables are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input code_tables_t i_tables,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_fast,
    input logic         i_flush,
    input logic         i_stop,

    // Restart of the same code, and the mother-code buffer kept through a
    // first pass and given back at its end
    input logic i_restart,
    input logic i_hold_mother,
    input logic i_give_back,

    // Mother-code buffer
    output logic o_owns_mother,
    output logic o_release,

    // Frame state
    input logic i_op_state,
    input logic i_leaf_request,
    input logic i_rate0_pending,
    input logic i_metric_busy,
    input logic i_complete_leaf,
    input logic i_node_complete,
    input logic i_grant,

    // Operation request and fetch
    output logic               o_op_request,
    output logic               o_op_grant,
    output logic               o_hold,
    output logic [ UNIT_W-1:0] o_group,
    output logic [N_LOG_W-1:0] o_fetch_stage,
    output logic [  ROW_W-1:0] o_fetch_row,
    output logic               o_fetch_kind_g,
    output logic               o_fetch_first,
    output logic               o_fetch_last,
    output logic               o_fetch_rate0,
    output logic               o_fetch_node,
    output logic               o_fetch_mother,
    output logic [N_LOG_W-1:0] o_n_log2,

    // What the granted operation leads to
    output logic                     o_leaf_next,
    output logic                     o_rate0,
    output logic                     o_fast,
    output logic                     o_rep,
    output node_type_e               o_node_type,
    output logic       [N_LOG_W-1:0] o_node_stage,
    output logic       [    K_W-1:0] o_node_count,
    output logic       [        1:0] o_pair_frozen,

    // Node completion
    output logic               o_root_done,
    output logic               o_done_valid,
    output logic [N_LOG_W-1:0] o_done_stage,
    output logic [N_LOG_W-1:0] o_done_target
);

  localparam int N_MAX = 1 << LOG_N_MAX;
  localparam int GROUPS = $clog2(ROW_LLRS);
  localparam int ROW_STAGE = GROUPS + 1;
  localparam int INDEX_W = LOG_N_MAX - 1;
  localparam int NODE_SLOTS = 1 << INDEX_W;

  // Code shape and node tables. Both tables span every value of their index,
  // the tops read as zero.
  logic [   N_LOG_W-1:0]                  n_log2_r;
  logic [     N_MAX-1:0]                  frozen_r;
  logic [NODE_SLOTS-1:0]                  frozen_node_r;
  logic [NODE_SLOTS-1:0][NODE_TYPE_W-1:0] node_type_r;

  // Current operation
  logic [   N_LOG_W-1:0]                  op_stage_r;
  logic [   INDEX_W-1:0]                  op_index_r;
  logic                                   op_kind_g_r;
  logic [     ROW_W-1:0]                  op_row_r;
  logic                                   hold_r;

  // Where a leaf pair climbs to, worked out when its stage-1 node is written
  logic [   N_LOG_W-1:0]                  leaf_top_r;
  logic                                   leaf_root_done_r;
  logic [   INDEX_W-1:0]                  leaf_next_index_r;
  logic [           1:0]                  pair_frozen_r;

  // Offset of a stage in our own node tables, which hold stages up to
  // LOG_N_MAX - 1 only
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

  function automatic logic [ROW_W-1:0] rows_last(input logic [N_LOG_W-1:0] stage);
    if (stage < N_LOG_W'(ROW_STAGE)) return '0;
    return ROW_W'((1 << (stage - N_LOG_W'(ROW_STAGE))) - 1);
  endfunction

  function automatic logic node_rate0(input logic [NODE_SLOTS-1:0] flags,
                                      input logic [N_LOG_W-1:0] child,
                                      input logic [INDEX_W-1:0] index);
    return child >= N_LOG_W'(FROZEN_NODE_STAGE_LO) && flags[node_offset(child)+index];
  endfunction

  // Type of a node as far as the walk cares: repetition nodes from stage 2
  // up, rate-1 and SPC nodes at stages 2 to 4, and mixed otherwise
  function automatic node_type_e node_kind(input logic [NODE_SLOTS-1:0][NODE_TYPE_W-1:0] types,
                                           input logic [N_LOG_W-1:0] child,
                                           input logic [INDEX_W-1:0] index);
    node_type_e kind;
    if (child < N_LOG_W'(FAST_STAGE_LO)) return NODE_MIXED;
    kind = node_type_e'(types[node_offset(child)+index]);
    if (kind == NODE_REP) return NODE_REP;
    if ((kind == NODE_RATE1 || kind == NODE_SPC) && child <= N_LOG_W'(FAST_STAGE_HI)) return kind;
    return NODE_MIXED;
  endfunction

  // Information bits of a fast node
  function automatic logic [K_W-1:0] info_bits(input node_type_e kind,
                                               input logic [N_LOG_W-1:0] stage);
    logic [K_W-1:0] size;
    size = K_W'(1) << stage;
    case (kind)
      NODE_RATE1: return size;
      NODE_SPC:   return size - 1'b1;
      default:    return K_W'(1);
    endcase
  endfunction

  // Current operation, or the one a leaf completion starts in this cycle. The
  // flags of both are looked up from registers, and the completion, which
  // settles late, only picks one.
  logic                     leaf_view;
  logic       [N_LOG_W-1:0] leaf_next_stage;
  logic                     leaf_view_last;
  logic                     leaf_view_rate0;
  node_type_e               leaf_view_kind;
  logic                     op_view_last;
  logic                     op_view_rate0;
  node_type_e               op_view_kind;
  logic                     view_op;
  logic       [N_LOG_W-1:0] view_stage;
  logic       [INDEX_W-1:0] view_index;
  logic                     view_kind_g;
  logic       [  ROW_W-1:0] view_row;
  logic       [N_LOG_W-1:0] view_child;
  logic                     view_last;
  logic                     view_rate0;
  node_type_e               view_kind;
  logic                     view_fast;

  always_comb begin
    leaf_view       = i_complete_leaf && !leaf_root_done_r;
    leaf_next_stage = leaf_top_r + 1'b1;
    leaf_view_last  = rows_last(leaf_next_stage) == '0;
    leaf_view_rate0 = node_rate0(frozen_node_r, leaf_top_r, leaf_next_index_r);
    leaf_view_kind  = node_kind(node_type_r, leaf_top_r, leaf_next_index_r);
    op_view_last    = op_row_r == rows_last(op_stage_r);
    op_view_rate0   = node_rate0(frozen_node_r, op_stage_r - 1'b1, op_index_r);
    op_view_kind    = node_kind(node_type_r, op_stage_r - 1'b1, op_index_r);

    if (leaf_view) begin
      view_op     = 1'b1;
      view_stage  = leaf_next_stage;
      view_index  = leaf_next_index_r;
      view_kind_g = 1'b1;
      view_row    = '0;
      view_last   = leaf_view_last;
      view_rate0  = leaf_view_rate0;
      view_kind   = leaf_view_kind;
    end else begin
      view_op     = i_op_state && !hold_r;
      view_stage  = op_stage_r;
      view_index  = op_index_r;
      view_kind_g = op_kind_g_r;
      view_row    = op_row_r;
      view_last   = op_view_last;
      view_rate0  = op_view_rate0;
      view_kind   = op_view_kind;
    end
    view_child = view_stage - 1'b1;
    view_fast  = view_kind != NODE_MIXED;
  end

  // A rate-0 node waits until the rows of the one before have come back, so
  // its own rows add onto settled metrics, and right after a leaf, as both
  // would complete at once. A fast node waits until the metrics have settled,
  // and right after a leaf, so that it starts from the sorted paths.
  logic op_request;
  logic op_grant;

  assign op_request = view_op && !(view_rate0 && (i_complete_leaf || i_rate0_pending)) &&
                      !(view_fast && (i_complete_leaf || i_metric_busy));
  assign op_grant = i_grant && op_request;

  // Completions. A rate-0 or fast node never completes with a leaf, so its
  // climb starts from the operation registers.
  logic [N_LOG_W-1:0] pair_climb;
  logic               rate0_complete;
  logic [N_LOG_W-1:0] op_climb;
  logic [N_LOG_W-1:0] op_top;
  logic               op_root_done;
  logic [N_LOG_W-1:0] op_next_stage;
  logic [INDEX_W-1:0] op_next_index;
  logic               root_done;

  assign pair_climb = trailing_ones(view_index);

  always_comb begin
    rate0_complete = op_grant && view_last && view_rate0;
    op_climb       = trailing_ones(op_index_r);
    op_top         = op_stage_r - 1'b1 + op_climb;
    op_root_done   = op_top >= n_log2_r;
    op_next_stage  = op_top + 1'b1;
    op_next_index  = (op_index_r >> op_climb) | INDEX_W'(1);
    root_done      = i_complete_leaf ? leaf_root_done_r : op_root_done;
  end

  // Operation registers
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
    end else if (i_start) begin
      op_stage_r  <= i_tables.n_log2;
      op_index_r  <= '0;
      op_kind_g_r <= 1'b0;
      op_row_r    <= '0;
      hold_r      <= 1'b0;
    end else if (i_restart) begin
      op_stage_r  <= n_log2_r;
      op_index_r  <= '0;
      op_kind_g_r <= 1'b0;
      op_row_r    <= '0;
      hold_r      <= 1'b0;
    end else begin
      hold_r <= 1'b0;

      if (op_grant) begin
        if (!view_last) begin
          op_stage_r  <= view_stage;
          op_index_r  <= view_index;
          op_kind_g_r <= view_kind_g;
          op_row_r    <= view_row + 1'b1;
        end else if (view_rate0) begin
          op_stage_r  <= op_next_stage;
          op_index_r  <= op_next_index;
          op_kind_g_r <= 1'b1;
          op_row_r    <= '0;
        end else if (view_fast) begin
          op_stage_r  <= view_stage;
          op_index_r  <= view_index;
          op_kind_g_r <= view_kind_g;
        end else begin
          hold_r            <= 1'b1;
          op_stage_r        <= view_child;
          op_index_r        <= view_index << 1;
          op_kind_g_r       <= 1'b0;
          op_row_r          <= '0;
          leaf_top_r        <= N_LOG_W'(1) + pair_climb;
          leaf_root_done_r  <= N_LOG_W'(1) + pair_climb >= n_log2_r;
          leaf_next_index_r <= (view_index >> pair_climb) | INDEX_W'(1);
          pair_frozen_r     <= {frozen_r[{view_index, 1'b1}], frozen_r[{view_index, 1'b0}]};
        end
      end else if (i_complete_leaf && !leaf_root_done_r) begin
        op_stage_r  <= leaf_next_stage;
        op_index_r  <= leaf_next_index_r;
        op_kind_g_r <= 1'b1;
        op_row_r    <= '0;
      end else if (i_node_complete && !op_root_done) begin
        op_stage_r  <= op_next_stage;
        op_index_r  <= op_next_index;
        op_kind_g_r <= 1'b1;
        op_row_r    <= '0;
      end
    end
  end

  // Code shape and node tables, copied at start. Without fast mode every
  // node reads as mixed.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      n_log2_r      <= i_tables.n_log2;
      frozen_r      <= i_tables.frozen[N_MAX-1:0];
      frozen_node_r <= '0;
      node_type_r   <= '0;
      for (int s = FROZEN_NODE_STAGE_LO; s < LOG_N_MAX; s++) begin
        for (int j = 0; j < (N_MAX >> s); j++) begin
          frozen_node_r[node_base(s)+j] <= i_tables.frozen_node[frozen_node_offset(s)+j];
          if (i_fast) node_type_r[node_base(s)+j] <= i_tables.node_type[frozen_node_offset(s)+j];
        end
      end
    end
  end

  // Mother buffer ownership, given back after the last top-stage read, or
  // at the end of a first pass that passed
  logic owns_mother_r;
  logic release_r;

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
      end else if (owns_mother_r && (i_give_back || (!i_hold_mother &&
                   ((op_grant && view_last && view_kind_g && o_fetch_mother) || i_stop)))) begin
        owns_mother_r <= 1'b0;
        release_r     <= 1'b1;
      end
    end
  end

  assign o_release      = release_r;
  assign o_owns_mother  = owns_mother_r;

  // Outputs
  assign o_op_request   = op_request;
  assign o_op_grant     = op_grant;
  assign o_hold         = hold_r;
  assign o_group        = group_of(view_stage);
  assign o_fetch_stage  = i_leaf_request ? N_LOG_W'(1) : view_stage;
  assign o_fetch_row    = i_leaf_request ? '0 : view_row;
  assign o_fetch_kind_g = view_kind_g;
  assign o_fetch_first  = view_row == '0;
  assign o_fetch_last   = view_last;
  assign o_fetch_rate0  = view_rate0 || view_kind == NODE_REP;
  assign o_fetch_node   = view_kind == NODE_RATE1 || view_kind == NODE_SPC;
  assign o_fetch_mother = !i_leaf_request && (view_stage == n_log2_r);
  assign o_n_log2       = n_log2_r;

  assign o_leaf_next    = view_child == N_LOG_W'(1);
  assign o_rate0        = view_rate0;
  assign o_fast         = view_fast;
  assign o_rep          = view_kind == NODE_REP;
  assign o_node_type    = view_kind;
  assign o_node_stage   = view_child;
  assign o_node_count   = info_bits(view_kind, view_child);
  assign o_pair_frozen  = pair_frozen_r;

  // A rate-0 node's completion comes with its grant, which settles too late
  // for the path memory, so the engine's arbiter writes its partial sums
  assign o_root_done    = root_done;
  assign o_done_valid   = (i_complete_leaf || i_node_complete) && !root_done;
  assign o_done_stage   = i_complete_leaf ? N_LOG_W'(1) : view_child;
  assign o_done_target  = i_complete_leaf ? leaf_top_r : op_top;

`ifndef SYNTHESIS
  // One completion per cycle
  a_single_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_complete_leaf, rate0_complete, i_node_complete}
  ));

  // A fast node is granted only at stage 2 or more and never as a rate-0
  // node, and its completion comes while the walk holds it
  a_fast_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (op_grant && view_fast) |-> view_child >= N_LOG_W'(FAST_STAGE_LO) &&
                   !view_rate0);

  a_node_complete_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_node_complete |-> !i_op_state && !i_complete_leaf);
`endif

endmodule
