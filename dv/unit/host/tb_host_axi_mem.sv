// AXI4 memory for the host unit test: random ready and latency, error
// responses at chosen addresses, and protocol checks on every request
module tb_host_axi_mem
  import rsl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [    AXI_ID_W-1:0] awid,
    input  logic [  AXI_ADDR_W-1:0] awaddr,
    input  logic [   AXI_LEN_W-1:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic [             3:0] awcache,
    input  logic [             2:0] awprot,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic [  AXI_DATA_W-1:0] wdata,
    input  logic [AXI_DATA_W/8-1:0] wstrb,
    input  logic                    wlast,
    input  logic                    wvalid,
    output logic                    wready,
    output logic [    AXI_ID_W-1:0] bid,
    output logic [             1:0] bresp,
    output logic                    bvalid,
    input  logic                    bready,
    input  logic [    AXI_ID_W-1:0] arid,
    input  logic [  AXI_ADDR_W-1:0] araddr,
    input  logic [   AXI_LEN_W-1:0] arlen,
    input  logic [             2:0] arsize,
    input  logic [             1:0] arburst,
    input  logic [             3:0] arcache,
    input  logic [             2:0] arprot,
    input  logic                    arvalid,
    output logic                    arready,
    output logic [    AXI_ID_W-1:0] rid,
    output logic [  AXI_DATA_W-1:0] rdata,
    output logic [             1:0] rresp,
    output logic                    rlast,
    output logic                    rvalid,
    input  logic                    rready
);
  timeunit 1ns; timeprecision 1ps;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
  } burst_t;

  // Memory in 16-byte words, unwritten words read as their address
  logic [AXI_DATA_W-1:0] words[logic [AXI_ADDR_W-5:0]];
  bit read_error[logic [AXI_ADDR_W-5:0]];
  bit write_error[logic [AXI_ADDR_W-5:0]];

  int ready_percent = 70;
  int max_latency = 6;
  int errors = 0;
  int reads_outstanding[4];
  int writes_outstanding = 0;
  int max_job_reads = 0;
  int max_writes = 0;
  int ar_count[4];
  int aw_count = 0;
  bit stall = 1'b0;
  bit hold_read_data = 1'b0;

  burst_t read_queue[$];
  burst_t write_addr_queue[$];
  logic [AXI_DATA_W-1:0] write_data_queue[$];
  logic [1:0] response_queue[$];

  function automatic void fail(input string message);
    errors++;
    $display("FAIL tb_host_axi_mem: %s (time %0t)", message, $time);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-5:0] key;
    key = addr[AXI_ADDR_W-1:4];
    if (words.exists(key)) return words[key];
    return AXI_DATA_W'(addr) ^ 128'h5a5a_0000_0000_0000_0000_0000_0000_0000;
  endfunction

  function automatic void write_word(input logic [AXI_ADDR_W-1:0] addr,
                                     input logic [AXI_DATA_W-1:0] value);
    words[addr[AXI_ADDR_W-1:4]] = value;
  endfunction

  // Ready signals
  always @(negedge clk) begin
    awready <= !stall && ($urandom_range(99) < ready_percent);
    wready  <= !stall && ($urandom_range(99) < ready_percent);
    arready <= !stall && ($urandom_range(99) < ready_percent);
  end

  // Request checks and capture
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      if (arsize !== 3'b100 || arburst !== 2'b01 || arcache !== 4'b0011 || arprot !== 3'b000) begin
        fail($sformatf("AR attributes %0d %0d %0d %0d", arsize, arburst, arcache, arprot));
      end
      if ($isunknown({araddr, arlen, arid})) fail("AR address, length or ID unknown");
      if (araddr[3:0] !== 0) fail("AR address not beat aligned");
      if ({1'b0, araddr[11:0]} + 13'((int'(arlen) + 1) * 16) > 13'd4096) begin
        fail($sformatf("AR at %h, %0d beats, crosses 4 KB", araddr, arlen + 1));
      end
      read_queue.push_back('{arid, araddr, int'(arlen) + 1});
      reads_outstanding[arid]++;
      ar_count[arid]++;
      if (reads_outstanding[0] > max_job_reads) max_job_reads = reads_outstanding[0];
    end
    if (rst_n && awvalid && awready) begin
      if (awsize !== 3'b100 || awburst !== 2'b01 || awcache !== 4'b0011 || awprot !== 3'b000 ||
          awlen !== 8'd1 || awid !== AXI_ID_RESULT || $isunknown(awaddr)) begin
        fail("AW attributes");
      end
      write_addr_queue.push_back('{awid, awaddr, 2});
      writes_outstanding++;
      aw_count++;
      if (writes_outstanding > max_writes) max_writes = writes_outstanding;
    end
    if (rst_n && wvalid && wready) begin
      if (wstrb !== '1) fail("WSTRB not all ones");
      if (wlast !== (write_data_queue.size() % 2 == 1)) fail("WLAST on the wrong beat");
      write_data_queue.push_back(wdata);
    end
    if (rst_n && write_addr_queue.size() > 0 && write_data_queue.size() >= 2) begin
      burst_t burst;
      bit failed;
      burst  = write_addr_queue.pop_front();
      failed = write_error.exists(burst.addr[AXI_ADDR_W-1:4]);
      for (int b = 0; b < 2; b++) begin
        logic [AXI_DATA_W-1:0] value;
        value = write_data_queue.pop_front();
        if (!failed) write_word(burst.addr + AXI_ADDR_W'(16 * b), value);
      end
      response_queue.push_back(failed ? 2'b10 : 2'b00);
    end
  end

  // Read data, bursts in request order
  initial begin
    rvalid = 1'b0;
    rlast  = 1'b0;
    forever begin
      burst_t burst;
      @(negedge clk);
      if (read_queue.size() == 0 || !rst_n || hold_read_data) continue;
      repeat ($urandom_range(max_latency)) @(negedge clk);
      burst = read_queue.pop_front();
      for (int b = 0; b < burst.beats; b++) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr   = burst.addr + AXI_ADDR_W'(16 * b);
        rvalid = 1'b1;
        rid    = burst.id;
        rdata  = read_word(addr);
        rresp  = read_error.exists(addr[AXI_ADDR_W-1:4]) ? 2'b10 : 2'b00;
        rlast  = (b == burst.beats - 1);
        #0.2;
        while (!rready) begin
          @(negedge clk);
          #0.2;
        end
        @(posedge clk);
        @(negedge clk);
        rvalid = 1'b0;
        if ($urandom_range(3) == 0) @(negedge clk);
      end
      reads_outstanding[burst.id]--;
    end
  end

  // Write responses in order
  initial begin
    bvalid = 1'b0;
    forever begin
      @(negedge clk);
      if (response_queue.size() == 0 || !rst_n) continue;
      repeat ($urandom_range(max_latency)) @(negedge clk);
      bvalid = 1'b1;
      bid    = AXI_ID_RESULT;
      bresp  = response_queue.pop_front();
      #0.2;
      while (!bready) begin
        @(negedge clk);
        #0.2;
      end
      @(posedge clk);
      @(negedge clk);
      bvalid = 1'b0;
      writes_outstanding--;
    end
  end

endmodule
