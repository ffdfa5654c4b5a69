// Directed test of one demodulator port: unit lock across a stalled last beat
module tb_gather_stream;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000;
  localparam int STALL_CYCLES = 4;
  localparam int STORED_UNIT = 3;
  localparam int FAILING_UNIT = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_gather_stream: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  logic [REGIONS-1:0][UNIT_W-1:0] region_base;
  logic [REGIONS-1:0][UNIT_W-1:0] region_count;
  logic tvalid = 1'b0;
  logic tready;
  logic [DEMOD_DATA_W-1:0] tdata = '0;
  demod_user_t tuser = '0;
  logic tlast = 1'b0;
  logic go = 1'b1;
  logic active = 1'b0;
  logic check_ok;
  logic lock_valid;
  logic [UNIT_W-1:0] lock_unit;
  logic pass;
  logic [UNIT_W-1:0] pass_unit;
  logic [UNIT_W-1:0] check_unit;
  logic [REGION_W-1:0] check_region;
  logic [SLOT_TAG_W-1:0] check_tag;
  logic beat_valid;
  logic [DEMOD_DATA_W-1:0] beat_data;
  logic [1:0] beat_bank;
  logic [9:0] beat_addr;
  logic beat_first;
  logic [UNIT_W-1:0] beat_unit;
  logic [REGION_W-1:0] beat_region;
  logic [SLOT_TAG_W-1:0] beat_tag;
  logic write;
  logic store_start;
  logic complete;
  logic drop;

  // The parent's accept check passes only the stored unit
  assign check_ok = (check_unit == UNIT_W'(STORED_UNIT));

  rsl_gather_stream u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear           (1'b0),
      .i_active          (active),
      .i_region_base     (region_base),
      .i_region_count    (region_count),
      .i_region_moved    ('0),
      .i_tvalid          (tvalid),
      .o_tready          (tready),
      .i_tdata           (tdata),
      .i_tuser           (tuser),
      .i_tlast           (tlast),
      .i_hold            (1'b0),
      .i_other_lock_valid(1'b0),
      .i_other_lock_unit ('0),
      .i_other_pass      (1'b0),
      .i_other_pass_unit ('0),
      .o_lock_valid      (lock_valid),
      .o_lock_unit       (lock_unit),
      .o_pass            (pass),
      .o_pass_unit       (pass_unit),
      .o_check_unit      (check_unit),
      .o_check_region    (check_region),
      .o_check_tag       (check_tag),
      .i_check_ok        (check_ok),
      .i_check_cancel    (1'b0),
      .o_beat_valid      (beat_valid),
      .o_beat_data       (beat_data),
      .o_beat_bank       (beat_bank),
      .o_beat_addr       (beat_addr),
      .o_beat_first      (beat_first),
      .o_unit            (beat_unit),
      .o_region          (beat_region),
      .o_tag             (beat_tag),
      .i_go              (go),
      .i_cancel          (1'b0),
      .o_write           (write),
      .o_store_start     (store_start),
      .o_complete        (complete),
      .o_drop            (drop)
  );

  task automatic fail(input string message);
    $display("FAIL tb_gather_stream: cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Two back-to-back packets, the second for a unit that fails the check
  task automatic send_packet(input int unit);
    for (int beat = 0; beat < UNIT_BEATS; beat++) begin
      tvalid <= 1'b1;
      tdata <= DEMOD_DATA_W'(unit * 16 + beat);
      tuser <= '{slot_tag: 8'd1, unit: REGION_UNIT_W'(unit), region: '0};
      tlast <= (beat == UNIT_BEATS - 1);
      @(posedge clk);
      while (!tready) @(posedge clk);
    end
    tvalid <= 1'b0;
    tlast  <= 1'b0;
  endtask

  // Counts of the port's outcomes
  int writes = 0;
  int starts = 0;
  int completes = 0;
  int drops = 0;
  int stalled = 0;
  bit stall_done = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown({write, store_start, complete, drop, lock_valid}))
        fail($sformatf("write %b start %b complete %b drop %b lock %b", write, store_start, complete,
                       drop, lock_valid));
      writes    <= writes + int'(write);
      starts    <= starts + int'(store_start);
      completes <= completes + int'(complete);
      drops     <= drops + int'(drop);
    end
  end

  // Hold the stored packet's last beat in the second register while the
  // failing packet's first beat waits behind it
  always @(negedge clk) begin
    if (rst_n && !stall_done && beat_valid && beat_unit == UNIT_W'(STORED_UNIT) && writes == UNIT_BEATS - 1)
        begin
      go <= 1'b0;
      stalled <= stalled + 1;
      if (lock_valid !== 1'b1 || lock_unit !== UNIT_W'(STORED_UNIT)) begin
        fail($sformatf("unit %0d not locked while its last beat waits (lock %0b unit %0d)",
                       STORED_UNIT, lock_valid, lock_unit));
      end
      if (stalled == STALL_CYCLES) begin
        go <= 1'b1;
        stall_done <= 1'b1;
      end
    end
  end

  // A packet that fails the check never holds its unit
  always @(negedge clk) begin
    if (rst_n && lock_valid === 1'b1 && (lock_unit === UNIT_W'(FAILING_UNIT) || $isunknown(lock_unit))) begin
      fail($sformatf("unit %0d locked by a packet that failed the check", FAILING_UNIT));
    end
  end

  initial begin
    region_base = '0;
    region_count = '0;
    region_count[0] = UNIT_W'(16);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    active <= 1'b1;
    @(posedge clk);

    send_packet(STORED_UNIT);
    send_packet(FAILING_UNIT);
    repeat (40) @(posedge clk);

    if (!stall_done) fail("the last beat of the stored packet was never held");
    if (writes != UNIT_BEATS) fail($sformatf("%0d beats written, expected %0d", writes, UNIT_BEATS));
    if (starts != 1) fail($sformatf("%0d stores started, expected 1", starts));
    if (completes != 1) fail($sformatf("%0d units completed, expected 1", completes));
    if (drops != 1) fail($sformatf("%0d packets dropped, expected 1", drops));
    if (lock_valid !== 1'b0) fail("a unit is still locked after both packets");
    if (errors == 0) $display("PASS tb_gather_stream");
    $finish;
  end
endmodule
