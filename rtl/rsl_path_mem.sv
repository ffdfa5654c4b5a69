// Path memory of one frame: stage LLR buffers, path pointers and partial sums.
//
// Every stage below the largest code's top has one LLR buffer per path, and
// each path reaches its node of a stage through a pointer, so survivors of a
// sort share their parent's buffers until they write. When a stage is
// written, the lowest-indexed path of each sharing group keeps the buffer and
// the others take free ones. Partial sums are kept per path and stage in
// flops and are copied to the survivors at every sort.
module rsl_path_mem
  import rsl_pkg::N_LOG_W;
  import rsl_pkg::NODE_LLRS;
#(
    parameter int ROW_LLRS = 32,
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LLR_W = rsl_pkg::LLR_W,
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int OP_ROWS = (1 << LOG_N_MAX) / (2 * ROW_LLRS),
    localparam int ROW_W = (OP_ROWS > 1) ? $clog2(OP_ROWS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // Fetch: parent node of a stage, one row
    input  logic [  N_LOG_W-1:0]                          i_rd_stage,
    input  logic [    ROW_W-1:0]                          i_rd_row,
    input  logic                                          i_remap_valid,
    input  logic [LIST_SIZE-1:0][  PATH_W-1:0]            i_remap_parent,
    input  logic [LIST_SIZE-1:0]                          i_remap_active,
    output logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] o_rd_low,
    output logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] o_rd_high,

    // Write-back: child node of a stage, one row
    input logic                                          i_wr_valid,
    input logic                                          i_wr_first,
    input logic [  N_LOG_W-1:0]                          i_wr_stage,
    input logic [    ROW_W-1:0]                          i_wr_row,
    input logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] i_wr_data,

    // Left-child partial sums for a G row
    input  logic [  N_LOG_W-1:0]               i_ps_stage,
    input  logic [    ROW_W-1:0]               i_ps_row,
    output logic [LIST_SIZE-1:0][ROW_LLRS-1:0] o_ps_bits,

    // Node completion: partial sums from stage i_done_stage up to i_done_target.
    // Only repetition and rate-0 nodes complete above stage 4, so there bit 0
    // of i_done_beta stands for every bit of the node.
    input logic                                i_done_valid,
    input logic [  N_LOG_W-1:0]                i_done_stage,
    input logic [  N_LOG_W-1:0]                i_done_target,
    input logic [LIST_SIZE-1:0][NODE_LLRS-1:0] i_done_beta,

    output logic [LIST_SIZE-1:0] o_active
);

  localparam int STAGES = LOG_N_MAX;
  // Arrays indexed by a stage signal span every value of it
  localparam int STAGE_SLOTS = 1 << N_LOG_W;
  localparam int WIDE = 1 << (LOG_N_MAX - 1);
  localparam int COUNT_W = PATH_W + 1;
  localparam int NODE_STAGE_HI = $clog2(NODE_LLRS);

  logic [LIST_SIZE-1:0] active_r;
  logic [LIST_SIZE-1:0][STAGE_SLOTS-1:0][PATH_W-1:0] pointer_r;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0][COUNT_W-1:0] count_r;
  logic [STAGES-1:0][LIST_SIZE-1:0][WIDE-1:0][LLR_W-1:0] llr_r;
  logic [LIST_SIZE-1:0][STAGES-1:0][WIDE-1:0] psum_r;

  assign o_active = active_r;

  // Pointer lookup with the survivor map of a sort folded in
  logic [LIST_SIZE-1:0][STAGE_SLOTS-1:0][PATH_W-1:0] pointer_view;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      pointer_view[p] = i_remap_valid ? pointer_r[i_remap_parent[p]] : pointer_r[p];
    end
  end

  // Row read of every buffer of every stage
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] stage_low;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] stage_high;

  always_comb begin
    logic [ROW_W-1:0] row;
    row = '0;
    for (int s = 0; s < STAGE_SLOTS; s++) begin
      for (int b = 0; b < LIST_SIZE; b++) begin
        stage_low[s][b]  = '0;
        stage_high[s][b] = '0;
      end
    end
    for (int s = 1; s < STAGES; s++) begin
      for (int b = 0; b < LIST_SIZE; b++) begin
        for (int k = 0; k < ROW_LLRS; k++) begin
          if ((1 << (s - 1)) >= ROW_LLRS) begin
            row = i_rd_row & ROW_W'((1 << (s - 1)) / ROW_LLRS - 1);
            stage_low[s][b][k] = llr_r[s][b][ROW_LLRS*int'(row)+k];
            stage_high[s][b][k] = llr_r[s][b][(1<<(s-1))+ROW_LLRS*int'(row)+k];
          end else if (k < (1 << (s - 1))) begin
            stage_low[s][b][k]  = llr_r[s][b][k];
            stage_high[s][b][k] = llr_r[s][b][(1<<(s-1))+k];
          end
        end
      end
    end
  end

  // Crossbar: each lane takes the buffer its path points at
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      o_rd_low[p]  = stage_low[i_rd_stage][pointer_view[p][i_rd_stage]];
      o_rd_high[p] = stage_high[i_rd_stage][pointer_view[p][i_rd_stage]];
    end
  end

  // Set bits of a vector below position p, counted one-hot. The two halves
  // are counted apart and combined, which keeps the chain half as deep.
  function automatic logic [LIST_SIZE-1:0] count_below(input logic [LIST_SIZE-1:0] bits,
                                                       input int p);
    logic [LIST_SIZE-1:0] low;
    logic [LIST_SIZE-1:0] high;
    low  = LIST_SIZE'(1);
    high = LIST_SIZE'(1);
    for (int q = 0; q < p; q++) begin
      if (q < LIST_SIZE / 2) begin
        low = bits[q] ? low << 1 : low;
      end else begin
        high = bits[q] ? high << 1 : high;
      end
    end
    count_below = '0;
    for (int i = 0; i < LIST_SIZE; i++) begin
      for (int j = 0; i + j < LIST_SIZE; j++) begin
        if (low[i] && high[j]) count_below[i+j] = 1'b1;
      end
    end
  endfunction

  // Buffer allocation of every stage. It depends on registers only, so the
  // written stage and the first-row flag pick finished results and do not
  // start the long compare and count chain at the write ports.
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0][   PATH_W-1:0] stage_key;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0]                stage_mover;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0]                stage_free;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0][   PATH_W-1:0] stage_allocated;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0]                stage_taken;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0]                first_hit;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0][LIST_SIZE-1:0] first_lane;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0]                place_hit;
  logic [STAGE_SLOTS-1:0][LIST_SIZE-1:0][LIST_SIZE-1:0] place_lane;

  always_comb begin
    logic [LIST_SIZE-1:0]                keeper;
    logic [LIST_SIZE-1:0][LIST_SIZE-1:0] mover_rank;
    logic [LIST_SIZE-1:0][LIST_SIZE-1:0] free_rank;
    logic                                match;

    stage_key       = '0;
    stage_mover     = '0;
    stage_free      = '0;
    stage_allocated = '0;
    stage_taken     = '0;
    first_hit       = '0;
    first_lane      = '0;
    place_hit       = '0;
    place_lane      = '0;
    keeper          = '0;
    mover_rank      = '0;
    free_rank       = '0;
    match           = 1'b0;

    for (int s = 1; s < STAGES; s++) begin
      // Keepers and movers
      for (int p = 0; p < LIST_SIZE; p++) stage_key[s][p] = pointer_r[p][s];
      for (int p = 0; p < LIST_SIZE; p++) begin
        keeper[p] = active_r[p];
        for (int q = 0; q < p; q++) begin
          if (active_r[q] && stage_key[s][q] == stage_key[s][p]) keeper[p] = 1'b0;
        end
        stage_mover[s][p] = active_r[p] && !keeper[p];
      end
      for (int b = 0; b < LIST_SIZE; b++) stage_free[s][b] = count_r[s][b] == '0;

      // Ranks among movers and among free buffers, kept one-hot. Adders
      // here put two full-adder stages on the path to the write enables,
      // while one-hot ranks compare with a single AND-OR.
      for (int p = 0; p < LIST_SIZE; p++) begin
        mover_rank[p] = count_below(stage_mover[s], p);
        free_rank[p]  = count_below(stage_free[s], p);
      end

      // The k-th mover takes the k-th free buffer
      for (int p = 0; p < LIST_SIZE; p++) begin
        stage_allocated[s][p] = stage_mover[s][p] ? '0 : stage_key[s][p];
        for (int b = 0; b < LIST_SIZE; b++) begin
          match = stage_mover[s][p] && stage_free[s][b] && (mover_rank[p] & free_rank[b]) != '0;
          if (match) begin
            stage_allocated[s][p] = stage_allocated[s][p] | PATH_W'(b);
            stage_taken[s][b]     = 1'b1;
          end
          if (match || (keeper[p] && stage_key[s][p] == PATH_W'(b))) begin
            first_hit[s][b]     = 1'b1;
            first_lane[s][b][p] = 1'b1;
          end
          if (active_r[p] && stage_key[s][p] == PATH_W'(b)) begin
            place_hit[s][b]     = 1'b1;
            place_lane[s][b][p] = 1'b1;
          end
        end
      end
    end
  end

  // Lane writing each buffer of the written stage, one-hot
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0]            buffer_lane;
  logic [LIST_SIZE-1:0][ ROW_LLRS-1:0][LLR_W-1:0] write_row;

  always_comb begin
    buffer_lane = i_wr_first ? first_lane[i_wr_stage] : place_lane[i_wr_stage];
    write_row   = '0;
    for (int b = 0; b < LIST_SIZE; b++) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        if (buffer_lane[b][p]) write_row[b] = write_row[b] | i_wr_data[p];
      end
    end
  end

  // LLR buffers
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      for (int s = 1; s < STAGES; s++) begin
        if (i_wr_stage == N_LOG_W'(s)) begin
          for (int b = 0; b < LIST_SIZE; b++) begin
            if (i_wr_first ? first_hit[s][b] : place_hit[s][b]) begin
              for (int i = 0; i < (1 << s); i++) begin
                if ((1 << s) < ROW_LLRS || i_wr_row == ROW_W'(i / ROW_LLRS)) begin
                  llr_r[s][b][i] <= write_row[b][i%ROW_LLRS];
                end
              end
            end
          end
        end
      end
    end
  end

  // Pointers, reference counts and the active set
  logic allocate;
  assign allocate = i_wr_valid && i_wr_first;

  logic [  LIST_SIZE-1:0][STAGE_SLOTS-1:0][ PATH_W-1:0] pointer_nxt;
  logic [STAGE_SLOTS-1:0][  LIST_SIZE-1:0][COUNT_W-1:0] count_nxt;

  always_comb begin
    pointer_nxt = pointer_r;
    count_nxt   = count_r;
    if (i_init) begin
      pointer_nxt = '0;
      count_nxt   = '0;
      for (int s = 0; s < STAGES; s++) count_nxt[s][0] = COUNT_W'(1);
    end else if (i_remap_valid) begin
      pointer_nxt = pointer_view;
      for (int s = 0; s < STAGES; s++) begin
        for (int b = 0; b < LIST_SIZE; b++) begin
          count_nxt[s][b] = '0;
          for (int p = 0; p < LIST_SIZE; p++) begin
            if (i_remap_active[p] && pointer_view[p][s] == PATH_W'(b)) begin
              count_nxt[s][b] = count_nxt[s][b] + 1'b1;
            end
          end
        end
      end
    end else if (allocate) begin
      for (int s = 1; s < STAGES; s++) begin
        if (i_wr_stage == N_LOG_W'(s)) begin
          for (int p = 0; p < LIST_SIZE; p++) begin
            if (active_r[p]) pointer_nxt[p][s] = stage_allocated[s][p];
          end
          for (int b = 0; b < LIST_SIZE; b++) begin
            count_nxt[s][b] = COUNT_W'(!stage_free[s][b] || stage_taken[s][b]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      pointer_r <= '0;
      count_r   <= '0;
    end else begin
      pointer_r <= pointer_nxt;
      count_r   <= count_nxt;
      if (i_init) begin
        active_r <= LIST_SIZE'(1);
      end else if (i_remap_valid) begin
        active_r <= i_remap_active;
      end
    end
  end

  // Partial sums: survivor copy, then the completed node's sums folded upwards
  logic [LIST_SIZE-1:0][STAGES-1:0][WIDE-1:0] psum_view;
  logic [LIST_SIZE-1:0][STAGES-1:0][WIDE-1:0] beta;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      psum_view[p] = i_remap_valid ? psum_r[i_remap_parent[p]] : psum_r[p];
    end

    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int s = 0; s < STAGES; s++) beta[p][s] = '0;
      for (int s = 1; s < STAGES; s++) begin
        if (N_LOG_W'(s) == i_done_stage) begin
          for (int i = 0; i < (1 << s); i++) begin
            beta[p][s][i] = (s <= NODE_STAGE_HI) ? i_done_beta[p][i%NODE_LLRS] : i_done_beta[p][0];
          end
        end else if (N_LOG_W'(s) > i_done_stage) begin
          for (int i = 0; i < (1 << (s - 1)); i++) begin
            beta[p][s][i] = psum_view[p][s-1][i] ^ beta[p][s-1][i];
            beta[p][s][(1<<(s-1))+i] = beta[p][s-1][i];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        for (int s = 0; s < STAGES; s++) psum_r[p][s] <= '0;
      end
    end else begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        for (int s = 1; s < STAGES; s++) begin
          if (i_done_valid && i_done_target == N_LOG_W'(s)) begin
            for (int i = 0; i < (1 << s); i++) psum_r[p][s][i] <= beta[p][s][i];
          end else if (i_remap_valid) begin
            for (int i = 0; i < (1 << s); i++) psum_r[p][s][i] <= psum_view[p][s][i];
          end
        end
      end
    end
  end

  // Left-child sums for G
  always_comb begin
    logic [ROW_W-1:0] row;
    row = '0;
    o_ps_bits = '0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int s = 1; s < STAGES; s++) begin
        if (i_ps_stage == N_LOG_W'(s)) begin
          for (int k = 0; k < ROW_LLRS; k++) begin
            if ((1 << s) >= ROW_LLRS) begin
              row = i_ps_row & ROW_W'((1 << s) / ROW_LLRS - 1);
              o_ps_bits[p][k] = psum_r[p][s][ROW_LLRS*int'(row)+k];
            end else if (k < (1 << s)) begin
              o_ps_bits[p][k] = psum_r[p][s][k];
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Each property is a clocked assertion of one expression, so the proof in
  // formal/path_mem reads these very lines. Reset is folded into the
  // expression because the proof front end takes no disable iff.

  // Allocation of the written stage, as the checks and the proof read it
  logic [LIST_SIZE-1:0][PATH_W-1:0] key;
  logic [LIST_SIZE-1:0]             mover;
  logic [LIST_SIZE-1:0]             free;
  logic [LIST_SIZE-1:0][PATH_W-1:0] allocated;
  logic [LIST_SIZE-1:0][PATH_W-1:0] write_buffer;
  logic [LIST_SIZE-1:0]             buffer_hit;

  always_comb begin
    buffer_hit = i_wr_first ? first_hit[i_wr_stage] : place_hit[i_wr_stage];
    key        = stage_key[i_wr_stage];
    mover      = stage_mover[i_wr_stage];
    free       = stage_free[i_wr_stage];
    allocated  = stage_allocated[i_wr_stage];
    for (int p = 0; p < LIST_SIZE; p++) write_buffer[p] = i_wr_first ? allocated[p] : key[p];
  end

  // Active paths of every stage and the buffers they point at
  function automatic logic [COUNT_W-1:0] pointing(input int s, input logic [PATH_W-1:0] b);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (active_r[p] && pointer_r[p][s] == b) total = total + 1'b1;
    end
    return total;
  endfunction

  // Last write row, for the checks of the next cycle
  logic                             last_clean_r;
  logic [  N_LOG_W-1:0]             last_stage_r;
  logic [LIST_SIZE-1:0]             last_writers_r;
  logic [LIST_SIZE-1:0][PATH_W-1:0] last_buffer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_clean_r <= 1'b0;
    end else begin
      last_clean_r <= i_wr_valid && !i_init && !i_remap_valid;
    end
    last_stage_r   <= i_wr_stage;
    last_writers_r <= active_r;
    last_buffer_r  <= write_buffer;
  end

  // Stage written since the last sort or start. The rows of one operation
  // can be spread out when the other frame holds the group, so we track the
  // operation rather than the previous cycle.
  logic               write_open_r;
  logic [N_LOG_W-1:0] write_stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init || i_remap_valid) begin
      write_open_r <= 1'b0;
    end else if (i_wr_valid) begin
      write_open_r <= 1'b1;
    end
    if (i_wr_valid) write_stage_r <= i_wr_stage;
  end

  logic counts_match;
  logic stages_whole;
  logic writers_distinct;
  logic allocation_fresh;
  logic written_owned;
  logic stage_exclusive;
  logic writes_selected;

  always_comb begin
    counts_match = 1'b1;
    stages_whole = 1'b1;
    for (int s = 1; s < STAGES; s++) begin
      for (int b = 0; b < LIST_SIZE; b++) begin
        if (count_r[s][b] != pointing(s, PATH_W'(b))) counts_match = 1'b0;
        if ((count_r[s][b] == '0) == (pointing(s, PATH_W'(b)) != '0)) stages_whole = 1'b0;
      end
    end

    writers_distinct = 1'b1;
    allocation_fresh = 1'b1;
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int q = 0; q < p; q++) begin
        if (active_r[p] && active_r[q] && write_buffer[p] == write_buffer[q]) begin
          writers_distinct = 1'b0;
        end
      end
      if (mover[p] && !free[allocated[p]]) allocation_fresh = 1'b0;
    end

    writes_selected = 1'b1;
    for (int b = 0; b < LIST_SIZE; b++) begin
      logic hit;
      hit = 1'b0;
      for (int p = 0; p < LIST_SIZE; p++) begin
        if (active_r[p] && write_buffer[p] == PATH_W'(b)) begin
          hit = 1'b1;
          if (buffer_lane[b] != LIST_SIZE'(1) << p) writes_selected = 1'b0;
        end
      end
      if (buffer_hit[b] != hit) writes_selected = 1'b0;
    end

    stage_exclusive = 1'b1;
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int q = 0; q < p; q++) begin
        if (write_open_r && active_r[p] && active_r[q] &&
            pointer_r[p][write_stage_r] == pointer_r[q][write_stage_r]) begin
          stage_exclusive = 1'b0;
        end
      end
    end

    written_owned = 1'b1;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (last_clean_r && last_writers_r[p]) begin
        if (pointer_r[p][last_stage_r] != last_buffer_r[p]) written_owned = 1'b0;
        for (int q = 0; q < LIST_SIZE; q++) begin
          if (q != p && active_r[q] && pointer_r[q][last_stage_r] == last_buffer_r[p]) begin
            written_owned = 1'b0;
          end
        end
      end
    end
  end

  // Counts equal the active paths pointing at each buffer, and every buffer
  // of a stage is either free or pointed at, never both, so none is leaked
  a_counts_match :
  assert property (@(posedge i_clk) !i_rst_n || counts_match);

  a_stages_whole :
  assert property (@(posedge i_clk) !i_rst_n || stages_whole);

  // No buffer written by two paths, and only free buffers handed out
  a_writers_distinct :
  assert property (@(posedge i_clk) !i_rst_n || !i_wr_valid || writers_distinct);

  a_allocation_fresh :
  assert property (@(posedge i_clk) !i_rst_n || !allocate || allocation_fresh);

  // The buffers written, and the lane each takes, are those of write_buffer
  a_writes_selected :
  assert property (@(posedge i_clk) !i_rst_n || !i_wr_valid || writes_selected);

  // After a write row each writer points at its buffer and no other path
  // does, and this holds for the written stage until the next sort
  a_written_owned :
  assert property (@(posedge i_clk) !i_rst_n || written_owned);

  a_stage_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || stage_exclusive);

  // How the frame drives us, which the proof takes as given
  a_no_remap_during_write :
  assert property (@(posedge i_clk) !i_rst_n || !(i_remap_valid && i_wr_valid));

  a_rows_follow :
  assert property (@(posedge i_clk) !i_rst_n || !i_wr_valid || i_wr_first ||
                   (write_open_r && write_stage_r == i_wr_stage));

  a_write_stage :
  assert property (@(posedge i_clk) !i_rst_n || !i_wr_valid ||
                   (i_wr_stage != '0 && i_wr_stage < N_LOG_W'(STAGES)));

  // Survivors are the lowest path indices
  a_active_packed :
  assert property (@(posedge i_clk) !i_rst_n || !i_remap_valid ||
                   ((i_remap_active & (i_remap_active + 1'b1)) == '0));
`endif

endmodule
