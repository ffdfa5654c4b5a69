// Result writer against random staging commands and UCI completions, then a full result ring,
// saturated slot counts and a soft reset
module tb_writer;
  timeunit 1ns; timeprecision 1ps;

  import rsl_pkg::*;
  import rsl_seq_pkg::*;

  localparam int ENTRIES = 64;
  localparam int COMMANDS = 20000;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic                    stage_valid;
  logic                    stage_ready;
  stage_cmd_t              stage;
  logic                    uci_done_valid;
  logic                    uci_done_ready;
  uci_done_t               uci_done;
  logic                    rec_valid;
  logic                    rec_ready;
  logic       [DESC_W-1:0] rec;
  logic       [TIME_W-1:0] time_now;
  logic                    handoff_valid;
  handoff_t                handoff;
  logic                    direct_room;

  rsl_result_writer #(
      .TABLE_ENTRIES(ENTRIES)
  ) u_writer (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_time          (time_now),
      .i_stage_valid   (stage_valid),
      .o_stage_ready   (stage_ready),
      .i_stage         (stage),
      .i_uci_done_valid(uci_done_valid),
      .o_uci_done_ready(uci_done_ready),
      .i_uci_done      (uci_done),
      .o_rec_valid     (rec_valid),
      .i_rec_ready     (rec_ready),
      .o_rec           (rec),
      .o_handoff_valid (handoff_valid),
      .o_handoff       (handoff),
      .o_direct_room   (direct_room)
  );

  // Model of one staged candidate
  typedef struct {
    bit               open;
    bit               held;
    bit               ctx;
    logic [TAG_W-1:0] tag;
    logic [15:0]      slot;
    logic [15:0]      ring;
    logic [15:0]      rnti0;
    logic [7:0]       a0;
    bit               ok;
    logic [15:0]      rnti;
    logic [7:0]       a;
    logic [PM_W-1:0]  metric;
    int               list_size;
    bit               size_index;
    logic [1:0]       rnti_slot;
    logic [A_MAX-1:0] payload;
  } staged_t;

  // Expected record, with the cycles field bounded by the take and the hand-off
  typedef struct {
    logic [DESC_W-1:0] bits;
    bit                timed;
    bit                started;
    logic [TIME_W-1:0] start;
    logic [TIME_W-1:0] taken;
    bit                frees;
    int                entry;
    bit                ends;
    bit                ctx;
  } expect_t;

  staged_t staged[ENTRIES];
  int counts[2][4];
  expect_t expected_q[$];
  bit handoff_due = 0;
  expect_t handoff_expected;
  int merges = 0;
  int replaced = 0;
  int first_pass_ok = 0;
  int first_pass_beaten = 0;
  int records = 0;
  int history_records[4] = '{0, 0, 0, 0};

  task automatic fail(input string message);
    errors++;
    $display("FAIL tb_writer cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [A_MAX-1:0] low_bits(int a);
    logic [A_MAX-1:0] mask;
    mask = '0;
    for (int k = 0; k < a && k < A_MAX; k++) mask[k] = 1'b1;
    return mask;
  endfunction

  function automatic logic [CYCLES_W-1:0] saturated(longint difference);
    if (difference >= (64'd1 << CYCLES_W)) return '1;
    return CYCLES_W'(difference);
  endfunction

  // Slot counts saturate at 255
  function automatic logic [7:0] count_field(int count);
    return (count > 255) ? 8'd255 : 8'(count);
  endfunction

  function automatic expect_t plain(input logic [DESC_W-1:0] bits);
    expect_t e;
    e = '{default: 0};
    e.bits = bits;
    return e;
  endfunction

  // Random command that the sequencer could send next
  function automatic stage_cmd_t random_command();
    stage_cmd_t c;
    int entry;
    int pick;
    c = '0;
    entry = $urandom_range(0, 7) * 8 + $urandom_range(0, 1);
    pick = $urandom_range(0, 99);
    c.entry = ENTRY_W'(entry);
    c.slot_ctx = staged[entry].open ? staged[entry].ctx : 1'($urandom);
    if (staged[entry].held && pick < 70) pick = 70 + pick % 30;
    if (!staged[entry].open) begin
      if (pick < 70) begin
        c.op = STAGE_OPEN;
        c.counted = 1'b1;
        c.tag = 8'($urandom);
        c.slot = 16'($urandom);
        c.ring_index = 16'($urandom);
        c.rnti = 16'($urandom);
        c.a = ($urandom_range(0, 3) == 0) ? 8'(PBCH_A) : 8'($urandom_range(1, 140));
      end else if (pick < 85) begin
        c.op = STAGE_RECORD;
        c.status = ($urandom_range(0, 1) == 0) ? STATUS_ERROR : STATUS_LATE;
        c.counted = 1'($urandom);
        c.fast_nodes = 1'($urandom);
        c.adaptive_list = 1'($urandom);
        c.tag = 8'($urandom);
        c.slot = 16'($urandom);
        c.ring_index = 16'($urandom);
        c.rnti = 16'($urandom);
        c.a = 8'($urandom);
      end else if (pick < 92) begin
        c.op = STAGE_SLOT_DONE;
        c.fast_nodes = 1'($urandom);
        c.adaptive_list = 1'($urandom);
        c.tag = 8'($urandom);
        c.slot = 16'($urandom);
        c.ring_index = 16'($urandom);
      end else begin
        c.op = STAGE_UCI_ERROR;
        c.status = STATUS_ERROR;
        c.tag = 8'($urandom);
        c.ring_index = 16'($urandom);
      end
    end else if (pick < 75) begin
      c.op = STAGE_MERGE;
      c.status = STATUS_OK;
      c.rnti = 16'($urandom);
      c.a = (staged[entry].a0 == 8'(PBCH_A)) ? 8'(PBCH_A) : 8'($urandom_range(1, 140));
      c.metric = PM_W'(($urandom_range(0, 1) == 0) ? 300 : $urandom_range(0, 1023));
      c.list_size = ($urandom_range(0, 1) == 0) ? LIST_FIELD_W'(FIRST_PASS_LIST) :
          LIST_FIELD_W'(LIST_SIZE);
      c.size_index = 1'($urandom);
      c.rnti_slot = 2'($urandom);
      c.payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
    end else begin
      c.op = STAGE_COMPLETE;
      c.rule = ($urandom_range(0, 1) == 0) ? RULE_BEST : RULE_LATE_UNLESS_OK;
      c.fast_nodes = 1'($urandom);
      c.adaptive_list = 1'($urandom);
      c.started = ($urandom_range(0, 3) != 0);
      c.start_time = time_now -
          TIME_W'(($urandom_range(0, 3) == 0) ? $urandom : $urandom_range(0, 5000));
      // A pbch of a history candidate brings its keep entry and pass report
      if ((staged[entry].a0 == 8'(PBCH_A)) && ($urandom_range(0, 1) == 0)) begin
        c.hist.history = 1'b1;
        c.hist.keep_entry = 2'($urandom_range(0, 3));
        c.hist.report.kept = 1'($urandom_range(0, 1));
        c.hist.report.combined_mask = 4'($urandom_range(0, 15));
      end
    end
    return c;
  endfunction

  // Apply a taken command to the model, queueing the record it produces
  task automatic apply(input stage_cmd_t c);
    int entry;
    result_rec_t r;
    slot_done_rec_t sd;
    uci_done_rec_t ud;
    expect_t e;
    entry = int'(c.entry);
    e = '{default: 0};
    r = '0;
    sd = '0;
    ud = '0;
    case (c.op)
      STAGE_OPEN: begin
        staged[entry] = '{default: 0};
        staged[entry].open = 1;
        staged[entry].ctx = c.slot_ctx;
        staged[entry].tag = c.tag;
        staged[entry].slot = c.slot;
        staged[entry].ring = c.ring_index;
        staged[entry].rnti0 = c.rnti;
        staged[entry].a0 = c.a;
        staged[entry].rnti = c.rnti;
        staged[entry].a = c.a;
      end
      STAGE_MERGE: begin
        bit better;
        staged_t s;
        s = staged[entry];
        merges++;
        better = !s.ok || (c.metric < s.metric) ||
            ((c.metric == s.metric) && (c.size_index < s.size_index)) ||
            ((c.metric == s.metric) && (c.size_index == s.size_index) && (c.rnti_slot < s.rnti_slot));
        if (s.ok && (s.list_size != int'(c.list_size))) begin
          if (better) first_pass_beaten++;
        end
        if (better) begin
          replaced++;
          staged[entry].ok = 1;
          staged[entry].rnti = c.rnti;
          staged[entry].a = c.a;
          staged[entry].metric = c.metric;
          staged[entry].list_size = int'(c.list_size);
          staged[entry].size_index = c.size_index;
          staged[entry].rnti_slot = c.rnti_slot;
          staged[entry].payload = c.payload;
        end
      end
      STAGE_COMPLETE: begin
        staged_t s;
        s = staged[entry];
        r.kind = REC_RESULT;
        r.status = s.ok ? STATUS_OK : ((c.rule == RULE_BEST) ? STATUS_NODCI : STATUS_LATE);
        r.tag = s.tag;
        r.slot = s.slot;
        r.ring_index = s.ring;
        r.rnti = s.ok ? s.rnti : s.rnti0;
        r.a = s.ok ? s.a : s.a0;
        r.metric = s.ok ? s.metric : '0;
        r.payload = s.ok ? PAYLOAD_FIELD_W'(s.payload & low_bits(int'(s.a))) : '0;
        // Record bits 145:144 keep entry, 146 kept, 151:148 combined mask, in
        // ok and nodci records only (payload bit k is record bit 112 + k)
        if (c.hist.history && (r.status != STATUS_LATE)) begin
          r.payload[145-112-:2] = c.hist.keep_entry;
          r.payload[146-112] = c.hist.report.kept;
          r.payload[151-112-:4] = c.hist.report.combined_mask;
        end
        if (c.hist.history) history_records[r.status]++;
        r.fast_nodes = c.fast_nodes;
        r.adaptive_list = c.adaptive_list;
        r.list_size = s.ok ? LIST_FIELD_W'(s.list_size) : 4'd8;
        if (s.ok && s.list_size == 2) first_pass_ok++;
        counts[s.ctx][r.status]++;
        e.bits = DESC_W'(r);
        e.timed = 1;
        e.started = c.started;
        e.start = c.start_time;
        e.taken = time_now;
        e.frees = 1;
        e.entry = entry;
        e.ctx = s.ctx;
        expected_q.push_back(e);
        staged[entry].open = 0;
        staged[entry].held = 1;
      end
      STAGE_RECORD: begin
        r.kind = REC_RESULT;
        r.status = c.status;
        r.tag = c.tag;
        r.slot = c.slot;
        r.ring_index = c.ring_index;
        r.rnti = c.rnti;
        r.a = c.a;
        r.fast_nodes = c.fast_nodes;
        r.adaptive_list = c.adaptive_list;
        r.list_size = 4'd8;
        if (c.counted) counts[c.slot_ctx][c.status]++;
        expected_q.push_back(plain(DESC_W'(r)));
      end
      STAGE_SLOT_DONE: begin
        sd.kind = REC_SLOT_DONE;
        sd.status = STATUS_OK;
        sd.tag = c.tag;
        sd.slot = c.slot;
        sd.ring_index = c.ring_index;
        sd.fast_nodes = c.fast_nodes;
        sd.adaptive_list = c.adaptive_list;
        sd.ok_count = count_field(counts[c.slot_ctx][0]);
        sd.nodci_count = count_field(counts[c.slot_ctx][1]);
        sd.late_count = count_field(counts[c.slot_ctx][2]);
        sd.error_count = count_field(counts[c.slot_ctx][3]);
        counts[c.slot_ctx] = '{0, 0, 0, 0};
        e = plain(DESC_W'(sd));
        e.ends = 1;
        e.ctx = c.slot_ctx;
        expected_q.push_back(e);
      end
      default: begin
        ud.kind = REC_UCI_DONE;
        ud.status = STATUS_ERROR;
        ud.tag = c.tag;
        ud.ring_index = c.ring_index;
        expected_q.push_back(plain(DESC_W'(ud)));
      end
    endcase
  endtask

  // Records and hand-offs seen after the clock edge
  task automatic observe();
    if (handoff_due) begin
      if (handoff_valid !== 1'b1) begin
        fail("no hand-off the cycle after a record was taken");
      end else if (handoff_expected.frees &&
                   (handoff.frees_entry !== 1'b1 || handoff.ends_slot !== 1'b0 ||
                    $isunknown(handoff.entry) || int'(handoff.entry) != handoff_expected.entry)) begin
        fail($sformatf(
             "hand-off of entry %0d expected, got frees %0b entry %0d ends %0b",
             handoff_expected.entry,
             handoff.frees_entry,
             handoff.entry,
             handoff.ends_slot
             ));
      end else if (handoff_expected.ends &&
                   (handoff.ends_slot !== 1'b1 || handoff.frees_entry !== 1'b0 ||
                    handoff.slot_ctx !== handoff_expected.ctx)) begin
        fail($sformatf("slot_done hand-off of context %0d expected", handoff_expected.ctx));
      end
      if (handoff_valid && handoff.frees_entry) staged[int'(handoff.entry)].held = 0;
    end else if (handoff_valid !== 1'b0) begin
      fail("hand-off with no record taken before it");
    end
    handoff_due = 0;

    if (rec_valid && rec_ready) begin
      records++;
      if (expected_q.size() == 0) begin
        fail("record with none expected");
      end else begin
        expect_t expected;
        result_rec_t got;
        expected = expected_q.pop_front();
        got = result_rec_t'(rec);
        if (expected.timed) begin
          logic [CYCLES_W-1:0] low;
          logic [CYCLES_W-1:0] high;
          low = expected.started ? saturated(longint'(TIME_W'(expected.taken - expected.start))) :
              '0;
          high = expected.started ? saturated(longint'(TIME_W'(time_now - expected.start))) : '0;
          if ($isunknown(got.cycles) || got.cycles < low || got.cycles > high) begin
            fail($sformatf(
                 "record %0d cycles %0d outside [%0d, %0d]", records, got.cycles, low, high));
          end
          got.cycles = '0;
        end
        if (DESC_W'(got) !== expected.bits) begin
          fail($sformatf("record %0d\n  got      %h\n  expected %h", records, rec, expected.bits));
        end
        handoff_due = expected.frees || expected.ends;
        handoff_expected = expected;
      end
    end
  endtask

  // Offers one staging command from the next falling edge until it is taken or
  // 20 cycles have passed
  task automatic offer_stage(input stage_cmd_t c, input longint time_base, output int waited);
    @(negedge clk);
    time_now = TIME_W'(time_base + longint'(cycle));
    stage = c;
    stage_valid = 1;
    waited = 0;
    forever begin
      #0.1;
      observe();
      waited++;
      if (stage_ready || waited >= 20) break;
      @(negedge clk);
      time_now = TIME_W'(time_base + longint'(cycle));
    end
  endtask

  initial begin
    int sent;
    int rec_percent;
    int stage_percent;
    bit stage_taken;
    bit uci_taken;
    bit stage_ready_early;
    bit uci_ready_early;
    int stage_passed;
    int uci_passed;
    longint time_base;

    sent = 0;
    rec_percent = 70;
    stage_percent = 80;
    stage_taken = 0;
    uci_taken = 0;
    stage_passed = 0;
    uci_passed = 0;
    time_base = 64'd4000000000 + longint'($urandom_range(0, 1000));
    stage_valid = 0;
    stage = '0;
    uci_done_valid = 0;
    uci_done = '0;
    rec_ready = 0;
    time_now = '0;
    foreach (staged[e]) staged[e] = '{default: 0};
    counts = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};

    repeat (4) @(negedge clk);
    rst_n = 1;

    while (sent < COMMANDS || expected_q.size() != 0 || stage_valid || uci_done_valid) begin
      @(negedge clk);
      time_now = TIME_W'(time_base + longint'(cycle));
      stage_ready_early = stage_ready;
      uci_ready_early = uci_done_ready;

      if (stage_taken) begin
        stage_valid = 0;
        stage_taken = 0;
      end
      if (uci_taken) begin
        uci_done_valid = 0;
        uci_taken = 0;
      end

      // Phases of backpressure
      if ((cycle % 3000) == 0) begin
        rec_percent   = $urandom_range(5, 100);
        stage_percent = $urandom_range(20, 100);
      end

      if (!stage_valid && sent < COMMANDS && ($urandom_range(0, 99) < stage_percent)) begin
        stage = random_command();
        stage_valid = 1;
      end
      if (!uci_done_valid && sent < COMMANDS && ($urandom_range(0, 99) < 10)) begin
        uci_done.status = ($urandom_range(0, 3) == 0) ? STATUS_ERROR : STATUS_OK;
        uci_done.tag = 8'($urandom);
        uci_done.ring_index = 16'($urandom);
        uci_done.admit_time = time_now -
            TIME_W'(($urandom_range(0, 3) == 0) ? $urandom : $urandom_range(0, 5000));
        uci_done_valid = 1;
      end
      rec_ready = ($urandom_range(0, 99) < rec_percent);

      #0.1;

      // Readies come from the writer's registers, one channel at a time
      if (stage_ready !== stage_ready_early || uci_done_ready !== uci_ready_early) begin
        fail("a ready changed with the inputs of its own cycle");
      end
      if (stage_ready && uci_done_ready) fail("intake offered to both channels");

      // While one channel waits, the other is served at most once. A staging
      // command may pass more often while a completion has no room, which
      // direct_room low covers.
      if (stage_valid && stage_ready && uci_done_valid && direct_room) uci_passed++;
      if (uci_done_valid && uci_done_ready && stage_valid) stage_passed++;
      if (uci_passed > 1) fail("uci_done passed over twice by staging commands");
      if (stage_passed > 1) fail("staging command passed over twice by uci_done");

      if (stage_valid && stage_ready) begin
        apply(stage);
        sent++;
        stage_taken  = 1;
        stage_passed = 0;
      end
      if (uci_done_valid && uci_done_ready) begin
        uci_done_rec_t ud;
        ud = '0;
        ud.kind = REC_UCI_DONE;
        ud.status = uci_done.status;
        ud.tag = uci_done.tag;
        ud.ring_index = uci_done.ring_index;
        ud.cycles = saturated(longint'(TIME_W'(time_now - uci_done.admit_time)));
        if (stage_valid && stage_ready) fail("staging command and uci_done taken in one cycle");
        expected_q.push_back(plain(DESC_W'(ud)));
        uci_taken  = 1;
        uci_passed = 0;
      end
      observe();

      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        break;
      end
      if (errors > 10) break;
    end

    // Full result ring: the host takes nothing while twelve candidates of one slot complete
    begin
      stage_cmd_t plan[$];
      stage_cmd_t c;
      int entry;
      int waited;
      int records_before;

      @(negedge clk);
      time_now = TIME_W'(time_base + longint'(cycle));
      rec_ready = 0;
      stage_valid = 0;
      #0.1;
      observe();

      // A slot_done first clears what the random run left in the context's counts
      c = '0;
      c.op = STAGE_SLOT_DONE;
      c.slot_ctx = 1'b1;
      c.tag = 8'd14;
      c.slot = 16'd76;
      c.ring_index = 16'd99;
      plan.push_back(c);
      for (int k = 0; k < 12; k++) begin
        c = '0;
        c.op = STAGE_OPEN;
        c.entry = ENTRY_W'((k / 6) * 8 + 2 + k % 6);
        c.slot_ctx = 1'b1;
        c.counted = 1'b1;
        c.tag = 8'(k);
        c.slot = 16'd77;
        c.ring_index = 16'(100 + k);
        c.rnti = 16'(16'h4000 + k);
        c.a = 8'd40;
        plan.push_back(c);
      end
      for (int k = 0; k < 12; k++) begin
        entry = (k / 6) * 8 + 2 + k % 6;
        if (k % 3 == 0) begin
          c = '0;
          c.op = STAGE_MERGE;
          c.entry = ENTRY_W'(entry);
          c.slot_ctx = 1'b1;
          c.status = STATUS_OK;
          c.rnti = 16'(16'h4000 + k);
          c.a = 8'd40;
          c.metric = PM_W'(100 + k);
          c.list_size = (k % 2 == 0) ? 4'd2 : 4'd8;
          c.payload = {$urandom, $urandom};
          plan.push_back(c);
        end
        c = '0;
        c.op = STAGE_COMPLETE;
        c.entry = ENTRY_W'(entry);
        c.slot_ctx = 1'b1;
        c.rule = (k % 3 == 2) ? RULE_BEST : RULE_LATE_UNLESS_OK;
        c.fast_nodes = 1'b1;
        c.started = 1'b1;
        c.start_time = time_now - 32'd100;
        plan.push_back(c);
      end
      c = '0;
      c.op = STAGE_RECORD;
      c.status = STATUS_ERROR;
      c.counted = 1'b1;
      c.slot_ctx = 1'b1;
      c.fast_nodes = 1'b1;
      c.tag = 8'd12;
      c.slot = 16'd77;
      c.ring_index = 16'd112;
      plan.push_back(c);
      c = '0;
      c.op = STAGE_SLOT_DONE;
      c.slot_ctx = 1'b1;
      c.fast_nodes = 1'b1;
      c.tag = 8'd13;
      c.slot = 16'd77;
      c.ring_index = 16'd113;
      plan.push_back(c);

      // Every command must be taken within three cycles although no record leaves
      records_before = records;
      foreach (plan[i]) begin
        offer_stage(plan[i], time_base, waited);
        if (!stage_ready) begin
          fail($sformatf("full ring: command %0d (op %0d) not taken", i, plan[i].op));
        end else begin
          if (waited > 3) fail($sformatf("full ring: command %0d waited %0d cycles", i, waited));
          apply(plan[i]);
          sent++;
        end
      end
      @(negedge clk);
      time_now = TIME_W'(time_base + longint'(cycle));
      stage_valid = 0;
      #0.1;
      observe();
      repeat (50) begin
        @(negedge clk);
        time_now = TIME_W'(time_base + longint'(cycle));
        #0.1;
        observe();
      end
      if (records != records_before) fail("full ring: a record left while the host took none");
      if (expected_q.size() != 15) begin
        fail($sformatf("full ring: %0d records waiting, 15 expected", expected_q.size()));
      end

      // The host resumes: records in completion order, each entry handed back after its record
      waited = 0;
      while ((expected_q.size() != 0 || handoff_due) && waited < 200) begin
        @(negedge clk);
        time_now  = TIME_W'(time_base + longint'(cycle));
        rec_ready = 1;
        #0.1;
        observe();
        waited++;
      end
      if (expected_q.size() != 0) fail("full ring: records missing after the host resumed");
      for (int k = 0; k < 12; k++) begin
        if (staged[(k/6)*8+2+k%6].held)
          fail($sformatf("full ring: entry of candidate %0d never handed back", k));
      end
    end

    // Saturating slot counts: every status past 255 in one slot, then a slot of one
    begin
      int quota[4];
      stage_cmd_t plan[$];
      stage_cmd_t c;
      int waited;
      int left[4];
      int status;
      int entry;
      int big_done;
      slot_done_rec_t sd;

      c = '0;
      c.op = STAGE_SLOT_DONE;
      c.slot_ctx = 1'b0;
      c.tag = 8'd20;
      c.slot = 16'd200;
      c.ring_index = 16'd2000;
      plan.push_back(c);

      // ok and nodci through an entry, late and error as direct records, interleaved
      quota  = '{256, 270, 300, 290};
      left   = quota;
      status = 0;
      entry  = 0;
      for (int k = 0; left[0] + left[1] + left[2] + left[3] != 0; k++) begin
        while (left[status] == 0) status = (status + 1) % 4;
        left[status]--;
        if (status < 2) begin
          c = '0;
          c.op = STAGE_OPEN;
          c.entry = ENTRY_W'(entry);
          c.slot_ctx = 1'b0;
          c.counted = 1'b1;
          c.tag = 8'(k);
          c.slot = 16'd201;
          c.ring_index = 16'(2001 + k);
          c.rnti = 16'(k);
          c.a = 8'd20;
          plan.push_back(c);
          if (status == 0) begin
            c = '0;
            c.op = STAGE_MERGE;
            c.entry = ENTRY_W'(entry);
            c.slot_ctx = 1'b0;
            c.status = STATUS_OK;
            c.rnti = 16'(k);
            c.a = 8'd20;
            c.metric = PM_W'(k % 1000);
            c.payload = {$urandom, $urandom};
            plan.push_back(c);
          end
          c = '0;
          c.op = STAGE_COMPLETE;
          c.entry = ENTRY_W'(entry);
          c.slot_ctx = 1'b0;
          c.rule = RULE_BEST;
          plan.push_back(c);
          entry = (entry + 1) % ENTRIES;
        end else begin
          c = '0;
          c.op = STAGE_RECORD;
          c.status = (status == 2) ? STATUS_LATE : STATUS_ERROR;
          c.counted = 1'b1;
          c.slot_ctx = 1'b0;
          c.tag = 8'(k);
          c.slot = 16'd201;
          c.ring_index = 16'(2001 + k);
          c.rnti = 16'(k);
          c.a = 8'd20;
          plan.push_back(c);
        end
        status = (k % 7 == 3) ? (status + 2) % 4 : (status + 1) % 4;
      end
      c = '0;
      c.op = STAGE_SLOT_DONE;
      c.slot_ctx = 1'b0;
      c.tag = 8'd21;
      c.slot = 16'd201;
      c.ring_index = 16'd2400;
      plan.push_back(c);
      big_done = plan.size() - 1;
      c = '0;
      c.op = STAGE_RECORD;
      c.status = STATUS_LATE;
      c.counted = 1'b1;
      c.slot_ctx = 1'b0;
      c.tag = 8'd22;
      c.slot = 16'd202;
      c.ring_index = 16'd2401;
      plan.push_back(c);
      c = '0;
      c.op = STAGE_SLOT_DONE;
      c.slot_ctx = 1'b0;
      c.tag = 8'd23;
      c.slot = 16'd202;
      c.ring_index = 16'd2402;
      plan.push_back(c);

      foreach (plan[i]) begin
        @(negedge clk);
        time_now = TIME_W'(time_base + longint'(cycle));
        rec_ready = 1;
        stage_valid = 0;
        // An entry is opened again only after its record has handed it back
        waited = 0;
        while (plan[i].op == STAGE_OPEN && staged[int'(plan[i].entry)].held && waited < 200) begin
          #0.1;
          observe();
          waited++;
          @(negedge clk);
          time_now = TIME_W'(time_base + longint'(cycle));
        end
        c = plan[i];
        if (c.op == STAGE_COMPLETE) c.start_time = time_now - 32'd50;
        c.started = (c.op == STAGE_COMPLETE);
        stage = c;
        stage_valid = 1;
        waited = 0;
        forever begin
          #0.1;
          observe();
          waited++;
          if (stage_ready || waited >= 50) break;
          @(negedge clk);
          time_now = TIME_W'(time_base + longint'(cycle));
        end
        if (!stage_ready) begin
          fail($sformatf("saturation: command %0d not taken", i));
          break;
        end
        // The expected slot_done of the big slot, straight from the field rule
        if (i == big_done) begin
          for (int s = 0; s < 4; s++) begin
            if (counts[0][s] != quota[s]) begin
              fail($sformatf(
                   "saturation: plan gives %0d records of status %0d, %0d intended",
                   counts[0][s],
                   s,
                   quota[s]
                   ));
            end
          end
        end
        apply(stage);
        if (i == big_done) begin
          sd = slot_done_rec_t'(expected_q[$].bits);
          if (sd.ok_count != 8'd255 || sd.nodci_count != 8'd255 || sd.late_count != 8'd255 ||
              sd.error_count != 8'd255) begin
            fail("saturation: expected slot_done counts are not all 255");
          end
        end
        sent++;
      end
      @(negedge clk);
      stage_valid = 0;
      #0.1;
      observe();
      waited = 0;
      while ((expected_q.size() != 0 || handoff_due) && waited < 2000) begin
        @(negedge clk);
        time_now  = TIME_W'(time_base + longint'(cycle));
        rec_ready = 1;
        #0.1;
        observe();
        waited++;
      end
      if (expected_q.size() != 0) fail("saturation: records missing");
    end

    // Soft reset with records waiting. The writer registers the clear, so its
    // outputs drop one cycle after the clear rises and stay low until one
    // cycle after it falls, and nothing staged before it survives.
    begin
      stage_cmd_t plan[$];
      stage_cmd_t c;
      int waited;

      c = '0;
      c.op = STAGE_OPEN;
      c.entry = ENTRY_W'(5);
      c.slot_ctx = 1'b1;
      c.counted = 1'b1;
      c.tag = 8'd50;
      c.slot = 16'd300;
      c.ring_index = 16'd3000;
      c.rnti = 16'h5000;
      c.a = 8'd24;
      plan.push_back(c);
      c = '0;
      c.op = STAGE_COMPLETE;
      c.entry = ENTRY_W'(5);
      c.slot_ctx = 1'b1;
      c.rule = RULE_BEST;
      plan.push_back(c);
      for (int k = 0; k < 4; k++) begin
        c = '0;
        c.op = STAGE_RECORD;
        c.status = STATUS_LATE;
        c.counted = 1'b1;
        c.slot_ctx = 1'b1;
        c.tag = 8'(51 + k);
        c.slot = 16'd300;
        c.ring_index = 16'(3001 + k);
        c.a = 8'd24;
        plan.push_back(c);
      end

      rec_ready = 0;
      foreach (plan[i]) begin
        offer_stage(plan[i], time_base, waited);
        if (!stage_ready) fail($sformatf("clear: command %0d not taken", i));
        else apply(plan[i]);
      end
      @(negedge clk);
      stage_valid = 0;
      #0.1;
      observe();
      repeat (4) begin
        @(negedge clk);
        #0.1;
        observe();
      end
      if (rec_valid !== 1'b1) fail("clear: no record waiting before the clear");

      @(negedge clk);
      clear = 1;
      #0.1;
      if (rec_valid !== 1'b1) fail("clear: record withdrawn in the cycle the clear rose");
      repeat (4) begin
        @(negedge clk);
        #0.1;
        if (rec_valid || handoff_valid || direct_room || stage_ready || uci_done_ready) begin
          fail("clear: output high while the writer holds the clear");
        end
      end
      @(negedge clk);
      clear = 0;
      #0.1;
      if (rec_valid || handoff_valid || direct_room || stage_ready || uci_done_ready) begin
        fail("clear: output high in the cycle the clear fell");
      end
      expected_q.delete();
      foreach (staged[e]) staged[e] = '{default: 0};
      counts = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};

      // The first command after the clear is a slot_done, which must report
      // no counts and be the only record
      c = '0;
      c.op = STAGE_SLOT_DONE;
      c.slot_ctx = 1'b1;
      c.tag = 8'd55;
      c.slot = 16'd300;
      c.ring_index = 16'd3005;
      @(negedge clk);
      time_now = TIME_W'(time_base + longint'(cycle));
      stage = c;
      stage_valid = 1;
      rec_ready = 1;
      #0.1;
      observe();
      if (stage_ready !== 1'b1) begin
        fail("clear: intake not offered one cycle after the clear fell");
      end else begin
        apply(c);
        sent++;
      end
      @(negedge clk);
      stage_valid = 0;
      #0.1;
      observe();
      if (direct_room !== 1'b1) fail("clear: no direct room two cycles after the clear fell");
      repeat (40) begin
        @(negedge clk);
        time_now = TIME_W'(time_base + longint'(cycle));
        #0.1;
        observe();
      end
      if (expected_q.size() != 0) fail("clear: slot_done missing after the clear");
    end

    if (merges == 0 || replaced == merges) fail("merges never kept an earlier outcome");
    if (first_pass_ok == 0) fail("no ok record decided by a first pass");
    if (first_pass_beaten == 0) fail("no merge of one list size ever replaced the other");
    if (history_records[STATUS_OK] == 0 || history_records[STATUS_NODCI] == 0 ||
        history_records[STATUS_LATE] == 0) begin
      fail($sformatf("history records not of every status: ok %0d, nodci %0d, late %0d",
                     history_records[STATUS_OK], history_records[STATUS_NODCI],
                     history_records[STATUS_LATE]));
    end
    if (errors == 0) begin
      $display(
          "PASS tb_writer: %0d commands, %0d records, %0d merges of which %0d replaced the best",
          sent, records, merges, replaced);
    end
    $finish;
  end

endmodule
