// Payload memory for the UCI encoder test, answering reads as the host does
module tb_uci_pay_mem
  import rsl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic                  req_valid,
    output logic                  req_ready,
    input  logic [AXI_ADDR_W-1:0] req_addr,
    input  logic [           3:0] req_beats,

    output logic                  pay_valid,
    input  logic                  pay_ready,
    output logic [AXI_DATA_W-1:0] pay_data,
    output logic                  pay_last,
    output logic                  pay_error
);
  timeunit 1ns; timeprecision 1ps;

  localparam int PAYLOAD_BITS = AXI_DATA_W * ((UCI_A_MAX + AXI_DATA_W - 1) / AXI_DATA_W);
  localparam int REGION_BYTES = PAYLOAD_BITS / 8;
  localparam int REPORT_LIMIT = 20;

  // A read of a job: its address, beat count, the payload's base address,
  // the payload beat of its first beat and that beat's place among the
  // job's read beats
  typedef struct {
    int                    job;
    int                    segment;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    logic [AXI_ADDR_W-1:0] base;
    int                    first_beat;
    int                    job_beat;
    int                    start;
  } read_t;

  logic [PAYLOAD_BITS-1:0] payloads[logic [AXI_ADDR_W-1:0]];
  int payload_bits[logic [AXI_ADDR_W-1:0]];
  int error_beats[logic [AXI_ADDR_W-1:0]];

  int ready_percent = 80;
  int gap_percent = 20;
  int latency_max = 12;
  int errors = 0;
  int requests = 0;
  int two_segment_reads = 0;
  int shared_beats = 0;
  int cycle = 0;
  int request_cycle = 0;
  int first_beat_delay = 0;

  read_t due[$];
  read_t reads[$];
  int beat = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("FAIL tb_uci_pay_mem: %s (cycle %0d)", message, cycle);
  endfunction

  function automatic void load(input logic [AXI_ADDR_W-1:0] addr, input int bits,
                               input logic [PAYLOAD_BITS-1:0] payload, input int error_beat);
    payloads[addr] = payload;
    payload_bits[addr] = bits;
    error_beats[addr] = error_beat;
  endfunction

  function automatic int ceil_beats(input int bits);
    return (bits + AXI_DATA_W - 1) / AXI_DATA_W;
  endfunction

  // Reads a job handed to the encoder must make, in this order
  function automatic void expect_job(input int job, input logic [AXI_ADDR_W-1:0] addr,
                                     input int a, input int e);
    int s;
    int first;
    if (!(a >= UCI_SEGMENT_A_ALWAYS || (a >= UCI_SEGMENT_A && e >= UCI_SEGMENT_E))) begin
      due.push_back('{job: job, segment: 0, addr: addr, beats: ceil_beats(a), base: addr,
                    first_beat: 0, job_beat: 0, start: 0});
      return;
    end

    // s = A'/2 - F is floor(A/2) for even and odd A
    s = a / 2;
    first = s / AXI_DATA_W;
    due.push_back('{job: job, segment: 0, addr: addr, beats: ceil_beats(s), base: addr,
                  first_beat: 0, job_beat: 0, start: 0});
    due.push_back('{job: job, segment: 1, addr: addr + AXI_ADDR_W'(16 * first),
                  beats: (a - 1) / AXI_DATA_W - first + 1, base: addr, first_beat: first,
                  job_beat: ceil_beats(s), start: 0});
  endfunction

  // The payload whose beats hold an address, for a read that matches no job
  function automatic logic [AXI_ADDR_W-1:0] region_of(input logic [AXI_ADDR_W-1:0] addr);
    foreach (payloads[base]) begin
      if (addr >= base && addr < base + AXI_ADDR_W'(REGION_BYTES)) return base;
    end
    return addr;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Memory bits at and above A are noise, and an error beat is all noise
  function automatic logic [AXI_DATA_W-1:0] beat_data(input read_t read, input int index);
    logic [AXI_DATA_W-1:0] data;
    int position;
    for (int word = 0; word < AXI_DATA_W / 32; word++) data[32*word+:32] = $urandom;
    if (!payloads.exists(read.base) || read.job_beat + index == error_beats[read.base]) return data;
    for (int bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      position = AXI_DATA_W * (read.first_beat + index) + bit_index;
      if (position < payload_bits[read.base]) data[bit_index] = payloads[read.base][position];
    end
    return data;
  endfunction

  function automatic void take_request();
    read_t read;
    requests++;
    if ($isunknown({req_addr, req_beats})) begin
      fail($sformatf("read of %h beats at 0x%h", req_beats, req_addr));
      return;
    end
    if (due.size() == 0) begin
      fail($sformatf("read of %0d beats at 0x%0h with no read due", req_beats, req_addr));
      read = '{job: -1, segment: 0, addr: req_addr, beats: int'(req_beats),
               base: region_of(req_addr), first_beat: 0, job_beat: 0, start: 0};
      read.first_beat = int'(req_addr - read.base) / 16;
      read.job_beat = -1000;
    end else begin
      read = due.pop_front();
      if (req_addr !== read.addr || int'(req_beats) != read.beats) begin
        fail($sformatf(
             "job %0d segment %0d: read of %0d beats at 0x%0h, expected %0d beats at 0x%0h",
             read.job,
             read.segment,
             req_beats,
             req_addr,
             read.beats,
             read.addr
             ));
        read.beats = int'(req_beats);
        read.first_beat = int'(req_addr - read.base) / 16;
      end
    end
    if (read.segment == 1) begin
      two_segment_reads++;
      if (read.first_beat * AXI_DATA_W < payload_bits[read.base] / 2) shared_beats++;
    end
    read.start = cycle + $urandom_range(0, latency_max);
    reads.push_back(read);
    request_cycle = cycle;
  endfunction

  // The host drops its read state during a soft reset, so pending reads go too
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || clear) begin
      reads.delete();
      due.delete();
      beat = 0;
      req_ready <= 1'b0;
      pay_valid <= 1'b0;
      pay_last  <= 1'b0;
      pay_error <= 1'b0;
    end else begin
      // Segment 1's read comes only after segment 0's last beat
      if (req_valid === 1'b1 && reads.size() != 0 && due.size() != 0 &&
          due[0].job == reads[0].job && due[0].segment == 1) begin
        fail($sformatf("job %0d: segment 1 read requested before segment 0's last beat",
                       reads[0].job));
      end
      if (req_valid && req_ready) take_request();

      if (pay_valid && pay_ready) begin
        if (beat == 0) first_beat_delay = cycle - request_cycle;
        beat++;
        if (beat == reads[0].beats) begin
          void'(reads.pop_front());
          beat = 0;
        end
      end

      if (!pay_valid || pay_ready) begin
        if (reads.size() != 0 && cycle >= reads[0].start && !chance(gap_percent)) begin
          pay_valid <= 1'b1;
          pay_data  <= beat_data(reads[0], beat);
          pay_last  <= (beat == reads[0].beats - 1);
          pay_error <= payloads.exists(reads[0].base) &&
              (reads[0].job_beat + beat == error_beats[reads[0].base]);
        end else begin
          pay_valid <= 1'b0;
          pay_data  <= {AXI_DATA_W / 32{$urandom}};
          pay_last  <= 1'b0;
          pay_error <= 1'b0;
        end
      end

      // One read at a time, as the host takes them
      req_ready <= (reads.size() == 0) && chance(ready_percent);
    end
  end

endmodule
