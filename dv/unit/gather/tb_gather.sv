// rsl_llr_gather unit test against a model of the buffer rules
module tb_gather;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SETTLE = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_gather: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  logic [REGIONS-1:0][UNIT_W-1:0] region_base;
  logic [REGIONS-1:0][UNIT_W-1:0] region_count;
  logic [1:0] tvalid = '0;
  logic [1:0] tready;
  logic [1:0][DEMOD_DATA_W-1:0] tdata;
  logic [1:0][DEMOD_USER_W-1:0] tuser;
  logic [1:0] tlast = '0;
  logic [1:0] drop;
  logic claim_valid = 1'b0;
  logic [REGIONS-1:0] claim_regions;
  logic [SLOT_TAG_W-1:0] claim_tag;
  logic release_valid = 1'b0;
  logic [REGIONS-1:0] release_regions;
  logic range_valid = 1'b0;
  logic [UNIT_W-1:0] range_base;
  logic [AL_W-1:0] range_count;
  logic [SLOT_TAG_W-1:0] range_tag;
  logic range_ok;
  logic job_valid = 1'b0;
  logic job_ready;
  dec_job_t job;
  logic abort_valid = 1'b0;
  logic abort_slot_ctx = 1'b0;
  logic core_job_valid;
  logic core_job_ready = 1'b0;
  dec_job_t core_job;
  logic llr_valid;
  logic llr_ready = 1'b0;
  logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0] llr;
  logic llr_last;

  rsl_llr_gather u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_clear          (clear),
      .i_region_base    (region_base),
      .i_region_count   (region_count),
      .i_stream_tvalid  (tvalid),
      .o_stream_tready  (tready),
      .i_stream_tdata   (tdata),
      .i_stream_tuser   (tuser),
      .i_stream_tlast   (tlast),
      .o_drop           (drop),
      .i_claim_valid    (claim_valid),
      .i_claim_regions  (claim_regions),
      .i_claim_tag      (claim_tag),
      .i_release_valid  (release_valid),
      .i_release_regions(release_regions),
      .i_range_valid    (range_valid),
      .i_range_base     (range_base),
      .i_range_count    (range_count),
      .i_range_tag      (range_tag),
      .o_range_ok       (range_ok),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .i_abort_valid    (abort_valid),
      .i_abort_slot_ctx (abort_slot_ctx),
      .o_core_job_valid (core_job_valid),
      .i_core_job_ready (core_job_ready),
      .o_core_job       (core_job),
      .o_llr_valid      (llr_valid),
      .i_llr_ready      (llr_ready),
      .o_llr            (llr),
      .o_llr_last       (llr_last)
  );

  // Model of the buffer
  bit model_valid[LLR_UNITS];
  int model_tag[LLR_UNITS];
  int model_region[LLR_UNITS];
  int model_data[LLR_UNITS][UNIT_LLRS];
  bit model_held[REGIONS];
  int model_held_tag[REGIONS];
  int drops_seen[2];
  int drops_expected[2];
  bit stream_waited[2];
  int core_ready_percent = 100;
  int llr_ready_percent = 100;

  function automatic void fail(input string message);
    errors++;
    $display("FAIL tb_gather: %s (cycle %0d)", message, cycle);
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (drop[s] && rst_n) drops_seen[s]++;
      if (tvalid[s] && !tready[s] && rst_n && !clear) stream_waited[s] = 1'b1;
    end
  end

  // Core side handshakes, driven between edges
  always @(negedge clk) begin
    core_job_ready <= ($urandom_range(99) < core_ready_percent);
    llr_ready <= ($urandom_range(99) < llr_ready_percent);
  end

  // One packet's LLRs, with -32 and -31 more common than chance
  function automatic int random_llr();
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) return -32;
    if (pick == 1) return -31;
    if (pick == 2) return 31;
    return $signed($urandom_range(63)) - 32;
  endfunction

  function automatic int buffer_unit(input int region, input int unit);
    return region_base[region] + unit;
  endfunction

  // Accept rules of the interface: first beat and length
  function automatic bit first_check(input int region, input int unit, input int tag);
    int u;
    int age;
    if (unit >= region_count[region]) return 1'b0;
    u = buffer_unit(region, unit);
    if (u >= LLR_UNITS) return 1'b0;
    if (model_held[region]) return (model_held_tag[region] == tag) && !model_valid[u];
    age = (tag - model_tag[u]) & 8'hff;
    return !model_valid[u] || (age >= 1 && age <= 127);
  endfunction

  // Drives beat b of a packet and waits for its handshake
  task automatic drive_beat(input int s, input int region, input int unit, input int tag,
                            input int beats, input int values[UNIT_LLRS], input int b);
    logic [DEMOD_DATA_W-1:0] data;
    for (int i = 0; i < BEAT_LLRS; i++) begin
      int k;
      k = (b * BEAT_LLRS + i) % UNIT_LLRS;
      data[IN_LLR_W*i+:IN_LLR_W] = IN_LLR_W'(values[k]);
    end
    @(negedge clk);
    tvalid[s] = 1'b1;
    tdata[s] = data;
    tuser[s]  = (b == 0) ? {SLOT_TAG_W'(tag), REGION_UNIT_W'(unit), REGION_W'(region)} :
        DEMOD_USER_W'($urandom);
    tlast[s] = (b == beats - 1);
    #0.2;
    while (!tready[s]) begin
      @(negedge clk);
      #0.2;
    end
    @(posedge clk);
  endtask

  task automatic send_packet(input int s, input int region, input int unit, input int tag,
                             input int beats, input int values[UNIT_LLRS], input bit gaps);
    for (int b = 0; b < beats; b++) begin
      if (gaps) begin
        repeat ($urandom_range(
            2
        )) begin
          @(negedge clk);
          tvalid[s] = 1'b0;
        end
      end
      drive_beat(s, region, unit, tag, beats, values, b);
    end
    @(negedge clk);
    tvalid[s] = 1'b0;
    tlast[s]  = 1'b0;
  endtask

  // Packets back to back on one stream, with no idle cycle between them. The
  // model takes them in order, so a packet right behind a stored one for the
  // same unit is expected to be dropped.
  task automatic packet_train(input int s, input int region, input int unit_list[$],
                              input int tag_list[$]);
    for (int p = 0; p < unit_list.size(); p++) begin
      int values[UNIT_LLRS];
      bit ok;
      int u;
      for (int k = 0; k < UNIT_LLRS; k++) values[k] = random_llr();
      ok = first_check(region, unit_list[p], tag_list[p]);
      u  = buffer_unit(region, unit_list[p]);
      for (int b = 0; b < UNIT_BEATS; b++)
      drive_beat(s, region, unit_list[p], tag_list[p], UNIT_BEATS, values, b);
      if (ok) begin
        model_valid[u]  = 1'b1;
        model_tag[u]    = tag_list[p];
        model_region[u] = region;
        model_data[u]   = values;
      end else begin
        drops_expected[s]++;
      end
    end
    @(negedge clk);
    tvalid[s] = 1'b0;
    tlast[s]  = 1'b0;
    repeat (SETTLE) @(negedge clk);
    check_drops($sformatf("train of %0d packets on stream %0d", unit_list.size(), s));
  endtask

  // A packet for a unit whose first check fails, and a good one for the same
  // unit on the other stream a few cycles later
  task automatic bad_then_good(input int bad_stream, input int region, input int unit,
                               input int bad_tag, input int good_tag);
    int bad_values [UNIT_LLRS];
    int good_values[UNIT_LLRS];
    int u;
    for (int k = 0; k < UNIT_LLRS; k++) begin
      bad_values[k]  = random_llr();
      good_values[k] = random_llr();
    end
    u = buffer_unit(region, unit);
    fork
      send_packet(bad_stream, region, unit, bad_tag, UNIT_BEATS, bad_values, 1'b0);
      begin
        repeat (3) @(negedge clk);
        send_packet(1 - bad_stream, region, unit, good_tag, UNIT_BEATS, good_values, 1'b0);
      end
    join
    repeat (SETTLE) @(negedge clk);
    model_valid[u] = 1'b1;
    model_tag[u] = good_tag;
    model_region[u] = region;
    model_data[u] = good_values;
    drops_expected[bad_stream]++;
    check_drops($sformatf("bad packet on stream %0d ahead of a good one", bad_stream));
    check_range(u, 1, good_tag);
  endtask

  // Sends one packet and updates the model as the rules say
  task automatic packet(input int s, input int region, input int unit, input int tag,
                        input int beats = UNIT_BEATS, input bit gaps = 1'b0);
    int values[UNIT_LLRS];
    bit ok;
    int u;
    for (int k = 0; k < UNIT_LLRS; k++) values[k] = random_llr();
    ok = first_check(region, unit, tag);
    u  = buffer_unit(region, unit);
    send_packet(s, region, unit, tag, beats, values, gaps);
    repeat (SETTLE) @(negedge clk);
    if (ok && beats == UNIT_BEATS) begin
      model_valid[u]  = 1'b1;
      model_tag[u]    = tag;
      model_region[u] = region;
      model_data[u]   = values;
    end else begin
      if (ok) model_valid[u] = 1'b0;
      drops_expected[s]++;
    end
    check_drops($sformatf("packet s%0d r%0d u%0d t%0d len %0d", s, region, unit, tag, beats));
  endtask

  task automatic check_drops(input string what);
    for (int s = 0; s < 2; s++) begin
      if (drops_seen[s] != drops_expected[s]) begin
        fail($sformatf(
             "%s: stream %0d drops %0d, expected %0d", what, s, drops_seen[s], drops_expected[s]));
        drops_seen[s] = drops_expected[s];
      end
    end
  endtask

  task automatic claim(input bit [REGIONS-1:0] regions, input int tag);
    @(negedge clk);
    claim_valid   = 1'b1;
    claim_regions = regions;
    claim_tag     = SLOT_TAG_W'(tag);
    @(negedge clk);
    claim_valid = 1'b0;
    for (int u = 0; u < LLR_UNITS; u++) begin
      if (model_valid[u] && regions[model_region[u]] && model_tag[u] != tag) model_valid[u] = 1'b0;
    end
    for (int r = 0; r < REGIONS; r++) begin
      if (regions[r]) begin
        model_held[r]     = 1'b1;
        model_held_tag[r] = tag;
      end
    end
  endtask

  task automatic release_regions_of(input bit [REGIONS-1:0] regions);
    @(negedge clk);
    release_valid   = 1'b1;
    release_regions = regions;
    @(negedge clk);
    release_valid = 1'b0;
    for (int u = 0; u < LLR_UNITS; u++) begin
      if (model_valid[u] && regions[model_region[u]]) model_valid[u] = 1'b0;
    end
    for (int r = 0; r < REGIONS; r++) begin
      if (regions[r]) model_held[r] = 1'b0;
    end
  endtask

  // A region register write: units written through the region are no longer valid
  task automatic move_region(input int region, input int base, input int count);
    @(negedge clk);
    if (region_base[region] != UNIT_W'(base) || region_count[region] != UNIT_W'(count)) begin
      for (int u = 0; u < LLR_UNITS; u++) begin
        if (model_valid[u] && model_region[u] == region) model_valid[u] = 1'b0;
      end
    end
    region_base[region]  = UNIT_W'(base);
    region_count[region] = UNIT_W'(count);
  endtask

  // Range query against the model
  task automatic check_range(input int base, input int count, input int tag);
    bit expected;
    expected = (count >= 1) && (count <= 16) && (base + count <= LLR_UNITS);
    for (int u = base; u < base + count && u < LLR_UNITS; u++) begin
      if (!model_valid[u] || model_tag[u] != tag) expected = 1'b0;
    end
    @(negedge clk);
    range_valid = 1'b1;
    range_base  = UNIT_W'(base);
    range_count = AL_W'(count);
    range_tag   = SLOT_TAG_W'(tag);
    @(negedge clk);
    range_valid = 1'b0;
    if (range_ok !== expected) begin
      fail($sformatf(
           "range %0d+%0d tag %0d gave %0b, expected %0b", base, count, tag, range_ok, expected));
    end
  endtask

  function automatic bit unit_matches(input int u, input int tag);
    return model_valid[u] && model_tag[u] == tag;
  endfunction

  // Captured output of the gather
  dec_job_t headers[$];
  integer beats_out[$];
  logic lasts_out[$];
  int first_beat_cycle;
  int last_beat_cycle;

  // The core's view of the transfers. The gather registers the clear. A
  // header is void in an abort cycle of either slot context, and a beat in
  // an abort of its own job's context or in a clear.
  logic clear_r = 1'b0;
  logic abort_own;

  assign abort_own = abort_valid && (abort_slot_ctx == core_job.tag.slot_ctx);

  always @(posedge clk) begin
    clear_r <= clear && rst_n;
    if (core_job_valid && core_job_ready && !abort_valid && !clear_r) headers.push_back(core_job);
    if (llr_valid && llr_ready && !abort_own && !clear_r) begin
      if (beats_out.size() == 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      for (int i = 0; i < GATHER_LLRS; i++) beats_out.push_back($signed(llr[i]));
      lasts_out.push_back(llr_last);
    end
  end

  function automatic int widen(input int value);
    return (value == -32) ? -31 : value;
  endfunction

  function automatic dec_job_t make_job(input int base, input int unit_count, input bit link,
                                        input int link_base, input int e, input bit ctx);
    dec_job_t result;
    result = '0;
    result.tag.slot_ctx = ctx;
    result.tag.entry = ENTRY_W'($urandom);
    result.tag.gen = GEN_W'($urandom);
    result.kind = DEC_DCI;
    result.base_unit = UNIT_W'(base);
    result.units = AL_W'(unit_count);
    result.link_en = link;
    result.link_base_unit = UNIT_W'(link_base);
    result.e = E_W'(e);
    result.a = A_W'($urandom_range(1, 140));
    result.rnti_valid = 4'b0001;
    result.rnti[0] = 16'(($urandom));
    return result;
  endfunction

  task automatic send_job(input dec_job_t value);
    @(negedge clk);
    job_valid = 1'b1;
    job = value;
    #0.2;
    while (!job_ready) begin
      @(negedge clk);
      #0.2;
    end
    @(posedge clk);
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  // Runs one gather and checks header and LLRs
  task automatic gather(input int base, input int unit_count, input bit link, input int link_base,
                        input int e, output int cycles);
    dec_job_t value;
    int effective_e;
    int beats;
    int timeout;
    for (int u = 0; u < unit_count; u++) begin
      if (!model_valid[base+u] || (link && !model_valid[link_base+u])) begin
        $display("FAIL tb_gather: test asks to gather unit %0d, which is not valid", base + u);
        $fatal(1);
      end
    end
    value = make_job(base, unit_count, link, link_base, e, $urandom_range(1));
    effective_e = (e == 0) ? UNIT_LLRS * unit_count : e;
    beats = (effective_e + GATHER_LLRS - 1) / GATHER_LLRS;
    headers.delete();
    beats_out.delete();
    lasts_out.delete();
    send_job(value);
    timeout = 0;
    while (lasts_out.size() < beats && timeout < 5000) begin
      @(negedge clk);
      timeout++;
    end
    repeat (SETTLE) @(negedge clk);
    cycles = last_beat_cycle - first_beat_cycle + 1;
    if (headers.size() != 1) begin
      fail($sformatf("gather %0d+%0d: %0d headers", base, unit_count, headers.size()));
      return;
    end
    value.e = E_W'(effective_e);
    if (headers[0] !== value) fail($sformatf("gather %0d+%0d: header differs", base, unit_count));
    if (lasts_out.size() != beats) begin
      fail($sformatf(
           "gather %0d+%0d E %0d: %0d beats, expected %0d",
           base,
           unit_count,
           e,
           lasts_out.size(),
           beats
           ));
      return;
    end
    for (int b = 0; b < beats; b++) begin
      if (lasts_out[b] !== (b == beats - 1)) fail($sformatf("gather: LAST wrong on beat %0d", b));
    end
    for (int k = 0; k < effective_e; k++) begin
      int expected;
      expected = widen(model_data[base+k/UNIT_LLRS][k%UNIT_LLRS]);
      if (link) expected += widen(model_data[link_base+k/UNIT_LLRS][k%UNIT_LLRS]);
      if (beats_out[k] !== expected) begin
        fail($sformatf(
             "gather %0d+%0d link %0b/%0d E %0d: LLR %0d is %0d, expected %0d",
             base,
             unit_count,
             link,
             link_base,
             e,
             k,
             beats_out[k],
             expected
             ));
        break;
      end
    end
  endtask

  task automatic fill_region(input int region, input int tag);
    for (int unit = 0; unit < region_count[region]; unit++) begin
      packet(unit % 2, region, unit, tag);
    end
  endtask

  // Both streams at once
  task automatic packet_pair(input int region0, input int unit0, input int region1, input int unit1,
                             input int tag);
    fork
      packet(0, region0, unit0, tag);
      packet(1, region1, unit1, tag);
    join
  endtask

  initial begin
    int cycles;
    int values0[UNIT_LLRS];
    int values1[UNIT_LLRS];

    // Regions: 0 at 0 (24 units), 1 at 24 (24), 2 at 48 (16), 3 at 65 (16),
    // 4 at 100 (8), 7 at 330 (10, the last 4 beyond the buffer)
    region_base = '0;
    region_count = '0;
    region_base[0] = 0;
    region_count[0] = 24;
    region_base[1] = 24;
    region_count[1] = 24;
    region_base[2] = 48;
    region_count[2] = 16;
    region_base[3] = 65;
    region_count[3] = 16;
    region_base[4] = 100;
    region_count[4] = 8;
    region_base[7] = 330;
    region_count[7] = 10;
    for (int u = 0; u < LLR_UNITS; u++) model_tag[u] = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Plain stores into free regions
    fill_region(0, 10);
    fill_region(2, 10);
    check_range(0, 16, 10);
    check_range(8, 16, 10);
    check_range(20, 5, 10);
    check_range(48, 16, 10);
    check_range(47, 2, 10);
    check_range(0, 4, 11);

    // Unit beyond the region or the buffer, short and long packets
    packet(0, 4, 8, 10);
    packet(1, 4, 200, 10);
    packet(0, 7, 6, 10);
    packet(1, 7, 5, 10);
    check_range(335, 1, 10);
    packet(0, 4, 0, 10, 8);
    packet(1, 4, 1, 10, 10);
    packet(0, 4, 2, 10, 1);
    check_range(100, 3, 10);

    // Packets of 17 and 25 beats. If the beat count wrapped instead of stopping,
    // the 25th beat would pass as a ninth and mark its unit valid.
    packet(0, 4, 3, 10, 17);
    packet(1, 4, 4, 10, 25);
    check_range(103, 1, 10);
    check_range(104, 1, 10);
    packet(0, 4, 0, 10);
    check_range(100, 1, 10);

    // Duplicate into a valid unit of a free region, same and newer tags
    packet(1, 0, 3, 10);
    packet(0, 0, 3, 9);
    packet(0, 0, 3, 10 + 128);
    check_range(3, 1, 10);
    packet(0, 0, 3, 11);
    check_range(3, 1, 11);
    check_range(0, 4, 10);

    // A held region takes its own tag only, once per unit
    claim(8'b0000_0010, 20);
    packet(0, 1, 0, 20);
    packet(1, 1, 1, 21);
    packet(0, 1, 0, 20);
    packet(1, 1, 1, 19);
    check_range(24, 1, 20);
    check_range(25, 1, 20);

    // Claim invalidates units of another tag in its regions only
    claim(8'b0000_0001, 11);
    check_range(3, 1, 11);
    check_range(0, 1, 10);
    check_range(48, 16, 10);

    // Region reuse: slot tag 30 holds region 2, the next slot's packets come early
    release_regions_of(8'b0000_0011);
    check_range(3, 1, 11);
    claim(8'b0000_0100, 30);
    check_range(48, 1, 10);
    for (int unit = 0; unit < 8; unit++) packet(unit % 2, 2, unit, 30);
    packet(0, 2, 8, 31);
    release_regions_of(8'b0000_0100);
    check_range(48, 8, 30);
    packet(1, 2, 0, 31);
    packet(0, 2, 1, 30);
    packet(1, 2, 2, 32);
    claim(8'b0000_0100, 31);
    check_range(48, 1, 31);
    check_range(50, 1, 32);
    packet(0, 2, 3, 30);
    packet(1, 2, 0, 31);
    check_range(48, 1, 31);
    release_regions_of(8'b0000_0100);

    // A late packet of an old slot never replaces a newer tag in a free region
    packet(0, 3, 0, 40);
    packet(1, 3, 0, 39);
    packet(0, 3, 0, 40 - 128);
    check_range(65, 1, 40);

    // Two packets for one unit: same cycle, stream 0 wins
    for (int k = 0; k < UNIT_LLRS; k++) begin
      values0[k] = random_llr();
      values1[k] = random_llr();
    end
    fork
      send_packet(0, 3, 5, 41, UNIT_BEATS, values0, 1'b0);
      send_packet(1, 3, 5, 41, UNIT_BEATS, values1, 1'b0);
    join
    repeat (SETTLE) @(negedge clk);
    model_valid[70] = 1'b1;
    model_tag[70] = 41;
    model_region[70] = 3;
    model_data[70] = values0;
    drops_expected[1]++;
    check_drops("same-cycle pair");

    // Stream 1 one cycle ahead wins
    fork
      send_packet(1, 3, 6, 41, UNIT_BEATS, values1, 1'b0);
      begin
        @(negedge clk);
        send_packet(0, 3, 6, 41, UNIT_BEATS, values0, 1'b0);
      end
    join
    repeat (SETTLE) @(negedge clk);
    model_valid[71] = 1'b1;
    model_tag[71] = 41;
    model_region[71] = 3;
    model_data[71] = values1;
    drops_expected[0]++;
    check_drops("staggered pair");

    // Bank conflicts: both streams on units of one parity
    stream_waited = '{default: 1'b0};
    for (int unit = 8; unit < 16; unit += 2) packet_pair(3, unit, 1, unit + 1, 42);
    if (!stream_waited[1]) fail("stream 1 never waited on a shared bank");
    if (stream_waited[0]) fail("stream 0 waited");
    check_range(73, 1, 42);
    check_range(33, 1, 42);
    check_range(79, 1, 42);

    // A failing packet never locks its unit against the good one
    claim(8'b0001_0000, 46);
    bad_then_good(1, 4, 3, 45, 46);
    bad_then_good(0, 4, 5, 47, 46);
    gather(103, 1, 1'b0, 0, 0, cycles);
    gather(105, 1, 1'b0, 0, 0, cycles);

    // A duplicate right behind a stored packet on the same stream is dropped
    packet_train(0, 4, '{6, 6}, '{46, 46});
    packet_train(1, 4, '{7, 7, 7}, '{46, 46, 46});
    check_range(106, 2, 46);
    gather(106, 2, 1'b0, 0, 0, cycles);
    release_regions_of(8'b0001_0000);
    packet_train(0, 2, '{9, 9}, '{47, 47});
    check_range(57, 1, 47);
    gather(57, 1, 1'b0, 0, 0, cycles);

    // Gathers over several shapes
    fill_region(1, 50);
    fill_region(3, 50);
    gather(47, 1, 1'b0, 0, 0, cycles);
    gather(24, 16, 1'b0, 0, 0, cycles);
    $display("gather 16 units: %0d cycles for 108 beats", cycles);
    if (cycles > 112) fail($sformatf("gather of 16 units took %0d cycles", cycles));
    gather(24, 16, 1'b0, 0, 1700, cycles);
    gather(25, 2, 1'b0, 0, 100, cycles);
    gather(26, 4, 1'b0, 0, 432, cycles);
    gather(27, 8, 1'b0, 0, 863, cycles);
    gather(24, 1, 1'b0, 0, 25, cycles);
    gather(24, 8, 1'b1, 65, 0, cycles);
    $display("linked gather, other parity: %0d cycles for 54 beats", cycles);
    if (cycles > 58) fail($sformatf("linked gather took %0d cycles", cycles));
    gather(24, 8, 1'b1, 66, 0, cycles);
    $display("linked gather, same parity: %0d cycles for 54 beats", cycles);
    gather(25, 4, 1'b1, 66, 333, cycles);
    gather(30, 16, 1'b1, 65, 1728, cycles);

    // Backpressure from the core
    core_ready_percent = 30;
    llr_ready_percent  = 40;
    gather(24, 16, 1'b0, 0, 1500, cycles);
    gather(25, 8, 1'b1, 66, 0, cycles);
    gather(24, 4, 1'b1, 69, 301, cycles);

    // A gather keeps going under a continuous train of packets on its banks.
    // Each read step waits at most two cycles, so 80 steps take at most 240
    // after the header.
    begin
      int unit_list[$];
      int tag_list[$];
      bit train_running;
      int start;
      for (int p = 0; p < 36; p++) begin
        unit_list.push_back(2 * (p % 12));
        tag_list.push_back(80 + p / 12);
      end
      core_ready_percent = 100;
      llr_ready_percent  = 100;
      fork
        packet_train(0, 0, unit_list, tag_list);
        begin
          repeat (30) @(negedge clk);
          start = cycle;
          gather(24, 16, 1'b0, 0, 0, cycles);
          cycles = last_beat_cycle - start;
          train_running = tvalid[0];
        end
      join
      $display("gather 16 units under a packet train: %0d cycles", cycles);
      if (!train_running) fail("the packet train ended before the gather did");
      if (cycles > 3 * 80 + 12)
        fail($sformatf("gather under a packet train took %0d cycles", cycles));
      for (int p = 0; p < 12; p++) check_range(2 * p, 1, 82);
      gather(0, 1, 1'b0, 0, 0, cycles);
      gather(22, 1, 1'b0, 0, 0, cycles);
      core_ready_percent = 30;
      llr_ready_percent  = 40;
    end

    // Gather while both streams write elsewhere
    fork
      gather(24, 16, 1'b1, 65, 0, cycles);
      for (int unit = 0; unit < 8; unit++) packet(unit % 2, 4, unit, 60, UNIT_BEATS, 1'b1);
    join
    core_ready_percent = 100;
    llr_ready_percent  = 100;

    // Abort drops the job of its context and leaves the other alone
    begin
      dec_job_t value;
      int seen;
      value = make_job(24, 16, 1'b0, 0, 0, 1'b1);
      headers.delete();
      beats_out.delete();
      lasts_out.delete();
      send_job(value);
      repeat (20) @(negedge clk);
      abort_valid = 1'b1;
      abort_slot_ctx = 1'b0;
      @(negedge clk);
      abort_valid = 1'b0;
      repeat (10) @(negedge clk);
      abort_valid = 1'b1;
      abort_slot_ctx = 1'b1;
      @(negedge clk);
      abort_valid = 1'b0;
      seen = lasts_out.size();
      if (seen < 15) fail($sformatf("abort of the other context stopped the gather at %0d", seen));
      repeat (50) @(negedge clk);
      if (lasts_out.size() > seen + 1) fail("beats after abort");
      if (!job_ready) fail("gather not idle after abort");
      for (int b = 0; b < lasts_out.size(); b++) begin
        if (lasts_out[b]) fail("aborted job ended with LAST");
      end
    end

    // Abort while the header waits
    begin
      dec_job_t value;
      core_ready_percent = 0;
      value = make_job(24, 4, 1'b0, 0, 0, 1'b0);
      headers.delete();
      beats_out.delete();
      lasts_out.delete();
      send_job(value);
      repeat (5) @(negedge clk);
      abort_valid = 1'b1;
      abort_slot_ctx = 1'b0;
      @(negedge clk);
      abort_valid = 1'b0;
      core_ready_percent = 100;
      repeat (20) @(negedge clk);
      if (headers.size() != 0 || lasts_out.size() != 0) fail("aborted header still sent");
    end
    gather(26, 4, 1'b1, 70, 0, cycles);

    // One-cycle aborts on a stalled beat and a stalled header. They are driven
    // at the clock edge, as the sequencer's register drives them, so the
    // disable has already let go when the check of the next edge starts.
    // Stages 2 and 3 raise the core's ready in the abort cycle: a beat offered
    // then is void, and a header is void in an abort of the other context too.
    for (int stage = 0; stage < 4; stage++) begin
      dec_job_t value;
      int waited;
      core_ready_percent = (stage == 1 || stage == 2) ? 0 : 100;
      llr_ready_percent = 0;
      value = make_job(24, 16, 1'b0, 0, 0, 1'b0);
      headers.delete();
      beats_out.delete();
      lasts_out.delete();
      send_job(value);
      waited = 0;
      while (!((stage == 0 || stage == 3) ? llr_valid : core_job_valid) && waited < 200) begin
        @(negedge clk);
        waited++;
      end
      if (waited == 200) fail($sformatf("abort pulse %0d: nothing offered to stall", stage));
      repeat (3) @(negedge clk);
      @(posedge clk);
      abort_slot_ctx <= (stage == 2);
      abort_valid <= 1'b1;
      if (stage == 2) core_ready_percent = 100;
      if (stage >= 2) llr_ready_percent = 100;
      @(posedge clk);
      abort_valid <= 1'b0;
      if (stage == 2) begin
        #0.2;
        if (core_job_valid !== 1'b1 || headers.size() != 0)
          fail("header taken in an abort of the other context");
        waited = 0;
        while (lasts_out.size() < 108 && waited < 1000) begin
          @(negedge clk);
          waited++;
        end
        repeat (10) @(negedge clk);
        if (headers.size() != 1 || lasts_out.size() != 108 || !lasts_out[107])
          fail($sformatf("abort pulse 2: %0d headers and %0d beats after the abort",
                         headers.size(), lasts_out.size()));
        continue;
      end
      repeat (10) @(negedge clk);
      if (llr_valid !== 1'b0 || core_job_valid !== 1'b0)
        fail($sformatf("abort pulse %0d: job still offered", stage));
      if (job_ready !== 1'b1) fail($sformatf("abort pulse %0d: gather not idle", stage));
      if (lasts_out.size() != 0 || headers.size() != ((stage == 1) ? 0 : 1))
        fail($sformatf("abort pulse %0d: %0d headers and %0d beats taken", stage,
                       headers.size(), lasts_out.size()));
    end
    core_ready_percent = 100;
    llr_ready_percent  = 100;
    gather(24, 16, 1'b0, 0, 0, cycles);

    // A packet of the holder's tag passes the checks on both sides of a
    // release, so it is stored. A claim by another tag stops a packet.
    claim(8'b0001_0000, 62);
    for (int k = 0; k < UNIT_LLRS; k++) values0[k] = random_llr();
    fork
      send_packet(0, 4, 2, 62, UNIT_BEATS, values0, 1'b0);
      begin
        repeat (4) @(negedge clk);
        release_regions_of(8'b0001_0000);
      end
    join
    repeat (SETTLE) @(negedge clk);
    model_valid[102] = 1'b1;
    model_tag[102] = 62;
    model_region[102] = 4;
    model_data[102] = values0;
    check_drops("release during a packet");
    check_range(102, 1, 62);
    fork
      send_packet(1, 4, 3, 63, UNIT_BEATS, values0, 1'b0);
      begin
        repeat (4) @(negedge clk);
        claim(8'b0001_0000, 64);
      end
    join
    repeat (SETTLE) @(negedge clk);
    drops_expected[1]++;
    check_drops("claim during a packet");
    check_range(103, 1, 63);
    release_regions_of(8'b0001_0000);
    fork
      send_packet(1, 4, 4, 65, UNIT_BEATS, values0, 1'b0);
      begin
        repeat (4) @(negedge clk);
        claim(8'b0001_0000, 65);
      end
    join
    repeat (SETTLE) @(negedge clk);
    model_valid[104] = 1'b1;
    model_tag[104] = 65;
    model_region[104] = 4;
    model_data[104] = values0;
    check_drops("claim of the same tag during a packet");
    check_range(104, 1, 65);
    gather(104, 1, 1'b0, 0, 0, cycles);
    release_regions_of(8'b0001_0000);

    // Moving a region. Region 5 at 120 holds tag 90 and 92, then region 5
    // moves to 200 and region 6 takes 120. A claim of region 6 must not find
    // those units, neither as duplicates nor as data of its own tag.
    move_region(5, 120, 8);
    move_region(6, 128, 8);
    fill_region(5, 90);
    packet(0, 5, 0, 92);
    check_range(120, 8, 90);
    check_range(120, 1, 92);
    move_region(5, 120, 8);
    check_range(121, 7, 90);
    move_region(5, 200, 8);
    move_region(6, 120, 8);
    check_range(121, 1, 90);
    claim(8'b0100_0000, 92);
    check_range(120, 1, 92);
    packet(1, 6, 0, 92);
    packet(0, 6, 1, 92);
    check_range(120, 2, 92);
    gather(120, 2, 1'b0, 0, 0, cycles);

    // A packet of the region in flight when it moves is dropped on either stream
    for (int s = 0; s < 2; s++) begin
      int old_base;
      int new_base;
      old_base = region_base[6];
      new_base = (s == 0) ? 130 : 120;
      for (int k = 0; k < UNIT_LLRS; k++) values0[k] = random_llr();
      fork
        send_packet(s, 6, 2 + s, 92, UNIT_BEATS, values0, 1'b0);
        begin
          repeat (3 + 2 * s) @(negedge clk);
          move_region(6, new_base, 8);
        end
      join
      repeat (SETTLE) @(negedge clk);
      drops_expected[s]++;
      check_drops("region moved during a packet");
      check_range(old_base + 2 + s, 1, 92);
      check_range(new_base + 2 + s, 1, 92);
    end
    check_range(120, 1, 92);
    packet(0, 6, 3, 92);
    check_range(123, 1, 92);
    gather(123, 1, 1'b0, 0, 0, cycles);
    release_regions_of(8'b0100_0000);

    // Soft reset clears the buffer and the held regions
    claim(8'b0001_0000, 60);
    @(negedge clk);
    clear = 1'b1;
    repeat (3) @(negedge clk);
    #0.2;
    if (tready !== 2'b00) fail("TREADY high during clear");
    clear = 1'b0;
    for (int u = 0; u < LLR_UNITS; u++) model_valid[u] = 1'b0;
    for (int r = 0; r < REGIONS; r++) model_held[r] = 1'b0;
    check_range(24, 16, 50);
    check_range(100, 1, 60);
    packet(0, 4, 0, 61);
    check_range(100, 1, 61);

    // Reset in the middle of a packet, then the first cycle after reset
    fork
      packet(0, 0, 0, 70);
      begin
        repeat (4) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    tvalid = '0;
    tlast = '0;
    drops_seen = '{default: 0};
    drops_expected = '{default: 0};
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    #0.2;
    if (tready !== 2'b00) fail("TREADY high in the first cycle after reset");
    for (int u = 0; u < LLR_UNITS; u++) model_valid[u] = 1'b0;
    for (int r = 0; r < REGIONS; r++) model_held[r] = 1'b0;
    packet(1, 0, 0, 70);
    check_range(0, 1, 70);

    if (errors != 0) begin
      $display("FAIL tb_gather: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_gather");
    $finish;
  end

endmodule
