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

  localparam int PAYLOAD_BITS = 1024;
  localparam int REPORT_LIMIT = 20;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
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
  int cycle = 0;
  int request_cycle = 0;
  int first_beat_delay = 0;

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

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Bits at and above A are filled with noise, and an error beat is all noise
  function automatic logic [AXI_DATA_W-1:0] beat_data(input read_t read, input int index);
    logic [AXI_DATA_W-1:0] data;
    for (int word = 0; word < AXI_DATA_W / 32; word++) data[32*word+:32] = $urandom;
    if (index == error_beats[read.addr]) return data;
    for (int bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      if (AXI_DATA_W * index + bit_index < payload_bits[read.addr]) begin
        data[bit_index] = payloads[read.addr][AXI_DATA_W*index+bit_index];
      end
    end
    return data;
  endfunction

  // The host drops its read state during a soft reset, so pending reads go too
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || clear) begin
      reads.delete();
      beat = 0;
      req_ready <= 1'b0;
      pay_valid <= 1'b0;
      pay_last  <= 1'b0;
      pay_error <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        requests++;
        if ($isunknown({req_addr, req_beats})) begin
          fail($sformatf("read of %h beats at 0x%h", req_beats, req_addr));
        end else if (!payloads.exists(req_addr)) begin
          fail($sformatf("read of unknown address 0x%0h", req_addr));
        end else if (int'(req_beats) != (payload_bits[req_addr] + AXI_DATA_W - 1) / AXI_DATA_W) begin
          fail($sformatf(
               "read of %0d beats at 0x%0h for A = %0d", req_beats, req_addr, payload_bits[req_addr]
               ));
        end else begin
          reads.push_back('{addr: req_addr, beats: int'(req_beats),
                          start: cycle + $urandom_range(0, latency_max)});
          request_cycle = cycle;
        end
      end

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
          pay_error <= (beat == error_beats[reads[0].addr]);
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
