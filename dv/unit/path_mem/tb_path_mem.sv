// Path memory testbench: random writes, sorts and completions against private per-path copies
module tb_path_mem;
  import rsl_pkg::*;

  localparam int ROW_LLRS = 32;
  localparam int STAGES = LOG_N_MAX;
  localparam int WIDE = N_MAX / 2;
  localparam int OPERATIONS = 4000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  logic                                           init;
  logic [  N_LOG_W-1:0]                           rd_stage;
  logic [          2:0]                           rd_row;
  logic                                           remap_valid;
  logic [LIST_SIZE-1:0][   PATH_W-1:0]            remap_parent;
  logic [LIST_SIZE-1:0]                           remap_active;
  logic [LIST_SIZE-1:0][ ROW_LLRS-1:0][LLR_W-1:0] rd_low;
  logic [LIST_SIZE-1:0][ ROW_LLRS-1:0][LLR_W-1:0] rd_high;
  logic                                           wr_valid;
  logic                                           wr_first;
  logic [  N_LOG_W-1:0]                           wr_stage;
  logic [          2:0]                           wr_row;
  logic [LIST_SIZE-1:0][ ROW_LLRS-1:0][LLR_W-1:0] wr_data;
  logic [  N_LOG_W-1:0]                           ps_stage;
  logic [          2:0]                           ps_row;
  logic [LIST_SIZE-1:0][ ROW_LLRS-1:0]            ps_bits;
  logic                                           done_valid;
  logic [  N_LOG_W-1:0]                           done_stage;
  logic [  N_LOG_W-1:0]                           done_target;
  logic [LIST_SIZE-1:0][NODE_LLRS-1:0]            done_beta;
  logic [LIST_SIZE-1:0]                           active;

  rsl_path_mem #(
      .ROW_LLRS(ROW_LLRS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (init),
      .i_rd_stage    (rd_stage),
      .i_rd_row      (rd_row),
      .i_remap_valid (remap_valid),
      .i_remap_parent(remap_parent),
      .i_remap_active(remap_active),
      .o_rd_low      (rd_low),
      .o_rd_high     (rd_high),
      .i_wr_valid    (wr_valid),
      .i_wr_first    (wr_first),
      .i_wr_stage    (wr_stage),
      .i_wr_row      (wr_row),
      .i_wr_data     (wr_data),
      .i_ps_stage    (ps_stage),
      .i_ps_row      (ps_row),
      .o_ps_bits     (ps_bits),
      .i_done_valid  (done_valid),
      .i_done_stage  (done_stage),
      .i_done_target (done_target),
      .i_done_beta   (done_beta),
      .o_active      (active)
  );

  // Reference: every path holds its own copy of every stage and its partial sums
  logic [WIDE-1:0][LLR_W-1:0] ref_llr              [LIST_SIZE] [STAGES];
  logic [WIDE-1:0]            ref_psum             [LIST_SIZE] [STAGES];
  logic                       ref_active           [LIST_SIZE];
  logic                       ref_written          [   STAGES];

  int                         errors = 0;

  // Run-time loop bounds keep the simulator from unrolling the reference
  int                         lanes = LIST_SIZE;
  int                         row_width = ROW_LLRS;
  int                         checks = 0;

  // Completions driven at each stage
  int                         completions          [   STAGES];

  function automatic int rows_of(input int stage);
    return (stage >= 6) ? (1 << (stage - 5)) : 1;
  endfunction

  function automatic int read_rows_of(input int stage);
    return (stage >= 6) ? (1 << (stage - 6)) : 1;
  endfunction

  function automatic int active_count();
    int count;
    count = 0;
    for (int p = 0; p < LIST_SIZE; p++) count += ref_active[p];
    return count;
  endfunction

  // Compare the fetch and partial-sum ports with the reference, seen through
  // the survivor map when a sort lands in this cycle
  task automatic check_reads();
    int stage;
    int half;
    int source;
    stage = int'(rd_stage);
    half  = 1 << (stage - 1);
    for (int p = 0; p < lanes; p++) begin
      source = remap_valid ? int'(remap_parent[p]) : p;
      if (!(remap_valid ? remap_active[p] : ref_active[p])) continue;
      if (!ref_written[stage]) continue;
      for (int k = 0; k < row_width; k++) begin
        int index;
        if (half < ROW_LLRS && k >= half) continue;
        index = (half >= ROW_LLRS) ? ROW_LLRS * int'(rd_row) + k : k;
        checks++;
        if (rd_low[p][k] !== ref_llr[source][stage][index] ||
            rd_high[p][k] !== ref_llr[source][stage][half+index]) begin
          if (errors < 10) begin
            $display("FAIL read path %0d stage %0d row %0d k %0d: %0d/%0d, expected %0d/%0d", p,
                     stage, rd_row, k, rd_low[p][k], rd_high[p][k], ref_llr[source][stage][index],
                     ref_llr[source][stage][half+index]);
          end
          errors++;
        end
      end
    end

    stage = int'(ps_stage);
    for (int p = 0; p < lanes; p++) begin
      if (!ref_active[p]) continue;
      for (int k = 0; k < row_width; k++) begin
        int index;
        if ((1 << stage) < ROW_LLRS && k >= (1 << stage)) continue;
        index = ((1 << stage) >= ROW_LLRS) ? ROW_LLRS * int'(ps_row) + k : k;
        checks++;
        if (ps_bits[p][k] !== ref_psum[p][stage][index]) begin
          if (errors < 10) begin
            $display("FAIL partial sum path %0d stage %0d bit %0d: %0d, expected %0d", p, stage,
                     index, ps_bits[p][k], ref_psum[p][stage][index]);
          end
          errors++;
        end
      end
    end
  endtask

  // Reference update for the inputs of this cycle
  task automatic update_reference();
    logic [WIDE-1:0][LLR_W-1:0] llr_copy [LIST_SIZE] [STAGES];
    logic [WIDE-1:0]            psum_copy[LIST_SIZE] [STAGES];
    logic [WIDE-1:0]            beta     [   STAGES];

    if (remap_valid) begin
      llr_copy  = ref_llr;
      psum_copy = ref_psum;
      for (int p = 0; p < lanes; p++) begin
        ref_llr[p] = llr_copy[remap_parent[p]];
        ref_psum[p] = psum_copy[remap_parent[p]];
        ref_active[p] = remap_active[p];
      end
    end

    if (done_valid) begin
      for (int p = 0; p < lanes; p++) begin
        for (int s = 0; s < STAGES; s++) beta[s] = '0;
        for (int i = 0; i < (1 << done_stage); i++) begin
          beta[done_stage][i] = (done_stage > FAST_STAGE_HI) ? done_beta[p][0] : done_beta[p][i];
        end
        for (int s = int'(done_stage) + 1; s <= int'(done_target); s++) begin
          for (int i = 0; i < (1 << (s - 1)); i++) begin
            beta[s][i] = ref_psum[p][s-1][i] ^ beta[s-1][i];
            beta[s][(1<<(s-1))+i] = beta[s-1][i];
          end
        end
        for (int i = 0; i < (1 << done_target); i++)
        ref_psum[p][done_target][i] = beta[done_target][i];
      end
    end

    if (wr_valid) begin
      for (int p = 0; p < lanes; p++) begin
        if (!ref_active[p]) continue;
        for (int k = 0; k < row_width && k < (1 << wr_stage); k++) begin
          ref_llr[p][wr_stage][ROW_LLRS*int'(wr_row)+k] = wr_data[p][k];
        end
      end
    end
  endtask

  task automatic idle_inputs();
    init        = 1'b0;
    remap_valid = 1'b0;
    wr_valid    = 1'b0;
    wr_first    = 1'b0;
    done_valid  = 1'b0;
    done_beta   = '0;
    for (int p = 0; p < LIST_SIZE; p++) remap_parent[p] = PATH_W'($urandom);
    remap_active = '0;
  endtask

  task automatic random_read_address();
    int stage;
    stage = 1 + $urandom_range(STAGES - 2);
    rd_stage = N_LOG_W'(stage);
    rd_row = 3'($urandom_range(read_rows_of(stage) - 1));
    stage = 1 + $urandom_range(STAGES - 2);
    ps_stage = N_LOG_W'(stage);
    ps_row = 3'($urandom_range(rows_of(stage) - 1));
  endtask

  // One clock: check the combinational ports, then let the edge happen
  task automatic step();
    #0.5;
    check_reads();
    update_reference();
    @(negedge i_clk);
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (active[p] !== ref_active[p]) begin
        $display("FAIL active %b at path %0d", active, p);
        errors++;
      end
    end
  endtask

  task automatic start_frame();
    idle_inputs();
    init = 1'b1;
    random_read_address();
    @(negedge i_clk);
    for (int p = 0; p < LIST_SIZE; p++) begin
      ref_active[p] = (p == 0);
      for (int s = 0; s < STAGES; s++) begin
        ref_psum[p][s] = '0;
      end
    end
    for (int s = 0; s < STAGES; s++) ref_written[s] = 1'b0;
  endtask

  // Stimulus of one cycle; the main loop steps the clock from a single place
  int write_stage_sel;
  int write_row;
  int write_rows_left = 0;

  task automatic drive_write_row();
    idle_inputs();
    random_read_address();
    // The stage being written is never fetched in the same operation
    if (int'(rd_stage) == write_stage_sel) begin
      rd_stage = N_LOG_W'((write_stage_sel == 1) ? 2 : write_stage_sel - 1);
    end
    if (int'(rd_row) >= read_rows_of(int'(rd_stage))) rd_row = '0;
    wr_valid = 1'b1;
    wr_first = (write_row == 0);
    wr_stage = N_LOG_W'(write_stage_sel);
    wr_row   = 3'(write_row);
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int k = 0; k < ROW_LLRS; k++) wr_data[p][k] = LLR_W'($urandom);
    end
    write_row++;
    write_rows_left--;
  endtask

  // Leaf pairs, fast nodes of stages 2 to 4 and repetition nodes above, with
  // rate-0 nodes (all zero) now and then. Every input bit is random, so bits
  // beyond a node's own must be ignored.
  task automatic drive_completion();
    int stage;
    stage = ($urandom_range(2) == 0) ? 1 : 2 + $urandom_range(STAGES - 3);
    done_valid = 1'b1;
    done_stage = N_LOG_W'(stage);
    done_target = N_LOG_W'(stage + $urandom_range(STAGES - 1 - stage));
    for (int p = 0; p < LIST_SIZE; p++) done_beta[p] = NODE_LLRS'($urandom);
    if ($urandom_range(3) == 0) done_beta = '0;
    completions[stage]++;
  endtask

  // A sort: survivors take the lowest indices, parents among the active paths
  task automatic drive_sort(input bit with_completion);
    int count;
    int next_count;
    count = active_count();
    next_count = ($urandom_range(3) == 0) ?
        count : ((2 * count > LIST_SIZE) ? LIST_SIZE : 2 * count);
    idle_inputs();
    random_read_address();
    remap_valid = 1'b1;
    for (int j = 0; j < LIST_SIZE; j++) begin
      remap_parent[j] = PATH_W'($urandom_range(count - 1));
      remap_active[j] = (j < next_count);
    end
    if (with_completion) drive_completion();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int s = 0; s < STAGES; s++) completions[s] = 0;
    idle_inputs();
    rd_stage = N_LOG_W'(1);
    rd_row = '0;
    ps_stage = N_LOG_W'(1);
    ps_row = '0;
    wr_stage = N_LOG_W'(1);
    wr_row = '0;
    wr_data = '0;
    done_stage = N_LOG_W'(1);
    done_target = N_LOG_W'(1);
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    for (int frame = 0; frame < 8; frame++) begin
      int op;
      start_frame();
      op = 0;
      while (op < OPERATIONS / 8 || write_rows_left > 0) begin
        if (write_rows_left > 0) begin
          drive_write_row();
        end else begin
          op++;
          case ($urandom_range(
              5
          ))
            0, 1: begin
              write_stage_sel = 1 + $urandom_range(STAGES - 2);
              write_row = 0;
              write_rows_left = rows_of(write_stage_sel);
              drive_write_row();
            end
            2: drive_sort(1'b0);
            3: drive_sort(1'b1);
            4: begin
              idle_inputs();
              random_read_address();
              drive_completion();
            end
            default: begin
              idle_inputs();
              random_read_address();
            end
          endcase
        end
        step();
        if (wr_valid && write_rows_left == 0) ref_written[write_stage_sel] = 1'b1;
      end
    end
    for (int s = 1; s < STAGES; s++) begin
      if (completions[s] < 20) begin
        $display("FAIL only %0d completions at stage %0d", completions[s], s);
        errors++;
      end
    end
    if (errors == 0 && checks > 100000) $display("PASS tb_path_mem (%0d checks)", checks);
    else $display("FAIL tb_path_mem: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
