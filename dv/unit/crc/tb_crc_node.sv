// rsl_crc_et with fast nodes and leaf bits mixed, against a bit-serial model and a timing model
module tb_crc_node;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;
  import tb_crc_ref_pkg::*;

  localparam int DECODES = 400;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NODE_COUNT_W = $clog2(NODE_LLRS + 1);
  // A frame's handoffs are at least this far apart, as each comes from a sort
  localparam int MIN_GAP = 2;

  typedef enum {
    MODE_FOLLOW,
    MODE_RANDOM,
    MODE_PAIR,
    MODE_EARLY_TERM,
    MODE_PBCH,
    MODE_ABORT,
    MODE_SFN,
    MODES
  } mode_e;

  typedef enum {
    ACT_START,
    ACT_BIT,
    ACT_NODE,
    ACT_FINAL,
    ACT_ABORT,
    ACT_EARLY_TERM,
    ACT_RESTART
  } action_e;

  typedef struct {
    action_e                             kind;
    int                                  gap;
    logic [A_W-1:0]                      a;
    dec_kind_e                           dec_kind;
    logic [CRC_W-1:0]                    crc_init;
    logic [RNTI_SLOTS-1:0][RNTI_W-1:0]   rnti;
    logic [RNTI_SLOTS-1:0]               rnti_valid;
    logic                                sfn_check;
    logic [1:0]                          sfn_bits;
    logic [K_MAX-1:0][K_W-1:0]           info;
    logic [LIST_SIZE-1:0][PATH_W-1:0]    parent;
    logic [LIST_SIZE-1:0][NODE_LLRS-1:0] bits;
    logic [LIST_SIZE-1:0]                active;
    int                                  first;
    int                                  count;
    logic [K_W-1:0]                      index;
    logic [LIST_SIZE-1:0]                alive_any;
    logic [LIST_SIZE-1:0][PM_W-1:0]      metric;
    logic [RNTI_SLOTS-1:0]               ok_mask;
    logic [PM_W-1:0]                     final_metric;
    logic [A_MAX-1:0]                    payload;
    logic                                winner_valid;
    logic [PATH_W-1:0]                   winner;
    logic [RNTI_SLOTS-1:0]               must_pass;
  } action_t;

  typedef struct {
    int                   due;
    bit                   node;
    int                   issue;
    logic [LIST_SIZE-1:0] alive_any;
  } pulse_t;

  typedef struct {
    int                    due;
    int                    frame;
    logic [RNTI_SLOTS-1:0] ok_mask;
    logic [PM_W-1:0]       metric;
    logic [A_MAX-1:0]      payload;
    logic                  winner_valid;
    logic [PATH_W-1:0]     winner;
    logic [RNTI_SLOTS-1:0] must_pass;
  } final_expect_t;

  typedef struct {
    logic [CRC_W-1:0]      acc;
    logic [RNTI_SLOTS-1:0] alive;
    logic [A_MAX-1:0]      payload;
  } path_t;

  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  int                                              cycle = 0;
  int                                              errors = 0;

  // Scenario counts, checked at the end
  int                                              nodes_sent = 0;
  int                                              bits_sent = 0;
  int                                              bits_queued = 0;
  int                                              node_waits = 0;
  int                                              both_busy_cycles = 0;
  int                                              finals_seen = 0;
  int                                              winners_seen = 0;
  int                                              passes_checked = 0;
  int                                              pair_winner          [     2] = '{0, 0};
  int                                              pbch_winners = 0;
  int                                              early_stops = 0;
  int                                              aborts_mid_node = 0;
  int                                              flushes = 0;
  int                                              restarts = 0;
  bit                                              with_restarts;
  int                                              pulses_checked = 0;
  int                                              cross_steps = 0;
  // SFN-check decodes: paths cleared by a leaf bit or inside a node (also as a
  // step's second bit), paths that differ in one expected bit or in both,
  // early stops it causes and winners with and without early termination
  int                                              sfn_leaf_clears = 0;
  int                                              sfn_node_clears = 0;
  int                                              sfn_second_clears = 0;
  int                                              sfn_one_differs = 0;
  int                                              sfn_both_differ = 0;
  int                                              sfn_stops = 0;
  int                                              sfn_winners          [     2] = '{0, 0};
  int                                              sfn_off_winners = 0;
  int                                              sfn_no_winners = 0;

  logic                                            clear;
  logic                                            abort;
  logic          [      FRAMES-1:0]                flush;
  logic          [      FRAMES-1:0]                restart;
  logic          [     FRAME_W-1:0]                abort_frame;
  logic                                            start;
  logic          [     FRAME_W-1:0]                start_frame;
  logic          [         A_W-1:0]                start_a;
  dec_kind_e                                       start_kind;
  logic          [       CRC_W-1:0]                start_crc_init;
  logic          [  RNTI_SLOTS-1:0][   RNTI_W-1:0] start_rnti;
  logic          [  RNTI_SLOTS-1:0]                start_rnti_valid;
  logic                                            start_sfn_check;
  logic          [             1:0]                start_sfn_bits;
  logic          [       K_MAX-1:0][      K_W-1:0] start_info;
  logic                                            bit_valid;
  logic          [     FRAME_W-1:0]                bit_frame;
  logic          [   LIST_SIZE-1:0][   PATH_W-1:0] bit_parent;
  logic          [   LIST_SIZE-1:0]                bit_value;
  logic          [   LIST_SIZE-1:0]                bit_active;
  logic          [         K_W-1:0]                bit_index;
  logic                                            node_valid;
  logic          [     FRAME_W-1:0]                node_frame;
  logic          [         K_W-1:0]                node_first;
  logic          [NODE_COUNT_W-1:0]                node_count;
  logic          [   LIST_SIZE-1:0][NODE_LLRS-1:0] node_bits;
  logic          [   LIST_SIZE-1:0][   PATH_W-1:0] node_parent;
  logic          [   LIST_SIZE-1:0]                node_active;
  logic          [      FRAMES-1:0]                node_ready;
  logic          [      FRAMES-1:0][LIST_SIZE-1:0] alive_any;
  logic          [      FRAMES-1:0]                applied;
  logic          [      FRAMES-1:0]                idle;
  logic                                            final_valid;
  logic          [     FRAME_W-1:0]                final_frame;
  logic          [   LIST_SIZE-1:0][     PM_W-1:0] final_metric;
  logic          [   LIST_SIZE-1:0]                final_active;
  logic                                            out_valid;
  logic          [     FRAME_W-1:0]                out_frame;
  logic          [  RNTI_SLOTS-1:0]                out_ok_mask;
  logic          [        PM_W-1:0]                out_metric;
  logic          [       A_MAX-1:0]                out_payload;
  logic                                            out_winner_valid;
  logic          [      PATH_W-1:0]                out_winner;

  action_t                                         script               [FRAMES]           [$];
  final_expect_t                                   finals               [     $];
  pulse_t                                          pulses               [FRAMES]           [$];
  // Timing model: first cycle the queue has no step left to issue, the last
  // pulse due, and the alive bits the frame shows once idle
  int                                              free_at              [FRAMES];
  int                                              last_due             [FRAMES];
  logic          [   LIST_SIZE-1:0]                settled_alive        [FRAMES];
  logic                                            settled_known        [FRAMES];
  int                                              last_handoff         [FRAMES];
  bit                                              waiting_stop         [FRAMES];

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_crc_node: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Each frame's interleaver table, loaded at its start and kept over a
  // restart, with the frame's two read ports
  logic [ K_MAX-1:0][K_W-1:0]          frame_info   [FRAMES];
  logic [FRAMES-1:0][    1:0]          lookup_valid;
  logic [FRAMES-1:0][K_W-1:0]          lookup_first;
  logic [FRAMES-1:0][    1:0][K_W-1:0] lookup_index;

  always @(posedge clk) begin
    if (start && !clear) frame_info[start_frame] <= start_info;
  end

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      for (int b = 0; b < 2; b++) begin
        int address;
        address = int'(lookup_first[f]) + b;
        lookup_index[f][b] = (address < K_MAX) ? frame_info[f][address] : '0;
      end
    end
  end

  rsl_crc_et u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_abort             (abort),
      .i_abort_frame       (abort_frame),
      .i_flush             (flush),
      .i_start             (start),
      .i_start_frame       (start_frame),
      .i_a                 (start_a),
      .i_kind              (start_kind),
      .i_crc_init          (start_crc_init),
      .i_rnti              (start_rnti),
      .i_rnti_valid        (start_rnti_valid),
      .i_sfn_check         (start_sfn_check),
      .i_sfn_bits          (start_sfn_bits),
      .i_restart           (restart),
      .i_bit_valid         (bit_valid),
      .i_bit_frame         (bit_frame),
      .i_parent            (bit_parent),
      .i_bit               (bit_value),
      .i_active            (bit_active),
      .i_index             (bit_index),
      .i_node_valid        (node_valid),
      .i_node_frame        (node_frame),
      .i_node_first        (node_first),
      .i_node_count        (node_count),
      .i_node_bits         (node_bits),
      .i_node_parent       (node_parent),
      .i_node_active       (node_active),
      .o_node_ready        (node_ready),
      .o_lookup_valid      (lookup_valid),
      .o_lookup_first      (lookup_first),
      .i_lookup_index      (lookup_index),
      .o_alive_any         (alive_any),
      .o_applied           (applied),
      .o_idle              (idle),
      .i_final_valid       (final_valid),
      .i_final_frame       (final_frame),
      .i_final_metric      (final_metric),
      .i_final_active      (final_active),
      .o_final_valid       (out_valid),
      .o_final_frame       (out_frame),
      .o_final_ok_mask     (out_ok_mask),
      .o_final_metric      (out_metric),
      .o_final_payload     (out_payload),
      .o_final_winner_valid(out_winner_valid),
      .o_final_winner      (out_winner)
  );

  function automatic action_t new_action(input action_e kind, input int gap);
    action_t act;
    act = '{
        kind: kind,
        gap: gap,
        a: '0,
        dec_kind: DEC_DCI,
        crc_init: '0,
        rnti: '0,
        rnti_valid: '0,
        sfn_check: 1'b0,
        sfn_bits: '0,
        info: '0,
        parent: '0,
        bits: '0,
        active: '0,
        first: 0,
        count: 0,
        index: '0,
        alive_any: '0,
        metric: '0,
        ok_mask: '0,
        final_metric: '0,
        payload: '0,
        winner_valid: 1'b0,
        winner: '0,
        must_pass: '0
    };
    return act;
  endfunction

  // One decided bit on one path, as the decoding rules give it. With the SFN
  // check, a''(6) and a''(24) must equal the expected bits 0 and 1.
  function automatic path_t apply_bit(input path_t source, input bit b, input int orig, input int a,
                                      input logic [CRC_W-1:0] pattern[RNTI_SLOTS],
                                      input bit sfn_check = 0, input logic [1:0] sfn_bits = '0);
    path_t result;
    int    row;
    result = source;
    row = a + CRC_W - 1 - orig;
    if (orig < a) begin
      if (b) result.acc = result.acc ^ crc_row(row);
      result.payload[orig] = b;
      if (sfn_check && ((orig == 6 && b != sfn_bits[0]) || (orig == 24 && b != sfn_bits[1]))) begin
        result.alive = '0;
      end
    end else begin
      for (int s = 0; s < RNTI_SLOTS; s++) begin
        if (b != (source.acc[row] ^ pattern[s][row])) result.alive[s] = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic int pick_gap();
    return ($urandom_range(2) == 0) ? MIN_GAP + $urandom_range(6) : MIN_GAP;
  endfunction

  // One decode as a list of actions, with the model's state after each
  // With +restarts a third of the decodes run a first pass first: a prefix
  // of the decode's bits and nodes, then a restart, then the whole decode,
  // whose expected values hold only if the restart returns every path to
  // its start state and keeps the decode's code and RNTIs
  task automatic build_decode(input int frame, input mode_e mode);
    int begin_at;
    begin_at = script[frame].size();
    build_pass(frame, mode);
    if (with_restarts && $urandom_range(2) == 0) begin
      action_t body[$];
      action_t act;
      int cut;
      for (int i = begin_at + 1; i < script[frame].size(); i++) body.push_back(script[frame][i]);
      cut = 0;
      while (cut < body.size() && body[cut].kind inside {ACT_BIT, ACT_NODE}) cut++;
      if (cut > 0) begin
        cut = $urandom_range(1, cut);
        while (script[frame].size() > begin_at + 1) void'(script[frame].pop_back());
        for (int i = 0; i < cut; i++) script[frame].push_back(body[i]);
        act = new_action(ACT_RESTART, $urandom_range(1, 4));
        script[frame].push_back(act);
        for (int i = 0; i < body.size(); i++) script[frame].push_back(body[i]);
      end
    end
  endtask

  task automatic build_pass(input int frame, input mode_e mode);
    action_t act;
    path_t paths[LIST_SIZE];
    path_t next_paths[LIST_SIZE];
    int a;
    int k_total;
    int count;
    int order[$];
    int crc_order[$];
    int true_slot;
    int clones;
    int flip_path;
    int k;
    int kill_at;
    int abort_at;
    logic [A_MAX-1:0] true_payload;
    logic [CRC_W-1:0] true_crc;
    logic [CRC_W-1:0] pattern[RNTI_SLOTS];
    logic [RNTI_SLOTS-1:0] slot_mask;
    logic [A_MAX-1:0] other_payload;
    logic [CRC_W-1:0] other_crc;
    logic [1:0] other_flips;
    bit pbch;
    bit follow_true;
    bit sfn_mode;
    bit sfn_stop;
    bit sfn_check;
    logic [1:0] sfn_bits;
    bit true_kept;
    bit other_kept;

    // Decode header
    sfn_mode = (mode == MODE_SFN);
    pbch = (mode inside {MODE_PBCH, MODE_SFN}) || (mode != MODE_PAIR && $urandom_range(5) == 0);
    a = pbch ? PBCH_A : $urandom_range(1, A_MAX);
    if ($urandom_range(9) == 0 && !pbch) a = A_MAX;
    k_total = a + CRC_W;
    act = new_action(ACT_START, 1);
    act.a = A_W'(a);
    act.dec_kind = pbch ? DEC_PBCH : DEC_DCI;
    act.crc_init = pbch ? CRC_W'($urandom) : dci_init(a);
    for (int s = 0; s < RNTI_SLOTS; s++) act.rnti[s] = RNTI_W'($urandom);
    act.rnti_valid = RNTI_SLOTS'($urandom_range(1, (1 << RNTI_SLOTS) - 1));
    if (mode == MODE_PAIR) begin
      act.rnti[0] = 16'hFFFF;
      act.rnti[1] = 16'hFFFE;
      act.rnti_valid = 4'b0011;
    end
    if (mode == MODE_EARLY_TERM && !pbch) act.rnti_valid = RNTI_SLOTS'(1) << $urandom_range(3);
    // The frame stops on its own check in half the SFN decodes
    sfn_stop = 0;
    if (sfn_mode) begin
      act.sfn_check = ($urandom_range(3) != 0);
      act.sfn_bits = 2'($urandom);
      sfn_stop = $urandom_range(1);
    end
    sfn_check = act.sfn_check;
    sfn_bits  = act.sfn_bits;
    if (pbch) begin
      slot_mask = 4'b0001;
      for (int s = 0; s < RNTI_SLOTS; s++) pattern[s] = '0;
    end else begin
      slot_mask = act.rnti_valid;
      for (int s = 0; s < RNTI_SLOTS; s++) pattern[s] = act.crc_init ^ CRC_W'(act.rnti[s]);
    end
    for (int p = 0; p < LIST_SIZE; p++) begin
      paths[p].acc = '0;
      paths[p].alive = (p == 0) ? slot_mask : '0;
      paths[p].payload = '0;
    end

    // True codeword for one slot, by plain shift-register CRC
    true_slot = 0;
    for (int s = RNTI_SLOTS - 1; s >= 0; s--) if (slot_mask[s] && $urandom_range(1)) true_slot = s;
    if (!slot_mask[true_slot]) begin
      for (int s = RNTI_SLOTS - 1; s >= 0; s--) if (slot_mask[s]) true_slot = s;
    end
    if (mode == MODE_PAIR) true_slot = 0;
    true_payload = '0;
    true_crc = '0;
    if (!pbch) for (int i = 0; i < CRC_W; i++) true_crc = crc_shift(true_crc, 1'b1);
    for (int i = 0; i < a; i++) begin
      true_payload[i] = $urandom_range(1);
      true_crc = crc_shift(true_crc, true_payload[i]);
    end
    if (!pbch) true_crc = true_crc ^ CRC_W'(act.rnti[true_slot]);

    // In the SFN case the paths above the true ones follow another PBCH code
    // word, whose a''(6), a''(24) or both differ, so that both pass the CRC
    other_flips = sfn_mode ? 2'($urandom_range(1, 3)) : 2'b00;
    other_payload = true_payload;
    other_payload[6] = true_payload[6] ^ other_flips[0];
    other_payload[24] = true_payload[24] ^ other_flips[1];
    other_crc = '0;
    for (int i = 0; i < a; i++) other_crc = crc_shift(other_crc, other_payload[i]);
    if (sfn_mode && act.sfn_check) begin
      int true_differs;
      int other_differs;
      true_differs = int'(true_payload[6] != act.sfn_bits[0]) +
          int'(true_payload[24] != act.sfn_bits[1]);
      other_differs = int'(other_payload[6] != act.sfn_bits[0]) +
          int'(other_payload[24] != act.sfn_bits[1]);
      if (true_differs == 1 || other_differs == 1) sfn_one_differs++;
      if (true_differs == 2 || other_differs == 2) sfn_both_differ++;
    end

    // Decoding order: payload bits first so that the CRC can pass, or any order.
    // The pair case keeps the CRC bits in order, so the last one is p(23),
    // which holds bit 0 of the RNTI.
    for (int i = 0; i < a; i++) order.push_back(i);
    order.shuffle();
    for (int j = 0; j < CRC_W; j++) crc_order.push_back(a + j);
    if (mode != MODE_PAIR) crc_order.shuffle();
    foreach (crc_order[i]) order.push_back(crc_order[i]);
    if (mode == MODE_RANDOM) order.shuffle();
    for (int i = 0; i < K_MAX; i++) act.info[i] = K_W'((i < k_total) ? order[i] : $urandom);
    script[frame].push_back(act);
    follow_true = (mode != MODE_RANDOM);
    clones = $urandom_range(2);
    flip_path = (mode == MODE_PAIR) ? 1 + clones : -1;
    // The early-termination case kills every path at the first CRC bit, which
    // lies inside a node, and the abort case stops in the middle of a node
    kill_at = (mode == MODE_EARLY_TERM) ? a : -1;
    abort_at = (mode == MODE_ABORT) ? $urandom_range(k_total - 1) : -1;

    count = 1;
    k = 0;
    while (k < k_total) begin
      int size;
      int new_count;
      bit node;
      bit last_item;

      // Leaf bit or node, and how many bits a node takes
      node = $urandom_range(2) != 0;
      size = 1;
      if (node) size = $urandom_range(1, NODE_LLRS);
      if (k_total - k <= NODE_LLRS && $urandom_range(1)) size = k_total - k;
      if (mode == MODE_PAIR && k_total - k <= NODE_LLRS) begin
        node = 1;
        size = k_total - k;
      end
      if (kill_at >= k && kill_at < k + NODE_LLRS) begin
        node = 1;
        size = $urandom_range(kill_at - k + 1, NODE_LLRS);
      end
      if (abort_at >= k && abort_at < k + NODE_LLRS) begin
        node = 1;
        size = $urandom_range(9, NODE_LLRS);
      end
      if (k + size > k_total) size = k_total - k;
      if (size > 1) node = 1;
      last_item = (k + size == k_total);

      act = new_action(node ? ACT_NODE : ACT_BIT, pick_gap());
      new_count = count << (node ? $urandom_range(3) : 1);
      if (new_count > LIST_SIZE) new_count = LIST_SIZE;
      if (follow_true && new_count < 4) new_count = 4;
      act.first = k;
      act.count = size;
      act.index = K_W'(order[k]);
      for (int j = 0; j < LIST_SIZE; j++) begin
        act.active[j] = (j < new_count);
        act.parent[j] = PATH_W'($urandom_range(count - 1));
        act.bits[j]   = NODE_LLRS'($urandom);
        if (!act.active[j]) act.parent[j] = PATH_W'($urandom);
        if (follow_true && j <= clones) act.parent[j] = '0;
        if (j == flip_path) act.parent[j] = '0;
        if (sfn_mode && j > clones && act.active[j]) act.parent[j] = (count > 3) ? PATH_W'(3) : '0;
      end

      // Remap, then the bits one after another
      for (int j = 0; j < LIST_SIZE; j++) begin
        next_paths[j] = paths[act.parent[j]];
        if (!act.active[j]) next_paths[j].alive = '0;
      end
      for (int i = 0; i < size; i++) begin
        int orig;
        bit true_bit;
        orig = order[k+i];
        true_bit = (orig < a) ? true_payload[orig] : true_crc[CRC_W-1-(orig-a)];
        for (int j = 0; j < LIST_SIZE; j++) begin
          if (follow_true && j <= clones) act.bits[j][i] = true_bit;
          if (sfn_mode && j > clones) begin
            act.bits[j][i] = (orig < a) ? other_payload[orig] : other_crc[CRC_W-1-(orig-a)];
          end
          if (j == flip_path) act.bits[j][i] = (last_item && i == size - 1) ? !true_bit : true_bit;
          if (k + i == kill_at) begin
            // Wrong for the one slot in use
            int row;
            int slot;
            row  = a + CRC_W - 1 - orig;
            slot = 0;
            for (int s = RNTI_SLOTS - 1; s >= 0; s--) if (slot_mask[s]) slot = s;
            act.bits[j][i] = !(next_paths[j].acc[row] ^ pattern[slot][row]);
          end
          if (sfn_mode && act.active[j] && (|next_paths[j].alive) &&
              ((orig == 6 && act.bits[j][i] != sfn_bits[0]) ||
               (orig == 24 && act.bits[j][i] != sfn_bits[1])) && sfn_check) begin
            if (!node) sfn_leaf_clears++;
            else sfn_node_clears++;
            if (node && i % 2 == 1) sfn_second_clears++;
          end
          next_paths[j] =
              apply_bit(next_paths[j], act.bits[j][i], orig, a, pattern, sfn_check, sfn_bits);
        end
        // A payload bit then a CRC bit in one step of two
        if (node && i % 2 == 1 && order[k+i-1] < a && orig >= a) cross_steps++;
      end
      paths = next_paths;
      for (int j = 0; j < LIST_SIZE; j++) act.alive_any[j] = |paths[j].alive;
      count = new_count;
      script[frame].push_back(act);
      if (node) nodes_sent++;

      if (kill_at >= k && kill_at < k + size) begin
        if (act.alive_any != '0) begin
          $display("FAIL tb_crc_node: model keeps a path alive past the killing bit");
          errors++;
        end
        act = new_action(ACT_EARLY_TERM, 0);
        script[frame].push_back(act);
        return;
      end
      if (sfn_stop && act.alive_any == '0) begin
        sfn_stops++;
        act = new_action(ACT_EARLY_TERM, 0);
        script[frame].push_back(act);
        return;
      end
      if (abort_at >= k && abort_at < k + size) begin
        // A leaf bit may queue behind the node before the abort lands
        if ($urandom_range(1) && k + size < k_total) begin
          act = new_action(ACT_BIT, MIN_GAP);
          act.index = K_W'(order[k+size]);
          for (int j = 0; j < LIST_SIZE; j++) begin
            act.active[j] = 1'b1;
            act.parent[j] = PATH_W'(j);
            act.bits[j] = NODE_LLRS'($urandom);
            paths[j] = apply_bit(paths[j], act.bits[j][0], order[k+size], a, pattern);
            act.alive_any[j] = |paths[j].alive;
          end
          script[frame].push_back(act);
          act = new_action(ACT_ABORT, $urandom_range(1, 3));
        end else begin
          act = new_action(ACT_ABORT, $urandom_range(1, (size + 1) / 2));
        end
        script[frame].push_back(act);
        return;
      end
      k += size;
    end

    // Final metrics, with ties now and then
    act = new_action(ACT_FINAL, 1);
    act.active = '0;
    for (int j = 0; j < count; j++) act.active[j] = 1'b1;
    for (int j = 0; j < LIST_SIZE; j++) begin
      act.metric[j] = PM_W'(($urandom_range(3) == 0) ? $urandom_range(3) : $urandom_range(PM_MAX));
    end
    if (mode == MODE_PAIR && $urandom_range(1)) act.metric[flip_path] = '0;
    act.winner_valid = 1'b0;
    for (int j = 0; j < count; j++) begin
      if (|paths[j].alive) begin
        if (!act.winner_valid || act.metric[j] < act.metric[act.winner]) begin
          act.winner_valid = 1'b1;
          act.winner = PATH_W'(j);
        end
      end
    end
    if (act.winner_valid) begin
      act.ok_mask = paths[act.winner].alive;
      act.final_metric = act.metric[act.winner];
      act.payload = paths[act.winner].payload;
    end
    // The SFN check keeps exactly the code words whose two bits are expected
    true_kept = !sfn_check || (true_payload[6] == sfn_bits[0] && true_payload[24] == sfn_bits[1]);
    other_kept = !sfn_check || (other_payload[6] == sfn_bits[0] && other_payload[24] == sfn_bits[1]);
    act.must_pass = '0;
    if (follow_true && true_kept) act.must_pass[true_slot] = 1'b1;
    if (follow_true && paths[0].alive[true_slot] != true_kept) begin
      $display("FAIL tb_crc_node: model alive %b for the true codeword of slot %0d (A %0d)",
               paths[0].alive[true_slot], true_slot, a);
      errors++;
    end
    if (sfn_mode && paths[3].alive[0] != other_kept) begin
      $display("FAIL tb_crc_node: model alive %b for the other SFN's codeword", paths[3].alive[0]);
      errors++;
    end
    if (sfn_mode && !sfn_check && act.winner_valid) sfn_off_winners++;
    if (sfn_mode && sfn_check && act.winner_valid) begin
      if (int'(act.winner) > clones) sfn_winners[1]++;
      else sfn_winners[0]++;
    end
    if (sfn_mode && sfn_check && !act.winner_valid) sfn_no_winners++;
    if (mode == MODE_PAIR && act.winner_valid && act.winner == PATH_W'(flip_path) &&
        act.ok_mask != 4'b0010) begin
      $display("FAIL tb_crc_node: model ok mask %b for the flipped path", act.ok_mask);
      errors++;
    end
    script[frame].push_back(act);
  endtask

  // The frame's side: hand over its next action once the rules allow it
  task automatic drive_cycle();
    bit used_start;
    bit used_bit;
    bit used_node;
    bit used_final;
    bit used_abort;
    int first;

    start       = 1'b0;
    bit_valid   = 1'b0;
    node_valid  = 1'b0;
    final_valid = 1'b0;
    abort       = 1'b0;
    flush       = '0;
    restart     = '0;
    bit_parent  = 'x;
    bit_value   = 'x;
    bit_index   = 'x;
    node_bits   = 'x;
    node_parent = 'x;
    node_first  = 'x;
    node_count  = 'x;
    used_start  = 0;
    used_bit    = 0;
    used_node   = 0;
    used_final  = 0;
    used_abort  = 0;
    first       = $urandom_range(FRAMES - 1);
    for (int n = 0; n < FRAMES; n++) begin
      int f;
      action_t act;
      f = (first + n) % FRAMES;
      if (script[f].size() == 0 || waiting_stop[f]) continue;
      act = script[f][0];
      if (cycle - last_handoff[f] < act.gap) continue;
      case (act.kind)
        ACT_START: begin
          if (used_start) continue;
          used_start       = 1;
          start            = 1'b1;
          start_frame      = FRAME_W'(f);
          start_a          = act.a;
          start_kind       = act.dec_kind;
          start_crc_init   = act.crc_init;
          start_rnti       = act.rnti;
          start_rnti_valid = act.rnti_valid;
          start_sfn_check  = act.sfn_check;
          start_sfn_bits   = act.sfn_bits;
          start_info       = act.info;
          drop_frame(f);
          settled_alive[f] = LIST_SIZE'(1);
          settled_known[f] = 1'b1;
          last_due[f]      = cycle + 1;
        end
        ACT_BIT: begin
          int issue;
          if (used_bit) continue;
          used_bit   = 1;
          bit_valid  = 1'b1;
          bit_frame  = FRAME_W'(f);
          bit_parent = act.parent;
          bit_active = act.active;
          bit_index  = act.index;
          for (int j = 0; j < LIST_SIZE; j++) bit_value[j] = act.bits[j][0];
          issue = (free_at[f] > cycle) ? free_at[f] : cycle;
          if (issue > cycle) bits_queued++;
          free_at[f] = issue + 1;
          push_pulse(f, issue + 2, 1'b0, issue, act.alive_any);
          bits_sent++;
        end
        ACT_NODE: begin
          int steps;
          if (!node_ready[f]) begin
            node_waits++;
            continue;
          end
          if (used_node) continue;
          used_node   = 1;
          node_valid  = 1'b1;
          node_frame  = FRAME_W'(f);
          node_first  = K_W'(act.first);
          node_count  = NODE_COUNT_W'(act.count);
          node_bits   = act.bits;
          node_parent = act.parent;
          node_active = act.active;
          steps       = (act.count + 1) / 2;
          free_at[f]  = cycle + 1 + steps;
          push_pulse(f, cycle + steps + 2, 1'b1, cycle + 1, act.alive_any);
        end
        ACT_FINAL: begin
          if (used_final || !idle[f]) continue;
          used_final   = 1;
          final_valid  = 1'b1;
          final_frame  = FRAME_W'(f);
          final_metric = act.metric;
          final_active = act.active;
          finals.push_back('{due: cycle + 2, frame: f, ok_mask: act.ok_mask,
                           metric: act.final_metric, payload: act.payload,
                           winner_valid: act.winner_valid, winner: act.winner,
                           must_pass: act.must_pass});
        end
        ACT_RESTART: begin
          restart[f] = 1'b1;
          restarts++;
          drop_frame(f);
          settled_alive[f] = LIST_SIZE'(1);
          settled_known[f] = 1'b1;
          last_due[f]      = cycle + 1;
        end
        ACT_EARLY_TERM: begin
          // Wait for the frame's own check at the completion pulse
          waiting_stop[f] = 1;
          continue;
        end
        default: begin
          // The abort port takes one frame a cycle, the flush inputs any
          if ($urandom_range(1)) begin
            flush[f] = 1'b1;
            flushes++;
          end else begin
            if (used_abort) continue;
            used_abort  = 1;
            abort       = 1'b1;
            abort_frame = FRAME_W'(f);
          end
          drop_frame(f);
          for (int i = finals.size() - 1; i >= 0; i--) begin
            if (finals[i].frame == f && finals[i].due > cycle) finals.delete(i);
          end
        end
      endcase
      last_handoff[f] = cycle;
      void'(script[f].pop_front());
    end
  endtask

  function automatic void push_pulse(input int f, input int due, input bit node, input int issue,
                                     input logic [LIST_SIZE-1:0] alive);
    pulses[f].push_back('{due: due, node: node, issue: issue, alive_any: alive});
    last_due[f] = due;
    settled_alive[f] = alive;
  endfunction

  // An abort or a start in this cycle drops every step not yet applied
  function automatic void drop_frame(input int f);
    for (int i = pulses[f].size() - 1; i >= 0; i--) begin
      if (pulses[f][i].due > cycle) begin
        if (pulses[f][i].node && pulses[f][i].issue <= cycle) aborts_mid_node++;
        pulses[f].delete(i);
      end
    end
    free_at[f] = cycle + 1;
    last_due[f] = cycle + 1;
    settled_known[f] = 1'b0;
  endfunction

  // Checks on the settled outputs of this cycle
  task automatic check_cycle();
    begin
      int busy_frames;
      busy_frames = 0;
      for (int f = 0; f < FRAMES; f++) begin
        for (int i = 0; i < pulses[f].size(); i++) begin
          if (pulses[f][i].node && pulses[f][i].issue <= cycle && cycle < pulses[f][i].due - 1) begin
            busy_frames++;
            break;
          end
        end
      end
      if (busy_frames == FRAMES) both_busy_cycles++;
    end
    for (int f = 0; f < FRAMES; f++) begin
      bit expect_idle;
      bit expect_ready;
      expect_idle  = cycle >= last_due[f];
      expect_ready = cycle >= free_at[f];
      if (idle[f] !== expect_idle || node_ready[f] !== expect_ready) begin
        $display("FAIL cycle %0d: frame %0d idle %b ready %b, expected %b %b", cycle, f, idle[f],
                 node_ready[f], expect_idle, expect_ready);
        errors++;
      end
      if (pulses[f].size() != 0 && pulses[f][0].due < cycle) begin
        $display("FAIL cycle %0d: frame %0d completion due at %0d is missing", cycle, f,
                 pulses[f][0].due);
        errors++;
        void'(pulses[f].pop_front());
      end
      if (applied[f] === 1'b1) begin
        pulse_t expected;
        if (pulses[f].size() == 0 || pulses[f][0].due != cycle) begin
          $display("FAIL cycle %0d: frame %0d unexpected completion", cycle, f);
          errors++;
        end else begin
          expected = pulses[f].pop_front();
          pulses_checked++;
          if (alive_any[f] !== expected.alive_any) begin
            $display("FAIL cycle %0d: frame %0d alive %b after completion, expected %b", cycle, f,
                     alive_any[f], expected.alive_any);
            errors++;
          end
          // The frame stops on its own check of the alive bits
          if (waiting_stop[f] && pulses[f].size() == 0) begin
            if (alive_any[f] === '0) early_stops++;
            else begin
              $display("FAIL cycle %0d: frame %0d has a path alive past the killing bit", cycle, f);
              errors++;
            end
            waiting_stop[f] = 0;
            void'(script[f].pop_front());
            settled_known[f] = 1'b0;
          end
        end
      end else if (applied[f] !== 1'b0) begin
        $display("FAIL cycle %0d: frame %0d completion is %b", cycle, f, applied[f]);
        errors++;
      end
      if (expect_idle && settled_known[f] && alive_any[f] !== settled_alive[f]) begin
        $display("FAIL cycle %0d: frame %0d idle with alive %b, expected %b", cycle, f,
                 alive_any[f], settled_alive[f]);
        errors++;
      end
    end

    if ($isunknown(out_valid)) begin
      $display("FAIL cycle %0d: final valid unknown", cycle);
      errors++;
    end

    if (out_valid === 1'b1) begin
      final_expect_t expected;
      if (finals.size() == 0 || finals[0].due != cycle) begin
        $display("FAIL cycle %0d: unexpected final result", cycle);
        errors++;
      end else begin
        expected = finals.pop_front();
        finals_seen++;
        if (out_frame !== FRAME_W'(expected.frame) || out_ok_mask !== expected.ok_mask ||
            out_metric !== expected.metric || out_payload !== expected.payload ||
            out_winner_valid !== expected.winner_valid ||
            (expected.winner_valid && out_winner !== expected.winner)) begin
          $display(
              "FAIL cycle %0d: frame %0d ok %b metric %0d winner %b/%0d, expected %0d %b %0d %b/%0d",
              cycle, out_frame, out_ok_mask, out_metric, out_winner_valid, out_winner,
              expected.frame, expected.ok_mask, expected.metric, expected.winner_valid,
              expected.winner);
          errors++;
        end
        if (expected.winner_valid) winners_seen++;
        if (expected.must_pass != '0) begin
          passes_checked++;
          if (out_winner_valid !== 1'b1) begin
            $display("FAIL cycle %0d: the true codeword did not pass", cycle);
            errors++;
          end
        end
      end
    end else if (finals.size() != 0 && finals[0].due <= cycle) begin
      $display("FAIL cycle %0d: final result due at cycle %0d is missing", cycle, finals[0].due);
      errors++;
      void'(finals.pop_front());
    end
  endtask

  // Outcome counts of the two special decodes, read off the expected winners
  task automatic count_special(input action_t act, input mode_e mode);
    if (act.kind != ACT_FINAL || !act.winner_valid) return;
    if (mode == MODE_PAIR) begin
      if (act.ok_mask == 4'b0001) pair_winner[0]++;
      if (act.ok_mask == 4'b0010) pair_winner[1]++;
    end
    if (mode == MODE_PBCH) pbch_winners++;
  endtask

  initial begin
    int built;
    clear = 1'b0;
    abort = 1'b0;
    abort_frame = '0;
    flush = '0;
    restart = '0;
    with_restarts = $test$plusargs("restarts");
    start = 1'b0;
    start_frame = '0;
    start_a = '0;
    start_kind = DEC_DCI;
    start_crc_init = '0;
    start_rnti = '0;
    start_rnti_valid = '0;
    start_sfn_check = 1'b0;
    start_sfn_bits = '0;
    start_info = '0;
    bit_valid = 1'b0;
    bit_frame = '0;
    bit_parent = '0;
    bit_value = '0;
    bit_active = '0;
    bit_index = '0;
    node_valid = 1'b0;
    node_frame = '0;
    node_first = '0;
    node_count = '0;
    node_bits = '0;
    node_parent = '0;
    node_active = '0;
    final_valid = 1'b0;
    final_frame = '0;
    final_metric = '0;
    final_active = '0;
    for (int f = 0; f < FRAMES; f++) begin
      free_at[f] = 0;
      last_due[f] = 0;
      settled_alive[f] = '0;
      settled_known[f] = 1'b0;
      last_handoff[f] = -100;
      waiting_stop[f] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    built = 0;
    while (built < DECODES || script[0].size() != 0 || script[1].size() != 0 ||
           finals.size() != 0) begin
      @(negedge clk);
      check_cycle();
      for (int f = 0; f < FRAMES; f++) begin
        if (script[f].size() == 0 && built < DECODES) begin
          mode_e mode;
          mode = mode_e'(built % MODES);
          build_decode(f, mode);
          count_special(script[f][script[f].size()-1], mode);
          built++;
        end
      end
      drive_cycle();
    end
    repeat (20) begin
      @(negedge clk);
      check_cycle();
    end

    $display("tb_crc_node: %0d nodes, %0d leaf bits (%0d queued behind a node), %0d node waits",
             nodes_sent, bits_sent, bits_queued, node_waits);
    $display("tb_crc_node: %0d cycles with nodes in both frames, %0d payload-then-CRC steps",
             both_busy_cycles, cross_steps);
    $display("tb_crc_node: %0d completions, %0d finals, %0d with a winner, %0d true codewords",
             pulses_checked, finals_seen, winners_seen, passes_checked);
    $display("tb_crc_node: pair winners %0d under FFFF and %0d under FFFE, %0d PBCH winners",
             pair_winner[0], pair_winner[1], pbch_winners);
    $display("tb_crc_node: %0d early stops, %0d aborts in the middle of a node, %0d by flush, %0d restarts",
             early_stops, aborts_mid_node, flushes, restarts);
    $display("tb_crc_node: SFN check clears %0d paths by leaf bits, %0d in nodes, %0d as second bit",
             sfn_leaf_clears, sfn_node_clears, sfn_second_clears);
    $display("tb_crc_node: SFN decodes with a path off by one bit %0d, by two %0d, %0d early stops",
             sfn_one_differs, sfn_both_differ, sfn_stops);
    $display("tb_crc_node: SFN winners %0d true, %0d other, %0d none, %0d with the check off",
             sfn_winners[0], sfn_winners[1], sfn_no_winners, sfn_off_winners);
    if (with_restarts && restarts < DECODES / 6) begin
      $display("FAIL tb_crc_node: only %0d restarts", restarts);
      $fatal(1);
    end
    if (bits_queued == 0 || node_waits == 0 || both_busy_cycles == 0 || cross_steps == 0 ||
        pair_winner[0] == 0 || pair_winner[1] == 0 || pbch_winners == 0 ||
        early_stops < DECODES / MODES / 2 || aborts_mid_node < DECODES / MODES / 2 ||
        flushes == 0 ||
        passes_checked < DECODES / 3) begin
      $display("FAIL tb_crc_node: a scenario was not reached");
      $fatal(1);
    end
    if (sfn_leaf_clears == 0 || sfn_node_clears == 0 || sfn_second_clears == 0 ||
        sfn_one_differs == 0 || sfn_both_differ == 0 || sfn_stops == 0 || sfn_winners[0] == 0 ||
        sfn_winners[1] == 0 || sfn_no_winners == 0 || sfn_off_winners == 0) begin
      $display("FAIL tb_crc_node: a scenario was not reached");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL tb_crc_node: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_crc_node");
    $finish;
  end

endmodule
