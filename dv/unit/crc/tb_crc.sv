// rsl_crc_et against a behavioural model of the accumulators, alive bits and winner
module tb_crc;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;
  import tb_crc_ref_pkg::*;

  localparam int DECODES = 600;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef enum {
    ACT_START,
    ACT_BIT,
    ACT_FINAL,
    ACT_ABORT
  } action_e;

  typedef struct {
    action_e                           kind;
    logic [A_W-1:0]                    a;
    dec_kind_e                         dec_kind;
    logic [CRC_W-1:0]                  crc_init;
    logic [RNTI_SLOTS-1:0][RNTI_W-1:0] rnti;
    logic [RNTI_SLOTS-1:0]             rnti_valid;
    logic [LIST_SIZE-1:0][PATH_W-1:0]  parent;
    logic [LIST_SIZE-1:0]              bits;
    logic [LIST_SIZE-1:0]              active;
    logic [K_W-1:0]                    index;
    logic [LIST_SIZE-1:0][PM_W-1:0]    metric;
    logic [LIST_SIZE-1:0]              alive_any;
    logic [RNTI_SLOTS-1:0]             ok_mask;
    logic [PM_W-1:0]                   final_metric;
    logic [A_MAX-1:0]                  payload;
    logic                              winner_valid;
    logic [PATH_W-1:0]                 winner;
    logic [RNTI_SLOTS-1:0]             must_pass;
  } action_t;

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
    int                   due;
    logic                 known;
    logic [LIST_SIZE-1:0] alive_any;
  } alive_expect_t;

  // Model path state
  typedef struct {
    logic [CRC_W-1:0]      acc;
    logic [RNTI_SLOTS-1:0] alive;
    logic [A_MAX-1:0]      payload;
  } path_t;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  int                                            cycle = 0;
  int                                            errors = 0;
  int                                            finals_seen = 0;
  int                                            winners_seen = 0;
  int                                            passes_checked = 0;
  int                                            ties_seen = 0;
  int                                            aborted_finals = 0;
  int                                            alive_checks = 0;

  logic                                          clear;
  logic                                          abort;
  logic          [   FRAME_W-1:0]                abort_frame;
  logic                                          start;
  logic          [   FRAME_W-1:0]                start_frame;
  logic          [       A_W-1:0]                start_a;
  dec_kind_e                                     start_kind;
  logic          [     CRC_W-1:0]                start_crc_init;
  logic          [RNTI_SLOTS-1:0][   RNTI_W-1:0] start_rnti;
  logic          [RNTI_SLOTS-1:0]                start_rnti_valid;
  logic                                          bit_valid;
  logic          [   FRAME_W-1:0]                bit_frame;
  logic          [ LIST_SIZE-1:0][   PATH_W-1:0] bit_parent;
  logic          [ LIST_SIZE-1:0]                bit_value;
  logic          [ LIST_SIZE-1:0]                bit_active;
  logic          [       K_W-1:0]                bit_index;
  logic          [    FRAMES-1:0][LIST_SIZE-1:0] alive_any;
  logic                                          final_valid;
  logic          [   FRAME_W-1:0]                final_frame;
  logic          [ LIST_SIZE-1:0][     PM_W-1:0] final_metric;
  logic          [ LIST_SIZE-1:0]                final_active;
  logic                                          out_valid;
  logic          [   FRAME_W-1:0]                out_frame;
  logic          [RNTI_SLOTS-1:0]                out_ok_mask;
  logic          [      PM_W-1:0]                out_metric;
  logic          [     A_MAX-1:0]                out_payload;
  logic                                          out_winner_valid;
  logic          [    PATH_W-1:0]                out_winner;

  action_t                                       script             [FRAMES] [$];
  final_expect_t                                 finals             [     $];
  alive_expect_t                                 alive_queue        [FRAMES] [$];
  alive_expect_t                                 alive_now          [FRAMES];
  logic                                          final_in_flight    [FRAMES];

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_crc: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Leaf bits only, so the table lookups of a node are never made
  rsl_crc_et u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_abort             (abort),
      .i_abort_frame       (abort_frame),
      .i_flush             ('0),
      .i_start             (start),
      .i_start_frame       (start_frame),
      .i_a                 (start_a),
      .i_kind              (start_kind),
      .i_crc_init          (start_crc_init),
      .i_rnti              (start_rnti),
      .i_rnti_valid        (start_rnti_valid),
      .i_sfn_check         (1'b0),
      .i_sfn_bits          ('0),
      .i_restart           ('0),
      .i_bit_valid         (bit_valid),
      .i_bit_frame         (bit_frame),
      .i_parent            (bit_parent),
      .i_bit               (bit_value),
      .i_active            (bit_active),
      .i_index             (bit_index),
      .i_node_valid        (1'b0),
      .i_node_frame        ('0),
      .i_node_first        ('0),
      .i_node_count        ('0),
      .i_node_bits         ('0),
      .i_node_parent       ('0),
      .i_node_active       ('0),
      .o_node_ready        (),
      .o_lookup_valid      (),
      .o_lookup_first      (),
      .i_lookup_index      ('0),
      .o_alive_any         (alive_any),
      .o_applied           (),
      .o_idle              (),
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

  function automatic action_t new_action(input action_e kind);
    action_t act;
    act.kind         = kind;
    act.a            = '0;
    act.dec_kind     = DEC_DCI;
    act.crc_init     = '0;
    act.rnti         = '0;
    act.rnti_valid   = '0;
    act.parent       = '0;
    act.bits         = '0;
    act.active       = '0;
    act.index        = '0;
    act.metric       = '0;
    act.alive_any    = '0;
    act.ok_mask      = '0;
    act.final_metric = '0;
    act.payload      = '0;
    act.winner_valid = 1'b0;
    act.winner       = '0;
    act.must_pass    = '0;
    return act;
  endfunction

  // Build one decode as a list of actions, running the model alongside
  task automatic build_decode(input int frame, input int mode);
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
    logic [A_MAX-1:0] true_payload;
    logic [CRC_W-1:0] true_crc;
    logic [CRC_W-1:0] pattern[RNTI_SLOTS];
    logic [RNTI_SLOTS-1:0] slot_mask;
    bit pbch;
    bit follow_true;
    bit abort_early;

    // Decode header
    pbch = ($urandom_range(4) == 0);
    a = pbch ? PBCH_A : $urandom_range(1, A_MAX);
    if ($urandom_range(9) == 0) a = A_MAX;
    k_total = a + CRC_W;
    act = new_action(ACT_START);
    act.a = A_W'(a);
    act.dec_kind = pbch ? DEC_PBCH : DEC_DCI;
    act.crc_init = pbch ? CRC_W'($urandom) : dci_init(a);
    for (int s = 0; s < RNTI_SLOTS; s++) act.rnti[s] = RNTI_W'($urandom);
    act.rnti_valid = RNTI_SLOTS'($urandom_range(1, (1 << RNTI_SLOTS) - 1));
    if (mode == 2) begin
      // Two RNTIs a bit apart, true DCI under the first
      act.rnti[0] = 16'hFFFF;
      act.rnti[1] = 16'hFFFE;
      act.rnti_valid = 4'b0011;
    end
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
    act.alive_any = LIST_SIZE'(1);
    script[frame].push_back(act);

    // True codeword for one slot, by plain shift-register CRC
    true_slot = 0;
    for (int s = RNTI_SLOTS - 1; s >= 0; s--) begin
      if (slot_mask[s] && $urandom_range(1)) true_slot = s;
    end
    if (!slot_mask[true_slot]) begin
      for (int s = RNTI_SLOTS - 1; s >= 0; s--) if (slot_mask[s]) true_slot = s;
    end
    if (mode == 2) true_slot = 0;
    true_payload = '0;
    true_crc = '0;
    if (!pbch) for (int i = 0; i < CRC_W; i++) true_crc = crc_shift(true_crc, 1'b1);
    for (int i = 0; i < a; i++) begin
      true_payload[i] = $urandom_range(1);
      true_crc = crc_shift(true_crc, true_payload[i]);
    end
    if (!pbch) true_crc = true_crc ^ CRC_W'(act.rnti[true_slot]);

    // Payload bits first so the CRC can pass, or any order
    for (int i = 0; i < a; i++) order.push_back(i);
    order.shuffle();
    for (int j = 0; j < CRC_W; j++) crc_order.push_back(a + j);
    if (mode != 2) crc_order.shuffle();
    foreach (crc_order[i]) order.push_back(crc_order[i]);
    if (mode == 1) order.shuffle();
    follow_true = (mode != 1);
    clones = $urandom_range(2);
    flip_path = (mode == 2) ? 1 + clones : -1;
    abort_early = ($urandom_range(15) == 0);

    // Information bits
    count = 1;
    for (int step = 0; step < k_total; step++) begin
      int index;
      int new_count;
      int row;
      bit true_bit;
      index = order[step];
      row = a + CRC_W - 1 - index;
      true_bit = (index < a) ? true_payload[index] : true_crc[CRC_W-1-(index-a)];
      new_count = (2 * count > LIST_SIZE) ? LIST_SIZE : 2 * count;
      act = new_action(ACT_BIT);
      act.index = K_W'(index);
      for (int j = 0; j < LIST_SIZE; j++) begin
        act.active[j] = (j < new_count);
        act.parent[j] = PATH_W'($urandom_range(count - 1));
        act.bits[j]   = $urandom_range(1);
        if (!act.active[j]) act.parent[j] = PATH_W'($urandom);
        if (follow_true && j <= clones) begin
          act.parent[j] = '0;
          act.bits[j]   = true_bit;
        end
        if (j == flip_path) begin
          act.parent[j] = '0;
          act.bits[j]   = (step == k_total - 1) ? !true_bit : true_bit;
        end
      end
      // The CRC bit that is flipped must come last
      if (mode == 2 && step == k_total - 1 && index != a + CRC_W - 1) begin
        $display("FAIL tb_crc: the flipped bit is not the last CRC bit");
        errors++;
      end

      for (int j = 0; j < LIST_SIZE; j++) begin
        path_t source;
        source = paths[act.parent[j]];
        next_paths[j] = source;
        if (index < a) begin
          if (act.bits[j]) next_paths[j].acc = source.acc ^ crc_row(row);
          next_paths[j].payload[index] = act.bits[j];
        end else begin
          for (int s = 0; s < RNTI_SLOTS; s++) begin
            if (act.bits[j] != (source.acc[row] ^ pattern[s][row])) next_paths[j].alive[s] = 1'b0;
          end
        end
        if (!act.active[j]) next_paths[j].alive = '0;
      end
      paths = next_paths;
      for (int j = 0; j < LIST_SIZE; j++) act.alive_any[j] = |paths[j].alive;
      count = new_count;
      script[frame].push_back(act);

      if (abort_early && step == k_total / 2) begin
        act = new_action(ACT_ABORT);
        script[frame].push_back(act);
        return;
      end
    end

    // Final metrics, with ties now and then
    act = new_action(ACT_FINAL);
    act.active = '0;
    for (int j = 0; j < count; j++) act.active[j] = 1'b1;
    for (int j = 0; j < LIST_SIZE; j++) begin
      act.metric[j] = PM_W'(($urandom_range(3) == 0) ? $urandom_range(3) : $urandom_range(PM_MAX));
    end
    if (mode == 2 && $urandom_range(1)) begin
      act.metric[flip_path] = '0;
    end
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
    // A path that carries the true codeword must pass its slot
    act.must_pass = '0;
    if (follow_true) act.must_pass[true_slot] = 1'b1;
    if (follow_true && !paths[0].alive[true_slot]) begin
      $display("FAIL tb_crc: model drops the true codeword of slot %0d (A %0d)", true_slot, a);
      errors++;
    end
    if (mode == 2 && act.winner_valid && act.winner == PATH_W'(flip_path) &&
        act.ok_mask != 4'b0010) begin
      $display("FAIL tb_crc: model ok mask %b for the flipped path", act.ok_mask);
      errors++;
    end
    for (int j = 0; j < count; j++) begin
      if (act.winner_valid && j != act.winner && (|paths[j].alive) &&
          act.metric[j] == act.metric[act.winner]) begin
        ties_seen++;
        break;
      end
    end
    script[frame].push_back(act);

    // Now and then an abort chases the final request
    if ($urandom_range(7) == 0) begin
      act = new_action(ACT_ABORT);
      script[frame].push_back(act);
    end
  endtask

  // One action of each kind and one per frame in a cycle
  task automatic drive_cycle(input int idle_percent);
    bit used_start;
    bit used_bit;
    bit used_final;
    bit used_abort;
    int first;

    start       = 1'b0;
    bit_valid   = 1'b0;
    final_valid = 1'b0;
    abort       = 1'b0;
    bit_parent  = 'x;
    bit_value   = 'x;
    bit_index   = 'x;
    used_start  = 0;
    used_bit    = 0;
    used_final  = 0;
    used_abort  = 0;
    first       = $urandom_range(FRAMES - 1);
    for (int n = 0; n < FRAMES; n++) begin
      int f;
      action_t act;
      f = (first + n) % FRAMES;
      if (script[f].size() == 0 || $urandom_range(99) < idle_percent) continue;
      act = script[f][0];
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
          alive_queue[f].push_back('{due: cycle + 1, known: 1'b1, alive_any: act.alive_any});
        end
        ACT_BIT: begin
          if (used_bit) continue;
          used_bit   = 1;
          bit_valid  = 1'b1;
          bit_frame  = FRAME_W'(f);
          bit_parent = act.parent;
          bit_value  = act.bits;
          bit_active = act.active;
          bit_index  = act.index;
          alive_queue[f].push_back('{due: cycle + 2, known: 1'b1, alive_any: act.alive_any});
        end
        ACT_FINAL: begin
          if (used_final) continue;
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
        default: begin
          if (used_abort) continue;
          used_abort  = 1;
          abort       = 1'b1;
          abort_frame = FRAME_W'(f);
          alive_queue[f].delete();
          alive_now[f].known = 1'b0;
          for (int i = finals.size() - 1; i >= 0; i--) begin
            if (finals[i].frame == f && finals[i].due > cycle) begin
              finals.delete(i);
              aborted_finals++;
            end
          end
        end
      endcase
      void'(script[f].pop_front());
    end
  endtask

  // Checks on the settled outputs of this cycle
  task automatic check_cycle();
    for (int f = 0; f < FRAMES; f++) begin
      while (alive_queue[f].size() != 0 && alive_queue[f][0].due <= cycle) begin
        alive_now[f] = alive_queue[f].pop_front();
      end
      if (alive_now[f].known) begin
        alive_checks++;
        if (alive_any[f] !== alive_now[f].alive_any) begin
          $display("FAIL cycle %0d: frame %0d alive %b, expected %b", cycle, f, alive_any[f],
                   alive_now[f].alive_any);
          errors++;
        end
      end
    end

    if ($isunknown(out_valid)) begin
      $display("FAIL cycle %0d: final result valid unknown", cycle);
      errors++;
    end
    if (out_valid) begin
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
        if (out_payload !== expected.payload) begin
          $display("FAIL cycle %0d: payload %h, expected %h", cycle, out_payload, expected.payload);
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

  initial begin
    int built;
    clear = 1'b0;
    abort = 1'b0;
    abort_frame = '0;
    start = 1'b0;
    start_frame = '0;
    start_a = '0;
    start_kind = DEC_DCI;
    start_crc_init = '0;
    start_rnti = '0;
    start_rnti_valid = '0;
    bit_valid = 1'b0;
    bit_frame = '0;
    bit_parent = '0;
    bit_value = '0;
    bit_active = '0;
    bit_index = '0;
    final_valid = 1'b0;
    final_frame = '0;
    final_metric = '0;
    final_active = '0;
    for (int f = 0; f < FRAMES; f++) begin
      alive_now[f] = '{due: 0, known: 1'b0, alive_any: '0};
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
          build_decode(f, built % 3);
          built++;
        end
      end
      drive_cycle((built / 100) % 2 == 0 ? 0 : 30);
    end
    repeat (4) begin
      @(negedge clk);
      check_cycle();
    end

    // Clear drops a final in flight
    @(negedge clk);
    final_valid  = 1'b1;
    final_frame  = '0;
    final_active = '1;
    @(negedge clk);
    check_cycle();
    final_valid = 1'b0;
    clear = 1'b1;
    @(negedge clk);
    check_cycle();
    clear = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check_cycle();
    end

    $display("tb_crc: %0d finals, %0d with a winner, %0d true codewords, %0d ties, %0d aborted",
             finals_seen, winners_seen, passes_checked, ties_seen, aborted_finals);
    $display("tb_crc: %0d alive checks", alive_checks);
    if (winners_seen < DECODES / 3 || passes_checked < DECODES / 3 || ties_seen == 0 ||
        aborted_finals == 0) begin
      $display("FAIL tb_crc: too few decodes reached a winner");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL tb_crc: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_crc");
    $finish;
  end

endmodule
