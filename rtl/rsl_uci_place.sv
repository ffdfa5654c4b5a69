// Placement of the CRC-attached block c on u, 32 positions a cycle
//
// The c register collects the payload beats and the CRC, and during the walk
// it shifts right by each word's information count, so its low bits always
// hold the next bits to place. A word goes through three stages: select its
// frozen and parity-check flags, count the information positions ahead of each
// lane, and place. Parity-check lanes take the running parity of their class
// mod 5, which we keep in five registers relative to the word's first index.
module rsl_uci_place
  import rsl_pkg::*;
#(
    parameter int N_MAX_LOG2 = 10,
    parameter int BEAT_W     = 128,
    parameter int CRC_MAX_W  = 11
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cancel,

    // Block c
    input logic                                      i_c_clear,
    input logic                                      i_beat_valid,
    input logic [$clog2((1<<N_MAX_LOG2)/BEAT_W)-1:0] i_beat_index,
    input logic [                        BEAT_W-1:0] i_beat_data,
    input logic                                      i_crc_valid,
    input logic [                     CRC_MAX_W-1:0] i_crc,
    input logic [                    N_MAX_LOG2-1:0] i_a,

    // Walk over u
    input  logic                       i_start,
    input  logic [        N_LOG_W-1:0] i_n_log2,
    input  logic [     N_MAX_LOG2-1:0] i_k,
    input  logic [(1<<N_MAX_LOG2)-1:0] i_frozen,
    input  logic [(1<<N_MAX_LOG2)-1:0] i_parity,
    output logic                       o_done,
    output logic [(1<<N_MAX_LOG2)-1:0] o_u
);

  localparam int N_CODE_MAX = 1 << N_MAX_LOG2;
  localparam int WORD_W = 32;
  localparam int WORD_LOG2 = $clog2(WORD_W);
  localparam int WORDS = N_CODE_MAX / WORD_W;
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int LANE_COUNT_W = $clog2(WORD_W + 1);
  localparam int CLASSES = 5;
  localparam int CLASS_ROTATE = WORD_W % CLASSES;

  logic [  N_CODE_MAX-1:0] c_r;
  logic [  N_CODE_MAX-1:0] crc_placed;
  logic [  N_CODE_MAX-1:0] u_r;

  // Word walk
  logic                    walk_active_r;
  logic [WORD_INDEX_W-1:0] walk_word_r;
  logic [WORD_INDEX_W-1:0] walk_last_r;

  // Select stage
  logic                    select_valid_r;
  logic                    select_last_r;
  logic [WORD_INDEX_W-1:0] select_word_r;
  logic [      WORD_W-1:0] select_info_r;
  logic [      WORD_W-1:0] select_parity_r;

  // Count stage
  logic                    count_valid_r;
  logic                    count_last_r;
  logic [WORD_INDEX_W-1:0] count_word_r;
  logic [      WORD_W-1:0] count_info_r;
  logic [      WORD_W-1:0] count_parity_r;
  logic [   WORD_LOG2-1:0] ahead_r          [WORD_W];
  logic [   WORD_LOG2-1:0] ahead_nxt        [WORD_W];
  logic [LANE_COUNT_W-1:0] total_r;
  logic [LANE_COUNT_W-1:0] total_nxt;

  // Place stage
  logic [     CLASSES-1:0] class_parity_r;
  logic [     CLASSES-1:0] class_parity_nxt;
  logic [      WORD_W-1:0] c_window;
  logic [      WORD_W-1:0] u_word;

  // Block c
  assign crc_placed = N_CODE_MAX'(i_crc) << i_a;

  always_ff @(posedge i_clk) begin
    if (i_c_clear) begin
      c_r <= '0;
    end else if (i_beat_valid) begin
      c_r[i_beat_index*BEAT_W+:BEAT_W] <= i_beat_data;
    end else if (i_crc_valid) begin
      c_r <= c_r | crc_placed;
    end else if (count_valid_r) begin
      c_r <= c_r >> total_r;
    end
  end

  // Word walk and select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      walk_active_r  <= 1'b0;
      select_valid_r <= 1'b0;
      count_valid_r  <= 1'b0;
    end else begin
      if (i_start) begin
        walk_active_r <= 1'b1;
      end else if (walk_active_r && walk_word_r == walk_last_r) begin
        walk_active_r <= 1'b0;
      end
      select_valid_r <= walk_active_r;
      count_valid_r  <= select_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      walk_word_r <= '0;
      walk_last_r <= {WORD_INDEX_W{1'b1}} >> (N_LOG_W'(N_MAX_LOG2) - i_n_log2);
    end else if (walk_active_r) begin
      walk_word_r <= walk_word_r + 1'b1;
    end
    select_last_r <= (walk_word_r == walk_last_r);
    select_word_r <= walk_word_r;
    select_info_r <= ~i_frozen[walk_word_r*WORD_W+:WORD_W] & ~i_parity[walk_word_r*WORD_W+:WORD_W];
    select_parity_r <= i_parity[walk_word_r*WORD_W+:WORD_W];
  end

  // Information positions ahead of each lane, by a prefix tree
  always_comb begin
    logic [LANE_COUNT_W-1:0] running[WORD_W];
    for (int lane = 0; lane < WORD_W; lane++) begin
      running[lane] = LANE_COUNT_W'(select_info_r[lane]);
    end
    for (int level = 0; level < WORD_LOG2; level++) begin
      for (int lane = 0; lane < WORD_W; lane++) begin
        if (((lane >> level) & 1) == 1) begin
          running[lane] = running[lane] + running[((lane>>level)<<level)-1];
        end
      end
    end
    ahead_nxt[0] = '0;
    for (int lane = 1; lane < WORD_W; lane++) begin
      ahead_nxt[lane] = WORD_LOG2'(running[lane-1]);
    end
    total_nxt = running[WORD_W-1];
  end

  always_ff @(posedge i_clk) begin
    count_last_r   <= select_last_r;
    count_word_r   <= select_word_r;
    count_info_r   <= select_info_r;
    count_parity_r <= select_parity_r;
    ahead_r        <= ahead_nxt;
    total_r        <= total_nxt;
  end

  // Place one word
  assign c_window = c_r[WORD_W-1:0];

  always_comb begin
    logic [ WORD_W-1:0] info_bit;
    logic [CLASSES-1:0] class_running;
    for (int lane = 0; lane < WORD_W; lane++) begin
      info_bit[lane] = count_info_r[lane] && c_window[ahead_r[lane]];
    end
    class_running = class_parity_r;
    for (int lane = 0; lane < WORD_W; lane++) begin
      u_word[lane] = info_bit[lane] || (count_parity_r[lane] && class_running[lane%CLASSES]);
      class_running[lane%CLASSES] = class_running[lane%CLASSES] ^ info_bit[lane];
    end
    for (int slot = 0; slot < CLASSES; slot++) begin
      class_parity_nxt[slot] = class_running[(slot+CLASS_ROTATE)%CLASSES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      u_r            <= '0;
      class_parity_r <= '0;
    end else if (count_valid_r) begin
      u_r[count_word_r*WORD_W+:WORD_W] <= u_word;
      class_parity_r <= class_parity_nxt;
    end
  end

  assign o_done = count_valid_r && count_last_r;
  assign o_u    = u_r;

  // Assertions
`ifndef SYNTHESIS
  logic [N_MAX_LOG2:0] placed_r;

  always_ff @(posedge i_clk) begin
    if (i_start) placed_r <= '0;
    else if (count_valid_r) placed_r <= placed_r + (N_MAX_LOG2 + 1)'(total_r);
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_cancel)
      i_start |-> !walk_active_r && !select_valid_r && !count_valid_r)
  else $error("rsl_uci_place: walk started while busy");

  a_c_quiet_during_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_cancel)
      (walk_active_r || select_valid_r || count_valid_r) |->
      !(i_c_clear || i_beat_valid || i_crc_valid))
  else $error("rsl_uci_place: block c written during the walk");

  a_all_of_c_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_cancel)
      o_done |-> placed_r + (N_MAX_LOG2 + 1)'(total_r) == (N_MAX_LOG2 + 1)'(i_k))
  else
    $error(
        "rsl_uci_place: placed %0d bits of c, expected %0d",
        placed_r + (N_MAX_LOG2 + 1)'(total_r),
        i_k
    );
`endif

endmodule
