// rsl_host unit test: registers, job ring, result ring, payload reads and
// soft reset against an AXI memory with random latency and errors
module tb_host;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int WATCHDOG_CYCLES = 300000;
  localparam logic [AXI_ADDR_W-1:0] JOB_BASE = 40'h12_3456_5f40;
  localparam int JOB_SIZE = 37;
  localparam logic [AXI_ADDR_W-1:0] RES_BASE = 40'h00_8000_0fc0;
  localparam int RES_SIZE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_host: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // AXI
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Units around the host
  logic desc_valid;
  logic desc_ready = 1'b0;
  logic [DESC_W-1:0] desc;
  logic [RING_INDEX_W-1:0] desc_index;
  logic job_halted;
  logic early_term;
  logic fast_nodes;
  logic adaptive_list;
  logic second_pass = 1'b0;
  logic [HIST_ENTRIES-1:0] hist_valid = '0;
  logic clear;
  logic seq_busy = 1'b0;
  logic [ENTRY_W:0] table_used = '0;
  logic [1:0] open_slots = '0;
  logic [4:0] pulses = '0;
  logic [REGIONS-1:0][UNIT_W-1:0] region_base;
  logic [REGIONS-1:0][UNIT_W-1:0] region_count;
  logic rec_valid = 1'b0;
  logic rec_ready;
  logic [DESC_W-1:0] rec = '0;
  logic pay_req_valid = 1'b0;
  logic pay_req_ready;
  logic [AXI_ADDR_W-1:0] pay_req_addr = '0;
  logic [3:0] pay_req_beats = '0;
  logic pay_valid;
  logic pay_ready = 1'b0;
  logic [AXI_DATA_W-1:0] pay_data;
  logic pay_last;
  logic pay_error;
  logic uplink_busy = 1'b0;
  logic irq;

  rsl_host u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .o_apb_prdata   (prdata),
      .o_apb_pready   (pready),
      .o_apb_pslverr  (pslverr),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arcache  (arcache),
      .o_axi_arprot   (arprot),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .o_desc_valid   (desc_valid),
      .i_desc_ready   (desc_ready),
      .o_desc         (desc),
      .o_desc_index   (desc_index),
      .o_job_halted   (job_halted),
      .o_early_term   (early_term),
      .o_fast_nodes   (fast_nodes),
      .o_adaptive_list(adaptive_list),
      .o_clear        (clear),
      .i_seq_busy     (seq_busy),
      .i_table_used   (table_used),
      .i_open_slots   (open_slots),
      .i_bad_desc     (pulses[0]),
      .i_decode_start (pulses[1]),
      .i_decode_shared(pulses[2]),
      .i_second_pass  (second_pass),
      .i_hist_valid   (hist_valid),
      .o_region_base  (region_base),
      .o_region_count (region_count),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .i_drop         (pulses[4:3]),
      .i_pay_req_valid(pay_req_valid),
      .o_pay_req_ready(pay_req_ready),
      .i_pay_req_addr (pay_req_addr),
      .i_pay_req_beats(pay_req_beats),
      .o_pay_valid    (pay_valid),
      .i_pay_ready    (pay_ready),
      .o_pay_data     (pay_data),
      .o_pay_last     (pay_last),
      .o_pay_error    (pay_error),
      .i_uplink_busy  (uplink_busy),
      .o_irq          (irq)
  );

  tb_host_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  function automatic void fail(input string message);
    errors++;
    $display("FAIL tb_host: %s (cycle %0d)", message, cycle);
  endfunction

  // APB master
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                     output logic [APB_DATA_W-1:0] read_data, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'd0;
    @(negedge clk);
    penable = 1'b1;
    #0.2;
    while (!pready) begin
      @(negedge clk);
      #0.2;
    end
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #0.2;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic [3:0] strobe = 4'hf);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    apb(1'b1, addr, data, strobe, unused, error);
    if (error !== 1'b0) fail($sformatf("write of %03h gave PSLVERR %b", addr, error));
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic error;
    apb(1'b0, addr, '0, '0, data, error);
    if (error !== 1'b0) fail($sformatf("read of %03h gave PSLVERR %b", addr, error));
    if ($isunknown(data)) fail($sformatf("read of %03h gave %h", addr, data));
  endtask

  task automatic reg_expect(input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] expected, input string what = "");
    logic [APB_DATA_W-1:0] data;
    reg_read(addr, data);
    if (data !== expected) begin
      fail($sformatf("%s register %03h reads %08h, expected %08h", what, addr, data, expected));
    end
  endtask

  // Descriptors taken by the sequencer model
  int desc_ready_percent = 100;
  logic [DESC_W-1:0] ring_content[JOB_SIZE];
  logic [DESC_W-1:0] taken_desc[$];
  logic [DESC_W-1:0] taken_expected[$];
  int taken_index[$];

  always @(negedge clk) desc_ready <= ($urandom_range(99) < desc_ready_percent);

  always @(posedge clk) begin
    if (desc_valid && desc_ready) begin
      taken_desc.push_back(desc);
      taken_expected.push_back((desc_index < JOB_SIZE) ? ring_content[desc_index] : 'x);
      if ($isunknown(desc_index)) fail($sformatf("descriptor index %h", desc_index));
      taken_index.push_back(int'(desc_index));
    end
  end

  // Records handed over by the result writer model, dropped by a clear
  logic [DESC_W-1:0] record_queue[$];

  always @(negedge clk) begin
    if (clear) record_queue.delete();
    rec_valid <= (record_queue.size() > 0) && !clear;
    if (record_queue.size() > 0) rec <= record_queue[0];
  end

  always @(posedge clk) begin
    if (rec_valid && rec_ready) void'(record_queue.pop_front());
  end

  // Job ring bursts as requested, for the ring checks
  int job_bursts_first[$];
  int job_bursts_count[$];
  int job_fetched = 0;
  logic [AXI_ADDR_W-1:0] job_ring_base = JOB_BASE;
  int job_ring_size = JOB_SIZE;

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && arid == AXI_ID_JOB) begin
      int beats;
      int first;
      if ($isunknown({arlen, araddr})) fail($sformatf("job burst at %h, length %h", araddr, arlen));
      beats = int'(arlen) + 1;
      first = int'((araddr - job_ring_base) / 32);
      if (beats % 2 != 0 || beats < 2 || beats > 8)
        fail($sformatf("job burst of %0d beats", beats));
      if (araddr < job_ring_base || araddr[4:0] !== 0 || first + beats / 2 > job_ring_size) begin
        fail($sformatf("job burst at %h, %0d beats, outside the ring", araddr, beats));
      end
      job_bursts_first.push_back(first);
      job_bursts_count.push_back(beats / 2);
      job_fetched += beats / 2;
      if (job_fetched - taken_desc.size() > 8) fail("more than 8 descriptors fetched ahead");
    end
  end

  task automatic fire(input logic [4:0] mask);
    @(negedge clk);
    pulses = mask;
    @(negedge clk);
    pulses = '0;
  endtask

  function automatic logic [DESC_W-1:0] random_wide();
    logic [DESC_W-1:0] value;
    for (int i = 0; i < DESC_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // Firmware view of the job ring
  int fw_prod = 0;
  int expected_next = 0;

  task automatic post_descriptors(input int count);
    for (int i = 0; i < count; i++) begin
      ring_content[fw_prod] = random_wide();
      u_mem.write_word(JOB_BASE + AXI_ADDR_W'(32 * fw_prod), ring_content[fw_prod][127:0]);
      u_mem.write_word(JOB_BASE + AXI_ADDR_W'(32 * fw_prod + 16), ring_content[fw_prod][255:128]);
      fw_prod = (fw_prod + 1) % JOB_SIZE;
    end
    reg_write(REG_JOB_PROD, fw_prod);
  endtask

  // Checks what the sequencer took against the ring, in order
  task automatic check_taken();
    while (taken_desc.size() > 0) begin
      logic [DESC_W-1:0] value;
      logic [DESC_W-1:0] expected;
      int index;
      value = taken_desc.pop_front();
      expected = taken_expected.pop_front();
      index = taken_index.pop_front();
      job_fetched--;
      if (index != expected_next) begin
        fail($sformatf("descriptor index %0d, expected %0d", index, expected_next));
      end else if (value !== expected) begin
        fail($sformatf("descriptor %0d content differs: %h, expected %h", index, value, expected));
      end
      expected_next = (index + 1) % JOB_SIZE;
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Result records and the firmware that consumes them
  logic [DESC_W-1:0] sent_records[$];
  int fw_res_cons = 0;
  int res_ring_size = RES_SIZE;
  int records_checked = 0;
  int expected_late = 0;
  int expected_irq = 0;

  function automatic logic [DESC_W-1:0] make_record(input int kind, input int status);
    logic [DESC_W-1:0] value;
    value = random_wide();
    value[3:0] = 4'(kind);
    value[7:4] = 4'(status);
    return value;
  endfunction

  task automatic send_record(input int kind, input int status);
    logic [DESC_W-1:0] value;
    value = make_record(kind, status);
    sent_records.push_back(value);
    record_queue.push_back(value);
    if (kind == REC_RESULT) expected_irq |= 1 << IRQ_RESULT;
    if (kind == REC_SLOT_DONE) expected_irq |= 1 << IRQ_SLOT_DONE;
    if (kind == REC_UCI_DONE) expected_irq |= 1 << IRQ_UCI_DONE;
    if (kind == REC_RESULT && status == STATUS_LATE) expected_late++;
  endtask

  // Reads RES_PROD, checks the new records in memory and frees them
  task automatic consume_records(input bit free_slots);
    logic [APB_DATA_W-1:0] prod;
    reg_read(REG_RES_PROD, prod);
    while (fw_res_cons != int'(prod)) begin
      logic [DESC_W-1:0] value;
      logic [AXI_ADDR_W-1:0] addr;
      addr  = RES_BASE + AXI_ADDR_W'(32 * fw_res_cons);
      value = {u_mem.read_word(addr + 16), u_mem.read_word(addr)};
      if (sent_records.size() == 0) begin
        fail("record in the ring that was never sent");
      end else if (value !== sent_records[0]) begin
        fail($sformatf("record %0d at slot %0d differs", records_checked, fw_res_cons));
        void'(sent_records.pop_front());
      end else begin
        void'(sent_records.pop_front());
      end
      records_checked++;
      fw_res_cons = (fw_res_cons + 1) % res_ring_size;
    end
    if (free_slots) reg_write(REG_RES_CONS, fw_res_cons);
  endtask

  // Payload reads of the encoder model
  logic [AXI_DATA_W-1:0] pay_beats[$];
  logic pay_errors[$];
  int pay_lasts = 0;
  int pay_ready_percent = 60;

  always @(negedge clk) pay_ready <= ($urandom_range(99) < pay_ready_percent);

  always @(posedge clk) begin
    if (pay_valid && pay_ready) begin
      pay_beats.push_back(pay_data);
      pay_errors.push_back(pay_error);
      if (pay_last) pay_lasts++;
    end
  end

  task automatic payload(input logic [AXI_ADDR_W-1:0] addr, input int beats,
                         input int error_beat = -1);
    int timeout;
    pay_beats.delete();
    pay_errors.delete();
    pay_lasts = 0;
    for (int b = 0; b < beats; b++) begin
      u_mem.write_word(addr + AXI_ADDR_W'(16 * b), random_wide() [127:0]);
    end
    if (error_beat >= 0) u_mem.read_error[(addr+AXI_ADDR_W'(16*error_beat))>>4] = 1'b1;
    @(negedge clk);
    pay_req_valid = 1'b1;
    pay_req_addr  = addr;
    pay_req_beats = 4'(beats);
    #0.2;
    while (!pay_req_ready) begin
      @(negedge clk);
      #0.2;
    end
    @(posedge clk);
    @(negedge clk);
    pay_req_valid = 1'b0;
    timeout = 0;
    while (pay_lasts == 0 && timeout < 2000) begin
      @(negedge clk);
      timeout++;
    end
    wait_cycles(10);
    if (pay_beats.size() != beats || pay_lasts != 1) begin
      fail($sformatf(
           "payload at %h: %0d beats and %0d lasts, expected %0d and 1",
           addr,
           pay_beats.size(),
           pay_lasts,
           beats
           ));
      return;
    end
    for (int b = 0; b < beats; b++) begin
      if (pay_beats[b] !== u_mem.read_word(addr + AXI_ADDR_W'(16 * b))) begin
        fail($sformatf("payload beat %0d differs", b));
      end
      if (pay_errors[b] !== (b == error_beat)) fail($sformatf("payload error flag on beat %0d", b));
    end
    if (error_beat >= 0) u_mem.read_error.delete((addr + AXI_ADDR_W'(16 * error_beat)) >> 4);
  endtask

  // Payload request handshake only; the data is not checked
  task automatic pay_request(input logic [AXI_ADDR_W-1:0] addr, input int beats);
    @(negedge clk);
    pay_req_valid = 1'b1;
    pay_req_addr  = addr;
    pay_req_beats = 4'(beats);
    #0.2;
    while (!pay_req_ready) begin
      @(negedge clk);
      #0.2;
    end
    @(posedge clk);
    @(negedge clk);
    pay_req_valid = 1'b0;
  endtask

  // Register map of the interface
  typedef struct {
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] reset_value;
  } reg_t;

  reg_t registers[] = '{
      '{REG_ID, 32'h5253_4c01},
      '{REG_CTRL, 32'h8},
      '{REG_STATUS, 0},
      '{REG_IRQ_STATUS, 0},
      '{REG_IRQ_ENABLE, 0},
      '{REG_ERR_CAUSE, 0},
      '{REG_JOB_BASE_LO, 0},
      '{REG_JOB_BASE_HI, 0},
      '{REG_JOB_SIZE, 0},
      '{REG_JOB_PROD, 0},
      '{REG_JOB_CONS, 0},
      '{REG_RES_BASE_LO, 0},
      '{REG_RES_BASE_HI, 0},
      '{REG_RES_SIZE, 0},
      '{REG_RES_PROD, 0},
      '{REG_RES_CONS, 0},
      '{12'h080, 0},
      '{12'h084, 0},
      '{12'h088, 0},
      '{12'h08c, 0},
      '{12'h090, 0},
      '{12'h094, 0},
      '{12'h098, 0},
      '{12'h09c, 0},
      '{REG_CNT_DECODES, 0},
      '{REG_CNT_SHARED, 0},
      '{REG_CNT_LATE, 0},
      '{REG_CNT_DROPPED, 0},
      '{REG_CNT_SECOND, 0},
      '{REG_HIST_VALID, 0}
  };

  logic [APB_ADDR_W-1:0] unmapped[] = '{
      12'h018,
      12'h01c,
      12'h034,
      12'h038,
      12'h03c,
      12'h054,
      12'h07c,
      12'h0a0,
      12'h0fc,
      12'h118,
      12'h200,
      12'h800,
      12'hffc
  };

  logic [HIST_ENTRIES-1:0] hist_patterns[] = '{4'b0001, 4'b1010, 4'b0101, 4'b1111, 4'b0110};

  // Rate recovery clears its valid bits while the soft reset's clear is high
  always @(posedge clk) begin
    if (clear) hist_valid <= '0;
  end

  task automatic configure_rings();
    reg_write(REG_JOB_BASE_LO, JOB_BASE[31:0]);
    reg_write(REG_JOB_BASE_HI, 32'(JOB_BASE[39:32]));
    reg_write(REG_JOB_SIZE, JOB_SIZE);
    reg_write(REG_RES_BASE_LO, RES_BASE[31:0]);
    reg_write(REG_RES_BASE_HI, 32'(RES_BASE[39:32]));
    reg_write(REG_RES_SIZE, RES_SIZE);
  endtask

  task automatic soft_reset(input logic [APB_DATA_W-1:0] ctrl_bits);
    logic [APB_DATA_W-1:0] data;
    int timeout;
    reg_write(REG_CTRL, ctrl_bits | (1 << CTRL_SOFT_RESET));
    timeout = 0;
    do begin
      reg_read(REG_CTRL, data);
      timeout++;
    end while (data[CTRL_SOFT_RESET] && timeout < 1000);
    if (data[CTRL_SOFT_RESET]) fail("soft reset never completed");
    check_taken();
    taken_desc.delete();
    taken_expected.delete();
    taken_index.delete();
    fw_prod = 0;
    expected_next = 0;
    job_fetched = 0;
    fw_res_cons = 0;
    sent_records.delete();
    expected_irq  = 0;
    expected_late = 0;
  endtask

  initial begin
    logic [APB_DATA_W-1:0] data;
    logic error;

    // An access that starts in the first cycle after reset waits one cycle
    repeat (3) @(negedge clk);
    psel   = 1'b1;
    paddr  = REG_ID;
    pwrite = 1'b0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #0.2;
    if ((pready || arvalid || awvalid || wvalid || irq || rready || bready) !== 1'b0) begin
      fail("a port is active in the first cycle after reset");
    end
    @(negedge clk);
    #0.2;
    if (pready !== 1'b1 || prdata !== 32'h5253_4c01 || pslverr !== 1'b0) fail("first access after reset");
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;

    // Reset values and unmapped addresses
    foreach (registers[i]) reg_expect(registers[i].addr, registers[i].reset_value, "reset");
    if (fast_nodes !== 1'b1) fail("fast_nodes output low after reset");
    if (adaptive_list !== 1'b0) fail("adaptive_list output high after reset");
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, '0, data, error);
      if (error !== 1'b1 || data !== 0) fail($sformatf("read of unmapped %03h", unmapped[i]));
      apb(1'b1, unmapped[i], '1, 4'hf, data, error);
      if (error !== 1'b1) fail($sformatf("write of unmapped %03h without PSLVERR", unmapped[i]));
    end
    foreach (registers[i])
    reg_expect(registers[i].addr, registers[i].reset_value, "after unmapped");

    // Read-only registers ignore writes
    reg_write(REG_ID, 0);
    reg_write(REG_STATUS, '1);
    reg_write(REG_JOB_CONS, 5);
    reg_write(REG_RES_PROD, 5);
    reg_write(REG_CNT_DECODES, 7);
    reg_write(REG_CNT_DROPPED, 7);
    reg_write(REG_CNT_SECOND, 7);
    reg_write(REG_HIST_VALID, 32'hf);
    foreach (registers[i]) reg_expect(registers[i].addr, registers[i].reset_value, "read-only");

    // History valid bits as rate recovery shows them, and a write that changes none
    foreach (hist_patterns[i]) begin
      @(negedge clk);
      hist_valid = hist_patterns[i];
      reg_expect(REG_HIST_VALID, 32'(hist_patterns[i]), "history valid bits");
      reg_write(REG_HIST_VALID, ~32'(hist_patterns[i]));
      reg_expect(REG_HIST_VALID, 32'(hist_patterns[i]), "history valid bits after a write");
    end

    // Field widths and byte strobes
    reg_write(REG_JOB_BASE_LO, '1);
    reg_expect(REG_JOB_BASE_LO, 32'hffff_ffe0);
    reg_write(REG_JOB_BASE_LO, 32'h1234_5678, 4'b0101);
    reg_expect(REG_JOB_BASE_LO, 32'hff34_ff60);
    reg_write(REG_JOB_BASE_HI, '1);
    reg_expect(REG_JOB_BASE_HI, 32'h0000_00ff);
    reg_write(REG_JOB_SIZE, 32'h0001_2345);
    reg_expect(REG_JOB_SIZE, 32'h0000_2345);
    reg_write(REG_JOB_SIZE, 32'h0000_0077, 4'b0010);
    reg_expect(REG_JOB_SIZE, 32'h0000_0045);
    reg_write(REG_JOB_PROD, 32'h44);
    reg_expect(REG_JOB_PROD, 32'h44);
    reg_write(REG_JOB_PROD, 32'h45);
    reg_expect(REG_JOB_PROD, 32'h44, "index at the size");
    reg_write(REG_JOB_PROD, 32'h0001_0002);
    reg_expect(REG_JOB_PROD, 32'h44, "index above the size");
    reg_write(REG_RES_SIZE, 8);
    reg_write(REG_RES_CONS, 7);
    reg_expect(REG_RES_CONS, 7);
    reg_write(REG_RES_CONS, 8);
    reg_expect(REG_RES_CONS, 7);
    reg_write(REG_IRQ_ENABLE, '1);
    reg_expect(REG_IRQ_ENABLE, 32'hf);

    // A region must end inside the 336-unit buffer
    for (int r = 0; r < REGIONS; r++) begin
      reg_write(REG_REGION0 + 12'(4 * r), '1);
      reg_expect(REG_REGION0 + 12'(4 * r), 0, "region beyond the buffer");
    end
    reg_write(REG_REGION0 + 12'h8, 32'(300) | (32'(36) << 16));
    reg_expect(REG_REGION0 + 12'h8, 32'h0024_012c, "region ending at unit 335");
    reg_write(REG_REGION0 + 12'h8, 32'(301) | (32'(36) << 16));
    reg_expect(REG_REGION0 + 12'h8, 32'h0024_012c, "region ending at unit 336");
    reg_write(REG_REGION0 + 12'h8, 32'h0030_0000, 4'b0100);
    reg_expect(REG_REGION0 + 12'h8, 32'h0024_012c, "count byte pushing the end out");
    reg_write(REG_REGION0 + 12'h8, 32'h0000_0000, 4'b0011);
    reg_expect(REG_REGION0 + 12'h8, 32'h0024_0000, "base byte within the buffer");
    reg_write(REG_REGION0 + 12'h8, 32'(300), 4'b0011);
    reg_write(REG_JOB_PROD, 0);
    reg_write(REG_CTRL, 32'hffff_fff3);
    reg_expect(REG_CTRL, 32'h13);
    if (fast_nodes !== 1'b0) fail("fast_nodes output high with CTRL.FAST_NODES clear");
    if (adaptive_list !== 1'b1) fail("adaptive_list output low with CTRL.ADAPTIVE_LIST set");
    reg_write(REG_CTRL, 32'hffff_ffeb);
    reg_expect(REG_CTRL, 32'hb);
    if (adaptive_list !== 1'b0) fail("adaptive_list output high with CTRL.ADAPTIVE_LIST clear");
    reg_write(REG_CTRL, 32'hffff_fffb);
    reg_expect(REG_CTRL, 32'h1b);
    reg_write(REG_CTRL, 0, 4'b0000);
    reg_expect(REG_CTRL, 32'h1b, "strobes off");
    if (early_term !== 1'b1) fail("early_term output low with CTRL.EARLY_TERM set");
    if (fast_nodes !== 1'b1) fail("fast_nodes output low with CTRL.FAST_NODES set");
    if (adaptive_list !== 1'b1) fail("adaptive_list output low with CTRL.ADAPTIVE_LIST set");

    // Configuration is frozen while enabled, producer indices are not
    reg_write(REG_JOB_BASE_LO, 0);
    reg_write(REG_JOB_SIZE, 3);
    reg_write(REG_RES_BASE_HI, 3);
    reg_write(REG_REGION0 + 12'h8, 0);
    reg_write(REG_RES_CONS, 5);
    reg_expect(REG_JOB_BASE_LO, 32'hff34_ff60, "enabled");
    reg_expect(REG_JOB_SIZE, 32'h45, "enabled");
    reg_expect(REG_RES_BASE_HI, 0, "enabled");
    reg_expect(REG_REGION0 + 12'h8, 32'h0024_012c, "enabled");
    reg_expect(REG_RES_CONS, 5, "enabled");
    reg_write(REG_CTRL, 0);

    // Configuration also stays locked while busy, with ENABLE at 0
    seq_busy = 1'b1;
    reg_expect(REG_STATUS, 32'h1, "busy");
    reg_write(REG_JOB_BASE_LO, 0);
    reg_write(REG_JOB_BASE_HI, 5);
    reg_write(REG_JOB_SIZE, 3);
    reg_write(REG_RES_BASE_LO, 32'h40);
    reg_write(REG_RES_SIZE, 4);
    reg_write(REG_REGION0 + 12'h8, 0);
    reg_write(REG_RES_CONS, 6);
    reg_write(REG_JOB_PROD, 32'h12);
    reg_expect(REG_JOB_BASE_LO, 32'hff34_ff60, "busy");
    reg_expect(REG_JOB_BASE_HI, 32'hff, "busy");
    reg_expect(REG_JOB_SIZE, 32'h45, "busy");
    reg_expect(REG_RES_BASE_LO, 0, "busy");
    reg_expect(REG_RES_SIZE, 8, "busy");
    reg_expect(REG_REGION0 + 12'h8, 32'h0024_012c, "busy");
    reg_expect(REG_RES_CONS, 6, "busy");
    reg_expect(REG_JOB_PROD, 32'h12, "busy");
    seq_busy = 1'b0;
    reg_expect(REG_STATUS, 0, "idle");
    reg_write(REG_JOB_SIZE, 32'h44);
    reg_expect(REG_JOB_SIZE, 32'h44, "idle");
    reg_write(REG_JOB_PROD, 0);
    reg_write(REG_RES_CONS, 0);
    for (int r = 0; r < REGIONS; r++) begin
      reg_write(REG_REGION0 + 12'(4 * r), 32'(r * 40) | (32'(10 + r) << 16));
    end
    for (int r = 0; r < REGIONS; r++) begin
      reg_expect(REG_REGION0 + 12'(4 * r), 32'(r * 40) | (32'(10 + r) << 16));
      if (region_base[r] !== UNIT_W'(r * 40) || region_count[r] !== UNIT_W'(10 + r)) begin
        fail($sformatf("region %0d outputs", r));
      end
    end

    // Sticky status: W1C, set wins, interrupt
    reg_write(REG_IRQ_ENABLE, 32'h4);
    fire(5'b01000);
    reg_expect(REG_ERR_CAUSE, 32'h08);
    reg_expect(REG_IRQ_STATUS, 32'h04);
    wait_cycles(1);
    if (irq !== 1'b1) fail("irq low with an enabled status bit");
    reg_write(REG_ERR_CAUSE, 32'h08, 4'b0000);
    reg_expect(REG_ERR_CAUSE, 32'h08, "W1C with strobes off");
    reg_write(REG_ERR_CAUSE, 32'h08);
    reg_expect(REG_ERR_CAUSE, 32'h00);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_cycles(1);
    if (irq) fail("irq high with the bit disabled");
    reg_write(REG_IRQ_ENABLE, 32'h4);
    fork
      reg_write(REG_IRQ_STATUS, 32'h4);
      begin
        @(negedge clk);
        @(negedge clk);
        pulses = 5'b00001;
        @(negedge clk);
        pulses = '0;
      end
    join
    reg_expect(REG_IRQ_STATUS, 32'h4, "set in the clear cycle");
    reg_expect(REG_ERR_CAUSE, 32'h20);
    reg_write(REG_IRQ_STATUS, 32'hf);
    reg_write(REG_ERR_CAUSE, 32'h3f);
    reg_expect(REG_IRQ_STATUS, 0);
    reg_expect(REG_ERR_CAUSE, 0);
    wait_cycles(1);
    if (irq) fail("irq high after clear");

    // Counters, two drops in one cycle count twice
    fire(5'b11110);
    fire(5'b00010);
    fire(5'b10000);
    reg_expect(REG_CNT_DECODES, 2);
    reg_expect(REG_CNT_SHARED, 1);
    reg_expect(REG_CNT_DROPPED, 4);
    reg_expect(REG_ERR_CAUSE, 32'h18);

    // Second passes: lone pulses, then one in each of four cycles in a row
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      second_pass = 1'b1;
      @(negedge clk);
      second_pass = 1'b0;
      wait_cycles(i);
    end
    @(negedge clk);
    second_pass = 1'b1;
    wait_cycles(4);
    second_pass = 1'b0;
    reg_expect(REG_CNT_SECOND, 7);
    reg_expect(REG_CNT_DECODES, 2, "after second passes");
    reg_write(REG_ERR_CAUSE, 32'h18);
    reg_write(REG_IRQ_STATUS, 32'hf);

    // Status inputs
    table_used = 7'd64;
    open_slots = 2'd2;
    seq_busy   = 1'b1;
    reg_expect(REG_STATUS, 32'h0002_4001);
    table_used = '0;
    open_slots = '0;
    seq_busy   = 1'b0;

    $display("step: job ring");
    // Job ring with random latency and sequencer backpressure
    configure_rings();
    reg_write(REG_IRQ_ENABLE, 32'hf);
    reg_write(REG_CTRL, 1 << CTRL_ENABLE);
    for (int round = 0; round < 30; round++) begin
      logic [APB_DATA_W-1:0] cons;
      int in_use;
      desc_ready_percent  = (round % 3 == 0) ? 10 : 80;
      u_mem.ready_percent = (round % 4 == 0) ? 20 : 80;
      reg_read(REG_JOB_CONS, cons);
      in_use = (fw_prod - int'(cons) + JOB_SIZE) % JOB_SIZE;
      post_descriptors($urandom_range(JOB_SIZE - 1 - in_use));
      wait_cycles($urandom_range(200));
      check_taken();
    end
    desc_ready_percent = 100;
    wait_cycles(300);
    check_taken();
    reg_expect(REG_JOB_CONS, fw_prod, "after the job rounds");
    if (expected_next != fw_prod) fail("not every posted descriptor was taken");
    if (u_mem.max_job_reads > 2) fail($sformatf("%0d job bursts outstanding", u_mem.max_job_reads));
    if (u_mem.ar_count[0] < 20) fail("too few job bursts to mean anything");

    // A full sequencer and a disabled ring stop the reader
    desc_ready_percent = 0;
    post_descriptors(20);
    wait_cycles(200);
    if (job_fetched - taken_desc.size() != 8) begin
      fail($sformatf(
           "%0d descriptors fetched ahead of a full sequencer", job_fetched - taken_desc.size()));
    end
    reg_write(REG_CTRL, 0);
    desc_ready_percent = 100;
    wait_cycles(50);
    check_taken();
    begin
      int bursts;
      bursts = u_mem.ar_count[0];
      wait_cycles(200);
      if (u_mem.ar_count[0] != bursts) fail("job ring read while disabled");
    end
    reg_write(REG_CTRL, 1 << CTRL_ENABLE);
    wait_cycles(200);
    check_taken();
    reg_expect(REG_JOB_CONS, fw_prod, "after re-enable");

    $display("step: read error");
    // Read error: the failed burst is not admitted, the ring halts
    begin
      int error_index;
      int failed_first;
      int bursts_before;
      // The ring's last entry always ends its burst, so the error lands on RLAST
      error_index = JOB_SIZE - 1;
      u_mem.read_error[(JOB_BASE+AXI_ADDR_W'(32*error_index+16))>>4] = 1'b1;
      bursts_before = job_bursts_first.size();
      post_descriptors(
          (JOB_SIZE - 1 - fw_prod + 4 > JOB_SIZE - 1) ? JOB_SIZE - 1 : JOB_SIZE - 1 - fw_prod + 4);
      wait_cycles(300);
      failed_first = -1;
      for (int b = bursts_before; b < job_bursts_first.size(); b++) begin
        int first;
        first = job_bursts_first[b];
        for (int k = 0; k < job_bursts_count[b]; k++) begin
          if ((first + k) % JOB_SIZE == error_index) failed_first = first;
        end
      end
      if (failed_first < 0) fail("the failing descriptor was never read");
      reg_expect(REG_JOB_CONS, failed_first, "after a read error");
      reg_expect(REG_STATUS, 32'h4, "after a read error");
      reg_expect(REG_ERR_CAUSE, 32'h1, "after a read error");
      reg_expect(REG_IRQ_STATUS, 32'h4, "after a read error");
      if (job_halted !== 1'b1 || irq !== 1'b1) fail("job_halted or irq low after a read error");
      while (taken_desc.size() > 0) begin
        if (taken_index[taken_desc.size()-1] >= failed_first &&
            taken_index[taken_desc.size()-1] < failed_first + 4) begin
          fail("a descriptor of the failed burst was admitted");
        end
        break;
      end
      check_taken();
      if (expected_next != failed_first) fail("descriptors before the failed burst missing");
      bursts_before = u_mem.ar_count[0];
      wait_cycles(100);
      if (u_mem.ar_count[0] != bursts_before) fail("job ring read after the halt");
      u_mem.read_error.delete();
    end
    soft_reset(1 << CTRL_ENABLE);
    reg_expect(REG_STATUS, 0, "after soft reset");
    reg_expect(REG_JOB_CONS, 0, "after soft reset");
    reg_expect(REG_JOB_PROD, 0, "after soft reset");
    reg_expect(REG_ERR_CAUSE, 0, "after soft reset");
    post_descriptors(10);
    wait_cycles(200);
    check_taken();
    reg_expect(REG_JOB_CONS, 10, "after recovery");

    $display("step: result ring");
    // Result ring: full ring, wrap and the interrupt bits
    u_mem.max_latency = 12;
    reg_write(REG_IRQ_STATUS, 32'hf);
    for (int i = 0; i < 4; i++) send_record(REC_RESULT, i);
    send_record(REC_SLOT_DONE, STATUS_OK);
    send_record(REC_RESULT, STATUS_LATE);
    wait_cycles(200);
    reg_expect(REG_RES_PROD, RES_SIZE - 1, "full ring");
    if (u_mem.aw_count != RES_SIZE - 1)
      fail($sformatf("%0d writes into a full ring", u_mem.aw_count));
    if (record_queue.size() != 2) fail("records taken while the ring is full");
    consume_records(1'b1);
    for (int i = 0; i < 14; i++) send_record($urandom_range(1, 3), $urandom_range(0, 3));
    for (int round = 0; round < 40 && sent_records.size() > 0; round++) begin
      wait_cycles($urandom_range(100));
      consume_records(1'b1);
    end
    if (sent_records.size() != 0 || records_checked != 20) begin
      fail($sformatf("%0d records checked, %0d left", records_checked, sent_records.size()));
    end
    reg_expect(REG_IRQ_STATUS, expected_irq, "after records");
    reg_expect(REG_CNT_LATE, expected_late, "after records");
    if (u_mem.max_writes > 4) fail($sformatf("%0d record writes outstanding", u_mem.max_writes));

    // Outstanding writes in a larger ring
    reg_write(REG_CTRL, 0);
    reg_write(REG_RES_SIZE, 64);
    reg_write(REG_CTRL, 1 << CTRL_ENABLE);
    u_mem.max_writes = 0;
    u_mem.max_latency = 30;
    u_mem.ready_percent = 100;
    for (int i = 0; i < 20; i++) send_record(REC_RESULT, STATUS_OK);
    wait_cycles(600);
    if (u_mem.max_writes != 4)
      fail($sformatf("at most %0d record writes outstanding, expected 4", u_mem.max_writes));
    soft_reset(1 << CTRL_ENABLE);
    reg_write(REG_CTRL, 0);
    reg_write(REG_RES_SIZE, RES_SIZE);
    reg_write(REG_CTRL, 1 << CTRL_ENABLE);
    u_mem.max_latency   = 6;
    u_mem.ready_percent = 70;

    $display("step: write error");
    // Result write error halts the ring at the failed record
    u_mem.write_error[(RES_BASE+AXI_ADDR_W'(32*2))>>4] = 1'b1;
    for (int i = 0; i < 6; i++) send_record(REC_RESULT, STATUS_OK);
    wait_cycles(200);
    reg_expect(REG_RES_PROD, 2, "after a write error");
    reg_expect(REG_STATUS, 32'h8, "after a write error");
    reg_expect(REG_ERR_CAUSE, 32'h2, "after a write error");
    reg_write(REG_RES_CONS, 2);
    wait_cycles(100);
    reg_expect(REG_RES_PROD, 2, "after a write error and room");
    if (record_queue.size() != 2)
      fail($sformatf("%0d records waiting after a write error", record_queue.size()));
    u_mem.write_error.delete();
    soft_reset(1 << CTRL_ENABLE);
    reg_expect(REG_STATUS, 0, "after soft reset");
    reg_expect(REG_RES_PROD, 0, "after soft reset");
    send_record(REC_UCI_DONE, STATUS_ERROR);
    wait_cycles(100);
    consume_records(1'b1);
    if (sent_records.size() != 0) fail("record after recovery not written");

    $display("step: payload");
    // Payload reads, split at a 4 KB page, error on one beat
    payload(40'h01_2345_6f90, 8);
    payload(40'h01_2345_7000, 3);
    payload(40'h00_0000_0ff0, 2, 1);
    reg_expect(REG_ERR_CAUSE, 32'h4, "after a payload error");
    reg_expect(REG_STATUS, 0, "after a payload error");
    reg_write(REG_ERR_CAUSE, 32'h4);
    reg_write(REG_IRQ_STATUS, 32'hf);

    $display("step: burst waiting at a halt");
    // A job burst that waits behind a payload read is never issued once the
    // ring halts. Burst A fails, and its data is held back until burst B waits.
    begin
      int bursts;
      u_mem.ready_percent = 100;
      desc_ready_percent  = 100;
      check_taken();
      u_mem.hold_read_data = 1'b1;
      u_mem.read_error[(JOB_BASE+AXI_ADDR_W'(32*fw_prod))>>4] = 1'b1;
      post_descriptors(4);
      wait_cycles(20);
      u_mem.stall = 1'b1;
      pay_request(40'h00_0000_3000, 1);
      post_descriptors(4);
      wait_cycles(20);
      if (u_dut.u_job_reader.ar_valid_r !== 1'b1) fail("setup: no job burst waits behind the payload");
      bursts = u_mem.ar_count[0];
      u_mem.hold_read_data = 1'b0;
      wait_cycles(40);
      begin
        logic [APB_DATA_W-1:0] status;
        reg_read(REG_STATUS, status);
        if (status[2] !== 1'b1) fail("JOB_HALTED low after the failed burst");
      end
      u_mem.stall = 1'b0;
      wait_cycles(100);
      if (u_mem.ar_count[0] != bursts) fail("job burst issued after the halt");
      u_mem.read_error.delete();
      check_taken();
      soft_reset(1 << CTRL_ENABLE);
    end

    $display("step: burst waiting at a soft reset");
    // Likewise a waiting burst is dropped when a soft reset begins
    begin
      int bursts;
      u_mem.stall = 1'b1;
      pay_request(40'h00_0000_3000, 1);
      post_descriptors(4);
      wait_cycles(20);
      if (u_dut.u_job_reader.ar_valid_r !== 1'b1) fail("setup: no job burst waits behind the payload");
      bursts = u_mem.ar_count[0];
      fork
        soft_reset(1 << CTRL_ENABLE);
        begin
          wait_cycles(20);
          u_mem.stall = 1'b0;
        end
      join
      wait_cycles(20);
      if (u_mem.ar_count[0] != bursts) fail("job burst issued after the soft reset began");
      u_mem.ready_percent = 70;
      desc_ready_percent  = 100;
    end

    $display("step: burst waiting after a halt");
    // A read error halts the ring and a soft reset ends the halt. The first
    // burst after it waits with ARREADY low from the cycle it is requested.
    begin
      logic [APB_DATA_W-1:0] status;
      u_mem.ready_percent = 100;
      u_mem.read_error[(JOB_BASE+AXI_ADDR_W'(32*fw_prod))>>4] = 1'b1;
      post_descriptors(2);
      wait_cycles(60);
      reg_read(REG_STATUS, status);
      if (status[2] !== 1'b1) fail("setup: JOB_HALTED low after the read error");
      u_mem.read_error.delete();
      u_mem.stall = 1'b1;
      soft_reset(1 << CTRL_ENABLE);
      post_descriptors(3);
      wait_cycles(30);
      if (arvalid !== 1'b1 || araddr !== JOB_BASE || arlen !== 8'd5) begin
        fail("setup: the first burst after the halt does not wait at the ring's start");
      end
      u_mem.stall = 1'b0;
      wait_cycles(100);
      check_taken();
      reg_expect(REG_JOB_CONS, 3, "after the burst that waited");
      u_mem.ready_percent = 70;
    end

    $display("step: soft reset");
    // Soft reset in mid-traffic waits for AXI and for the uplink packet
    reg_write(REG_CTRL, 0);
    reg_write(REG_RES_SIZE, 64);
    res_ring_size = 64;
    reg_write(REG_CTRL, (1 << CTRL_ENABLE) | (1 << CTRL_EARLY_TERM));
    u_mem.max_latency   = 40;
    u_mem.ready_percent = 30;
    desc_ready_percent  = 30;
    fire(5'b00110);
    @(negedge clk);
    second_pass = 1'b1;
    @(negedge clk);
    second_pass = 1'b0;
    reg_expect(REG_CNT_SECOND, 1, "before soft reset");
    hist_valid = 4'b0110;
    reg_expect(REG_HIST_VALID, 32'h6, "before soft reset");
    post_descriptors(30);
    for (int i = 0; i < 10; i++) send_record(REC_RESULT, STATUS_OK);
    fork
      begin
        @(negedge clk);
        pay_req_valid = 1'b1;
        pay_req_addr  = 40'h00_0000_2000;
        pay_req_beats = 4'd8;
        #0.2;
        while (!pay_req_ready) begin
          @(negedge clk);
          #0.2;
        end
        @(posedge clk);
        @(negedge clk);
        pay_req_valid = 1'b0;
      end
    join
    uplink_busy = 1'b1;
    wait_cycles(30);
    begin
      int reads_before;
      int writes_before;
      int clear_cycles;
      reg_write(REG_CTRL, (1 << CTRL_ENABLE) | (1 << CTRL_EARLY_TERM) | (1 << CTRL_FAST_NODES) |
                (1 << CTRL_ADAPTIVE_LIST) | (1 << CTRL_SOFT_RESET));
      reads_before  = u_mem.ar_count[0] + u_mem.ar_count[1];
      writes_before = u_mem.aw_count;
      reg_expect(REG_CTRL, 32'h1f, "during soft reset");
      reg_expect(REG_STATUS, 32'h3, "during soft reset");
      if (clear !== 1'b1) fail("clear low during soft reset");
      clear_cycles = 0;
      repeat (300) begin
        @(negedge clk);
        if (desc_valid !== 1'b0) fail("descriptor offered during soft reset");
        if (clear !== 1'b1) fail("soft reset finished while the uplink was busy");
      end
      uplink_busy = 1'b0;
      while (clear && clear_cycles < 2000) begin
        @(negedge clk);
        clear_cycles++;
      end
      if (u_mem.reads_outstanding[0] != 0 || u_mem.reads_outstanding[1] != 0 ||
          u_mem.writes_outstanding != 0) begin
        fail("soft reset finished with AXI responses outstanding");
      end
      if (u_mem.ar_count[0] + u_mem.ar_count[1] > reads_before + 2) begin
        fail("reads issued during soft reset");
      end
      if (u_mem.aw_count > writes_before + 1) fail("writes issued during soft reset");
    end
    taken_desc.delete();
    taken_expected.delete();
    taken_index.delete();
    reg_expect(REG_CTRL, 32'h1b, "after soft reset");
    if (fast_nodes !== 1'b1) fail("fast_nodes output low after a soft reset that kept it");
    if (adaptive_list !== 1'b1) fail("adaptive_list output low after a soft reset that kept it");
    foreach (registers[i]) begin
      if (registers[i].addr inside {REG_JOB_PROD, REG_JOB_CONS, REG_RES_PROD, REG_RES_CONS,
                                    REG_IRQ_STATUS, REG_ERR_CAUSE, REG_CNT_DECODES,
                                    REG_CNT_SHARED, REG_CNT_LATE, REG_CNT_DROPPED, REG_CNT_SECOND,
                                    REG_HIST_VALID, REG_STATUS}) begin
        reg_expect(registers[i].addr, 0, "cleared by soft reset");
      end
    end
    reg_expect(REG_IRQ_ENABLE, 32'hf, "kept by soft reset");
    reg_expect(REG_JOB_BASE_LO, JOB_BASE[31:0], "kept by soft reset");
    reg_expect(REG_JOB_SIZE, JOB_SIZE, "kept by soft reset");
    reg_expect(REG_RES_SIZE, 64, "kept by soft reset");
    reg_expect(REG_REGION0 + 12'h1c, 32'(7 * 40) | (32'(17) << 16), "kept by soft reset");

    // Traffic resumes from index 0
    fw_prod = 0;
    expected_next = 0;
    job_fetched = 0;
    fw_res_cons = 0;
    sent_records.delete();
    records_checked = 0;
    u_mem.max_latency = 6;
    u_mem.ready_percent = 70;
    desc_ready_percent = 70;
    post_descriptors(15);
    for (int i = 0; i < 5; i++) send_record(REC_RESULT, STATUS_NODCI);
    wait_cycles(400);
    check_taken();
    consume_records(1'b1);
    reg_expect(REG_JOB_CONS, 15, "after soft reset traffic");
    if (records_checked != 5) fail("records after soft reset");

    wait_cycles(20);
    errors += u_mem.errors;
    if (errors != 0) begin
      $display("FAIL tb_host: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_host");
    $finish;
  end

endmodule
