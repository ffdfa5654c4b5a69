// One min-sum PE group of every lane: fetch register, F/G and the node row sums.
//
// A fetch of one row of a parent node is registered with its frame, and the
// next cycle computes F or G on WIDTH pairs per lane and hands the row to the
// frame's path memory. For a rate-0 or repetition node the row is not written.
// Instead the magnitudes of its negative and of its positive LLRs are summed
// per lane over two more cycles and handed to the frame. A row for the node
// unit is not written either, and is shown to the node unit as it is computed.
module rsl_sc_pe_group
  import rsl_pkg::FRAME_W, rsl_pkg::LLR_MAX, rsl_pkg::LLR_W, rsl_pkg::N_LOG_W;
#(
    parameter int WIDTH = 32,
    parameter int ROW_LLRS = 32,
    parameter int PENALTY_W = 15,
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int LOG_N_MAX = rsl_pkg::LOG_N_MAX,
    localparam int OP_ROWS = (1 << LOG_N_MAX) / (2 * ROW_LLRS),
    localparam int ROW_W = (OP_ROWS > 1) ? $clog2(OP_ROWS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fetch
    input logic                                          i_issue,
    input logic [  FRAME_W-1:0]                          i_frame,
    input logic                                          i_kind_g,
    input logic [  N_LOG_W-1:0]                          i_child_stage,
    input logic [    ROW_W-1:0]                          i_row,
    input logic                                          i_first,
    input logic                                          i_last,
    input logic                                          i_rate0,
    input logic                                          i_node,
    input logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] i_low,
    input logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] i_high,

    // Compute and write-back
    output logic                                          o_valid,
    output logic [  FRAME_W-1:0]                          o_frame,
    output logic [  N_LOG_W-1:0]                          o_child_stage,
    output logic [    ROW_W-1:0]                          o_row,
    output logic                                          o_first,
    output logic                                          o_write,
    input  logic [LIST_SIZE-1:0][ROW_LLRS-1:0]            i_ps_bits,
    output logic [LIST_SIZE-1:0][ROW_LLRS-1:0][LLR_W-1:0] o_data,

    // Row for the node unit, in the compute cycle with o_data
    output logic o_node_valid,

    // Row sums, two cycles after the compute
    output logic                                o_penalty_valid,
    output logic [  FRAME_W-1:0]                o_penalty_frame,
    output logic                                o_penalty_first,
    output logic                                o_penalty_last,
    output logic [LIST_SIZE-1:0][PENALTY_W-1:0] o_penalty,
    output logic [LIST_SIZE-1:0][PENALTY_W-1:0] o_penalty_pos
);

  localparam int MAG_W = LLR_W - 1;

  // Fetch register
  logic                                       valid_r;
  logic [  FRAME_W-1:0]                       frame_r;
  logic                                       kind_g_r;
  logic [  N_LOG_W-1:0]                       child_stage_r;
  logic [    ROW_W-1:0]                       row_r;
  logic                                       first_r;
  logic                                       last_r;
  logic                                       rate0_r;
  logic                                       node_r;
  logic [LIST_SIZE-1:0][WIDTH-1:0][LLR_W-1:0] low_r;
  logic [LIST_SIZE-1:0][WIDTH-1:0][LLR_W-1:0] high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      frame_r       <= i_frame;
      kind_g_r      <= i_kind_g;
      child_stage_r <= i_child_stage;
      row_r         <= i_row;
      first_r       <= i_first;
      last_r        <= i_last;
      rate0_r       <= i_rate0;
      node_r        <= i_node;
      for (int p = 0; p < LIST_SIZE; p++) begin
        for (int k = 0; k < WIDTH; k++) begin
          low_r[p][k]  <= i_low[p][k];
          high_r[p][k] <= i_high[p][k];
        end
      end
    end
  end

  assign o_valid       = valid_r;
  assign o_frame       = frame_r;
  assign o_child_stage = child_stage_r;
  assign o_row         = row_r;
  assign o_first       = first_r;
  assign o_write       = valid_r && !rate0_r && !node_r;
  assign o_node_valid  = valid_r && node_r;

  // G for both values of the partial sum. The partial sums come from the
  // path memory late in the cycle, so only the final select waits for them.
  function automatic logic [LLR_W-1:0] saturate(input logic signed [LLR_W:0] sum);
    if (sum > $signed((LLR_W + 1)'(LLR_MAX))) begin
      return LLR_W'(LLR_MAX);
    end else if (sum < -$signed((LLR_W + 1)'(LLR_MAX))) begin
      return LLR_W'(-LLR_MAX);
    end
    return sum[LLR_W-1:0];
  endfunction

  logic [LIST_SIZE-1:0][WIDTH-1:0][LLR_W-1:0] g_sum;
  logic [LIST_SIZE-1:0][WIDTH-1:0][LLR_W-1:0] g_difference;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int k = 0; k < WIDTH; k++) begin
        logic signed [LLR_W:0] a;
        logic signed [LLR_W:0] b;
        a = $signed({low_r[p][k][LLR_W-1], low_r[p][k]});
        b = $signed({high_r[p][k][LLR_W-1], high_r[p][k]});
        g_sum[p][k] = saturate(b + a);
        g_difference[p][k] = saturate(b - a);
      end
    end
  end

  // F and G
  always_comb begin
    o_data = '0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int k = 0; k < WIDTH; k++) begin
        logic signed [LLR_W-1:0] a;
        logic signed [LLR_W-1:0] b;
        logic        [MAG_W-1:0] a_mag;
        logic        [MAG_W-1:0] b_mag;
        logic        [MAG_W-1:0] low;
        a = $signed(low_r[p][k]);
        b = $signed(high_r[p][k]);
        a_mag = '0;
        b_mag = '0;
        low = '0;
        if (kind_g_r) begin
          o_data[p][k] = i_ps_bits[p][k] ? g_difference[p][k] : g_sum[p][k];
        end else begin
          a_mag = a[LLR_W-1] ? MAG_W'(-a) : a[MAG_W-1:0];
          b_mag = b[LLR_W-1] ? MAG_W'(-b) : b[MAG_W-1:0];
          low = (a_mag < b_mag) ? a_mag : b_mag;
          o_data[p][k] = (a[LLR_W-1] ^ b[LLR_W-1]) ? -LLR_W'(low) : LLR_W'(low);
        end
      end
    end
  end

  // Magnitudes of negative and of positive outputs, registered
  logic                                       cost_valid_r;
  logic [  FRAME_W-1:0]                       cost_frame_r;
  logic                                       cost_first_r;
  logic                                       cost_last_r;
  logic [LIST_SIZE-1:0][WIDTH-1:0][MAG_W-1:0] cost_r;
  logic [LIST_SIZE-1:0][WIDTH-1:0][MAG_W-1:0] cost_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cost_valid_r <= 1'b0;
    end else begin
      cost_valid_r <= valid_r && rate0_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r && rate0_r) begin
      cost_frame_r <= frame_r;
      cost_first_r <= first_r;
      cost_last_r  <= last_r;
      for (int p = 0; p < LIST_SIZE; p++) begin
        for (int k = 0; k < WIDTH; k++) begin
          cost_r[p][k]     <= o_data[p][k][LLR_W-1] ? MAG_W'(-o_data[p][k]) : '0;
          cost_pos_r[p][k] <= o_data[p][k][LLR_W-1] ? '0 : o_data[p][k][MAG_W-1:0];
        end
      end
    end
  end

  // Sums over the row, as balanced trees
  logic [LIST_SIZE-1:0][2*WIDTH-1:0][PENALTY_W-1:0] row_sum;
  logic [LIST_SIZE-1:0][2*WIDTH-1:0][PENALTY_W-1:0] row_sum_pos;

  always_comb begin
    row_sum = '0;
    row_sum_pos = '0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int k = 0; k < WIDTH; k++) begin
        row_sum[p][WIDTH+k]     = PENALTY_W'(cost_r[p][k]);
        row_sum_pos[p][WIDTH+k] = PENALTY_W'(cost_pos_r[p][k]);
      end
      for (int i = WIDTH - 1; i > 0; i--) begin
        row_sum[p][i]     = row_sum[p][2*i] + row_sum[p][2*i+1];
        row_sum_pos[p][i] = row_sum_pos[p][2*i] + row_sum_pos[p][2*i+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_penalty_valid <= 1'b0;
    end else begin
      o_penalty_valid <= cost_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cost_valid_r) begin
      o_penalty_frame <= cost_frame_r;
      o_penalty_first <= cost_first_r;
      o_penalty_last  <= cost_last_r;
      for (int p = 0; p < LIST_SIZE; p++) begin
        o_penalty[p]     <= row_sum[p][1];
        o_penalty_pos[p] <= row_sum_pos[p][1];
      end
    end
  end

`ifndef SYNTHESIS
  // Both row sums again, from the computed row of two cycles back. The copies
  // follow the row without a reset, like the sums they check, and the checks
  // start only in a cycle sampled out of reset, because the disable sees a
  // reset of one edge released already.
  logic [LIST_SIZE-1:0][    WIDTH-1:0][LLR_W-1:0] check_data_r;
  logic [LIST_SIZE-1:0][    WIDTH-1:0][LLR_W-1:0] check_data_rr;
  logic [LIST_SIZE-1:0][PENALTY_W-1:0]            check_negative;
  logic [LIST_SIZE-1:0][PENALTY_W-1:0]            check_positive;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LIST_SIZE; p++) check_data_r[p] <= o_data[p][WIDTH-1:0];
    check_data_rr <= check_data_r;
  end

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      check_negative[p] = '0;
      check_positive[p] = '0;
      for (int k = 0; k < WIDTH; k++) begin
        if ($signed(check_data_rr[p][k]) < 0) begin
          check_negative[p] = check_negative[p] + PENALTY_W'(-$signed(check_data_rr[p][k]));
        end else begin
          check_positive[p] = check_positive[p] + PENALTY_W'(check_data_rr[p][k]);
        end
      end
    end
  end

  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_issue |-> !(i_rate0 && i_node));

  a_row_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && o_penalty_valid |->
                   o_penalty == check_negative && o_penalty_pos == check_positive);
`endif

endmodule
