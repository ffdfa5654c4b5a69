// Frozen and parity-check positions of one polar code
//
// A build works out N and the bit selection mode from K and E, scatters the
// punctured or shortened positions through the sub-block pattern into a
// pre-frozen mask, and then walks the reliability sequence from its most
// reliable end, 16 entries a cycle, keeping the first K + n_PC usable
// positions. With parity-check bits, the least reliable of those kept carry
// them, and one more may go to the lightest row among the K most reliable.
module rsl_code_frozen
  import rsl_pkg::*;
#(
    parameter int N_MAX_LOG2 = LOG_N_MAX,
    parameter int K_WIDTH    = K_W,
    parameter int E_WIDTH    = E_W,
    parameter int PC_BITS    = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_cancel,
    input  logic                       i_start,
    input  logic [        K_WIDTH-1:0] i_k,
    input  logic [        E_WIDTH-1:0] i_e,
    input  logic                       i_parity,
    input  logic                       i_parity_weight,
    output logic                       o_busy,
    output logic                       o_done,
    output logic [        N_LOG_W-1:0] o_n_log2,
    output logic                       o_error,
    output logic [(1<<N_MAX_LOG2)-1:0] o_frozen,
    output logic [(1<<N_MAX_LOG2)-1:0] o_parity
);

  import rsl_polar_pkg::RELIABILITY;

  localparam int N_CODE_MAX = 1 << N_MAX_LOG2;
  localparam int SIZE_W = N_MAX_LOG2 + 1;
  localparam int LANES = 16;
  localparam int COUNT_W = K_WIDTH + 1;
  localparam int LANE_COUNT_W = $clog2(LANES + 1);
  localparam int WEIGHT_W = $clog2(N_MAX_LOG2 + 1);

  localparam int RELIABILITY_LEN = 1024;
  localparam int POSITION_W = $clog2(RELIABILITY_LEN);
  localparam int SCAN_GROUPS = RELIABILITY_LEN / LANES;
  localparam int SCAN_GROUP_W = $clog2(SCAN_GROUPS);
  localparam int LOG2_W = $clog2(((E_WIDTH > K_WIDTH) ? E_WIDTH : K_WIDTH) + 5);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SIZE,
    ST_CLAMP,
    ST_LIMIT,
    ST_MASK,
    ST_PERMUTE,
    ST_SCAN,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  state_e                          state_r;
  state_e                          state_nxt;
  logic         [     K_WIDTH-1:0] k_r;
  logic         [     E_WIDTH-1:0] e_r;
  logic                            parity_on_r;
  logic                            weight_on_r;

  // Code size and selection limits
  logic         [      LOG2_W-1:0] e_log2_r;
  logic         [      LOG2_W-1:0] e_log2_nxt;
  logic         [      LOG2_W-1:0] rate_log2_r;
  logic         [      LOG2_W-1:0] rate_log2_nxt;
  logic                            e_small_r;
  logic                            e_small_nxt;
  logic         [     N_LOG_W-1:0] n_log2_r;
  logic         [     N_LOG_W-1:0] n_log2_nxt;
  logic         [      SIZE_W-1:0] n_size_r;
  logic         [      SIZE_W-1:0] n_size_nxt;
  select_mode_e                    mode_r;
  select_mode_e                    mode_nxt;
  logic         [      SIZE_W-1:0] punctured_r;
  logic         [      SIZE_W-1:0] punctured_nxt;
  logic         [      SIZE_W-1:0] low_limit_r;
  logic         [      SIZE_W-1:0] low_limit_nxt;
  logic         [  N_CODE_MAX-1:0] selected_mask_r;
  logic         [  N_CODE_MAX-1:0] selected_mask_nxt;
  logic         [  N_CODE_MAX-1:0] low_mask_r;
  logic         [  N_CODE_MAX-1:0] low_mask_nxt;
  logic         [  N_CODE_MAX-1:0] scattered_mask;

  // Reliability walk
  logic         [SCAN_GROUP_W-1:0] scan_group_r;
  logic         [SCAN_GROUP_W-1:0] scan_group_nxt;
  logic                            fetch_valid_r;
  logic         [  POSITION_W-1:0] fetch_position_r  [LANES];
  logic         [  POSITION_W-1:0] fetch_position_nxt[LANES];
  logic                            check_valid_r;
  logic         [  N_MAX_LOG2-1:0] check_position_r  [LANES];
  logic         [  N_MAX_LOG2-1:0] check_position_nxt[LANES];
  logic         [       LANES-1:0] check_usable_r;
  logic         [       LANES-1:0] check_usable_nxt;
  logic                            count_valid_r;
  logic         [       LANES-1:0] count_usable_r;
  logic         [  N_MAX_LOG2-1:0] count_position_r  [LANES];
  logic         [LANE_COUNT_W-1:0] ahead_r           [LANES];
  logic         [LANE_COUNT_W-1:0] ahead_nxt         [LANES];
  logic         [LANE_COUNT_W-1:0] total_r;
  logic         [LANE_COUNT_W-1:0] total_nxt;
  logic                            rank_valid_r;
  logic         [  N_MAX_LOG2-1:0] rank_position_r   [LANES];
  logic         [       LANES-1:0] reject_r;
  logic         [       LANES-1:0] reject_nxt;
  logic         [       LANES-1:0] parity_lane_r;
  logic         [       LANES-1:0] parity_lane_nxt;
  logic         [       LANES-1:0] weight_lane_r;
  logic         [       LANES-1:0] weight_lane_nxt;
  logic         [     COUNT_W-1:0] keep_room_r;
  logic         [     COUNT_W-1:0] keep_room_nxt;
  logic         [     COUNT_W-1:0] info_room_r;
  logic         [     COUNT_W-1:0] info_room_nxt;
  logic         [     COUNT_W-1:0] weight_room_r;
  logic         [     COUNT_W-1:0] weight_room_nxt;

  // Results
  logic         [  N_CODE_MAX-1:0] frozen_r;
  logic         [  N_CODE_MAX-1:0] frozen_nxt;
  logic         [  N_CODE_MAX-1:0] parity_r;
  logic         [  N_CODE_MAX-1:0] parity_nxt;
  logic         [    WEIGHT_W-1:0] row_weight_r      [LANES];
  logic                            group_valid;
  logic         [    WEIGHT_W-1:0] group_weight;
  logic         [  N_MAX_LOG2-1:0] group_position;
  logic         [    WEIGHT_W-1:0] best_weight_r;
  logic         [    WEIGHT_W-1:0] best_weight_nxt;
  logic         [  N_MAX_LOG2-1:0] best_position_r;
  logic         [  N_MAX_LOG2-1:0] best_position_nxt;
  logic                            best_valid_r;
  logic                            best_valid_nxt;
  logic                            error_r;
  logic                            error_nxt;
  logic                            done_r;

  // Control
  always_comb begin
    state_nxt = state_r;
    scan_group_nxt = scan_group_r;
    unique case (state_r)
      ST_IDLE:   if (i_start) state_nxt = ST_SIZE;
      ST_SIZE:   state_nxt = ST_CLAMP;
      ST_CLAMP:  state_nxt = ST_LIMIT;
      ST_LIMIT:  state_nxt = ST_MASK;
      ST_MASK:   state_nxt = ST_PERMUTE;
      ST_PERMUTE: begin
        scan_group_nxt = '0;
        state_nxt      = ST_SCAN;
      end
      ST_SCAN: begin
        scan_group_nxt = scan_group_r + 1'b1;
        if (scan_group_r == SCAN_GROUP_W'(SCAN_GROUPS - 1)) state_nxt = ST_DRAIN;
      end
      ST_DRAIN: begin
        if (!fetch_valid_r && !check_valid_r && !count_valid_r && !rank_valid_r) begin
          state_nxt = ST_FINISH;
        end
      end
      ST_FINISH: state_nxt = ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
    if (i_cancel) state_nxt = ST_IDLE;
  end

  // Mother code size of TS 38.212 section 5.3.1, in two steps for timing
  always_comb begin
    int e_value;
    int k_value;
    e_value = int'(e_r);
    k_value = int'(k_r);
    e_log2_nxt = '0;
    for (int i = 0; i < E_WIDTH + 1; i++) begin
      if ((1 << i) < e_value) e_log2_nxt = LOG2_W'(i + 1);
    end
    e_small_nxt = (e_log2_nxt != '0) &&
                  (8 * e_value <= 9 * (1 << (int'(e_log2_nxt) - 1))) && (16 * k_value < 9 * e_value);
    rate_log2_nxt = '0;
    for (int i = 0; i < K_WIDTH + 4; i++) begin
      if ((1 << i) < 8 * k_value) rate_log2_nxt = LOG2_W'(i + 1);
    end
  end

  always_comb begin
    logic [LOG2_W-1:0] n_value;
    n_value = e_small_r ? e_log2_r - 1'b1 : e_log2_r;
    if (rate_log2_r < n_value) n_value = rate_log2_r;
    if (n_value > LOG2_W'(N_MAX_LOG2)) n_value = LOG2_W'(N_MAX_LOG2);
    if (n_value < LOG2_W'(LOG_N_MIN)) n_value = LOG2_W'(LOG_N_MIN);
    n_log2_nxt = (state_r == ST_CLAMP) ? N_LOG_W'(n_value) : n_log2_r;
    // N is kept in a register beside its log, so the limit arithmetic of the
    // next step starts from a flop instead of a shift
    n_size_nxt = (state_r == ST_CLAMP) ? SIZE_W'(1) << n_value : n_size_r;
  end

  // Selection mode and pre-frozen limits
  always_comb begin
    int n_value;
    int e_value;
    int k_value;
    n_value = int'(n_size_r);
    e_value = int'(e_r);
    k_value = int'(k_r);
    mode_nxt = mode_r;
    punctured_nxt = punctured_r;
    low_limit_nxt = low_limit_r;
    if (state_r == ST_LIMIT) begin
      if (e_value >= n_value) mode_nxt = SELECT_REPEAT;
      else if (16 * k_value <= 7 * e_value) mode_nxt = SELECT_PUNCTURE;
      else mode_nxt = SELECT_SHORTEN;
      punctured_nxt = SIZE_W'(n_value - e_value);
      if (4 * e_value >= 3 * n_value) begin
        low_limit_nxt = SIZE_W'((3 * n_value - 2 * e_value + 3) >>> 2);
      end else begin
        low_limit_nxt = SIZE_W'((9 * n_value - 4 * e_value + 15) >>> 4);
      end
    end
  end

  always_comb begin
    selected_mask_nxt = selected_mask_r;
    low_mask_nxt = low_mask_r;
    if (state_r == ST_MASK) begin
      for (int n = 0; n < N_CODE_MAX; n++) begin
        selected_mask_nxt[n] = ((mode_r == SELECT_PUNCTURE) && (SIZE_W'(n) < punctured_r)) ||
            ((mode_r == SELECT_SHORTEN) && (E_WIDTH'(n) >= e_r) && (SIZE_W'(n) < n_size_r));
        low_mask_nxt[n] = (SIZE_W'(n) >= n_size_r) ||
            ((mode_r == SELECT_PUNCTURE) && (SIZE_W'(n) < low_limit_r));
      end
    end
  end

  rsl_code_scatter #(
      .N_MAX_LOG2(N_MAX_LOG2)
  ) u_scatter (
      .i_n_log2(n_log2_r),
      .i_mask  (selected_mask_r),
      .o_mask  (scattered_mask)
  );

  // Reliability walk, fetch
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fetch_position_nxt[lane] = RELIABILITY[RELIABILITY_LEN-1-(int'(scan_group_r)*LANES+lane)];
    end
  end

  // Reliability walk, usable check against the pre-frozen mask
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      check_position_nxt[lane] = fetch_position_r[lane][N_MAX_LOG2-1:0];
      check_usable_nxt[lane] = (SIZE_W'(fetch_position_r[lane]) < n_size_r) &&
          !frozen_r[fetch_position_r[lane][N_MAX_LOG2-1:0]];
    end
  end

  // Reliability walk, count of usable positions ahead of each lane
  always_comb begin
    logic [LANE_COUNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      ahead_nxt[lane] = count;
      if (check_usable_r[lane]) count = count + 1'b1;
    end
    total_nxt = LANE_COUNT_W'($countones(check_usable_r));
  end

  // Reliability walk, rank of each usable position. The ranks still open for
  // kept, information and lightest-row positions count down from K and
  // K + n_PC, so each lane compares a short group count only.
  always_comb begin
    logic [COUNT_W-1:0] taken;
    reject_nxt = '0;
    parity_lane_nxt = '0;
    weight_lane_nxt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (count_usable_r[lane]) begin
        reject_nxt[lane] = (COUNT_W'(ahead_r[lane]) >= keep_room_r);
        parity_lane_nxt[lane] = (COUNT_W'(ahead_r[lane]) >= info_room_r) &&
            (COUNT_W'(ahead_r[lane]) < keep_room_r);
        weight_lane_nxt[lane] = parity_on_r && weight_on_r &&
            (COUNT_W'(ahead_r[lane]) < weight_room_r);
      end
    end
    taken = (COUNT_W'(total_r) < keep_room_r) ? COUNT_W'(total_r) : keep_room_r;
    keep_room_nxt = keep_room_r;
    info_room_nxt = info_room_r;
    weight_room_nxt = weight_room_r;
    if (count_valid_r) begin
      keep_room_nxt   = keep_room_r - taken;
      info_room_nxt   = (info_room_r > taken) ? info_room_r - taken : '0;
      weight_room_nxt = (weight_room_r > taken) ? weight_room_r - taken : '0;
    end
    if (state_r == ST_PERMUTE) begin
      keep_room_nxt   = COUNT_W'(k_r) + (parity_on_r ? COUNT_W'(PC_BITS) : '0);
      info_room_nxt   = parity_on_r ? COUNT_W'(k_r) + COUNT_W'(weight_on_r) : keep_room_nxt;
      weight_room_nxt = COUNT_W'(k_r);
    end
  end

  // Lightest row of a group, by a tree in which the left (more reliable) lane wins a tie
  always_comb begin
    logic [LANES-1:0] valid_level;
    logic [WEIGHT_W-1:0] weight_level[LANES];
    logic [N_MAX_LOG2-1:0] position_level[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      valid_level[lane] = weight_lane_r[lane];
      weight_level[lane] = row_weight_r[lane];
      position_level[lane] = rank_position_r[lane];
    end
    for (int width = LANES / 2; width >= 1; width = width / 2) begin
      for (int node = 0; node < width; node++) begin
        if (!valid_level[2*node] ||
            (valid_level[2*node+1] && weight_level[2*node+1] < weight_level[2*node])) begin
          valid_level[node] = valid_level[2*node+1];
          weight_level[node] = weight_level[2*node+1];
          position_level[node] = position_level[2*node+1];
        end else begin
          valid_level[node] = valid_level[2*node];
          weight_level[node] = weight_level[2*node];
          position_level[node] = position_level[2*node];
        end
      end
    end
    group_valid = valid_level[0];
    group_weight = weight_level[0];
    group_position = position_level[0];
  end

  // Results: reject the excess, mark parity checks, and track the lightest row
  always_comb begin
    frozen_nxt = frozen_r;
    parity_nxt = parity_r;
    best_weight_nxt = best_weight_r;
    best_position_nxt = best_position_r;
    best_valid_nxt = best_valid_r;
    error_nxt = error_r;

    if (state_r == ST_PERMUTE) begin
      frozen_nxt = scattered_mask | low_mask_r;
      parity_nxt = '0;
      best_valid_nxt = 1'b0;
      error_nxt = 1'b0;
    end

    if (rank_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (reject_r[lane]) frozen_nxt[rank_position_r[lane]] = 1'b1;
        if (parity_lane_r[lane]) parity_nxt[rank_position_r[lane]] = 1'b1;
      end

      // The group's lightest lane only replaces the best so far when strictly
      // lighter, because earlier groups are more reliable
      if (group_valid && (!best_valid_r || group_weight < best_weight_r)) begin
        best_valid_nxt = 1'b1;
        best_weight_nxt = group_weight;
        best_position_nxt = group_position;
      end
    end

    if (state_r == ST_FINISH) begin
      error_nxt = (keep_room_r != '0);
      if (best_valid_r) parity_nxt[best_position_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      fetch_valid_r <= 1'b0;
      check_valid_r <= 1'b0;
      count_valid_r <= 1'b0;
      rank_valid_r  <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      fetch_valid_r <= (state_r == ST_SCAN) && !i_cancel;
      check_valid_r <= fetch_valid_r && !i_cancel;
      count_valid_r <= check_valid_r && !i_cancel;
      rank_valid_r  <= count_valid_r && !i_cancel;
      done_r        <= (state_r == ST_FINISH) && !i_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      k_r         <= i_k;
      e_r         <= i_e;
      parity_on_r <= i_parity && (PC_BITS > 0);
      weight_on_r <= i_parity_weight && (PC_BITS > 0);
    end
    e_log2_r         <= e_log2_nxt;
    rate_log2_r      <= rate_log2_nxt;
    e_small_r        <= e_small_nxt;
    n_log2_r         <= n_log2_nxt;
    n_size_r         <= n_size_nxt;
    mode_r           <= mode_nxt;
    punctured_r      <= punctured_nxt;
    low_limit_r      <= low_limit_nxt;
    selected_mask_r  <= selected_mask_nxt;
    low_mask_r       <= low_mask_nxt;
    scan_group_r     <= scan_group_nxt;
    fetch_position_r <= fetch_position_nxt;
    check_position_r <= check_position_nxt;
    check_usable_r   <= check_usable_nxt;
    count_usable_r   <= check_usable_r;
    count_position_r <= check_position_r;
    ahead_r          <= ahead_nxt;
    total_r          <= total_nxt;
    rank_position_r  <= count_position_r;
    reject_r         <= reject_nxt;
    parity_lane_r    <= parity_lane_nxt;
    weight_lane_r    <= weight_lane_nxt;
    for (int lane = 0; lane < LANES; lane++) begin
      row_weight_r[lane] <= WEIGHT_W'($countones(count_position_r[lane]));
    end
    keep_room_r   <= keep_room_nxt;
    info_room_r   <= info_room_nxt;
    weight_room_r <= weight_room_nxt;
    frozen_r      <= frozen_nxt;
    parity_r      <= parity_nxt;
    error_r       <= error_nxt;
  end

  // The lightest row is reset because a build without parity checks never
  // loads it, and its compare and parity write still read it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_weight_r   <= '0;
      best_position_r <= '0;
      best_valid_r    <= 1'b0;
    end else begin
      best_weight_r   <= best_weight_nxt;
      best_position_r <= best_position_nxt;
      best_valid_r    <= best_valid_nxt;
    end
  end

  assign o_busy   = (state_r != ST_IDLE);
  assign o_done   = done_r;
  assign o_n_log2 = n_log2_r;
  assign o_error  = error_r;
  assign o_frozen = frozen_r;
  assign o_parity = parity_r;

  // Checks
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_cancel) i_start |-> (state_r == ST_IDLE);
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("code build started while busy");

  if (PC_BITS == 0) begin : g_no_parity
    property p_parity_only_small;
      @(posedge i_clk) disable iff (!i_rst_n || i_cancel) i_start |-> !i_parity;
    endproperty
    a_parity_only_small :
    assert property (p_parity_only_small)
    else $error("parity-check bits requested from a build without them");
  end

endmodule
