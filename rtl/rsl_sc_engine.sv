// SC tree engine: two frame contexts sharing the PE groups, the leaf unit and the sorter.
//
// A decode starts in a free frame context once its mother-code buffer is full
// and its code tables are valid, oldest buffer first. Each frame asks for one
// unit a cycle, and the frame that started first wins a conflict. The groups
// fetch through the frame's own path memory (or the mother-code buffer for the
// top stage), and the sorter's results go back to their frame and to the CRC
// unit, which names the winner at the end.
module rsl_sc_engine
  import rsl_pkg::A_MAX, rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::K_W, rsl_pkg::LLR_W;
  import rsl_pkg::LOG_N_MIN, rsl_pkg::MOTHER_BUFFERS, rsl_pkg::N_LOG_W, rsl_pkg::PM_W;
  import rsl_pkg::COST_W, rsl_pkg::NODE_LLRS, rsl_pkg::RNTI_SLOTS;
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
  localparam logic [UNIT_W-1:0] UNIT_FINAL = UNIT_W'(GROUPS + 2);

  typedef logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] row_t;
  typedef logic [CANDIDATES-1:0][LLR_W-1:0] next_llr_t;

  // Frame context signals
  logic         [        FRAMES-1:0]                               start;
  logic         [        FRAMES-1:0]                               flush;
  logic         [        FRAMES-1:0]                               busy;
  logic         [        FRAMES-1:0]                               running;
  dec_tag_t     [        FRAMES-1:0]                               tag;
  logic         [        FRAMES-1:0]                               owns_mother;
  logic         [        FRAMES-1:0]                               frame_release;
  logic         [        FRAMES-1:0]                               req_valid;
  logic         [        FRAMES-1:0]                               req_sort;
  logic         [        FRAMES-1:0]                               req_leaf;
  logic         [        FRAMES-1:0][   UNIT_W-1:0]                req_unit;
  logic         [        FRAMES-1:0]                               grant;
  logic         [        FRAMES-1:0][  N_LOG_W-1:0]                fetch_stage;
  logic         [        FRAMES-1:0][    ROW_W-1:0]                fetch_row;
  logic         [        FRAMES-1:0]                               fetch_kind_g;
  logic         [        FRAMES-1:0]                               fetch_first;
  logic         [        FRAMES-1:0]                               fetch_last;
  logic         [        FRAMES-1:0]                               fetch_rate0;
  logic         [        FRAMES-1:0]                               fetch_mother;
  logic         [        FRAMES-1:0][  N_LOG_W-1:0]                n_log2;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][     PM_W-1:0] sort_metric;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][    LLR_W-1:0] sort_llr;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0]                sort_active;
  logic         [        FRAMES-1:0]                               sort_chain;
  next_llr_t    [        FRAMES-1:0]                               sort_next_llr;
  logic         [        FRAMES-1:0][      K_W-1:0]                info_index;
  logic         [        FRAMES-1:0]                               pm_init;
  logic         [        FRAMES-1:0]                               pm_remap_valid;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][   PATH_W-1:0] pm_remap_parent;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0]                pm_remap_active;
  logic         [        FRAMES-1:0]                               pm_done_valid;
  logic         [        FRAMES-1:0][  N_LOG_W-1:0]                pm_done_stage;
  logic         [        FRAMES-1:0][  N_LOG_W-1:0]                pm_done_target;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][          1:0] pm_done_beta;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][NODE_LLRS-1:0] pm_done_sums;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][     PM_W-1:0] final_metric;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0]                final_active;
  logic         [        FRAMES-1:0]                               done;
  dec_outcome_t [        FRAMES-1:0]                               outcome;
  logic         [        FRAMES-1:0]                               taken;
  logic         [        FRAMES-1:0][ BUFFER_W-1:0]                buffer_r;

  // Path memory ports per frame
  row_t         [        FRAMES-1:0]                               rd_low;
  row_t         [        FRAMES-1:0]                               rd_high;
  row_t         [        FRAMES-1:0]                               fetch_low;
  row_t         [        FRAMES-1:0]                               fetch_high;
  logic         [        FRAMES-1:0]                               wr_valid;
  logic         [        FRAMES-1:0]                               wr_first;
  logic         [        FRAMES-1:0][  N_LOG_W-1:0]                wr_stage;
  logic         [        FRAMES-1:0][    ROW_W-1:0]                wr_row;
  row_t         [        FRAMES-1:0]                               wr_data;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][ ROW_LLRS-1:0] ps_bits;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0]                pm_active;

  // Unit results per frame
  logic         [        FRAMES-1:0]                               leaf_valid;
  logic         [        FRAMES-1:0]                               sort_valid;
  logic         [        FRAMES-1:0]                               penalty_valid;
  logic         [        FRAMES-1:0]                               penalty_first;
  logic         [        FRAMES-1:0]                               penalty_last;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0][PENALTY_W-1:0] penalty;
  logic         [        FRAMES-1:0]                               final_valid;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0]                alive_any;

  // Shared units
  logic                                                            leaf_issue;
  logic         [       FRAME_W-1:0]                               leaf_frame;
  logic         [     LIST_SIZE-1:0][    LLR_W-1:0]                leaf_first;
  logic         [     LIST_SIZE-1:0][    LLR_W-1:0]                leaf_second;
  logic                                                            leaf_out_valid;
  logic         [       FRAME_W-1:0]                               leaf_out_frame;
  logic         [     LIST_SIZE-1:0][    LLR_W-1:0]                leaf_llr0;
  logic         [     LIST_SIZE-1:0][    LLR_W-1:0]                leaf_llr1_zero;
  logic         [     LIST_SIZE-1:0][    LLR_W-1:0]                leaf_llr1_one;
  logic                                                            sort_issue;
  logic         [       FRAME_W-1:0]                               sort_frame;
  logic                                                            sorted_valid;
  logic         [       FRAME_W-1:0]                               sorted_frame;
  logic         [     LIST_SIZE-1:0][   PATH_W-1:0]                sorted_parent;
  logic         [     LIST_SIZE-1:0]                               sorted_bit;
  logic         [     LIST_SIZE-1:0][     PM_W-1:0]                sorted_metric;
  logic         [     LIST_SIZE-1:0]                               sorted_active;
  logic         [     LIST_SIZE-1:0][    LLR_W-1:0]                sorted_next_llr;
  logic         [     LIST_SIZE-1:0][   COST_W-1:0]                sorted_next_cost;
  logic         [     LIST_SIZE-1:0]                               sorted_next_cost_bit;
  logic                                                            final_issue;
  logic         [       FRAME_W-1:0]                               final_frame;
  logic                                                            crc_final_valid;
  logic         [       FRAME_W-1:0]                               crc_final_frame;
  logic         [    RNTI_SLOTS-1:0]                               crc_final_ok_mask;
  logic         [          PM_W-1:0]                               crc_final_metric;
  logic         [         A_MAX-1:0]                               crc_final_payload;
  logic         [        FRAMES-1:0][LIST_SIZE-1:0]                crc_alive_any;

  // Frame start, oldest full buffer first
  logic         [MOTHER_BUFFERS-1:0]                               bound_r;
  logic         [MOTHER_BUFFERS-1:0]                               younger_r;
  logic         [MOTHER_BUFFERS-1:0]                               full_r;
  logic         [MOTHER_BUFFERS-1:0]                               waiting;
  logic         [MOTHER_BUFFERS-1:0]                               aborting;
  logic         [MOTHER_BUFFERS-1:0]                               eligible;
  logic                                                            start_any;
  logic         [      BUFFER_W-1:0]                               start_buffer;
  logic         [       FRAME_W-1:0]                               start_frame;
  logic         [       FRAME_W-1:0]                               first_frame_r;

  assign waiting = i_mother_full & ~bound_r;

  // A buffer whose slot context is aborted in this cycle must not start, because
  // rate recovery frees it and the constructor clears its tables in the same cycle
  always_comb begin
    for (int b = 0; b < MOTHER_BUFFERS; b++) begin
      aborting[b] = i_abort_valid && i_mother_job[b].tag.slot_ctx == i_abort_slot_ctx;
    end
  end

  always_comb begin
    eligible = waiting & i_tables_valid & ~younger_r & ~aborting;
    start_any = 1'b0;
    start_buffer = '0;
    for (int b = MOTHER_BUFFERS - 1; b >= 0; b--) begin
      if (eligible[b]) begin
        start_any = 1'b1;
        start_buffer = BUFFER_W'(b);
      end
    end
    start_frame = busy[0] ? FRAME_W'(1) : FRAME_W'(0);
    if (&busy || i_clear) start_any = 1'b0;
    for (int f = 0; f < FRAMES; f++) start[f] = start_any && start_frame == FRAME_W'(f);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r       <= '0;
      younger_r     <= '0;
      full_r        <= '0;
      buffer_r      <= '0;
      first_frame_r <= '0;
    end else begin
      full_r <= i_mother_full;
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        if (!i_mother_full[b]) bound_r[b] <= 1'b0;
        if (i_mother_full[b] && !full_r[b]) younger_r[b] <= |(waiting & ~(MOTHER_BUFFERS'(1) << b));
        if (!(|(waiting & ~(MOTHER_BUFFERS'(1) << b)))) younger_r[b] <= 1'b0;
      end
      if (start_any) begin
        bound_r[start_buffer] <= 1'b1;
        buffer_r[start_frame] <= start_buffer;
        first_frame_r <= (|(busy & ~(FRAMES'(1) << start_frame))) ? ~start_frame : start_frame;
      end
    end
  end

  assign o_tables_release = start_any ? (MOTHER_BUFFERS'(1) << start_buffer) : '0;

  // Aborts and the mother buffers handed back
  always_comb begin
    o_mother_release = '0;
    for (int f = 0; f < FRAMES; f++) begin
      flush[f] = i_clear || (i_abort_valid && busy[f] && tag[f].slot_ctx == i_abort_slot_ctx);
      if (frame_release[f] || (flush[f] && owns_mother[f])) o_mother_release[buffer_r[f]] = 1'b1;
    end
  end

  // Frame contexts
  for (genvar f = 0; f < FRAMES; f++) begin : g_frame
    rsl_sc_frame #(
        .PENALTY_W(PENALTY_W),
        .LIST_SIZE(LIST_SIZE),
        .LOG_N_MAX(LOG_N_MAX),
        .ROW_LLRS (ROW_LLRS)
    ) u_frame (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_flush          (flush[f]),
        .i_start          (start[f]),
        .i_tables         (i_tables[start_buffer]),
        .i_job            (i_mother_job[start_buffer]),
        .o_busy           (busy[f]),
        .o_running        (running[f]),
        .o_tag            (tag[f]),
        .o_owns_mother    (owns_mother[f]),
        .o_release        (frame_release[f]),
        .o_req_valid      (req_valid[f]),
        .o_req_sort       (req_sort[f]),
        .o_req_leaf       (req_leaf[f]),
        .o_req_unit       (req_unit[f]),
        .i_grant          (grant[f]),
        .o_fetch_stage    (fetch_stage[f]),
        .o_fetch_row      (fetch_row[f]),
        .o_fetch_kind_g   (fetch_kind_g[f]),
        .o_fetch_first    (fetch_first[f]),
        .o_fetch_last     (fetch_last[f]),
        .o_fetch_rate0    (fetch_rate0[f]),
        .o_fetch_mother   (fetch_mother[f]),
        .o_n_log2         (n_log2[f]),
        .o_sort_metric    (sort_metric[f]),
        .o_sort_llr       (sort_llr[f]),
        .o_sort_active    (sort_active[f]),
        .o_sort_chain     (sort_chain[f]),
        .o_sort_next_llr  (sort_next_llr[f]),
        .i_sort_valid     (sort_valid[f]),
        .i_sort_parent    (sorted_parent),
        .i_sort_bit       (sorted_bit),
        .i_sort_metric    (sorted_metric),
        .i_sort_active    (sorted_active),
        .i_sort_next_llr  (sorted_next_llr),
        .o_info_index     (info_index[f]),
        .i_leaf_valid     (leaf_valid[f]),
        .i_llr0           (leaf_llr0),
        .i_llr1_zero      (leaf_llr1_zero),
        .i_llr1_one       (leaf_llr1_one),
        .i_penalty_valid  (penalty_valid[f]),
        .i_penalty_first  (penalty_first[f]),
        .i_penalty_last   (penalty_last[f]),
        .i_penalty        (penalty[f]),
        .o_pm_init        (pm_init[f]),
        .o_pm_remap_valid (pm_remap_valid[f]),
        .o_pm_remap_parent(pm_remap_parent[f]),
        .o_pm_remap_active(pm_remap_active[f]),
        .o_pm_done_valid  (pm_done_valid[f]),
        .o_pm_done_stage  (pm_done_stage[f]),
        .o_pm_done_target (pm_done_target[f]),
        .o_pm_done_beta   (pm_done_beta[f]),
        .i_alive_any      (alive_any[f]),
        .o_final_metric   (final_metric[f]),
        .o_final_active   (final_active[f]),
        .i_final_valid    (final_valid[f]),
        .i_final_ok_mask  (crc_final_ok_mask),
        .i_final_metric   (crc_final_metric),
        .i_final_payload  (crc_final_payload),
        .o_done           (done[f]),
        .o_outcome        (outcome[f]),
        .i_taken          (taken[f])
    );

    // The frame completes leaf pairs and rate-0 nodes only, so its two bits
    // are the whole node
    for (genvar p = 0; p < LIST_SIZE; p++) begin : g_done_sums
      assign pm_done_sums[f][p] = NODE_LLRS'(pm_done_beta[f][p]);
    end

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
        .i_done_valid  (pm_done_valid[f]),
        .i_done_stage  (pm_done_stage[f]),
        .i_done_target (pm_done_target[f]),
        .i_done_beta   (pm_done_sums[f]),
        .o_active      (pm_active[f])
    );
  end

  // Unit arbitration, first-started frame wins
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      grant[f] = req_valid[f];
      for (int o = 0; o < FRAMES; o++) begin
        if (o != f && req_valid[o] && req_unit[o] == req_unit[f] && first_frame_r == FRAME_W'(o)) begin
          grant[f] = 1'b0;
        end
      end
    end
  end

  // Top-stage rows straight from the mother-code buffer
  function automatic row_t mother_row(input logic [N_MAX-1:0][LLR_W-1:0] llr,
                                      input logic [N_LOG_W-1:0] n, input logic [ROW_W-1:0] row,
                                      input logic high);
    row_t result;
    int   half;
    int   base;
    result = '0;
    for (int size = LOG_N_MIN; size <= LOG_N_MAX; size++) begin
      if (n == N_LOG_W'(size)) begin
        half = 1 << (size - 1);
        for (int k = 0; k < ROW_LLRS; k++) begin
          if (half >= ROW_LLRS || k < half) begin
            base = (half >= ROW_LLRS) ? ROW_LLRS * int'(row) + k : k;
            for (int p = 0; p < LIST_SIZE; p++) result[p][k] = llr[(high?half : 0)+base];
          end
        end
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      if (fetch_mother[f]) begin
        fetch_low[f]  = mother_row(i_mother_llr[buffer_r[f]], n_log2[f], fetch_row[f], 1'b0);
        fetch_high[f] = mother_row(i_mother_llr[buffer_r[f]], n_log2[f], fetch_row[f], 1'b1);
      end else begin
        fetch_low[f]  = rd_low[f];
        fetch_high[f] = rd_high[f];
      end
    end
  end

  // PE groups A to E
  logic [GROUPS-1:0]                               group_issue;
  logic [GROUPS-1:0][  FRAME_W-1:0]                group_frame;
  logic [GROUPS-1:0]                               group_valid;
  logic [GROUPS-1:0][  FRAME_W-1:0]                group_out_frame;
  logic [GROUPS-1:0][  N_LOG_W-1:0]                group_child_stage;
  logic [GROUPS-1:0][    ROW_W-1:0]                group_row;
  logic [GROUPS-1:0]                               group_first;
  logic [GROUPS-1:0]                               group_write;
  logic [GROUPS-1:0][LIST_SIZE-1:0][ ROW_LLRS-1:0] group_ps_bits;
  row_t [GROUPS-1:0]                               group_data;
  logic [GROUPS-1:0]                               group_penalty_valid;
  logic [GROUPS-1:0][  FRAME_W-1:0]                group_penalty_frame;
  logic [GROUPS-1:0]                               group_penalty_first;
  logic [GROUPS-1:0]                               group_penalty_last;
  logic [GROUPS-1:0][LIST_SIZE-1:0][PENALTY_W-1:0] group_penalty;
  // Node rows and positive sums wait for the frames' fast-node logic
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:0]                               group_node_valid;
  logic [GROUPS-1:0][LIST_SIZE-1:0][PENALTY_W-1:0] group_penalty_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_issue[g] = 1'b0;
      group_frame[g] = '0;
      for (int f = 0; f < FRAMES; f++) begin
        if (grant[f] && req_unit[f] == UNIT_W'(g)) begin
          group_issue[g] = 1'b1;
          group_frame[g] = FRAME_W'(f);
        end
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    rsl_sc_pe_group #(
        .WIDTH    (ROW_LLRS >> g),
        .ROW_LLRS (ROW_LLRS),
        .PENALTY_W(PENALTY_W),
        .LIST_SIZE(LIST_SIZE),
        .LOG_N_MAX(LOG_N_MAX)
    ) u_group (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_issue        (group_issue[g]),
        .i_frame        (group_frame[g]),
        .i_kind_g       (fetch_kind_g[group_frame[g]]),
        .i_child_stage  (fetch_stage[group_frame[g]] - 1'b1),
        .i_row          (fetch_row[group_frame[g]]),
        .i_first        (fetch_first[group_frame[g]]),
        .i_last         (fetch_last[group_frame[g]]),
        .i_rate0        (fetch_rate0[group_frame[g]]),
        .i_node         (1'b0),
        .i_low          (fetch_low[group_frame[g]]),
        .i_high         (fetch_high[group_frame[g]]),
        .o_valid        (group_valid[g]),
        .o_frame        (group_out_frame[g]),
        .o_child_stage  (group_child_stage[g]),
        .o_row          (group_row[g]),
        .o_first        (group_first[g]),
        .o_write        (group_write[g]),
        .i_ps_bits      (group_ps_bits[g]),
        .o_data         (group_data[g]),
        .o_node_valid   (group_node_valid[g]),
        .o_penalty_valid(group_penalty_valid[g]),
        .o_penalty_frame(group_penalty_frame[g]),
        .o_penalty_first(group_penalty_first[g]),
        .o_penalty_last (group_penalty_last[g]),
        .o_penalty      (group_penalty[g]),
        .o_penalty_pos  (group_penalty_pos[g])
    );

    assign group_ps_bits[g] = ps_bits[group_out_frame[g]];
  end

  // Write-back fields of each frame, merged from the groups' issue and
  // registered beside the groups' own fetch registers. The path memory's write
  // and partial-sum selects then start at a flop instead of behind the merge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid <= '0;
      wr_first <= '0;
      wr_stage <= '0;
      wr_row   <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        logic               valid;
        logic               first;
        logic [N_LOG_W-1:0] stage;
        logic [  ROW_W-1:0] row;
        valid = 1'b0;
        first = 1'b0;
        stage = '0;
        row   = '0;
        for (int g = 0; g < GROUPS; g++) begin
          if (group_issue[g] && group_frame[g] == FRAME_W'(f)) begin
            valid = valid | !fetch_rate0[f];
            first = first | fetch_first[f];
            stage = stage | (fetch_stage[f] - 1'b1);
            row   = row | fetch_row[f];
          end
        end
        wr_valid[f] <= valid;
        wr_first[f] <= first;
        wr_stage[f] <= stage;
        wr_row[f]   <= row;
      end
    end
  end

  // Write data and penalties, at most one group per frame and cycle
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      wr_data[f]       = '0;
      penalty_valid[f] = 1'b0;
      penalty_first[f] = 1'b0;
      penalty_last[f]  = 1'b0;
      penalty[f]       = '0;
      // One-hot, so an OR of the hits rather than a priority chain
      for (int g = 0; g < GROUPS; g++) begin
        if (group_valid[g] && group_out_frame[g] == FRAME_W'(f)) begin
          wr_data[f] = wr_data[f] | group_data[g];
        end
        if (group_penalty_valid[g] && group_penalty_frame[g] == FRAME_W'(f)) begin
          penalty_valid[f] = 1'b1;
          penalty_first[f] = penalty_first[f] | group_penalty_first[g];
          penalty_last[f]  = penalty_last[f] | group_penalty_last[g];
          penalty[f]       = penalty[f] | group_penalty[g];
        end
      end
    end
  end

  // Leaf unit
  // The leaf rows are picked by the frames' leaf requests, which start at
  // flops, rather than by the grant, which settles late. The older frame
  // wins as it does in the grant.
  logic [FRAMES-1:0] leaf_wins;

  always_comb begin
    leaf_issue = 1'b0;
    leaf_frame = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (grant[f] && req_unit[f] == UNIT_LEAF) leaf_issue = 1'b1;
      leaf_wins[f] = req_leaf[f] && (!req_leaf[FRAMES-1-f] || first_frame_r == FRAME_W'(f));
      if (leaf_wins[f]) leaf_frame = FRAME_W'(f);
    end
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
  logic [  CANDIDATES-1:0][   COST_W-1:0]             sort_in_next_cost;
  logic [  CANDIDATES-1:0]                            sort_in_next_cost_bit;

  for (genvar f = 0; f < FRAMES; f++) begin : g_sort_select
    assign frame_wins[f]   = req_sort[f] && (!req_sort[FRAMES-1-f] || first_frame_r == FRAME_W'(f));
    assign frame_select[f] = frame_wins[f] && !sort_chain[f];
  end

  assign chain_request = |sort_chain;
  assign chain_select  = |(sort_chain & frame_wins);
  assign sort_issue    = |req_sort;
  assign sort_frame    = frame_wins[1] ? FRAME_W'(1) : FRAME_W'(0);
  assign sort_select   = {frame_select, chain_select};

  // A leaf bit of LLR l costs |l|, charged to the choice its sign disagrees
  // with. The mapping is exact both ways, so the frames keep their LLR ports.
  function automatic logic [COST_W-1:0] llr_cost(input logic [LLR_W-1:0] llr);
    return COST_W'(llr[LLR_W-1] ? LLR_W'(-llr) : llr);
  endfunction

  // A leaf cost is at most 128, so its upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LLR_W-1:0] cost_llr(input logic [COST_W-1:0] cost,
                                                input logic cost_bit);
    return cost_bit ? cost[LLR_W-1:0] : -cost[LLR_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign sort_in_metric = {sort_metric, sorted_metric};
  assign sort_in_active = {sort_active, sorted_active};

  always_comb begin
    sort_in_cost[0]     = sorted_next_cost;
    sort_in_cost_bit[0] = sorted_next_cost_bit;
    for (int f = 0; f < FRAMES; f++) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        sort_in_cost[f+1][p]     = llr_cost(sort_llr[f][p]);
        sort_in_cost_bit[f+1][p] = !sort_llr[f][p][LLR_W-1];
      end
    end
  end

  // Only a first-bit sort's next costs are used, and they go straight into
  // stage-1 flops, so the full frame pick is early enough
  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      sort_in_next_cost[c]     = llr_cost(sort_next_llr[sort_frame][c]);
      sort_in_next_cost_bit[c] = !sort_next_llr[sort_frame][c][LLR_W-1];
    end
  end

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
      .i_next_cost    (sort_in_next_cost),
      .i_next_cost_bit(sort_in_next_cost_bit),
      .o_valid        (sorted_valid),
      .o_frame        (sorted_frame),
      .o_parent       (sorted_parent),
      .o_bit          (sorted_bit),
      .o_metric       (sorted_metric),
      .o_active       (sorted_active),
      .o_next_cost    (sorted_next_cost),
      .o_next_cost_bit(sorted_next_cost_bit)
  );

  // CRC, alive bits and the winner
  always_comb begin
    final_issue = 1'b0;
    final_frame = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (grant[f] && req_unit[f] == UNIT_FINAL) begin
        final_issue = 1'b1;
        final_frame = FRAME_W'(f);
      end
    end
  end

  // Only some fields of the job and tables matter to the CRC unit
  /* verilator lint_off UNUSEDSIGNAL */
  dec_job_t     start_job;
  code_tables_t start_tables;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_job    = i_mother_job[start_buffer];
  assign start_tables = i_tables[start_buffer];

  // Aborted frames drop their CRC work in flight. When both are aborted at
  // once, the frames' own flush time covers the second one.
  logic               crc_abort;
  logic [FRAME_W-1:0] crc_abort_frame;
  // The winner's index is for tests of the CRC unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic               crc_winner_valid;
  logic [ PATH_W-1:0] crc_winner;
  /* verilator lint_on UNUSEDSIGNAL */
  // Fast-node handshakes, tied off until the frames hand over nodes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FRAMES-1:0] crc_node_ready;
  logic [ FRAMES-1:0] crc_applied;
  logic [ FRAMES-1:0] crc_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign crc_abort       = |flush;
  assign crc_abort_frame = flush[0] ? FRAME_W'(0) : FRAME_W'(1);

  rsl_crc_et #(
      .LIST_SIZE(LIST_SIZE)
  ) u_crc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_abort             (crc_abort),
      .i_abort_frame       (crc_abort_frame),
      .i_flush             ('0),
      .i_start             (start_any && !start_tables.error),
      .i_start_frame       (start_frame),
      .i_a                 (start_tables.a),
      .i_kind              (start_tables.kind),
      .i_crc_init          (start_tables.crc_init),
      .i_rnti              (start_job.rnti),
      .i_rnti_valid        (start_job.rnti_valid),
      .i_info_index        ('0),
      .i_bit_valid         (sorted_valid),
      .i_bit_frame         (sorted_frame),
      .i_parent            (sorted_parent),
      .i_bit               (sorted_bit),
      .i_active            (sorted_active),
      .i_index             (info_index[sorted_frame]),
      .i_node_valid        (1'b0),
      .i_node_frame        ('0),
      .i_node_first        ('0),
      .i_node_count        ('0),
      .i_node_bits         ('0),
      .i_node_parent       ('0),
      .i_node_active       ('0),
      .o_node_ready        (crc_node_ready),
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
      alive_any[f]   = crc_alive_any[f];
    end
  end

  // Outcomes, first-started frame first
  // The pick is held while the port stalls, since the older frame can finish
  // after the younger one is already presented
  logic [FRAME_W-1:0] out_frame;
  logic               out_hold_r;
  logic [FRAME_W-1:0] out_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_hold_r  <= 1'b0;
      out_frame_r <= '0;
    end else begin
      out_hold_r  <= o_outcome_valid && !i_outcome_ready;
      out_frame_r <= out_frame;
    end
  end

  always_comb begin
    if (out_hold_r && done[out_frame_r]) out_frame = out_frame_r;
    else out_frame = done[first_frame_r] ? first_frame_r : ~first_frame_r;
    o_outcome_valid = |done;
    o_outcome = outcome[out_frame];
    for (int f = 0; f < FRAMES; f++)
    taken[f] = i_outcome_ready && done[f] && out_frame == FRAME_W'(f);
  end

  assign o_frames_busy = busy;

  always_comb begin
    o_abort_busy = 1'b0;
    for (int f = 0; f < FRAMES; f++) begin
      if (busy[f] && !running[f] && !done[f]) o_abort_busy = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // The code tables are package-sized, so the largest code can only shrink,
  // and the list splits into pairs of paths
  initial begin
    a_sizes :
    assert (LOG_N_MAX >= LOG_N_MIN && LOG_N_MAX <= rsl_pkg::LOG_N_MAX && LIST_SIZE >= 2 &&
            (LIST_SIZE & (LIST_SIZE - 1)) == 0);
  end

  // One fetch per group and per frame, and one write-back and one penalty
  // per frame
  logic [FRAMES-1:0] writers_ok;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      int writers;
      int penalties;
      writers   = 0;
      penalties = 0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_valid[g] && group_out_frame[g] == FRAME_W'(f)) writers++;
        if (group_penalty_valid[g] && group_penalty_frame[g] == FRAME_W'(f)) penalties++;
      end
      writers_ok[f] = writers <= 1 && penalties <= 1;
    end
  end

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &writers_ok);

  a_sort_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sort_issue |-> (grant[sort_frame] && req_unit[sort_frame] == UNIT_SORT));

  a_leaf_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   leaf_issue |-> (grant[leaf_frame] && req_unit[leaf_frame] == UNIT_LEAF));

  a_chain_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   chain_request |-> (sorted_valid && sort_chain[sorted_frame]));

  a_grant_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(grant[0] && grant[1] && req_unit[0] == req_unit[1]));

  // No start of a job of an aborting slot context, and no outcome of a slot
  // context once its abort has finished, until that context starts again
  logic [1:0] aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      aborted_r <= '0;
    end else begin
      if (start_any) aborted_r[start_job.tag.slot_ctx] <= 1'b0;
      if (i_abort_valid) aborted_r[i_abort_slot_ctx] <= 1'b1;
    end
  end

  a_no_start_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_any |-> !(i_abort_valid && start_job.tag.slot_ctx == i_abort_slot_ctx));

  a_no_outcome_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_outcome_valid && !o_abort_busy) |-> !aborted_r[o_outcome.tag.slot_ctx]);

  // Outcome held while stalled
  logic         outcome_stall_r;
  dec_outcome_t outcome_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outcome_stall_r <= 1'b0;
    else outcome_stall_r <= o_outcome_valid && !i_outcome_ready && !i_abort_valid && !i_clear;
    outcome_last_r <= o_outcome;
  end

  a_outcome_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   outcome_stall_r |-> (o_outcome_valid && o_outcome == outcome_last_r));

  // A mother buffer is released only while it is full
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mother_release & ~i_mother_full) == '0);

  // Top-stage reads only from an owned buffer, and the path memory agrees
  // with its frame on the active paths
  for (genvar f = 0; f < FRAMES; f++) begin : g_frame_check
    a_active_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pm_active[f] == final_active[f]);

    a_mother_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (grant[f] && fetch_mother[f] && req_unit[f] < UNIT_LEAF) |-> owns_mother[f]);
  end

  // The write-back fields registered at issue match what the groups present
  logic [FRAMES-1:0]              group_wr_valid;
  logic [FRAMES-1:0]              group_wr_first;
  logic [FRAMES-1:0][N_LOG_W-1:0] group_wr_stage;
  logic [FRAMES-1:0][  ROW_W-1:0] group_wr_row;

  always_comb begin
    group_wr_valid = '0;
    group_wr_first = '0;
    group_wr_stage = '0;
    group_wr_row   = '0;
    for (int f = 0; f < FRAMES; f++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (group_valid[g] && group_out_frame[g] == FRAME_W'(f)) begin
          group_wr_valid[f] = group_wr_valid[f] | group_write[g];
          group_wr_first[f] = group_wr_first[f] | group_first[g];
          group_wr_stage[f] = group_wr_stage[f] | group_child_stage[g];
          group_wr_row[f]   = group_wr_row[f] | group_row[g];
        end
      end
    end
  end

  a_write_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   {wr_valid, wr_first, wr_stage, wr_row} ==
                   {group_wr_valid, group_wr_first, group_wr_stage, group_wr_row});
`endif

endmodule
