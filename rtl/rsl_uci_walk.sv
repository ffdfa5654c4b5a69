// Bit selection and coded-bit interleaver of the UCI back end
//
// We keep y in a register and walk the interleaver's triangle column by
// column, sixteen rows of one column a cycle. Each lane works out its cell's
// index into e from the row start and row length, maps it to a y position
// through the selection mode, and picks its bit with a two-stage 1024:1
// select. The packer appends the valid lanes to a 64-bit word and writes
// every full word, and the last partial one, into the claimed buffer half.
module rsl_uci_walk
  import rsl_pkg::*;
  import rsl_uci_pkg::*;
#(
    parameter int ADDR_W = $clog2(UCI_BUFFER_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    // Code from the back end's hand-off
    input  logic                         i_load,
    output logic                         o_idle,
    input  logic         [  UCI_E_W-1:0] i_e,
    input  logic         [  N_LOG_W-1:0] i_n_log2,
    input  select_mode_e                 i_mode,
    input  logic         [UCI_N_MAX-1:0] i_bits,

    // Buffer half
    input  logic                        i_half_free,
    input  logic                        i_half,
    output logic                        o_claim,
    output logic                        o_done,
    output logic                        o_wr_en,
    output logic [          ADDR_W-1:0] o_wr_addr,
    output logic [UCI_BUFFER_WIDTH-1:0] o_wr_data
);

  localparam int LANES = 16;
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int POSITION_W = UCI_N_LOG_MAX;
  localparam int GROUP_LOG2 = 5;
  localparam int GROUP_W = 1 << GROUP_LOG2;
  localparam int GROUPS = UCI_N_MAX / GROUP_W;
  localparam int WORD_W = UCI_BUFFER_WIDTH;
  localparam int FILL_W = $clog2(WORD_W);
  localparam int TOTAL_W = $clog2(WORD_W + LANES);
  localparam int HALF_WORD_W = $clog2(UCI_BUFFER_HALF_WORDS);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_WAIT,
    ST_WALK,
    ST_DRAIN
  } state_e;

  if (ADDR_W != HALF_WORD_W + 1) begin : g_addr_check
    $error("rsl_uci_walk: address must be a half bit over the word index");
  end

  // Job
  state_e                                   state_r;
  state_e                                   state_nxt;
  logic         [            UCI_N_MAX-1:0] bits_r;
  logic         [              UCI_E_W-1:0] e_r;
  logic         [              N_LOG_W-1:0] n_log2_r;
  select_mode_e                             mode_r;
  logic         [              UCI_T_W-1:0] size_r;
  logic         [              UCI_T_W-1:0] size_value;
  logic         [              UCI_T_W-1:0] size;
  logic         [           POSITION_W-1:0] offset_r;
  logic         [           POSITION_W-1:0] offset_nxt;
  logic         [           POSITION_W-1:0] mask_r;
  logic         [           POSITION_W-1:0] mask_nxt;
  logic                                     half_r;
  logic                                     claim;

  // Walk position: column, index of the current cell, its row length and
  // the rows of the column from the current cell on
  logic         [              UCI_T_W-1:0] column_r;
  logic         [              UCI_T_W-1:0] column_nxt;
  logic         [              UCI_E_W-1:0] index_r;
  logic         [              UCI_E_W-1:0] index_nxt;
  logic         [              UCI_T_W-1:0] step_r;
  logic         [              UCI_T_W-1:0] step_nxt;
  logic         [              UCI_T_W-1:0] rows_left_r;
  logic         [              UCI_T_W-1:0] rows_left_nxt;
  logic         [              UCI_E_W-1:0] lane_index        [LANES+1];
  logic         [                LANES-1:0] lane_valid;
  logic         [           POSITION_W-1:0] lane_position     [  LANES];
  logic                                     more_rows;
  logic         [              UCI_T_W-1:0] next_column;
  logic                                     next_column_empty;
  logic                                     walk_last;

  // Lane pipeline: positions, group select, bit select
  logic                                     a_valid_r;
  logic                                     a_last_r;
  logic         [                LANES-1:0] a_lanes_r;
  logic         [           POSITION_W-1:0] a_position_r      [  LANES];
  logic                                     b_valid_r;
  logic                                     b_last_r;
  logic         [                LANES-1:0] b_lanes_r;
  logic         [              GROUP_W-1:0] b_group_r         [  LANES];
  logic         [              GROUP_W-1:0] b_group_nxt       [  LANES];
  logic         [POSITION_W-GROUP_LOG2-1:0] b_high_r          [  LANES];
  logic                                     c_valid_r;
  logic                                     c_last_r;
  logic         [                LANES-1:0] c_bits_r;
  logic         [                LANES-1:0] c_bits_nxt;
  logic         [              COUNT_W-1:0] c_count_r;
  logic         [              COUNT_W-1:0] c_count_nxt;

  // Packer
  logic         [               WORD_W-1:0] acc_r;
  logic         [               WORD_W-1:0] acc_nxt;
  logic         [               FILL_W-1:0] fill_r;
  logic         [               FILL_W-1:0] fill_nxt;
  logic         [          HALF_WORD_W-1:0] word_r;
  logic         [          HALF_WORD_W-1:0] word_nxt;
  logic         [         WORD_W+LANES-1:0] merged;
  logic         [              TOTAL_W-1:0] total;
  logic                                     wr_en_r;
  logic                                     wr_en_nxt;
  logic                                     wr_final_r;
  logic                                     wr_final_nxt;
  logic         [               ADDR_W-1:0] wr_addr_r;
  logic         [               ADDR_W-1:0] wr_addr_nxt;
  logic         [               WORD_W-1:0] wr_data_r;
  logic         [               WORD_W-1:0] wr_data_nxt;

  // Shift-add product of a row length and a lane number
  function automatic logic [UCI_E_W-1:0] times(input logic [UCI_T_W-1:0] step, input int lane);
    logic [UCI_E_W-1:0] product;
    product = '0;
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      if (lane[bit_index]) product = product + (UCI_E_W'(step) << bit_index);
    end
    return product;
  endfunction

  // Triangle size: the smallest T with T(T+1)/2 >= E, from one compare per
  // candidate and an OR of the one-hot edge
  always_comb begin
    logic [UCI_T_MAX:0] below;
    size_value = '0;
    for (int t = 0; t <= UCI_T_MAX; t++) begin
      below[t] = UCI_E_W'(t * (t + 1) / 2) < e_r;
    end
    for (int t = 0; t < UCI_T_MAX; t++) begin
      if (below[t] && !below[t+1]) size_value = size_value | UCI_T_W'(t + 1);
    end
  end

  assign size = (state_r == ST_SETUP) ? size_value : size_r;

  // Index map of the selection mode. Puncturing starts N - E into y, and
  // the mask is the modulo N of repetition, a no-op for the other two.
  always_comb begin
    logic [UCI_E_W:0] n_size;
    n_size = (UCI_E_W + 1)'(1) << n_log2_r;
    offset_nxt = (mode_r == SELECT_PUNCTURE) ? POSITION_W'(n_size - (UCI_E_W + 1)'(e_r)) : '0;
    mask_nxt = POSITION_W'(n_size - 1'b1);
  end

  // Lanes of this cycle, sixteen rows down the column, and the first row
  // of the next cycle
  always_comb begin
    for (int lane = 0; lane <= LANES; lane++) begin
      lane_index[lane] = index_r + times(step_r, lane) - UCI_E_W'(lane * (lane - 1) / 2);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = (UCI_T_W'(lane) < rows_left_r) && (lane_index[lane] < e_r);
      lane_position[lane] = (lane_index[lane][POSITION_W-1:0] + offset_r) & mask_r;
    end
    more_rows = (UCI_T_W'(LANES) < rows_left_r) && (lane_index[LANES] < e_r);
    next_column = column_r + 1'b1;
    next_column_empty = (next_column >= size_r) || (UCI_E_W'(next_column) >= e_r);
    walk_last = !more_rows && next_column_empty;
  end

  // Control
  assign claim = ((state_r == ST_SETUP) || (state_r == ST_WAIT)) && i_half_free && !i_stop;

  always_comb begin
    state_nxt = state_r;
    column_nxt = column_r;
    index_nxt = index_r;
    step_nxt = step_r;
    rows_left_nxt = rows_left_r;

    unique case (state_r)
      ST_IDLE: begin
        if (i_load) state_nxt = ST_SETUP;
      end
      ST_SETUP, ST_WAIT: begin
        if (claim) begin
          column_nxt = '0;
          index_nxt = '0;
          step_nxt = size;
          rows_left_nxt = size;
          state_nxt = ST_WALK;
        end else begin
          state_nxt = ST_WAIT;
        end
      end
      ST_WALK: begin
        if (more_rows) begin
          index_nxt = lane_index[LANES];
          step_nxt = step_r - UCI_T_W'(LANES);
          rows_left_nxt = rows_left_r - UCI_T_W'(LANES);
        end else begin
          column_nxt = next_column;
          index_nxt = UCI_E_W'(next_column);
          step_nxt = size_r;
          rows_left_nxt = size_r - next_column;
        end
        if (walk_last) state_nxt = ST_DRAIN;
      end
      ST_DRAIN: begin
        if (o_done) state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_IDLE;
    endcase

    if (i_stop) state_nxt = ST_IDLE;
  end

  // Group select: bit a_position[4:0] of every 32-bit group of y
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int group = 0; group < GROUPS; group++) begin
        b_group_nxt[lane][group] = bits_r[group*GROUP_W+int'(a_position_r[lane][GROUP_LOG2-1:0])];
      end
    end
  end

  // Bit select and lane count, the valid lanes being a prefix
  always_comb begin
    c_count_nxt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      c_bits_nxt[lane] = b_group_r[lane][b_high_r[lane]] && b_lanes_r[lane];
      c_count_nxt = c_count_nxt + COUNT_W'(b_lanes_r[lane]);
    end
  end

  // Packer. The walk always ends on the single cell of row 0 in column
  // T - 1, so the last word never overflows and needs no extra write.
  assign merged = {{LANES{1'b0}}, acc_r} | ((WORD_W + LANES)'(c_bits_r) << fill_r);
  assign total  = TOTAL_W'(fill_r) + TOTAL_W'(c_count_r);

  always_comb begin
    acc_nxt      = acc_r;
    fill_nxt     = fill_r;
    word_nxt     = word_r;
    wr_en_nxt    = 1'b0;
    wr_final_nxt = 1'b0;
    wr_addr_nxt  = {half_r, word_r};
    wr_data_nxt  = merged[WORD_W-1:0];

    if (c_valid_r) begin
      if (total >= TOTAL_W'(WORD_W)) begin
        wr_en_nxt = 1'b1;
        acc_nxt   = WORD_W'(merged[WORD_W+:LANES]);
        fill_nxt  = FILL_W'(total - TOTAL_W'(WORD_W));
        word_nxt  = word_r + 1'b1;
      end else begin
        acc_nxt  = merged[WORD_W-1:0];
        fill_nxt = FILL_W'(total);
      end
      if (c_last_r) begin
        wr_en_nxt    = 1'b1;
        wr_final_nxt = 1'b1;
        acc_nxt      = '0;
        fill_nxt     = '0;
        word_nxt     = '0;
      end
    end
  end

  assign o_done = wr_en_r && wr_final_r;

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      state_r    <= ST_IDLE;
      a_valid_r  <= 1'b0;
      b_valid_r  <= 1'b0;
      c_valid_r  <= 1'b0;
      acc_r      <= '0;
      fill_r     <= '0;
      word_r     <= '0;
      wr_en_r    <= 1'b0;
      wr_final_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      a_valid_r  <= (state_r == ST_WALK);
      b_valid_r  <= a_valid_r;
      c_valid_r  <= b_valid_r;
      acc_r      <= acc_nxt;
      fill_r     <= fill_nxt;
      word_r     <= word_nxt;
      wr_en_r    <= wr_en_nxt;
      wr_final_r <= wr_final_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load && (state_r == ST_IDLE)) begin
      bits_r   <= i_bits;
      e_r      <= i_e;
      n_log2_r <= i_n_log2;
      mode_r   <= i_mode;
    end
    if (state_r == ST_SETUP) begin
      size_r   <= size_value;
      offset_r <= offset_nxt;
      mask_r   <= mask_nxt;
    end
    if (claim) half_r <= i_half;
    column_r    <= column_nxt;
    index_r     <= index_nxt;
    step_r      <= step_nxt;
    rows_left_r <= rows_left_nxt;
    a_last_r    <= walk_last;
    a_lanes_r   <= lane_valid;
    b_last_r    <= a_last_r;
    b_lanes_r   <= a_lanes_r;
    c_last_r    <= b_last_r;
    c_bits_r    <= c_bits_nxt;
    c_count_r   <= c_count_nxt;
    wr_addr_r   <= wr_addr_nxt;
    wr_data_r   <= wr_data_nxt;
    for (int lane = 0; lane < LANES; lane++) begin
      a_position_r[lane] <= lane_position[lane];
      b_group_r[lane]    <= b_group_nxt[lane];
      b_high_r[lane]     <= a_position_r[lane][POSITION_W-1:GROUP_LOG2];
    end
  end

  assign o_idle    = (state_r == ST_IDLE);
  assign o_claim   = claim;
  assign o_wr_en   = wr_en_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;

  // Assertions
`ifndef SYNTHESIS
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) i_load |-> o_idle)
  else $error("rsl_uci_walk: code loaded while busy");

  a_e_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      i_load |-> (i_e != '0) && (i_e <= UCI_E_W'(UCI_E_MAX)))
  else $error("rsl_uci_walk: E out of range");

  a_size_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      state_r == ST_SETUP |->
      (UCI_E_W'(int'(size_value) * (int'(size_value) + 1) / 2) >= e_r) &&
      (UCI_E_W'((int'(size_value) - 1) * int'(size_value) / 2) < e_r))
  else $error("rsl_uci_walk: triangle size %0d does not fit E %0d", size_value, e_r);

  a_lanes_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      state_r == ST_WALK |-> lane_valid[0] && ((lane_valid & (lane_valid + 1'b1)) == '0))
  else $error("rsl_uci_walk: valid lanes are not a prefix");

  a_word_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      o_done |-> {1'b0, o_wr_addr[HALF_WORD_W-1:0]} == (HALF_WORD_W + 1)'((e_r - 1'b1) >> FILL_W))
  else $error("rsl_uci_walk: last word %0d for E %0d", o_wr_addr[HALF_WORD_W-1:0], e_r);

  a_last_single_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      c_valid_r && c_last_r |-> (c_count_r == COUNT_W'(1)))
  else $error("rsl_uci_walk: walk ends on %0d cells", c_count_r);

  a_write_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      o_wr_en |-> (state_r == ST_DRAIN) || (state_r == ST_WALK))
  else $error("rsl_uci_walk: buffer write outside a walk");
`endif

endmodule
