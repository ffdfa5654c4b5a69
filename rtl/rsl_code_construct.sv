// Polar code constructor of the decoder
//
// A start takes the job's A, E and kind and builds the tables of one output
// entry. The frozen set comes from rsl_code_frozen, while the input
// interleaver table is compacted into the decoding order and the DCI CRC
// initial term is summed alongside. A start that arrives during a build
// waits in a queue with room for one start per other entry, and an abort
// drops the queued starts of its slot context.
module rsl_code_construct
  import rsl_pkg::*;
#(
    parameter int N_MAX_LOG2 = LOG_N_MAX
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_clear,
    input  logic                                      i_start,
    input  logic         [$clog2(MOTHER_BUFFERS)-1:0] i_entry,
    input  logic         [                   A_W-1:0] i_a,
    input  logic         [                   E_W-1:0] i_e,
    input  dec_kind_e                                 i_kind,
    input  logic                                      i_slot_ctx,
    input  logic                                      i_abort_valid,
    input  logic                                      i_abort_slot_ctx,
    input  logic         [        MOTHER_BUFFERS-1:0] i_tables_release,
    output code_tables_t                              o_tables        [MOTHER_BUFFERS],
    output logic         [        MOTHER_BUFFERS-1:0] o_tables_valid,
    output logic                                      o_busy
);

  import rsl_polar_pkg::INTERLEAVER;
  import rsl_polar_pkg::CRC24C_ROW;

  localparam int BUFFER_W = $clog2(MOTHER_BUFFERS);
  localparam int QUEUE_DEPTH = MOTHER_BUFFERS - 1;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int LANES = 16;
  localparam int LANE_W = $clog2(LANES);

  localparam int ORDER_GROUPS = (K_MAX + LANES - 1) / LANES;
  localparam int ORDER_GROUP_W = $clog2(ORDER_GROUPS);
  localparam int ORDER_W = $clog2(K_MAX + LANES);
  localparam int ORDER_ROW_W = ORDER_W - LANE_W;
  localparam int ORDER_ROM_LEN = (1 << ORDER_GROUP_W) * LANES;

  localparam int CRC_STEP_W = $clog2(CRC_W);
  localparam int CRC_ROW_W = A_W + 1;
  localparam int CRC_ROM_LEN = 1 << CRC_ROW_W;

  localparam int BUILD_CYCLES_MAX = 96;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SIZE,
    ST_BUILD,
    ST_NODES
  } state_e;

  // The tables type holds codes up to N = 512
  if (N_MAX_LOG2 != LOG_N_MAX) begin : g_size_check
    $error("rsl_code_construct: code_tables_t holds N up to 512 only");
  end

  state_e                   state_r;
  state_e                   state_nxt;

  // Job under construction
  logic      [BUFFER_W-1:0] entry_r;
  logic      [BUFFER_W-1:0] entry_nxt;
  logic      [     A_W-1:0] a_r;
  logic      [     A_W-1:0] a_nxt;
  logic      [     K_W-1:0] k_r;
  logic      [     K_W-1:0] k_nxt;
  logic      [     E_W-1:0] e_r;
  logic      [     E_W-1:0] e_nxt;
  dec_kind_e                kind_r;
  dec_kind_e                kind_nxt;
  logic                     slot_r;
  logic                     slot_nxt;

  // Queued starts, oldest first
  typedef struct packed {
    logic [BUFFER_W-1:0] entry;
    logic [A_W-1:0]      a;
    logic [E_W-1:0]      e;
    dec_kind_e           kind;
    logic                slot;
  } start_t;

  logic         [   QUEUE_DEPTH-1:0] pending_r;
  logic         [   QUEUE_DEPTH-1:0] pending_nxt;
  start_t       [   QUEUE_DEPTH-1:0] pending_start_r;
  start_t       [   QUEUE_DEPTH-1:0] pending_start_nxt;
  logic         [   QUEUE_DEPTH-1:0] pending_kept;
  start_t       [   QUEUE_DEPTH-1:0] kept_start;
  logic         [       QUEUE_W-1:0] kept_count;
  logic         [       QUEUE_W-1:0] queue_tail;
  start_t                            new_start;

  // Frozen set
  logic                              frozen_busy;
  logic                              frozen_done;
  logic                              frozen_done_r;
  logic                              frozen_done_nxt;
  logic         [       N_LOG_W-1:0] frozen_n_log2;
  logic                              frozen_error;
  logic         [         N_MAX-1:0] frozen_mask;
  logic         [         N_MAX-1:0] frozen_parity;

  // Interleaver compaction
  logic                              order_active_r;
  logic                              order_active_nxt;
  logic         [ ORDER_GROUP_W-1:0] order_group_r;
  logic         [ ORDER_GROUP_W-1:0] order_group_nxt;
  logic                              order_fetch_valid_r;
  logic                              order_fetch_valid_nxt;
  logic         [         LANES-1:0] order_keep_r;
  logic         [         LANES-1:0] order_keep_nxt;
  logic         [           K_W-1:0] order_value_r         [         LANES];
  logic         [           K_W-1:0] order_value_nxt       [         LANES];
  logic                              order_index_valid_r;
  logic                              order_index_valid_nxt;
  logic         [         LANES-1:0] order_index_keep_r;
  logic         [         LANES-1:0] order_index_keep_nxt;
  logic         [       ORDER_W-1:0] order_index_r         [         LANES];
  logic         [       ORDER_W-1:0] order_index_nxt       [         LANES];
  logic         [           K_W-1:0] order_index_value_r   [         LANES];
  logic         [           K_W-1:0] order_index_value_nxt [         LANES];
  logic                              order_write_valid_r;
  logic                              order_write_valid_nxt;
  logic         [         LANES-1:0] order_bank_valid_r;
  logic         [         LANES-1:0] order_bank_valid_nxt;
  logic         [   ORDER_ROW_W-1:0] order_bank_row_r      [         LANES];
  logic         [   ORDER_ROW_W-1:0] order_bank_row_nxt    [         LANES];
  logic         [           K_W-1:0] order_bank_value_r    [         LANES];
  logic         [           K_W-1:0] order_bank_value_nxt  [         LANES];
  logic         [       ORDER_W-1:0] order_count_r;
  logic         [       ORDER_W-1:0] order_count_nxt;
  logic                              order_busy;

  // DCI initial term
  logic                              crc_active_r;
  logic                              crc_active_nxt;
  logic         [    CRC_STEP_W-1:0] crc_step_r;
  logic         [    CRC_STEP_W-1:0] crc_step_nxt;
  logic         [         CRC_W-1:0] crc_init_r;
  logic         [         CRC_W-1:0] crc_init_nxt;

  // Output entries
  code_tables_t                      tables_r              [MOTHER_BUFFERS];
  code_tables_t                      tables_nxt            [MOTHER_BUFFERS];
  logic         [MOTHER_BUFFERS-1:0] valid_r;
  logic         [MOTHER_BUFFERS-1:0] valid_nxt;
  logic         [MOTHER_BUFFERS-1:0] entry_slot_r;
  logic         [MOTHER_BUFFERS-1:0] entry_slot_nxt;

  logic                              clear_r;
  logic                              abort_build;
  logic                              take_pending;
  logic                              start_kept;
  logic                              take_start;
  logic                              queue_start;

  // Tables padded to a power of two so that no read passes their end
  typedef logic [K_W-1:0] order_rom_t[ORDER_ROM_LEN];
  typedef logic [CRC_W-1:0] crc_rom_t[CRC_ROM_LEN];

  function automatic order_rom_t padded_order();
    order_rom_t rom;
    for (int index = 0; index < ORDER_ROM_LEN; index++) begin
      rom[index] = (index < K_MAX) ? K_W'(INTERLEAVER[index]) : '0;
    end
    return rom;
  endfunction

  function automatic crc_rom_t padded_crc_rows();
    crc_rom_t rom;
    for (int index = 0; index < CRC_ROM_LEN; index++) begin
      rom[index] = (index < CRC_ROWS) ? CRC24C_ROW[index] : '0;
    end
    return rom;
  endfunction

  localparam order_rom_t ORDER_ROM = padded_order();
  localparam crc_rom_t CRC_ROM = padded_crc_rows();

  function automatic logic [FROZEN_NODES-1:0] frozen_nodes(input logic [N_MAX-1:0] frozen);
    logic [N_MAX-1:0] level;
    logic [FROZEN_NODES-1:0] nodes;
    level = frozen;
    nodes = '0;
    for (int stage = 1; stage <= FROZEN_NODE_STAGE_HI; stage++) begin
      for (int node = 0; node < (N_MAX >> stage); node++) begin
        level[node] = level[2*node] && level[2*node+1];
      end
      if (stage >= FROZEN_NODE_STAGE_LO) begin
        for (int node = 0; node < (N_MAX >> stage); node++) begin
          nodes[frozen_node_offset(stage)+node] = level[node];
        end
      end
    end
    return nodes;
  endfunction

  // Node types, bottom-up like the all-frozen flags. A single leaf starts as
  // rate-0 and SPC when frozen and as rate-1 and repetition when not, so a
  // (frozen, information) pair is both a repetition and an SPC node. From
  // stage 2 up the four kinds exclude each other, so their codes are ORed.
  function automatic node_type_e [FROZEN_NODES-1:0] node_types(input logic [N_MAX-1:0] frozen);
    logic [N_MAX-1:0] rate0;
    logic [N_MAX-1:0] rep;
    logic [N_MAX-1:0] rate1;
    logic [N_MAX-1:0] spc;
    logic [N_MAX-1:0] rate0_up;
    logic [N_MAX-1:0] rep_up;
    logic [N_MAX-1:0] rate1_up;
    logic [N_MAX-1:0] spc_up;
    logic [NODE_TYPE_W-1:0] code;
    node_type_e [FROZEN_NODES-1:0] types;
    rate0 = frozen;
    rep   = ~frozen;
    rate1 = ~frozen;
    spc   = frozen;
    types = '{default: NODE_MIXED};
    for (int stage = 1; stage <= FROZEN_NODE_STAGE_HI; stage++) begin
      rate0_up = '0;
      rep_up   = '0;
      rate1_up = '0;
      spc_up   = '0;
      for (int node = 0; node < (N_MAX >> stage); node++) begin
        rate0_up[node] = rate0[2*node] && rate0[2*node+1];
        rep_up[node]   = rate0[2*node] && rep[2*node+1];
        rate1_up[node] = rate1[2*node] && rate1[2*node+1];
        spc_up[node]   = spc[2*node] && rate1[2*node+1];
      end
      rate0 = rate0_up;
      rep   = rep_up;
      rate1 = rate1_up;
      spc   = spc_up;
      if (stage >= FROZEN_NODE_STAGE_LO) begin
        for (int node = 0; node < (N_MAX >> stage); node++) begin
          code = ({NODE_TYPE_W{rate0[node]}} & NODE_RATE0) | ({NODE_TYPE_W{rep[node]}} & NODE_REP) |
              ({NODE_TYPE_W{rate1[node]}} & NODE_RATE1) | ({NODE_TYPE_W{spc[node]}} & NODE_SPC);
          types[frozen_node_offset(stage)+node] = node_type_e'(code);
        end
      end
    end
    return types;
  endfunction

  assign order_busy = order_active_r || order_fetch_valid_r || order_index_valid_r ||
      order_write_valid_r;

  // Soft reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_r <= 1'b0;
    else clear_r <= i_clear;
  end

  // Start, queue and abort
  assign abort_build = i_abort_valid && (state_r != ST_IDLE) && (slot_r == i_abort_slot_ctx);
  always_comb begin
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      pending_kept[index] = pending_r[index] &&
          !(i_abort_valid && pending_start_r[index].slot == i_abort_slot_ctx);
    end
  end

  // Queue with the aborted starts taken out, in order
  always_comb begin
    kept_start = pending_start_r;
    kept_count = '0;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      if (pending_kept[index]) begin
        kept_start[kept_count] = pending_start_r[index];
        kept_count = kept_count + 1'b1;
      end
    end
  end

  assign take_pending = (state_r == ST_IDLE) && (kept_count != '0);
  assign queue_tail   = take_pending ? kept_count - 1'b1 : kept_count;

  // A start that meets an abort of its own slot context is dropped, since rate
  // recovery registers its start pulse and can send it in the abort cycle.
  assign start_kept   = i_start && !(i_abort_valid && (i_slot_ctx == i_abort_slot_ctx));
  assign take_start   = (state_r == ST_IDLE) && !take_pending && start_kept;
  assign queue_start  = start_kept && !take_start;

  always_comb begin
    state_nxt         = state_r;
    entry_nxt         = entry_r;
    a_nxt             = a_r;
    e_nxt             = e_r;
    kind_nxt          = kind_r;
    slot_nxt          = slot_r;
    pending_start_nxt = kept_start;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      pending_nxt[index] = (QUEUE_W'(index) < kept_count);
    end
    new_start.entry = i_entry;
    new_start.a     = i_a;
    new_start.e     = i_e;
    new_start.kind  = i_kind;
    new_start.slot  = i_slot_ctx;
    frozen_done_nxt = frozen_done_r || frozen_done;

    if (take_pending) begin
      entry_nxt = kept_start[0].entry;
      a_nxt     = kept_start[0].a;
      e_nxt     = kept_start[0].e;
      kind_nxt  = kept_start[0].kind;
      slot_nxt  = kept_start[0].slot;
      state_nxt = ST_SIZE;
      for (int index = 0; index < QUEUE_DEPTH - 1; index++) begin
        pending_start_nxt[index] = pending_start_nxt[index+1];
        pending_nxt[index] = pending_nxt[index+1];
      end
      pending_nxt[QUEUE_DEPTH-1] = 1'b0;
    end else if (take_start) begin
      entry_nxt = i_entry;
      a_nxt     = i_a;
      e_nxt     = i_e;
      kind_nxt  = i_kind;
      slot_nxt  = i_slot_ctx;
      state_nxt = ST_SIZE;
    end

    // The queue always has room, because every start owns its own entry
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      if (queue_start && queue_tail == QUEUE_W'(index)) begin
        pending_start_nxt[index] = new_start;
        pending_nxt[index] = 1'b1;
      end
    end

    unique case (state_r)
      ST_SIZE: begin
        frozen_done_nxt = 1'b0;
        state_nxt = ST_BUILD;
      end
      ST_BUILD: begin
        if (frozen_done_r && !order_busy && !crc_active_r) state_nxt = ST_NODES;
      end
      ST_NODES: state_nxt = ST_IDLE;
      default:  ;
    endcase

    if (abort_build) state_nxt = ST_IDLE;
    if (clear_r) begin
      state_nxt   = ST_IDLE;
      pending_nxt = '0;
    end
  end

  assign k_nxt = a_nxt + K_W'(CRC_W);

  rsl_code_frozen #(
      .N_MAX_LOG2(N_MAX_LOG2),
      .K_WIDTH   (K_W),
      .E_WIDTH   (E_W),
      .PC_BITS   (0)
  ) u_frozen (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cancel       (abort_build || clear_r),
      .i_start        (state_r == ST_SIZE),
      .i_k            (k_r),
      .i_e            (e_r),
      .i_parity       (1'b0),
      .i_parity_weight(1'b0),
      .o_busy         (frozen_busy),
      .o_done         (frozen_done),
      .o_n_log2       (frozen_n_log2),
      .o_error        (frozen_error),
      .o_frozen       (frozen_mask),
      .o_parity       (frozen_parity)
  );

  // Interleaver compaction, fetch and keep
  always_comb begin
    int index;
    int threshold;
    order_active_nxt = order_active_r;
    order_group_nxt = order_group_r;
    order_fetch_valid_nxt = order_active_r && !abort_build && !clear_r;
    threshold = K_MAX - int'(k_r);
    for (int lane = 0; lane < LANES; lane++) begin
      index = int'(order_group_r) * LANES + lane;
      order_keep_nxt[lane] = (index < K_MAX) && (int'(ORDER_ROM[index]) >= threshold);
      order_value_nxt[lane] = K_W'(int'(ORDER_ROM[index]) - threshold);
    end
    if (order_active_r) begin
      order_group_nxt = order_group_r + 1'b1;
      if (order_group_r == ORDER_GROUP_W'(ORDER_GROUPS - 1)) order_active_nxt = 1'b0;
    end
    if (state_r == ST_SIZE) begin
      order_active_nxt = 1'b1;
      order_group_nxt  = '0;
    end
    if (abort_build || clear_r) order_active_nxt = 1'b0;
  end

  // Interleaver compaction, write index
  always_comb begin
    logic [LANE_W:0] kept;
    order_index_valid_nxt = order_fetch_valid_r && !abort_build && !clear_r;
    order_index_keep_nxt = order_keep_r;
    order_index_value_nxt = order_value_r;
    kept = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      order_index_nxt[lane] = order_count_r + ORDER_W'(kept);
      if (order_keep_r[lane]) kept = kept + 1'b1;
    end
    order_count_nxt = order_fetch_valid_r ? order_count_r + ORDER_W'(kept) : order_count_r;
    if (state_r == ST_SIZE) order_count_nxt = '0;
  end

  // Interleaver compaction, bank select. A group's kept values land on
  // consecutive indices, so each index modulo 16 (a bank) takes at most one
  // lane, and the entries then need no 16-way selection of their own.
  always_comb begin
    order_write_valid_nxt = order_index_valid_r && !abort_build && !clear_r;
    order_bank_valid_nxt  = '0;
    for (int bank = 0; bank < LANES; bank++) begin
      order_bank_row_nxt[bank]   = '0;
      order_bank_value_nxt[bank] = '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (order_index_keep_r[lane]) begin
        order_bank_valid_nxt[order_index_r[lane][LANE_W-1:0]] = 1'b1;
        order_bank_row_nxt[order_index_r[lane][LANE_W-1:0]] = order_index_r[lane][ORDER_W-1:LANE_W];
        order_bank_value_nxt[order_index_r[lane][LANE_W-1:0]] = order_index_value_r[lane];
      end
    end
  end

  // DCI initial term, the CRC of 24 ones and A zeros, summed one row a cycle
  always_comb begin
    crc_active_nxt = crc_active_r;
    crc_step_nxt   = crc_step_r;
    crc_init_nxt   = crc_init_r;
    if (crc_active_r) begin
      crc_init_nxt = crc_init_r ^ CRC_ROM[CRC_ROW_W'(a_r)+CRC_ROW_W'(CRC_W)+CRC_ROW_W'(crc_step_r)];
      crc_step_nxt = crc_step_r + 1'b1;
      if (crc_step_r == CRC_STEP_W'(CRC_W - 1)) crc_active_nxt = 1'b0;
    end
    if (state_r == ST_SIZE) begin
      crc_active_nxt = (kind_r == DEC_DCI) && (a_r <= A_W'(A_MAX));
      crc_step_nxt   = '0;
      crc_init_nxt   = '0;
    end
    if (abort_build || clear_r) crc_active_nxt = 1'b0;
  end

  // Output entries
  always_comb begin
    tables_nxt = tables_r;
    valid_nxt = valid_r & ~i_tables_release;
    entry_slot_nxt = entry_slot_r;
    if (i_abort_valid) begin
      for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
        if (entry_slot_r[entry] == i_abort_slot_ctx) valid_nxt[entry] = 1'b0;
      end
    end

    if (state_r == ST_SIZE) begin
      tables_nxt[entry_r].error = 1'b0;
      tables_nxt[entry_r].a = a_r;
      tables_nxt[entry_r].k = k_r;
      tables_nxt[entry_r].kind = kind_r;
      tables_nxt[entry_r].info_index = '0;
    end

    if (order_write_valid_r) begin
      for (int index = 0; index < K_MAX; index++) begin
        if (order_bank_valid_r[index%LANES] &&
            order_bank_row_r[index%LANES] == ORDER_ROW_W'(index / LANES)) begin
          tables_nxt[entry_r].info_index[index] = order_bank_value_r[index%LANES];
        end
      end
    end

    if (state_r == ST_NODES) begin
      tables_nxt[entry_r].n_log2 = frozen_n_log2;
      tables_nxt[entry_r].frozen = frozen_mask;
      tables_nxt[entry_r].frozen_node = frozen_nodes(frozen_mask);
      tables_nxt[entry_r].node_type = node_types(frozen_mask);
      tables_nxt[entry_r].error = frozen_error;
      tables_nxt[entry_r].crc_init = crc_init_r;
      valid_nxt[entry_r] = !abort_build;
      entry_slot_nxt[entry_r] = slot_r;
    end

    if (clear_r) valid_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r             <= ST_IDLE;
      pending_r           <= '0;
      valid_r             <= '0;
      order_active_r      <= 1'b0;
      order_fetch_valid_r <= 1'b0;
      order_index_valid_r <= 1'b0;
      order_write_valid_r <= 1'b0;
      crc_active_r        <= 1'b0;
      frozen_done_r       <= 1'b0;
    end else begin
      state_r             <= state_nxt;
      pending_r           <= pending_nxt;
      valid_r             <= valid_nxt;
      order_active_r      <= order_active_nxt;
      order_fetch_valid_r <= order_fetch_valid_nxt;
      order_index_valid_r <= order_index_valid_nxt;
      order_write_valid_r <= order_write_valid_nxt;
      crc_active_r        <= crc_active_nxt;
      frozen_done_r       <= frozen_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r             <= entry_nxt;
    a_r                 <= a_nxt;
    k_r                 <= k_nxt;
    e_r                 <= e_nxt;
    kind_r              <= kind_nxt;
    slot_r              <= slot_nxt;
    pending_start_r     <= pending_start_nxt;
    order_group_r       <= order_group_nxt;
    order_keep_r        <= order_keep_nxt;
    order_value_r       <= order_value_nxt;
    order_index_keep_r  <= order_index_keep_nxt;
    order_index_r       <= order_index_nxt;
    order_index_value_r <= order_index_value_nxt;
    order_bank_valid_r  <= order_bank_valid_nxt;
    order_bank_row_r    <= order_bank_row_nxt;
    order_bank_value_r  <= order_bank_value_nxt;
    order_count_r       <= order_count_nxt;
    crc_step_r          <= crc_step_nxt;
    crc_init_r          <= crc_init_nxt;
    tables_r            <= tables_nxt;
    entry_slot_r        <= entry_slot_nxt;
  end

  assign o_tables = tables_r;
  assign o_tables_valid = valid_r;
  assign o_busy = (state_r != ST_IDLE) || (pending_r != '0);

  // Protocol checks
`ifndef SYNTHESIS
  property p_start_on_free_entry;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r) i_start |-> !valid_r[i_entry];
  endproperty
  a_start_on_free_entry :
  assert property (p_start_on_free_entry)
  else $error("start on a valid table entry");

  logic [QUEUE_DEPTH-1:0] queued_entry;

  always_comb begin
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      queued_entry[index] = pending_r[index] && pending_start_r[index].entry == i_entry;
    end
  end

  property p_start_not_building;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r)
      i_start |-> !((state_r != ST_IDLE) && entry_r == i_entry) && queued_entry == '0 &&
                  !(&pending_r);
  endproperty
  a_start_not_building :
  assert property (p_start_not_building)
  else $error("start on an entry in construction, or with the queue full");

  // Queued starts are packed at the front
  a_queue_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((pending_r + 1'b1) & pending_r) == '0)
  else $error("gap in the start queue");

  property p_release_valid;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r)
      |i_tables_release |-> (i_tables_release & ~valid_r) == '0;
  endproperty
  a_release_valid :
  assert property (p_release_valid)
  else $error("release of a table entry that is not valid");

  property p_build_entry_free;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r) state_r != ST_IDLE |-> !valid_r[entry_r];
  endproperty
  a_build_entry_free :
  assert property (p_build_entry_free)
  else $error("table entry written while valid");

  property p_build_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r)
      state_r == ST_SIZE |-> ##[1:BUILD_CYCLES_MAX] (state_r == ST_IDLE);
  endproperty
  a_build_bounded :
  assert property (p_build_bounded)
  else $error("table build did not finish");

  property p_frozen_progress;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r)
      state_r == ST_BUILD && !frozen_done_r |-> frozen_busy || frozen_done;
  endproperty
  a_frozen_progress :
  assert property (p_frozen_progress)
  else $error("frozen-set build stopped without a result");

  property p_no_parity;
    @(posedge i_clk) disable iff (!i_rst_n) frozen_done |-> frozen_parity == '0;
  endproperty
  a_no_parity :
  assert property (p_no_parity)
  else $error("parity-check positions in a decoder code");

  // Rate-0 nodes are exactly the all-frozen ones
  logic [MOTHER_BUFFERS-1:0] rate0_exact;

  always_comb begin
    logic [FROZEN_NODES-1:0] rate0;
    for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
      for (int node = 0; node < FROZEN_NODES; node++) begin
        rate0[node] = (tables_r[entry].node_type[node] == NODE_RATE0);
      end
      rate0_exact[entry] = (rate0 == tables_r[entry].frozen_node);
    end
  end

  property p_rate0_exact;
    @(posedge i_clk) disable iff (!i_rst_n) (valid_r & ~rate0_exact) == '0;
  endproperty
  a_rate0_exact :
  assert property (p_rate0_exact)
  else $error("rate-0 node types differ from the all-frozen flags");

  property p_payload_size;
    @(posedge i_clk) disable iff (!i_rst_n || clear_r)
      i_start |-> (i_a != '0) && (i_a <= A_W'(A_MAX));
  endproperty
  a_payload_size :
  assert property (p_payload_size)
  else $error("payload size outside 1 to 140");
`endif

endmodule
