// Rate recovery into the mother-code buffers
//
// A job header takes the lowest free buffer, records its tag there and starts
// the constructor on the same entry. We then work out N and the selection
// mode, set the whole buffer to 0 with +127 in the shortened positions in one
// cycle, and stream the LLR beats through three stages: a rotation of the
// lanes by their y position, the sub-block map to d, and a saturating
// accumulate into the buffer.
// Accumulating everywhere covers all three modes, because puncturing and
// shortening write each position once onto a 0. A PBCH history candidate
// holds the job control after its fill until the history pass has combined
// its buffer row by row, and only then is the buffer marked full.
module rsl_rate_recover
  import rsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_job_valid,
    output logic o_job_ready,
    input dec_job_t i_job,
    input logic i_llr_valid,
    output logic o_llr_ready,
    input logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0] i_llr,
    input logic i_llr_last,
    output logic o_construct_start,
    output logic [$clog2(MOTHER_BUFFERS)-1:0] o_construct_entry,
    output dec_job_t o_construct_job,
    output logic [MOTHER_BUFFERS-1:0][N_MAX-1:0][LLR_W-1:0] o_mother_llr,
    output logic [MOTHER_BUFFERS-1:0] o_buffer_full,
    output dec_job_t [MOTHER_BUFFERS-1:0] o_buffer_job,
    output logic [$clog2(MOTHER_BUFFERS)-1:0] o_buffer_older,
    input logic [MOTHER_BUFFERS-1:0] i_release,
    input logic i_abort_valid,
    input logic i_abort_slot_ctx,
    output logic [HIST_ENTRIES-1:0] o_hist_valid,
    output logic o_hist_report_valid,
    output dec_tag_t o_hist_report_tag,
    output hist_report_t o_hist_report
);

  import rsl_polar_pkg::SUBBLOCK_PATTERN;

  localparam int BUFFER_W = $clog2(MOTHER_BUFFERS);
  localparam int LANES = GATHER_LLRS;
  localparam int POSITION_W = LOG_N_MAX;
  localparam int SIZE_W = LOG_N_MAX + 1;
  localparam int PATTERN_LOG2 = 5;
  localparam int LANE_W = $clog2(LANES);
  localparam logic signed [LLR_W-1:0] LLR_POS_MAX = LLR_W'(LLR_MAX);
  localparam logic signed [LLR_W-1:0] LLR_NEG_MAX = -LLR_W'(LLR_MAX);
  localparam int ROW_LLRS = 32;
  localparam int ROWS = N_MAX / ROW_LLRS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int ROW_LANE_W = $clog2(ROW_LLRS);

  typedef logic signed [ROW_LLRS-1:0][LLR_W-1:0] row_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SIZE,
    ST_MODE,
    ST_INIT,
    ST_FILL,
    ST_PASS
  } state_e;

  state_e                            state_r;
  state_e                            state_nxt;
  dec_job_t                          job_r;
  dec_job_t                          job_nxt;
  logic         [      BUFFER_W-1:0] buffer_r;
  logic         [      BUFFER_W-1:0] buffer_nxt;
  logic         [       N_LOG_W-1:0] n_log2_r;
  logic         [       N_LOG_W-1:0] n_log2_nxt;
  logic         [        SIZE_W-1:0] n_size;
  logic         [           K_W-1:0] k_value;
  select_mode_e                      mode_r;
  select_mode_e                      mode_nxt;
  logic         [         N_MAX-1:0] shortened_r;
  logic         [         N_MAX-1:0] shortened_nxt;
  logic         [         N_MAX-1:0] shortened_mask;
  logic         [    POSITION_W-1:0] base_r;
  logic         [    POSITION_W-1:0] base_nxt;
  logic         [           E_W-1:0] count_r;
  logic         [           E_W-1:0] count_nxt;

  // Buffer state
  logic         [MOTHER_BUFFERS-1:0] owned_r;
  logic         [MOTHER_BUFFERS-1:0] owned_nxt;
  logic         [MOTHER_BUFFERS-1:0] full_r;
  logic         [MOTHER_BUFFERS-1:0] full_nxt;
  logic         [MOTHER_BUFFERS-1:0] preceded_by_r       [MOTHER_BUFFERS];
  logic         [MOTHER_BUFFERS-1:0] preceded_by_nxt     [MOTHER_BUFFERS];
  logic         [      BUFFER_W-1:0] oldest_full;
  dec_job_t                          buffer_job_r        [MOTHER_BUFFERS];
  dec_job_t                          buffer_job_nxt      [MOTHER_BUFFERS];
  logic signed  [         LLR_W-1:0] mother_r            [MOTHER_BUFFERS] [N_MAX];
  logic signed  [         LLR_W-1:0] mother_nxt          [MOTHER_BUFFERS] [N_MAX];
  logic         [MOTHER_BUFFERS-1:0] abort_free;
  logic                              abort_fill;
  logic                              abort_beat;
  logic                              abort_write;
  logic         [      BUFFER_W-1:0] free_buffer;
  logic                              clear_r;
  logic         [MOTHER_BUFFERS-1:0] release_full;
  logic                              report_valid_r;
  logic                              construct_start_r;
  logic                              construct_start_nxt;

  // Beat pipeline: accepted beat, mapped addresses, accumulate
  logic                              job_take;
  logic                              beat_take;
  logic                              beat_valid_r;
  logic                              beat_valid_nxt;
  logic         [      BUFFER_W-1:0] beat_buffer_r;
  logic                              beat_last_r;
  logic         [       N_LOG_W-1:0] beat_n_log2_r;
  logic         [    POSITION_W-1:0] beat_base_r;
  logic         [         LANES-1:0] beat_slots_r;
  logic         [         LANES-1:0] beat_slots_nxt;
  logic         [     SUM_LLR_W-1:0] beat_llr_r          [         LANES];
  logic         [     SUM_LLR_W-1:0] beat_llr_nxt        [         LANES];
  logic                              map_valid_r;
  logic                              map_valid_nxt;
  logic         [      BUFFER_W-1:0] map_buffer_r;
  logic                              map_last_r;
  logic         [         LANES-1:0] map_slots_r;
  logic         [    POSITION_W-1:0] map_address_r       [         LANES];
  logic         [    POSITION_W-1:0] map_address_nxt     [         LANES];
  logic         [     SUM_LLR_W-1:0] map_llr_r           [         LANES];
  logic                              write_last;
  logic                              beat_history_r;
  logic                              map_history_r;

  // History pass
  logic                              history_job;
  logic                              pass_start;
  logic                              pass_done;
  logic                              pass_abort;
  logic                              fill_done;
  logic         [      BUFFER_W-1:0] fill_buffer;
  logic         [         ROW_W-1:0] own_row;
  row_t                              own_llr;
  logic                              row_valid;
  logic         [         ROW_W-1:0] row_index;
  row_t                              row_llr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              pass_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [POSITION_W-1:0] subblock_address(input logic [POSITION_W-1:0] position,
                                                             input logic [N_LOG_W-1:0] n_log2);
    logic [POSITION_W-1:0] address;
    address = position;
    for (int log2 = LOG_N_MIN; log2 <= LOG_N_MAX; log2++) begin
      if (n_log2 == N_LOG_W'(log2)) begin
        address = (POSITION_W'(SUBBLOCK_PATTERN[position[log2-1-:PATTERN_LOG2]]) <<
                   (log2 - PATTERN_LOG2)) |
                  (position & POSITION_W'((1 << (log2 - PATTERN_LOG2)) - 1));
      end
    end
    return address;
  endfunction

  // Slots that can reach each buffer entry under some N. Entry and position
  // agree modulo the sub-block size, so only the smallest codes need all 16.
  typedef logic [LANES-1:0] reach_t[N_MAX];

  function automatic reach_t slot_reach();
    reach_t reach;
    logic [LANES-1:0] slots;
    int block;
    for (int index = 0; index < N_MAX; index++) begin
      slots = '0;
      for (int log2 = LOG_N_MIN; log2 <= LOG_N_MAX; log2++) begin
        block = 1 << (log2 - PATTERN_LOG2);
        if (block > LANES) block = LANES;
        for (int slot = 0; slot < LANES; slot++) begin
          if (index < (1 << log2) && (slot % block) == (index % block)) slots[slot] = 1'b1;
        end
      end
      reach[index] = slots;
    end
    return reach;
  endfunction

  localparam reach_t SLOT_REACH = slot_reach();

  function automatic logic signed [LLR_W-1:0] saturate_add(input logic signed [LLR_W-1:0] value,
                                                           input logic signed [SUM_LLR_W-1:0] llr);
    logic signed [LLR_W:0] sum;
    sum = (LLR_W + 1)'(value) + (LLR_W + 1)'(llr);
    if (sum > (LLR_W + 1)'(LLR_MAX)) return LLR_POS_MAX;
    if (sum < -(LLR_W + 1)'(LLR_MAX)) return LLR_NEG_MAX;
    return LLR_W'(sum);
  endfunction

  assign n_size  = SIZE_W'(1) << n_log2_r;
  assign k_value = job_r.a + K_W'(CRC_W);

  // Lowest free buffer
  always_comb begin
    free_buffer = '0;
    for (int buffer = MOTHER_BUFFERS - 1; buffer >= 0; buffer--) begin
      if (!owned_r[buffer]) free_buffer = BUFFER_W'(buffer);
    end
  end

  // Clear, registered so that no port follows i_clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= i_clear;
    end
  end

  // Handshakes. Both readies come from registers. A header offered in a
  // cycle with any abort is void, and gather keeps it by the same rule. A
  // beat of an aborted fill or one offered in a clear is discarded, as
  // gather drops its job in that cycle.
  assign o_job_ready = (state_r == ST_IDLE) && !(&owned_r) && !clear_r;
  assign o_llr_ready = state_r == ST_FILL;
  assign job_take = i_job_valid && o_job_ready && !i_abort_valid;
  assign beat_take = i_llr_valid && o_llr_ready && !clear_r && !abort_fill;

  always_comb begin
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
      abort_free[buffer] = i_abort_valid && owned_r[buffer] &&
          (buffer_job_r[buffer].tag.slot_ctx == i_abort_slot_ctx);
    end
  end

  // Buffer indices select through masks, because a two-bit index can name a
  // fourth buffer that does not exist, and a read there is undefined
  function automatic logic [MOTHER_BUFFERS-1:0] buffer_mask(input logic [BUFFER_W-1:0] buffer);
    return MOTHER_BUFFERS'(1) << buffer;
  endfunction

  // Releases count for full buffers only. A release may come a cycle after
  // an abort or a clear has freed its buffer, and by then the next header
  // can own that buffer again.
  assign release_full = i_release & full_r;

  assign abort_fill  = |(abort_free & buffer_mask(buffer_r));
  assign abort_beat  = |(abort_free & buffer_mask(beat_buffer_r));
  assign abort_write = |(abort_free & buffer_mask(map_buffer_r));

  // Job control
  always_comb begin
    state_nxt = state_r;
    job_nxt = job_r;
    buffer_nxt = buffer_r;
    n_log2_nxt = n_log2_r;
    mode_nxt = mode_r;
    shortened_nxt = shortened_r;
    base_nxt = base_r;
    count_nxt = count_r;
    construct_start_nxt = job_take;

    unique case (state_r)
      ST_IDLE: begin
        if (job_take) begin
          job_nxt = i_job;
          buffer_nxt = free_buffer;
          state_nxt = ST_SIZE;
        end
      end
      ST_SIZE: begin
        n_log2_nxt = mother_code_log2(k_value, job_r.e);
        state_nxt  = ST_MODE;
      end
      ST_MODE: begin
        mode_nxt  = select_mode(n_log2_r, UCI_A_W'(k_value), UCI_E_W'(job_r.e));
        base_nxt  = (mode_nxt == SELECT_PUNCTURE) ? POSITION_W'(n_size - SIZE_W'(job_r.e)) : '0;
        count_nxt = '0;
        for (int n = 0; n < N_MAX; n++) begin
          shortened_nxt[n] = (mode_nxt == SELECT_SHORTEN) && (E_W'(n) >= job_r.e) &&
              (SIZE_W'(n) < n_size);
        end
        state_nxt = ST_INIT;
      end
      ST_INIT: state_nxt = ST_FILL;
      ST_FILL: begin
        if (beat_take) begin
          count_nxt = count_r + E_W'(LANES);
          base_nxt  = base_r + POSITION_W'(LANES);
          if (mode_r == SELECT_REPEAT && SIZE_W'(base_r) + SIZE_W'(LANES) == n_size) base_nxt = '0;
          if (i_llr_last) state_nxt = history_job ? ST_PASS : ST_IDLE;
        end
      end
      ST_PASS: begin
        if (pass_done) state_nxt = ST_IDLE;
      end
      default: ;
    endcase

    if (state_r != ST_IDLE && abort_fill) state_nxt = ST_IDLE;
    if (clear_r) begin
      state_nxt = ST_IDLE;
      construct_start_nxt = 1'b0;
    end
  end

  rsl_code_scatter #(
      .N_MAX_LOG2(LOG_N_MAX)
  ) u_scatter (
      .i_n_log2(n_log2_r),
      .i_mask  (shortened_r),
      .o_mask  (shortened_mask)
  );

  // Beat stage. Slot s takes the lane whose y position is s modulo 16, so a
  // buffer entry can only be reached from the few slots that agree with it
  // modulo the sub-block size.
  always_comb begin
    logic [LANE_W-1:0] lane;
    beat_valid_nxt = beat_take;
    for (int slot = 0; slot < LANES; slot++) begin
      lane = LANE_W'(slot) - base_r[LANE_W-1:0];
      beat_slots_nxt[slot] = (count_r + E_W'(lane)) < job_r.e;
      beat_llr_nxt[slot] = i_llr[lane];
    end
  end

  // Map stage: y position to mother-code index
  always_comb begin
    logic [POSITION_W-1:0] position;
    map_valid_nxt = beat_valid_r && !abort_beat && !clear_r;
    for (int slot = 0; slot < LANES; slot++) begin
      position = {beat_base_r[POSITION_W-1:LANE_W], LANE_W'(slot)};
      if (LANE_W'(slot) < beat_base_r[LANE_W-1:0]) position = position + POSITION_W'(LANES);
      map_address_nxt[slot] = subblock_address(position, beat_n_log2_r);
    end
  end

  // Buffers: initialise, accumulate, release and abort
  assign write_last  = map_valid_r && map_last_r && !abort_write && !clear_r;
  assign history_job = job_r.hist.keep || (job_r.hist.combine_mask != '0);
  assign pass_start  = write_last && map_history_r;
  assign pass_abort  = (state_r == ST_PASS) && abort_fill;
  assign fill_done   = (write_last && !map_history_r) || pass_done;
  assign fill_buffer = pass_done ? buffer_r : map_buffer_r;

  // Own row of the buffer in its pass
  always_comb begin
    own_llr = '0;
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
      if (BUFFER_W'(buffer) == buffer_r) begin
        for (int lane = 0; lane < ROW_LLRS; lane++) begin
          own_llr[lane] = mother_r[buffer][{own_row, ROW_LANE_W'(lane)}];
        end
      end
    end
  end

  rsl_rate_history #(
      .ROW_LLRS(ROW_LLRS)
  ) u_history (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear_r),
      .i_start     (pass_start),
      .i_request   (job_r.hist),
      .i_tag       (job_r.tag),
      .i_abort     (pass_abort),
      .o_own_row   (own_row),
      .i_own_llr   (own_llr),
      .o_row_valid (row_valid),
      .o_row       (row_index),
      .o_row_llr   (row_llr),
      .o_busy      (pass_busy),
      .o_done      (pass_done),
      .o_valid     (o_hist_valid),
      .o_report_tag(o_hist_report_tag),
      .o_report    (o_hist_report)
  );

  // The report leaves a cycle after the pass ends, together with the full
  // flag, because the end of a pass depends on this cycle's abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
    end else begin
      report_valid_r <= pass_done;
    end
  end

  assign o_hist_report_valid = report_valid_r;

  always_comb begin
    logic                        hit;
    logic signed [SUM_LLR_W-1:0] llr;
    logic signed [    LLR_W-1:0] current;
    hit = 1'b0;
    llr = '0;
    current = '0;
    mother_nxt = mother_r;
    owned_nxt = owned_r;
    full_nxt = full_r;
    preceded_by_nxt = preceded_by_r;
    buffer_job_nxt = buffer_job_r;

    if (job_take) begin
      owned_nxt[free_buffer] = 1'b1;
      buffer_job_nxt[free_buffer] = i_job;
    end

    if (state_r == ST_INIT) begin
      for (int index = 0; index < N_MAX; index++) begin
        mother_nxt[buffer_r][index] = shortened_mask[index] ? LLR_POS_MAX : '0;
      end
    end

    // Combined rows come back ahead of the fill's write, which never meets
    // them, so the fill path keeps its own last mux level
    if (row_valid) begin
      for (int lane = 0; lane < ROW_LLRS; lane++) begin
        mother_nxt[buffer_r][{row_index, ROW_LANE_W'(lane)}] = row_llr[lane];
      end
    end

    if (map_valid_r) begin
      for (int index = 0; index < N_MAX; index++) begin
        hit = 1'b0;
        llr = '0;
        for (int slot = 0; slot < LANES; slot++) begin
          if (SLOT_REACH[index][slot] && map_slots_r[slot] &&
              map_address_r[slot] == POSITION_W'(index)) begin
            hit = 1'b1;
            llr = map_llr_r[slot];
          end
        end
        current = '0;
        for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
          if (BUFFER_W'(buffer) == map_buffer_r) current = mother_r[buffer][index];
        end
        if (hit) mother_nxt[map_buffer_r][index] = saturate_add(current, llr);
      end
    end

    // Fill order: a buffer that fills comes after every other one
    if (fill_done) begin
      full_nxt[fill_buffer] = 1'b1;
      for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
        preceded_by_nxt[fill_buffer][buffer] = (BUFFER_W'(buffer) != fill_buffer);
        preceded_by_nxt[buffer][fill_buffer] = 1'b0;
      end
    end

    owned_nxt = owned_nxt & ~release_full & ~abort_free;
    full_nxt  = full_nxt & ~release_full & ~abort_free;
    if (clear_r) begin
      owned_nxt = '0;
      full_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_IDLE;
      owned_r           <= '0;
      full_r            <= '0;
      preceded_by_r     <= '{default: '0};
      construct_start_r <= 1'b0;
      beat_valid_r      <= 1'b0;
      map_valid_r       <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      owned_r           <= owned_nxt;
      full_r            <= full_nxt;
      preceded_by_r     <= preceded_by_nxt;
      construct_start_r <= construct_start_nxt;
      beat_valid_r      <= beat_valid_nxt;
      map_valid_r       <= map_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    job_r         <= job_nxt;
    buffer_r      <= buffer_nxt;
    n_log2_r      <= n_log2_nxt;
    mode_r        <= mode_nxt;
    shortened_r   <= shortened_nxt;
    base_r        <= base_nxt;
    count_r       <= count_nxt;
    buffer_job_r  <= buffer_job_nxt;
    mother_r      <= mother_nxt;
    map_buffer_r  <= beat_buffer_r;
    map_last_r    <= beat_last_r;
    map_slots_r   <= beat_slots_r;
    map_address_r <= map_address_nxt;
    map_llr_r     <= beat_llr_r;
    map_history_r <= beat_history_r;
    if (beat_take) begin
      beat_history_r <= history_job;
      beat_buffer_r <= buffer_r;
      beat_last_r   <= i_llr_last;
      beat_n_log2_r <= n_log2_r;
      beat_base_r   <= base_r;
      beat_slots_r  <= beat_slots_nxt;
      beat_llr_r    <= beat_llr_nxt;
    end
  end

  assign o_construct_start = construct_start_r;
  assign o_construct_entry = buffer_r;
  assign o_construct_job   = job_r;
  always_comb begin
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
      o_buffer_job[buffer] = buffer_job_r[buffer];
      for (int index = 0; index < N_MAX; index++) begin
        o_mother_llr[buffer][index] = mother_r[buffer][index];
      end
    end
  end

  // Oldest full buffer, buffer 0 when none is full
  always_comb begin
    oldest_full = '0;
    for (int buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin
      if (full_r[buffer] && (full_r & preceded_by_r[buffer]) == '0) begin
        oldest_full = BUFFER_W'(buffer);
      end
    end
  end

  assign o_buffer_full  = full_r;
  assign o_buffer_older = oldest_full;

  // Protocol and buffer ownership checks
`ifndef SYNTHESIS
  property p_header_needs_free_buffer;
    @(posedge i_clk) disable iff (!i_rst_n) job_take |-> !(&owned_r);
  endproperty
  a_header_needs_free_buffer :
  assert property (p_header_needs_free_buffer)
  else $error("job header accepted without a free buffer");

  // A release of a buffer that is not full follows its abort or clear
  logic [MOTHER_BUFFERS-1:0] freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freed_r <= '0;
    else freed_r <= abort_free | {MOTHER_BUFFERS{clear_r}};
  end

  property p_release_full;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r)
      |i_release |-> (i_release & ~full_r & ~freed_r) == '0;
  endproperty
  a_release_full :
  assert property (p_release_full)
  else $error("release of a buffer that is not full");

  property p_init_not_full;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_INIT |-> owned_r[buffer_r] && !full_r[buffer_r];
  endproperty
  a_init_not_full :
  assert property (p_init_not_full)
  else $error("initialisation of a full or unowned buffer");

  property p_write_not_full;
    @(posedge i_clk) disable iff (!i_rst_n)
      map_valid_r |-> owned_r[map_buffer_r] && !full_r[map_buffer_r];
  endproperty
  a_write_not_full :
  assert property (p_write_not_full)
  else $error("LLR write into a full or unowned buffer");

  property p_last_beat_count;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r)
      beat_take |-> (count_r < job_r.e) &&
                    (i_llr_last == ((count_r + E_W'(LANES)) >= job_r.e));
  endproperty
  a_last_beat_count :
  assert property (p_last_beat_count)
  else $error("LLR beat count does not match E");

  for (genvar buffer = 0; buffer < MOTHER_BUFFERS; buffer++) begin : g_full_checks
    property p_full_stays;
      @(posedge i_clk) disable iff (!i_rst_n)
        full_r[buffer] && !release_full[buffer] && !abort_free[buffer] && !clear_r |-> full_nxt[buffer];
    endproperty
    a_full_stays :
    assert property (p_full_stays)
    else $error("buffer %0d lost its full flag", buffer);

    // Full buffers are strictly ordered by their fill
    for (genvar other = 0; other < MOTHER_BUFFERS; other++) begin : g_order_checks
      if (other != buffer) begin : g_pair
        a_fill_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
                         full_r[buffer] && full_r[other] |->
                         preceded_by_r[buffer][other] != preceded_by_r[other][buffer])
        else $error("buffers %0d and %0d have no fill order", buffer, other);
      end
    end
  end

  a_pass_rows_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   row_valid || pass_done |-> state_r == ST_PASS && owned_r[buffer_r] && !full_r[buffer_r])
  else $error("history pass on a buffer that is not in its pass");

  a_pass_start_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start |-> state_r == ST_PASS)
  else $error("history pass started outside the pass state");

  a_job_tag_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
                   job_take |=> owned_r[buffer_r] && buffer_job_r[buffer_r] === job_r)
  else $error("job header not recorded in its buffer");
`endif

endmodule
