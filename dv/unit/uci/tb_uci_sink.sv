// Uplink sink for the UCI encoder test, checking every beat and the stream rules
module tb_uci_sink
  import rsl_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tvalid,
    output logic                     tready,
    input  logic [UPLINK_DATA_W-1:0] tdata,
    input  logic [UPLINK_USER_W-1:0] tuser,
    input  logic                     tlast,
    input  logic                     busy
);
  timeunit 1ns; timeprecision 1ps;

  localparam int CODED_BITS = 2 * UCI_E_MAX + UPLINK_DATA_W;
  localparam int REPORT_LIMIT = 20;

  typedef struct {
    int                    job;
    logic [TAG_W-1:0]      tag;
    int                    e;
    int                    boundary_beat;
    logic [CODED_BITS-1:0] coded;
  } packet_t;

  int ready_percent = 70;
  bit always_ready = 1'b0;
  bit hold_low = 1'b0;
  int stall_job = -1;
  int stall_beat = 0;
  bit stall_holds = 1'b1;
  bit stalled = 1'b0;
  int boundary_stall_percent = 0;
  int boundary_hold = 0;
  int boundary_stalls = 0;

  int errors = 0;
  int cycle = 0;
  int packets = 0;
  int packets_registered = 0;
  int cut_packets = 0;
  int beats_taken = 0;
  int boundary_beats = 0;
  packet_t expected[$];
  int first_beat_cycle[int];
  int last_beat_cycle[int];

  int beat = 0;
  bit open_packet = 1'b0;
  bit previous_rst_n = 1'b1;
  bit previous_stall = 1'b0;
  bit previous_taken = 1'b0;
  logic [UPLINK_DATA_W-1:0] previous_data;
  logic [UPLINK_USER_W-1:0] previous_user;
  logic previous_last;

  function automatic void fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("FAIL tb_uci_sink: %s (cycle %0d)", message, cycle);
  endfunction

  // boundary_beat is the beat holding segment 1's first bit, or -1
  function automatic void expect_packet(input int job, input logic [TAG_W-1:0] tag, input int e,
                                        input int boundary_beat,
                                        input logic [CODED_BITS-1:0] coded);
    expected.push_back('{job: job, tag: tag, e: e, boundary_beat: boundary_beat, coded: coded});
  endfunction

  // Keeps the packet in flight, if any, and forgets the rest
  function automatic void drop_waiting();
    if (open_packet && expected.size() != 0) expected = expected[0:0];
    else expected.delete();
  endfunction

  function automatic bit idle();
    return expected.size() == 0 && !open_packet;
  endfunction

  task automatic check_beat();
    packet_t packet;
    int beats;
    int valid_bits;
    logic [UPLINK_DATA_W-1:0] data;
    logic [UPLINK_USER_W-1:0] user;
    if (expected.size() == 0) begin
      fail($sformatf("beat with no packet expected (tag %0d)", tuser[TAG_W-1:0]));
      return;
    end
    packet = expected[0];
    beats = (packet.e + UPLINK_DATA_W - 1) / UPLINK_DATA_W;
    valid_bits = packet.e - UPLINK_DATA_W * beat;
    if (valid_bits > UPLINK_DATA_W) valid_bits = UPLINK_DATA_W;
    data = packet.coded[UPLINK_DATA_W*beat+:UPLINK_DATA_W];
    user = {4'(valid_bits), packet.tag};
    if (tdata !== data || tuser !== user || tlast !== (beat == beats - 1)) begin
      fail($sformatf(
           "job %0d beat %0d of %0d: data %h user %h last %b, expected %h %h %b",
           packet.job,
           beat,
           beats,
           tdata,
           tuser,
           tlast,
           data,
           user,
           beat == beats - 1
           ));
    end
    if (beat == packet.boundary_beat) boundary_beats++;
    beat++;
    beats_taken++;

    // TREADY low for a few cycles with the boundary beat presented
    if (beat == packet.boundary_beat && $urandom_range(0, 99) < boundary_stall_percent) begin
      boundary_hold = $urandom_range(1, 4);
      boundary_stalls++;
    end
    if (tlast || beat == beats) begin
      last_beat_cycle[packet.job] = cycle;
      void'(expected.pop_front());
      packets++;
      beat = 0;
      open_packet = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!previous_rst_n) begin
      if (tvalid !== 1'b0) fail("TVALID high in reset");
    end else if (rst_n) begin
      if (previous_stall && (tvalid !== 1'b1 || tdata !== previous_data ||
                             tuser !== previous_user || tlast !== previous_last)) begin
        fail("beat changed or withdrawn while TREADY was low");
      end
      // A packet leaves at one beat a cycle while TREADY is high
      if (open_packet && previous_taken && tvalid !== 1'b1) begin
        fail($sformatf("TVALID low after beat %0d of an open packet", beat - 1));
      end
      if (busy !== (open_packet || tvalid)) begin
        fail($sformatf(
             "busy %b with TVALID %b and a packet %0s",
             busy,
             tvalid,
             open_packet ? "open" : "not open"
             ));
      end
    end

    if (!rst_n) begin
      if (open_packet || beat != 0) cut_packets++;
      expected.delete();
      open_packet = 1'b0;
      beat = 0;
      previous_stall = 1'b0;
      previous_taken = 1'b0;
      boundary_hold = 0;
    end else begin
      if (tvalid === 1'b1 && !open_packet) begin
        open_packet = 1'b1;
        if (expected.size() != 0) first_beat_cycle[expected[0].job] = cycle;
      end
      previous_stall = (tvalid === 1'b1) && !tready;
      previous_data  = tdata;
      previous_user  = tuser;
      previous_last  = tlast;
      previous_taken = (tvalid === 1'b1) && tready;
      if (tvalid === 1'b1 && tready) begin
        if (expected.size() != 0 && expected[0].job == stall_job && beat + 1 == stall_beat) begin
          stalled  = 1'b1;
          hold_low = stall_holds;
        end
        check_beat();
      end
    end
    previous_rst_n = rst_n;
    packets_registered <= packets;

    if (boundary_hold > 0) begin
      boundary_hold--;
      tready <= 1'b0;
    end else begin
      tready <= !hold_low && (always_ready || $urandom_range(0, 99) < ready_percent);
    end
  end

endmodule
