// SC tree engine: two frame contexts sharing the PE groups, the leaf unit, the node unit and the sorter.
//
// A decode starts in a free frame context once its mother-code buffer is full
// and its code tables are valid, oldest buffer first. Each frame asks for one
// unit a cycle, and the frame that started first wins a conflict. The groups
// (rsl_sc_engine_groups) fetch through the frame's own path memory or the
// mother-code buffer, and the sorter's results go back to their frame and to
// the CRC unit, which also takes each frame's fast nodes and names the winner.
// An adaptive decode whose first pass fails restarts in its own frame, one
// frame a cycle, and the restart is counted on o_second_pass.
module rsl_sc_engine
  import rsl_pkg::A_MAX, rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::K_W, rsl_pkg::LLR_W;
  import rsl_pkg::LOG_N_MIN, rsl_pkg::MOTHER_BUFFERS, rsl_pkg::N_LOG_W, rsl_pkg::PM_W;
  import rsl_pkg::COST_W, rsl_pkg::NODE_LLRS, rsl_pkg::NODE_MAG_W, rsl_pkg::NODE_POS_W;
  import rsl_pkg::RNTI_SLOTS;
  import rsl_pkg::code_tables_t, rsl_pkg::dec_job_t, rsl_pkg::dec_outcome_t, rsl_pkg::dec_tag_t;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX,
    localparam int N_MAX = 1 << LOG_N_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Mother-code buffers and code tables
    input logic [MOTHER_BUFFERS-1:0][N_MAX-1:0][LLR_W-1:0] i_mother_llr,
    input logic [MOTHER_BUFFERS-1:0] i_mother_full,
    input dec_job_t [MOTHER_BUFFERS-1:0] i_mother_job,
    output logic [MOTHER_BUFFERS-1:0] o_mother_release,
    input code_tables_t i_tables[MOTHER_BUFFERS],
    input logic [MOTHER_BUFFERS-1:0] i_tables_valid,
    output logic [MOTHER_BUFFERS-1:0] o_tables_release,

    // Abort by slot context
    input  logic i_abort_valid,
    input  logic i_abort_slot_ctx,
    output logic o_abort_busy,

    // Outcomes
    output logic         o_outcome_valid,
    input  logic         i_outcome_ready,
    output dec_outcome_t o_outcome,
    output logic         o_second_pass,

    output logic [FRAMES-1:0] o_frames_busy
);

  localparam int PATH_W = $clog2(LIST_SIZE);
  localparam int ROW_LLRS = (N_MAX / 2 < 32) ? N_MAX / 2 : 32;
  localparam int OP_ROWS = N_MAX / (2 * ROW_LLRS);
  localparam int ROW_W = (OP_ROWS > 1) ? $clog2(OP_ROWS) : 1;
  localparam int PENALTY_W = 15;
  localparam int GROUPS = $clog2(ROW_LLRS);
  localparam int UNIT_W = $clog2(GROUPS + 3);
  localparam int BUFFER_W = $clog2(MOTHER_BUFFERS);
  localparam int CANDIDATES = 2 * LIST_SIZE;
  localparam int SORT_SOURCES = FRAMES + 1;
  localparam logic [UNIT_W-1:0] UNIT_LEAF = UNIT_W'(GROUPS);
  localparam logic [UNIT_W-1:0] UNIT_SORT = UNIT_W'(GROUPS + 1);

  typedef logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] row_t;
  typedef logic [CANDIDATES-1:0][COST_W-1:0] next_cost_t;
  typedef logic [LIST_SIZE-1:0][LIST_SIZE-1:0][NODE_POS_W-1:0] node_pos_t;
  typedef logic [LIST_SIZE-1:0][LIST_SIZE-1:0][NODE_MAG_W-1:0] node_mag_t;
  typedef logic [LIST_SIZE-1:0][NODE_LLRS-1:0] node_bits_t;

  // Frame context signals
  logic         [    FRAMES-1:0]                                start;
  logic         [    FRAMES-1:0]                                flush;
  logic         [    FRAMES-1:0]                                busy;
  logic         [    FRAMES-1:0]                                running;
  dec_tag_t     [    FRAMES-1:0]                                tag;
  logic         [    FRAMES-1:0]                                owns_mother;
  logic         [    FRAMES-1:0]                                frame_release;
  logic         [    FRAMES-1:0]                                list_two;
  logic         [    FRAMES-1:0]                                in_pass;
  logic         [    FRAMES-1:0]                                restart_wait;
  logic         [    FRAMES-1:0]                                restart_ready;
  logic         [    FRAMES-1:0]                                restart_grant;
  logic         [    FRAMES-1:0]                                restart;
  logic         [    FRAMES-1:0]                                req_valid;
  logic         [    FRAMES-1:0]                                req_sort;
  logic         [    FRAMES-1:0]                                req_leaf;
  logic         [    FRAMES-1:0][    UNIT_W-1:0]                req_unit;
  logic         [    FRAMES-1:0]                                grant;
  logic         [    FRAMES-1:0][   N_LOG_W-1:0]                fetch_stage;
  logic         [    FRAMES-1:0][     ROW_W-1:0]                fetch_row;
  logic         [    FRAMES-1:0]                                fetch_kind_g;
  logic         [    FRAMES-1:0]                                fetch_first;
  logic         [    FRAMES-1:0]                                fetch_last;
  logic         [    FRAMES-1:0]                                fetch_rate0;
  logic         [    FRAMES-1:0]                                fetch_node;
  logic         [    FRAMES-1:0]                                fetch_rep;
  logic         [    FRAMES-1:0]                                fetch_mother;
  logic         [    FRAMES-1:0][   N_LOG_W-1:0]                n_log2;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][     PM_W-1:0] sort_metric;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][   COST_W-1:0] sort_cost;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                sort_cost_bit;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                sort_active;
  logic         [    FRAMES-1:0]                                sort_chain;
  next_cost_t   [    FRAMES-1:0]                                sort_next_cost;
  logic         [    FRAMES-1:0][CANDIDATES-1:0]                sort_next_cost_bit;
  logic         [    FRAMES-1:0][       K_W-1:0]                info_index;
  logic         [    FRAMES-1:0][         1:0]                  crc_lookup_valid;
  logic         [    FRAMES-1:0][       K_W-1:0]                crc_lookup_first;
  logic         [    FRAMES-1:0][         1:0][      K_W-1:0]   crc_lookup_index;
  logic         [    FRAMES-1:0]                                leaf_sort;
  logic         [    FRAMES-1:0]                                node_drop;
  logic         [    FRAMES-1:0]                                pm_init;
  logic         [    FRAMES-1:0]                                pm_remap_valid;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][   PATH_W-1:0] pm_remap_parent;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                pm_remap_active;
  logic         [    FRAMES-1:0]                                pm_done_valid;
  logic         [    FRAMES-1:0][   N_LOG_W-1:0]                pm_done_stage;
  logic         [    FRAMES-1:0][   N_LOG_W-1:0]                pm_done_target;
  node_bits_t   [    FRAMES-1:0]                                pm_done_beta;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][     PM_W-1:0] final_metric;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                final_active;
  logic         [    FRAMES-1:0]                                done;
  dec_outcome_t [    FRAMES-1:0]                                outcome;
  logic         [    FRAMES-1:0]                                taken;
  logic         [    FRAMES-1:0][  BUFFER_W-1:0]                buffer_r;

  // Path memory ports per frame
  row_t         [    FRAMES-1:0]                                rd_low;
  row_t         [    FRAMES-1:0]                                rd_high;
  logic         [    FRAMES-1:0]                                wr_valid;
  logic         [    FRAMES-1:0]                                wr_first;
  logic         [    FRAMES-1:0][   N_LOG_W-1:0]                wr_stage;
  logic         [    FRAMES-1:0][     ROW_W-1:0]                wr_row;
  row_t         [    FRAMES-1:0]                                wr_data;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][ ROW_LLRS-1:0] ps_bits;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                pm_active;
  logic         [    FRAMES-1:0]                                psum_valid;
  logic         [    FRAMES-1:0][   N_LOG_W-1:0]                psum_stage;
  logic         [    FRAMES-1:0][   N_LOG_W-1:0]                psum_target;

  // Unit results per frame
  logic         [    FRAMES-1:0]                                leaf_valid;
  logic         [    FRAMES-1:0]                                sort_valid;
  logic         [    FRAMES-1:0]                                penalty_valid;
  logic         [    FRAMES-1:0]                                penalty_first;
  logic         [    FRAMES-1:0]                                penalty_last;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][PENALTY_W-1:0] penalty;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][PENALTY_W-1:0] penalty_pos;
  logic         [    FRAMES-1:0]                                unit_valid;
  logic                                                         unit_out_valid;
  logic         [   FRAME_W-1:0]                                unit_out_frame;
  node_bits_t                                                   unit_beta;
  logic         [ LIST_SIZE-1:0]                                unit_parity;
  node_pos_t                                                    unit_pos;
  node_mag_t                                                    unit_mag;
  // The node sequencer knows its node's stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [   N_LOG_W-1:0]                                unit_stage;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fast-node hand-off to the CRC unit
  logic         [    FRAMES-1:0]                                node_crc_valid;
  logic         [    FRAMES-1:0]                                node_crc_ready;
  logic         [    FRAMES-1:0][       K_W-1:0]                node_crc_index;
  logic         [    FRAMES-1:0][  NODE_POS_W:0]                node_crc_count;
  node_bits_t   [    FRAMES-1:0]                                node_crc_u;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0][   PATH_W-1:0] node_crc_map;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                node_crc_active;
  logic         [    FRAMES-1:0]                                crc_node_ready;
  logic         [    FRAMES-1:0]                                crc_applied;
  logic         [    FRAMES-1:0]                                crc_idle;
  logic         [    FRAMES-1:0]                                final_valid;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                alive_any;

  // Shared units
  logic                                                         leaf_issue;
  logic         [   FRAME_W-1:0]                                leaf_frame;
  logic         [ LIST_SIZE-1:0][     LLR_W-1:0]                leaf_first;
  logic         [ LIST_SIZE-1:0][     LLR_W-1:0]                leaf_second;
  logic                                                         leaf_out_valid;
  logic         [   FRAME_W-1:0]                                leaf_out_frame;
  logic         [ LIST_SIZE-1:0][     LLR_W-1:0]                leaf_llr0;
  logic         [ LIST_SIZE-1:0][     LLR_W-1:0]                leaf_llr1_zero;
  logic         [ LIST_SIZE-1:0][     LLR_W-1:0]                leaf_llr1_one;
  logic                                                         sort_issue;
  logic         [   FRAME_W-1:0]                                sort_frame;
  logic                                                         sorted_valid;
  logic         [   FRAME_W-1:0]                                sorted_frame;
  logic         [ LIST_SIZE-1:0][    PATH_W-1:0]                sorted_parent;
  logic         [ LIST_SIZE-1:0]                                sorted_bit;
  logic         [ LIST_SIZE-1:0][      PM_W-1:0]                sorted_metric;
  logic         [ LIST_SIZE-1:0]                                sorted_active;
  logic                                                         sorted_list_two;
  logic         [ LIST_SIZE-1:0][     LLR_W-1:0]                sorted_next_llr;
  logic         [ LIST_SIZE-1:0][    COST_W-1:0]                sorted_next_cost;
  logic         [ LIST_SIZE-1:0]                                sorted_next_cost_bit;
  logic                                                         final_issue;
  logic         [   FRAME_W-1:0]                                final_frame;
  logic                                                         crc_final_valid;
  logic         [   FRAME_W-1:0]                                crc_final_frame;
  logic         [RNTI_SLOTS-1:0]                                crc_final_ok_mask;
  logic         [      PM_W-1:0]                                crc_final_metric;
  logic         [     A_MAX-1:0]                                crc_final_payload;
  logic         [    FRAMES-1:0][ LIST_SIZE-1:0]                crc_alive_any;

  // Frame start, aborts and outcomes
  logic                                                         clear_r;
  logic                                                         start_any;
  logic         [  BUFFER_W-1:0]                                start_buffer;
  logic         [   FRAME_W-1:0]                                start_frame;
  logic         [   FRAME_W-1:0]                                older_frame;

  // Soft reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_r <= 1'b0;
    else clear_r <= i_clear;
  end

  rsl_sc_engine_start u_start (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear_r),
      .i_mother_full   (i_mother_full),
      .i_mother_job    (i_mother_job),
      .o_mother_release(o_mother_release),
      .i_tables_valid  (i_tables_valid),
      .o_tables_release(o_tables_release),
      .i_abort_valid   (i_abort_valid),
      .i_abort_slot_ctx(i_abort_slot_ctx),
      .o_abort_busy    (o_abort_busy),
      .i_busy          (busy),
      .i_running       (running),
      .i_tag           (tag),
      .i_owns_mother   (owns_mother),
      .i_release       (frame_release),
      .i_done          (done),
      .i_outcome       (outcome),
      .o_start         (start),
      .o_start_any     (start_any),
      .o_start_buffer  (start_buffer),
      .o_start_frame   (start_frame),
      .o_buffer        (buffer_r),
      .o_older         (older_frame),
      .o_flush         (flush),
      .o_taken         (taken),
      .o_outcome_valid (o_outcome_valid),
      .i_outcome_ready (i_outcome_ready),
      .o_outcome       (o_outcome)
  );

  assign o_frames_busy = busy;

  // Job and tables of the starting buffer. Only some of their fields matter
  // to the frames and the CRC unit.
  /* verilator lint_off UNUSEDSIGNAL */
  dec_job_t     start_job;
  code_tables_t start_tables;
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame contexts
  for (genvar f = 0; f < FRAMES; f++) begin : g_frame
    rsl_sc_frame #(
        .PENALTY_W(PENALTY_W),
        .LIST_SIZE(LIST_SIZE),
        .LOG_N_MAX(LOG_N_MAX),
        .ROW_LLRS (ROW_LLRS)
    ) u_frame (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_flush             (flush[f]),
        .i_start             (start[f]),
        .i_tables            (start_tables),
        .i_job               (start_job),
        .o_busy              (busy[f]),
        .o_running           (running[f]),
        .o_tag               (tag[f]),
        .o_owns_mother       (owns_mother[f]),
        .o_release           (frame_release[f]),
        .o_list_two          (list_two[f]),
        .o_in_pass           (in_pass[f]),
        .o_restart_wait      (restart_wait[f]),
        .o_restart_ready     (restart_ready[f]),
        .i_restart_grant     (restart_grant[f]),
        .o_restart           (restart[f]),
        .o_req_valid         (req_valid[f]),
        .o_req_sort          (req_sort[f]),
        .o_req_leaf          (req_leaf[f]),
        .o_req_unit          (req_unit[f]),
        .i_grant             (grant[f]),
        .o_fetch_stage       (fetch_stage[f]),
        .o_fetch_row         (fetch_row[f]),
        .o_fetch_kind_g      (fetch_kind_g[f]),
        .o_fetch_first       (fetch_first[f]),
        .o_fetch_last        (fetch_last[f]),
        .o_fetch_rate0       (fetch_rate0[f]),
        .o_fetch_node        (fetch_node[f]),
        .o_fetch_rep         (fetch_rep[f]),
        .o_fetch_mother      (fetch_mother[f]),
        .o_n_log2            (n_log2[f]),
        .o_sort_metric       (sort_metric[f]),
        .o_sort_cost         (sort_cost[f]),
        .o_sort_cost_bit     (sort_cost_bit[f]),
        .o_sort_active       (sort_active[f]),
        .o_sort_chain        (sort_chain[f]),
        .o_sort_next_cost    (sort_next_cost[f]),
        .o_sort_next_cost_bit(sort_next_cost_bit[f]),
        .i_sort_valid        (sort_valid[f]),
        .i_sort_parent       (sorted_parent),
        .i_sort_bit          (sorted_bit),
        .i_sort_metric       (sorted_metric),
        .i_sort_active       (sorted_active),
        .i_sort_next_llr     (sorted_next_llr),
        .o_info_index        (info_index[f]),
        .o_leaf_sort         (leaf_sort[f]),
        .i_leaf_valid        (leaf_valid[f]),
        .i_llr0              (leaf_llr0),
        .i_llr1_zero         (leaf_llr1_zero),
        .i_llr1_one          (leaf_llr1_one),
        .i_penalty_valid     (penalty_valid[f]),
        .i_penalty_first     (penalty_first[f]),
        .i_penalty_last      (penalty_last[f]),
        .i_penalty           (penalty[f]),
        .i_penalty_pos       (penalty_pos[f]),
        .i_unit_valid        (unit_valid[f]),
        .i_unit_beta         (unit_beta),
        .i_unit_parity       (unit_parity),
        .i_unit_pos          (unit_pos),
        .i_unit_mag          (unit_mag),
        .o_node_drop         (node_drop[f]),
        .o_pm_init           (pm_init[f]),
        .o_pm_remap_valid    (pm_remap_valid[f]),
        .o_pm_remap_parent   (pm_remap_parent[f]),
        .o_pm_remap_active   (pm_remap_active[f]),
        .o_pm_done_valid     (pm_done_valid[f]),
        .o_pm_done_stage     (pm_done_stage[f]),
        .o_pm_done_target    (pm_done_target[f]),
        .o_pm_done_beta      (pm_done_beta[f]),
        .i_alive_any         (alive_any[f]),
        .i_crc_applied       (crc_applied[f]),
        .i_crc_idle          (crc_idle[f]),
        .o_crc_valid         (node_crc_valid[f]),
        .i_crc_ready         (node_crc_ready[f]),
        .o_crc_index         (node_crc_index[f]),
        .o_crc_count         (node_crc_count[f]),
        .o_crc_u             (node_crc_u[f]),
        .o_crc_map           (node_crc_map[f]),
        .o_crc_active        (node_crc_active[f]),
        .o_final_metric      (final_metric[f]),
        .o_final_active      (final_active[f]),
        .i_final_valid       (final_valid[f]),
        .i_final_ok_mask     (crc_final_ok_mask),
        .i_final_metric      (crc_final_metric),
        .i_final_payload     (crc_final_payload),
        .i_crc_lookup_valid  (crc_lookup_valid[f]),
        .i_crc_lookup_first  (crc_lookup_first[f]),
        .o_crc_lookup_index  (crc_lookup_index[f]),
        .o_done              (done[f]),
        .o_outcome           (outcome[f]),
        .i_taken             (taken[f])
    );

    rsl_path_mem #(
        .ROW_LLRS (ROW_LLRS),
        .LIST_SIZE(LIST_SIZE),
        .LOG_N_MAX(LOG_N_MAX)
    ) u_path_mem (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_init        (pm_init[f]),
        .i_rd_stage    (fetch_stage[f]),
        .i_rd_row      (fetch_row[f]),
        .i_remap_valid (pm_remap_valid[f]),
        .i_remap_parent(pm_remap_parent[f]),
        .i_remap_active(pm_remap_active[f]),
        .o_rd_low      (rd_low[f]),
        .o_rd_high     (rd_high[f]),
        .i_wr_valid    (wr_valid[f]),
        .i_wr_first    (wr_first[f]),
        .i_wr_stage    (wr_stage[f]),
        .i_wr_row      (wr_row[f]),
        .i_wr_data     (wr_data[f]),
        .i_ps_stage    (wr_stage[f]),
        .i_ps_row      (wr_row[f]),
        .o_ps_bits     (ps_bits[f]),
        .i_done_valid  (psum_valid[f]),
        .i_done_stage  (psum_stage[f]),
        .i_done_target (psum_target[f]),
        .i_done_beta   (pm_done_beta[f]),
        .o_active      (pm_active[f])
    );
  end

  assign o_second_pass = |restart;

  // Unit arbitration, restarts and the rate-0 partial-sum writes
  rsl_sc_engine_arbiter #(
      .LIST_SIZE(LIST_SIZE),
      .ROW_LLRS (ROW_LLRS)
  ) u_arbiter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_older        (older_frame),
      .i_req_valid    (req_valid),
      .i_req_unit     (req_unit),
      .i_req_leaf     (req_leaf),
      .o_grant        (grant),
      .o_leaf_issue   (leaf_issue),
      .o_leaf_frame   (leaf_frame),
      .o_final_issue  (final_issue),
      .o_final_frame  (final_frame),
      .i_restart_ready(restart_ready),
      .o_restart_grant(restart_grant),
      .i_fetch_last   (fetch_last),
      .i_fetch_rate0  (fetch_rate0),
      .i_fetch_rep    (fetch_rep),
      .i_n_log2       (n_log2),
      .i_flush        (flush),
      .i_init         (pm_init),
      .i_done_valid   (pm_done_valid),
      .i_done_stage   (pm_done_stage),
      .i_done_target  (pm_done_target),
      .i_done_beta    (pm_done_beta),
      .o_done_valid   (psum_valid),
      .o_done_stage   (psum_stage),
      .o_done_target  (psum_target)
  );

  // PE groups
  logic [FRAMES-1:0]                                          node_load;
  logic [FRAMES-1:0][  N_LOG_W-1:0]                           node_stage;
  logic [FRAMES-1:0][LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] node_row;

  rsl_sc_engine_groups #(
      .LIST_SIZE(LIST_SIZE),
      .LOG_N_MAX(LOG_N_MAX),
      .ROW_LLRS (ROW_LLRS),
      .PENALTY_W(PENALTY_W)
  ) u_groups (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_grant        (grant),
      .i_req_unit     (req_unit),
      .i_fetch_stage  (fetch_stage),
      .i_fetch_row    (fetch_row),
      .i_fetch_kind_g (fetch_kind_g),
      .i_fetch_first  (fetch_first),
      .i_fetch_last   (fetch_last),
      .i_fetch_rate0  (fetch_rate0),
      .i_fetch_node   (fetch_node),
      .i_fetch_rep    (fetch_rep),
      .i_fetch_mother (fetch_mother),
      .i_n_log2       (n_log2),
      .i_buffer       (buffer_r),
      .i_mother_llr   (i_mother_llr),
      .i_rd_low       (rd_low),
      .i_rd_high      (rd_high),
      .i_ps_bits      (ps_bits),
      .o_wr_valid     (wr_valid),
      .o_wr_first     (wr_first),
      .o_wr_stage     (wr_stage),
      .o_wr_row       (wr_row),
      .o_wr_data      (wr_data),
      .o_penalty_valid(penalty_valid),
      .o_penalty_first(penalty_first),
      .o_penalty_last (penalty_last),
      .o_penalty      (penalty),
      .o_penalty_pos  (penalty_pos),
      .o_node_load    (node_load),
      .o_node_stage   (node_stage),
      .o_node_row     (node_row)
  );

  // Node unit, one registered row per frame, older frame first

  rsl_sc_node #(
      .LIST_SIZE(LIST_SIZE)
  ) u_node (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (node_load),
      .i_stage    (node_stage),
      .i_row      (node_row),
      .i_older    (older_frame),
      .i_flush    (node_drop),
      .o_valid    (unit_out_valid),
      .o_frame    (unit_out_frame),
      .o_stage    (unit_stage),
      .o_beta     (unit_beta),
      .o_parity   (unit_parity),
      .o_position (unit_pos),
      .o_magnitude(unit_mag)
  );

  // Leaf unit, fed from the frame of the arbiter's leaf pick
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      leaf_first[p]  = rd_low[leaf_frame][p][0];
      leaf_second[p] = rd_high[leaf_frame][p][0];
    end
  end

  rsl_sc_leaf #(
      .LIST_SIZE(LIST_SIZE)
  ) u_leaf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_issue    (leaf_issue),
      .i_frame    (leaf_frame),
      .i_first    (leaf_first),
      .i_second   (leaf_second),
      .o_valid    (leaf_out_valid),
      .o_frame    (leaf_out_frame),
      .o_llr0     (leaf_llr0),
      .o_llr1_zero(leaf_llr1_zero),
      .o_llr1_one (leaf_llr1_one)
  );

  // Sorter
  // The sorter takes every possible request (the chained sort as source 0,
  // then each frame) and a one-hot select built from the sort requests alone,
  // which it applies after its comparators. A chained sort starts from the
  // sorter's own output flops, and its frame's chain flag is a flop too.
  logic                                               chain_request;
  logic                                               chain_select;
  logic [      FRAMES-1:0]                            frame_wins;
  logic [      FRAMES-1:0]                            frame_select;
  logic [SORT_SOURCES-1:0]                            sort_select;
  logic [SORT_SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] sort_in_metric;
  logic [SORT_SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] sort_in_cost;
  logic [SORT_SOURCES-1:0][LIST_SIZE-1:0]             sort_in_cost_bit;
  logic [SORT_SOURCES-1:0][LIST_SIZE-1:0]             sort_in_active;
  logic [SORT_SOURCES-1:0]                            sort_in_list_two;
  logic [  CANDIDATES-1:0][   COST_W-1:0]             sort_in_next_cost;
  logic [  CANDIDATES-1:0]                            sort_in_next_cost_bit;

  for (genvar f = 0; f < FRAMES; f++) begin : g_sort_select
    assign frame_wins[f]   = req_sort[f] && (!req_sort[FRAMES-1-f] || older_frame == FRAME_W'(f));
    assign frame_select[f] = frame_wins[f] && !sort_chain[f];
  end

  assign chain_request = |sort_chain;
  assign chain_select  = |(sort_chain & frame_wins);
  assign sort_issue    = |req_sort;
  assign sort_frame    = frame_wins[1] ? FRAME_W'(1) : FRAME_W'(0);
  assign sort_select   = {frame_select, chain_select};

  // The frames give costs, |l| charged against the sign of a leaf LLR l, and
  // a leaf's carried cost maps back to its LLR exactly. A leaf cost is at
  // most 128, so its upper bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LLR_W-1:0] cost_llr(input logic [COST_W-1:0] cost,
                                                input logic cost_bit);
    return cost_bit ? cost[LLR_W-1:0] : -cost[LLR_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign sort_in_metric        = {sort_metric, sorted_metric};
  assign sort_in_active        = {sort_active, sorted_active};
  assign sort_in_list_two      = {list_two, sorted_list_two};

  assign sort_in_cost          = {sort_cost, sorted_next_cost};
  assign sort_in_cost_bit      = {sort_cost_bit, sorted_next_cost_bit};

  // The next costs go straight into stage-1 flops, so the full frame pick is
  // early enough
  assign sort_in_next_cost     = sort_next_cost[sort_frame];
  assign sort_in_next_cost_bit = sort_next_cost_bit[sort_frame];

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      sorted_next_llr[p] = cost_llr(sorted_next_cost[p], sorted_next_cost_bit[p]);
    end
  end

  rsl_metric_sort #(
      .LIST_SIZE(LIST_SIZE),
      .SOURCES  (SORT_SOURCES)
  ) u_sort (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (sort_issue),
      .i_frame        (sort_frame),
      .i_select       (sort_select),
      .i_metric       (sort_in_metric),
      .i_cost         (sort_in_cost),
      .i_cost_bit     (sort_in_cost_bit),
      .i_active       (sort_in_active),
      .i_list_two     (sort_in_list_two),
      .i_next_cost    (sort_in_next_cost),
      .i_next_cost_bit(sort_in_next_cost_bit),
      .o_valid        (sorted_valid),
      .o_frame        (sorted_frame),
      .o_parent       (sorted_parent),
      .o_bit          (sorted_bit),
      .o_metric       (sorted_metric),
      .o_active       (sorted_active),
      .o_list_two     (sorted_list_two),
      .o_next_cost    (sorted_next_cost),
      .o_next_cost_bit(sorted_next_cost_bit)
  );

  // CRC, alive bits and the winner

  // Selected by comparison rather than by index, because with three buffers
  // an index read could pass the last one
  always_comb begin
    start_job    = i_mother_job[0];
    start_tables = i_tables[0];
    for (int b = 1; b < MOTHER_BUFFERS; b++) begin
      if (start_buffer == BUFFER_W'(b)) begin
        start_job    = i_mother_job[b];
        start_tables = i_tables[b];
      end
    end
  end

  // Aborted frames drop their CRC work in flight, both of them when both are
  // aborted at once, through the per-frame flush
  logic               crc_abort;
  logic [FRAME_W-1:0] crc_abort_frame;
  // The winner's index is for tests of the CRC unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic               crc_winner_valid;
  logic [ PATH_W-1:0] crc_winner;
  /* verilator lint_on UNUSEDSIGNAL */

  assign crc_abort       = |flush;
  assign crc_abort_frame = flush[0] ? FRAME_W'(0) : FRAME_W'(1);

  // One fast node a cycle into the CRC unit, from a frame whose queue is
  // free, the older frame first. A node's split results are not leaf bits.
  logic               crc_node_valid;
  logic [FRAME_W-1:0] crc_node_frame;
  logic [ FRAMES-1:0] crc_node_offer;

  always_comb begin
    crc_node_offer = node_crc_valid & crc_node_ready;
    crc_node_valid = |crc_node_offer;
    crc_node_frame = crc_node_offer[older_frame] ? older_frame : ~older_frame;
    for (int f = 0; f < FRAMES; f++) begin
      node_crc_ready[f] = crc_node_offer[f] && crc_node_frame == FRAME_W'(f);
    end
  end

  // Leaf bits are the sorter's results for a frame waiting for a leaf sort.
  // A result that returns after its frame has stopped, been aborted or begun
  // a restart is dropped here, so it never reaches the CRC unit as a leaf bit.
  logic               crc_bit_valid;
  logic [FRAME_W-1:0] crc_bit_frame;

  assign crc_bit_valid = sorted_valid && leaf_sort[sorted_frame];
  assign crc_bit_frame = sorted_frame;

  rsl_crc_et #(
      .LIST_SIZE(LIST_SIZE)
  ) u_crc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (clear_r),
      .i_abort             (crc_abort),
      .i_abort_frame       (crc_abort_frame),
      .i_flush             (flush),
      .i_start             (start_any && !start_tables.error),
      .i_start_frame       (start_frame),
      .i_a                 (start_tables.a),
      .i_kind              (start_tables.kind),
      .i_crc_init          (start_tables.crc_init),
      .i_rnti              (start_job.rnti),
      .i_rnti_valid        (start_job.rnti_valid),
      .i_sfn_check         (start_job.sfn_check),
      .i_sfn_bits          (start_job.sfn_bits),
      .i_restart           (restart),
      .i_bit_valid         (crc_bit_valid),
      .i_bit_frame         (crc_bit_frame),
      .i_parent            (sorted_parent),
      .i_bit               (sorted_bit),
      .i_active            (sorted_active),
      .i_index             (info_index[sorted_frame]),
      .i_node_valid        (crc_node_valid),
      .i_node_frame        (crc_node_frame),
      .i_node_first        (node_crc_index[crc_node_frame]),
      .i_node_count        (node_crc_count[crc_node_frame]),
      .i_node_bits         (node_crc_u[crc_node_frame]),
      .i_node_parent       (node_crc_map[crc_node_frame]),
      .i_node_active       (node_crc_active[crc_node_frame]),
      .o_node_ready        (crc_node_ready),
      .o_lookup_valid      (crc_lookup_valid),
      .o_lookup_first      (crc_lookup_first),
      .i_lookup_index      (crc_lookup_index),
      .o_alive_any         (crc_alive_any),
      .o_applied           (crc_applied),
      .o_idle              (crc_idle),
      .i_final_valid       (final_issue),
      .i_final_frame       (final_frame),
      .i_final_metric      (final_metric[final_frame]),
      .i_final_active      (final_active[final_frame]),
      .o_final_valid       (crc_final_valid),
      .o_final_frame       (crc_final_frame),
      .o_final_ok_mask     (crc_final_ok_mask),
      .o_final_metric      (crc_final_metric),
      .o_final_payload     (crc_final_payload),
      .o_final_winner_valid(crc_winner_valid),
      .o_final_winner      (crc_winner)
  );

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      leaf_valid[f]  = leaf_out_valid && leaf_out_frame == FRAME_W'(f);
      sort_valid[f]  = sorted_valid && sorted_frame == FRAME_W'(f);
      final_valid[f] = crc_final_valid && crc_final_frame == FRAME_W'(f);
      unit_valid[f]  = unit_out_valid && unit_out_frame == FRAME_W'(f);
      alive_any[f]   = crc_alive_any[f];
    end
  end

`ifndef SYNTHESIS
  // The code tables and records are package-sized, so the largest code and
  // the list can only shrink, and the list splits into pairs of paths
  initial begin
    a_sizes :
    assert (LOG_N_MAX >= LOG_N_MIN && LOG_N_MAX <= rsl_pkg::LOG_N_MAX && LIST_SIZE >= 2 &&
            LIST_SIZE <= rsl_pkg::LIST_SIZE && (LIST_SIZE & (LIST_SIZE - 1)) == 0);
  end

  a_sort_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sort_issue |-> (grant[sort_frame] && req_unit[sort_frame] == UNIT_SORT));

  // A fast node reaches the CRC unit only while its frame's queue is free
  a_node_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   crc_node_valid |-> crc_node_ready[crc_node_frame]);

  // The CRC unit's leaf FIFO has no ready. Its four entries are enough only
  // while a frame's hand-overs, leaf bits and nodes alike, come at least two
  // cycles apart.
  logic [FRAMES-1:0] crc_handover;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      crc_handover[f] = (crc_bit_valid && crc_bit_frame == FRAME_W'(f)) ||
                        (crc_node_valid && crc_node_frame == FRAME_W'(f));
    end
  end

  for (genvar f = 0; f < FRAMES; f++) begin : g_crc_spacing
    a_crc_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_handover[f] |=> !crc_handover[f])
    else $error("rsl_sc_engine: two CRC hand-overs of frame %0d in consecutive cycles", f);
  end

  a_chain_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   chain_request |-> (sorted_valid && sort_chain[sorted_frame]));

  // A chained sort carries its frame's list limit back into the sorter
  a_chain_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   chain_request |-> sorted_list_two == list_two[sorted_frame]);

  // The CRC unit hears of a frame only during a pass, and never during a
  // restart wait
  for (genvar f = 0; f < FRAMES; f++) begin : g_pass_isolation
    a_leaf_bit_in_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (crc_bit_valid && crc_bit_frame == FRAME_W'(f)) |-> in_pass[f] && !restart_wait[f])
    else $error("rsl_sc_engine: leaf bit of frame %0d reaches the CRC unit outside a pass", f);

    a_node_in_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (crc_node_valid && crc_node_frame == FRAME_W'(f)) |-> in_pass[f] &&
                     !restart_wait[f])
    else $error("rsl_sc_engine: node of frame %0d reaches the CRC unit outside a pass", f);
  end

  a_restart_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(restart));

  // Top-stage reads only from an owned buffer, and the path memory agrees
  // with its frame on the active paths
  for (genvar f = 0; f < FRAMES; f++) begin : g_frame_check
    a_active_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pm_active[f] == final_active[f]);

    a_mother_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (grant[f] && fetch_mother[f] && req_unit[f] < UNIT_LEAF) |-> owns_mother[f]);
  end

  // A frame's queue drains its node and the leaf bits behind it before the
  // frame's next node can end, and the two frames' hand-offs never start in
  // one cycle, as each starts two cycles after its frame's last split result.
  // The sequencer's wait for a busy queue is therefore reached only in its
  // unit test.
  for (genvar f = 0; f < FRAMES; f++) begin : g_node_handoff
    a_node_queue_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     node_crc_valid[f] |-> crc_node_ready[f])
    else $error("rsl_sc_engine: node hand-off of frame %0d finds its CRC queue busy", f);

    a_node_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     node_crc_valid[f] |-> node_crc_ready[f])
    else $error("rsl_sc_engine: node hand-off of frame %0d not taken when offered", f);
  end

`endif

endmodule
