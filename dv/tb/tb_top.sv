// Top-level testbench: runs one case file of dv/tests/cases/top against rsl_top

`timescale 1ns / 1ps

module tb_top;

  localparam real CLOCK_PERIOD = 2.604;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_JOB_BASE_LO = 12'h020;
  localparam logic [11:0] REG_JOB_BASE_HI = 12'h024;
  localparam logic [11:0] REG_JOB_SIZE = 12'h028;
  localparam logic [11:0] REG_JOB_PROD = 12'h02C;
  localparam logic [11:0] REG_JOB_CONS = 12'h030;
  localparam logic [11:0] REG_RES_BASE_LO = 12'h040;
  localparam logic [11:0] REG_RES_BASE_HI = 12'h044;
  localparam logic [11:0] REG_RES_SIZE = 12'h048;
  localparam logic [11:0] REG_RES_PROD = 12'h04C;
  localparam logic [11:0] REG_RES_CONS = 12'h050;
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SOFT_RESET = 2;
  localparam int REC_RESULT = 1;
  localparam int REC_SLOT_DONE = 2;
  localparam int REC_UCI_DONE = 3;
  localparam int STATUS_OK = 0;
  localparam int UCI_REFUSED = 0;
  localparam int UCI_SENT = 2;
  localparam int UCI_SEGMENT_A = 360;
  localparam int UCI_SEGMENT_E = 1088;
  localparam int UCI_SEGMENT_A_ALWAYS = 1013;
  localparam int GROUPS = 8;
  localparam int UPLINK_BITS_MAX = 16392;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // DUT ports
  logic apb_psel, apb_penable, apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata, apb_prdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready, apb_pslverr;

  logic [1:0] axi_awid, axi_bid, axi_bresp, axi_arid, axi_rid, axi_rresp;
  logic [39:0] axi_awaddr, axi_araddr;
  logic [7:0] axi_awlen, axi_arlen;
  logic [2:0] axi_awsize, axi_awprot, axi_arsize, axi_arprot;
  logic [1:0] axi_awburst, axi_arburst;
  logic [3:0] axi_awcache, axi_arcache;
  logic axi_awvalid, axi_awready, axi_wlast, axi_wvalid, axi_wready, axi_bvalid, axi_bready;
  logic axi_arvalid, axi_arready, axi_rlast, axi_rvalid, axi_rready;
  logic [127:0] axi_wdata, axi_rdata;
  logic [15:0] axi_wstrb;

  logic demod0_tvalid, demod0_tready, demod0_tlast;
  logic demod1_tvalid, demod1_tready, demod1_tlast;
  logic [71:0] demod0_tdata, demod1_tdata;
  logic [18:0] demod0_tuser, demod1_tuser;

  logic uplink_tvalid, uplink_tready, uplink_tlast;
  logic [7:0] uplink_tdata;
  logic [11:0] uplink_tuser;
  logic irq;

  // Ring layout seen by the memory
  logic [39:0] job_base = '0;
  logic [15:0] job_size = '0;
  logic [39:0] res_base = '0;
  logic [15:0] res_size = '0;
  logic [15:0] res_cons = '0;
  logic epoch_clear = 1'b0;

  logic record_valid, record_error;
  logic [15:0] record_entry;
  logic [255:0] record_data;

  rsl_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_apb_psel     (apb_psel),
      .i_apb_penable  (apb_penable),
      .i_apb_pwrite   (apb_pwrite),
      .i_apb_paddr    (apb_paddr),
      .i_apb_pwdata   (apb_pwdata),
      .i_apb_pstrb    (apb_pstrb),
      .i_apb_pprot    (apb_pprot),
      .o_apb_prdata   (apb_prdata),
      .o_apb_pready   (apb_pready),
      .o_apb_pslverr  (apb_pslverr),
      .o_axi_awid     (axi_awid),
      .o_axi_awaddr   (axi_awaddr),
      .o_axi_awlen    (axi_awlen),
      .o_axi_awsize   (axi_awsize),
      .o_axi_awburst  (axi_awburst),
      .o_axi_awcache  (axi_awcache),
      .o_axi_awprot   (axi_awprot),
      .o_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (axi_awready),
      .o_axi_wdata    (axi_wdata),
      .o_axi_wstrb    (axi_wstrb),
      .o_axi_wlast    (axi_wlast),
      .o_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (axi_wready),
      .i_axi_bid      (axi_bid),
      .i_axi_bresp    (axi_bresp),
      .i_axi_bvalid   (axi_bvalid),
      .o_axi_bready   (axi_bready),
      .o_axi_arid     (axi_arid),
      .o_axi_araddr   (axi_araddr),
      .o_axi_arlen    (axi_arlen),
      .o_axi_arsize   (axi_arsize),
      .o_axi_arburst  (axi_arburst),
      .o_axi_arcache  (axi_arcache),
      .o_axi_arprot   (axi_arprot),
      .o_axi_arvalid  (axi_arvalid),
      .i_axi_arready  (axi_arready),
      .i_axi_rid      (axi_rid),
      .i_axi_rdata    (axi_rdata),
      .i_axi_rresp    (axi_rresp),
      .i_axi_rlast    (axi_rlast),
      .i_axi_rvalid   (axi_rvalid),
      .o_axi_rready   (axi_rready),
      .i_demod0_tvalid(demod0_tvalid),
      .o_demod0_tready(demod0_tready),
      .i_demod0_tdata (demod0_tdata),
      .i_demod0_tuser (demod0_tuser),
      .i_demod0_tlast (demod0_tlast),
      .i_demod1_tvalid(demod1_tvalid),
      .o_demod1_tready(demod1_tready),
      .i_demod1_tdata (demod1_tdata),
      .i_demod1_tuser (demod1_tuser),
      .i_demod1_tlast (demod1_tlast),
      .o_uplink_tvalid(uplink_tvalid),
      .i_uplink_tready(uplink_tready),
      .o_uplink_tdata (uplink_tdata),
      .o_uplink_tuser (uplink_tuser),
      .o_uplink_tlast (uplink_tlast),
      .o_irq          (irq)
  );

  tb_apb_master u_apb (
      .i_clk    (clk),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_prdata (apb_prdata),
      .i_pready (apb_pready),
      .i_pslverr(apb_pslverr)
  );

  tb_axi_mem u_mem (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_awid        (axi_awid),
      .i_awaddr      (axi_awaddr),
      .i_awlen       (axi_awlen),
      .i_awsize      (axi_awsize),
      .i_awburst     (axi_awburst),
      .i_awcache     (axi_awcache),
      .i_awprot      (axi_awprot),
      .i_awvalid     (axi_awvalid),
      .o_awready     (axi_awready),
      .i_wdata       (axi_wdata),
      .i_wstrb       (axi_wstrb),
      .i_wlast       (axi_wlast),
      .i_wvalid      (axi_wvalid),
      .o_wready      (axi_wready),
      .o_bid         (axi_bid),
      .o_bresp       (axi_bresp),
      .o_bvalid      (axi_bvalid),
      .i_bready      (axi_bready),
      .i_arid        (axi_arid),
      .i_araddr      (axi_araddr),
      .i_arlen       (axi_arlen),
      .i_arsize      (axi_arsize),
      .i_arburst     (axi_arburst),
      .i_arcache     (axi_arcache),
      .i_arprot      (axi_arprot),
      .i_arvalid     (axi_arvalid),
      .o_arready     (axi_arready),
      .o_rid         (axi_rid),
      .o_rdata       (axi_rdata),
      .o_rresp       (axi_rresp),
      .o_rlast       (axi_rlast),
      .o_rvalid      (axi_rvalid),
      .i_rready      (axi_rready),
      .i_job_base    (job_base),
      .i_job_size    (job_size),
      .i_res_base    (res_base),
      .i_res_size    (res_size),
      .i_res_cons    (res_cons),
      .i_epoch_clear (epoch_clear),
      .o_record_valid(record_valid),
      .o_record_entry(record_entry),
      .o_record_data (record_data),
      .o_record_error(record_error)
  );

  tb_demod_driver #(
      .PORT(0)
  ) u_demod0 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(demod0_tvalid),
      .i_tready(demod0_tready),
      .o_tdata (demod0_tdata),
      .o_tuser (demod0_tuser),
      .o_tlast (demod0_tlast)
  );

  tb_demod_driver #(
      .PORT(1)
  ) u_demod1 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(demod1_tvalid),
      .i_tready(demod1_tready),
      .o_tdata (demod1_tdata),
      .o_tuser (demod1_tuser),
      .o_tlast (demod1_tlast)
  );

  tb_uplink_sink u_uplink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(uplink_tvalid),
      .o_tready(uplink_tready),
      .i_tdata (uplink_tdata),
      .i_tuser (uplink_tuser),
      .i_tlast (uplink_tlast)
  );

  // Expected records of the current epoch, keyed by ring index
  int expect_count[int];
  logic [255:0] expect_value[int];
  logic [255:0] expect_mask[int];
  bit expect_optional[int];
  int expect_uplink[int];
  int member_of[int];
  int uci_order[$];
  int uci_payload_bits[int];
  int uci_coded_bits[int];
  int uci_outcome[int];
  int last_uci_done = -1;
  longint published_at[int];
  int published = 0;
  logic [255:0] seen_record[int];
  longint seen_cycle[int];

  longint cycle = 0;
  int errors = 0;
  int records = 0;
  int status_seen[4] = '{0, 0, 0, 0};
  int records_completed = 0;
  bit consumer_on = 1'b1;
  bit soft_reset_running = 1'b0;
  int consume_period = 64;
  int step_limit = 200000;
  longint prod_cycle = 0;
  longint calibration = 0;
  longint group_sum[GROUPS];
  int group_count[GROUPS];
  int late_started = 0;
  int late_started_longest = 0;
  logic [31:0] last_read = '0;
  int history_cut = 0;
  int history_untouched = 0;
  int history_written = 0;
  int kept_with_late = 0;
  string case_path;
  string bound_label = "";
  longint bound_cycles = 0;
  bit bound_met = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    $display("FAIL at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // +bound=LABEL:CYCLES
  function automatic bit parse_bound(input string text);
    int colon = -1;
    for (int i = 0; i < text.len(); i++)
      if (text[i] == ":") colon = i;
    if (colon < 1 || colon == text.len() - 1) return 1'b0;
    for (int i = colon + 1; i < text.len(); i++)
      if (text[i] < "0" || text[i] > "9") return 1'b0;
    bound_label = text.substr(0, colon - 1);
    bound_cycles = text.substr(colon + 1, text.len() - 1).atoi();
    return 1'b1;
  endfunction

  function automatic string record_text(input logic [255:0] value);
    return $sformatf(
        "kind %0d status %0d tag %0d slot %0d index %0d rnti %h A %0d metric %0d cycles %0d payload %h",
        value[3:0], value[7:4], value[15:8], value[31:16], value[47:32], value[63:48],
        value[71:64], value[81:72], value[111:88], value[255:112]);
  endfunction

  // Record checks

  function automatic void check_slot_done(input int index, input logic [255:0] value);
    int counts[4];
    foreach (counts[i]) counts[i] = 0;
    foreach (member_of[candidate]) begin
      if (member_of[candidate] != index) continue;
      if (!seen_record.exists(candidate)) begin
        fail($sformatf("slot_done %0d written before the record of ring index %0d", index,
                       candidate));
      end else begin
        if (seen_record[candidate][7:4] < 4) counts[seen_record[candidate][7:4]]++;
      end
    end
    if (value[71:64] !== 8'(counts[0]) || value[79:72] !== 8'(counts[1]) ||
        value[87:80] !== 8'(counts[2]) || value[95:88] !== 8'(counts[3]))
      fail($sformatf("slot_done %0d counts %0d/%0d/%0d/%0d, its records give %0d/%0d/%0d/%0d",
                     index, value[71:64], value[79:72], value[87:80], value[95:88], counts[0],
                     counts[1], counts[2], counts[3]));
  endfunction

  // An ok job has sent its whole packet before its record is handed off, and
  // its cycles field spans more than the packet. No uci_done counts from
  // before its descriptor was published.
  function automatic void check_uci_done(input int index, input logic [255:0] value);
    int cycles, beats;
    longint span, admission;
    cycles = int'(value[111:88]);
    if (uci_outcome.exists(index) && uci_outcome[index] != UCI_REFUSED) begin
      if (index < last_uci_done)
        fail($sformatf("uci_done of job %0d after that of job %0d", index, last_uci_done));
      last_uci_done = index;
    end
    if (uci_outcome.exists(index) && uci_outcome[index] != UCI_REFUSED &&
        u_mem.payload_bursts_left(index) != 0)
      fail($sformatf("uci job %0d completed with %0d of its payload bursts not read", index,
                     u_mem.payload_bursts_left(index)));
    if (published_at.exists(index) && longint'(cycles) > cycle - published_at[index])
      fail($sformatf("uci job %0d reports %0d cycles, but was published %0d cycles ago", index,
                     cycles, cycle - published_at[index]));
    if (value[7:4] !== 4'(STATUS_OK)) begin
      if (u_uplink.started(index))
        fail($sformatf("uci job %0d reported status %0d but sent %0d beats", index, value[7:4],
                       u_uplink.beats_taken(index)));
      return;
    end
    if (!u_uplink.finished(index)) begin
      fail($sformatf("uci job %0d reported ok with %0d beats of its packet taken", index,
                     u_uplink.beats_taken(index)));
      return;
    end
    beats = u_uplink.beats_of[index];
    span = u_uplink.last_at[index] - u_uplink.presented_at[index] + 1;
    if (cycles <= span)
      fail($sformatf("uci job %0d reports %0d cycles, but its packet alone took %0d", index,
                     cycles, span));
    // The record is offered in the cycle after TLAST at the earliest, so this
    // admission time is exact when the writer takes it at once and early otherwise.
    admission = u_uplink.last_at[index] + 1 - cycles;
    $display("uci job %0d (A %0d, E %0d): admission to first beat %0d cycles, %0d beats in %0d cycles, %0d idle cycles after the previous packet, uci_done cycles %0d",
             index, uci_payload_bits[index], uci_coded_bits[index],
             u_uplink.presented_at[index] - admission, beats, span, u_uplink.idle_before[index],
             cycles);
  endfunction

  function automatic bit record_matches(input int index, input logic [255:0] value);
    for (int alternative = 0; alternative < expect_count[index]; alternative++) begin
      int key = index * 8 + alternative;
      if ((value & expect_mask[key]) == expect_value[key]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_record(input logic [255:0] value);
    int index, ring_index;
    // Expectations are keyed by descriptor count, which the ring index
    // repeats once the job ring wraps. Records complete out of order, so the
    // oldest open one that the record matches is meant, else the oldest.
    ring_index = int'(value[47:32]);
    records++;
    index = -1;
    foreach (expect_count[key]) begin
      if (job_size != 0 && key % int'(job_size) == ring_index && !seen_record.exists(key)) begin
        if (index < 0) index = key;
        if (record_matches(key, value)) begin
          index = key;
          break;
        end
      end
    end
    if (index < 0) begin
      fail($sformatf("unexpected or second record: %s", record_text(value)));
      return;
    end
    if (!record_matches(index, value)) begin
      fail($sformatf("record for ring index %0d differs", index));
      $display("    got      %s", record_text(value));
      for (int alternative = 0; alternative < expect_count[index]; alternative++)
        $display("    expected %s (mask %h)", record_text(expect_value[index*8+alternative]),
                 expect_mask[index*8+alternative]);
    end
    seen_record[index] = value;
    seen_cycle[index] = cycle;
    if (value[3:0] == 4'(REC_RESULT) && value[7:4] < 4) status_seen[value[5:4]]++;
    if (value[3:0] == 4'(REC_RESULT) && value[7:4] == 4'(2) && value[111:88] !== '0) begin
      late_started++;
      if (!$isunknown(value[111:88]) && int'(value[111:88]) > late_started_longest)
        late_started_longest = int'(value[111:88]);
    end
    if (value[3:0] == 4'(REC_SLOT_DONE)) check_slot_done(index, value);
    if (value[3:0] == 4'(REC_UCI_DONE)) check_uci_done(index, value);
  endfunction

  // The memory reports a write response one edge later, so the pulse of a
  // response taken just before a one-edge hard reset comes at the edge where
  // hard_reset closes the epoch. Whichever of the two runs first at that edge
  // checks the pulse, so it is checked once and against its own epoch.
  longint record_taken_at = -1;

  function automatic void take_record();
    if (!record_valid || record_taken_at == cycle) return;
    record_taken_at = cycle;
    if (record_error) begin
      $display("note: record write to entry %0d answered with an error", record_entry);
    end else begin
      records_completed++;
      check_record(record_data);
    end
  endfunction

  always @(posedge clk) take_record();

  // Idle ports in reset and in the cycle reset ends
  logic rst_n_q = 1'b1;
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    if (reset_seen && !rst_n_q) begin
      if ((apb_pready || demod0_tready || demod1_tready || axi_awvalid || axi_wvalid ||
           axi_arvalid || irq || uplink_tvalid) !== 1'b0)
        fail($sformatf("a port is active in reset: PREADY %b TREADY %b%b AWVALID %b WVALID %b ARVALID %b IRQ %b uplink TVALID %b",
                       apb_pready, demod0_tready, demod1_tready, axi_awvalid, axi_wvalid,
                       axi_arvalid, irq, uplink_tvalid));
    end
    if (!rst_n) reset_seen <= 1'b1;
    rst_n_q <= rst_n;
  end

  // APB helpers

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error, timed_out;
    u_apb.access(1'b1, address, data, 4'hF, unused, error, timed_out);
    if (timed_out) fail($sformatf("APB write to %h never completed", address));
    else if (error) fail($sformatf("APB write to %h answered with PSLVERR", address));
    case (address)
      REG_JOB_BASE_LO: job_base[31:0] = {data[31:5], 5'd0};
      REG_JOB_BASE_HI: job_base[39:32] = data[7:0];
      REG_JOB_SIZE: job_size = data[15:0];
      REG_RES_BASE_LO: res_base[31:0] = {data[31:5], 5'd0};
      REG_RES_BASE_HI: res_base[39:32] = data[7:0];
      REG_RES_SIZE: res_size = data[15:0];
      REG_RES_CONS: res_cons = data[15:0];
      default: ;
    endcase
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data,
                          output logic error);
    logic timed_out;
    u_apb.access(1'b0, address, '0, 4'h0, data, error, timed_out);
    if (timed_out) fail($sformatf("APB read of %h never completed", address));
  endtask

  task automatic apb_check(input logic [11:0] address, input logic [31:0] value,
                           input logic [31:0] mask);
    logic [31:0] data;
    logic error;
    apb_read(address, data, error);
    last_read = data;
    if (error !== 1'b0) fail($sformatf("APB read of %h answered with PSLVERR %b", address, error));
    else if ((data & mask) !== (value & mask))
      fail($sformatf("register %h reads %h, expected %h under mask %h", address, data, value, mask));
  endtask

  // Firmware side of the result ring: take what the block has produced
  longint next_service = 0;
  task automatic service();
    logic [31:0] data;
    logic error;
    int completed, ahead;
    if (!consumer_on || soft_reset_running || cycle < next_service || res_size == 0) return;
    next_service = cycle + consume_period;
    apb_read(REG_RES_PROD, data, error);
    if ($isunknown(data[15:0])) begin
      fail($sformatf("RES_PROD reads %h", data));
      return;
    end
    completed = u_mem.records_done % int'(res_size);
    ahead = (completed - int'(data[15:0]) + int'(res_size)) % int'(res_size);
    if (ahead > 4)
      fail($sformatf("RES_PROD %0d is ahead of the %0d records whose writes completed",
                     data[15:0], u_mem.records_done));
    if (data[15:0] != res_cons) apb_write(REG_RES_CONS, {16'd0, data[15:0]});
  endtask

  task automatic wait_cycles(input int count);
    longint stop_at;
    stop_at = cycle + count;
    while (cycle < stop_at) begin
      @(posedge clk);
      service();
    end
  endtask

  task automatic wait_record(input int index, output bit found);
    longint stop_at;
    stop_at = cycle + step_limit;
    found = 1'b0;
    while (cycle < stop_at) begin
      if (seen_record.exists(index)) begin
        found = 1'b1;
        return;
      end
      @(posedge clk);
      service();
    end
    fail($sformatf("no record for ring index %0d after %0d cycles", index, step_limit));
  endtask

  function automatic bit all_seen();
    foreach (expect_count[index])
      if (!expect_optional[index] && !seen_record.exists(index)) return 1'b0;
    return 1'b1;
  endfunction

  // Epochs end at a reset, which restarts the ring indices
  task automatic close_epoch();
    take_record();
    foreach (expect_count[index])
      if (!expect_optional[index] && !seen_record.exists(index))
        fail($sformatf("no record for ring index %0d", index));
    expect_count.delete();
    expect_value.delete();
    expect_mask.delete();
    expect_optional.delete();
    expect_uplink.delete();
    member_of.delete();
    uci_order.delete();
    uci_payload_bits.delete();
    uci_coded_bits.delete();
    uci_outcome.delete();
    last_uci_done = -1;
    published_at.delete();
    published = 0;
    seen_record.delete();
    seen_cycle.delete();
    u_uplink.clear();
    u_uplink.release_hold();
    u_mem.clear_payload();
    records_completed = 0;
    res_cons = '0;
    // One cycle wide without blocking, so an access can follow the reset at once
    fork
      begin
        epoch_clear <= 1'b1;
        @(posedge clk);
        epoch_clear <= 1'b0;
      end
    join_none
  endtask

  // TREADY must stay low from a few cycles after the soft reset write until
  // the last read that still saw SOFT_RESET set.
  longint stream_ready_cycles[$];
  always @(posedge clk)
    if (soft_reset_running && (demod0_tready || demod1_tready) !== 1'b0)
      stream_ready_cycles.push_back(cycle);

  // With hold_cycles, the sink keeps TREADY low that long after the write,
  // which must keep the soft reset from completing while a packet is open.
  task automatic soft_reset(input int hold_cycles);
    logic [31:0] data;
    logic error;
    longint stop_at, started, last_busy, finished_at;
    bit packet_open;
    apb_read(REG_CTRL, data, error);
    stream_ready_cycles.delete();
    soft_reset_running = 1'b1;
    packet_open = u_uplink.in_packet || u_uplink.presenting;
    apb_write(REG_CTRL, data | (32'd1 << CTRL_SOFT_RESET));
    started = cycle;
    last_busy = started;
    stop_at = cycle + step_limit;
    if (hold_cycles > 0) begin
      if (!packet_open) fail("the soft reset met no uplink packet");
      while (cycle < started + hold_cycles) begin
        wait_cycles(8);
        apb_read(REG_CTRL, data, error);
        if (data[CTRL_SOFT_RESET] !== 1'b1) begin
          fail("soft reset completed while the uplink packet was stalled");
          break;
        end
      end
      u_uplink.ready_percent = 100;
      u_uplink.release_hold();
    end
    do begin
      wait_cycles(2);
      apb_read(REG_CTRL, data, error);
      if (data[CTRL_SOFT_RESET] !== 1'b0) last_busy = cycle;
    end while (data[CTRL_SOFT_RESET] !== 1'b0 && cycle < stop_at);
    finished_at = cycle;
    if (data[CTRL_SOFT_RESET] !== 1'b0)
      fail($sformatf("soft reset never completed, SOFT_RESET reads %b", data[CTRL_SOFT_RESET]));
    foreach (stream_ready_cycles[i])
      if (stream_ready_cycles[i] > started + 2 && stream_ready_cycles[i] < last_busy - 1) begin
        fail($sformatf("demodulator TREADY high at cycle %0d during the soft reset",
                       stream_ready_cycles[i]));
        break;
      end

    // The open packet ends before completion, and no new one starts
    if (u_uplink.in_packet) fail("uplink packet still open when soft reset completed");
    if (packet_open && u_uplink.last_tlast <= started)
      fail("the uplink packet open at the soft reset never reached TLAST");
    if (u_uplink.last_tlast > started) begin
      if (u_uplink.last_tlast >= finished_at)
        fail($sformatf("soft reset read as complete at cycle %0d, before TLAST at cycle %0d",
                       finished_at, u_uplink.last_tlast));
      else
        $display("soft reset: uplink TLAST %0d cycles after the write, completion seen %0d cycles after it",
                 u_uplink.last_tlast - started, finished_at - started);
    end
    if (u_uplink.newest_presented > started + 2)
      fail($sformatf("uplink packet started %0d cycles after the soft reset write",
                     u_uplink.newest_presented - started));
    close_epoch();
    soft_reset_running = 1'b0;
  endtask

  task automatic hard_reset(input int length);
    @(posedge clk);
    rst_n <= 1'b0;
    u_demod0.flush();
    u_demod1.flush();
    repeat (length) @(posedge clk);
    close_epoch();
    job_base = '0;
    job_size = '0;
    res_base = '0;
    res_size = '0;
    rst_n <= 1'b1;
  endtask

  // Packet onto one of the two demodulator streams
  task automatic push_packet(input int port, input logic [18:0] user, input int beats,
                             input logic [647:0] data);
    if (port == 0) u_demod0.push(user, beats, data);
    else u_demod1.push(user, beats, data);
  endtask

  // Packet raced against a register write

  // The write lets a waiting record out, so that record's AW handshake is the
  // latest cycle in which the block can have taken it.
  int race_port = 0;
  int race_offset = 0;
  logic [11:0] race_address = '0;
  bit race_armed = 1'b0;
  longint race_first = -1;
  longint race_last = -1;
  longint race_write = -1;
  longint race_record = -1;
  logic [2:0] race_orders = '0;
  bit race_mismatch = 1'b0;
  localparam int RACE_FREE = 0;
  localparam int RACE_FLIGHT = 1;
  localparam int RACE_STORED = 2;

  always @(posedge clk) begin
    if (race_armed) begin
      if (race_write >= 0 && race_record < 0 && axi_awvalid === 1'b1 && axi_awready === 1'b1)
        race_record = cycle;
      if (race_write < 0 && apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 &&
          apb_pwrite === 1'b1 && apb_paddr === race_address)
        race_write = cycle;
      if ((race_port == 0 ? demod0_tvalid && demod0_tready : demod1_tvalid && demod1_tready) === 1'b1) begin
        if (race_first < 0) race_first = cycle;
        if ((race_port == 0 ? demod0_tlast : demod1_tlast) === 1'b1 && race_last < 0) race_last = cycle;
      end
    end
  end

  function automatic string race_text(input logic [2:0] orders);
    string text;
    text = "";
    if (orders[RACE_FREE]) text = {text, " released before the first beat,"};
    if (orders[RACE_FLIGHT]) text = {text, " released in flight,"};
    if (orders[RACE_STORED]) text = {text, " stored before the release,"};
    return (text == "") ? "none" : text.substr(1, text.len() - 2);
  endfunction

  // The first beat is taken two edges after the packet is queued at a falling
  // edge, and a write started right after a rising edge completes two edges
  // later. Both threads start at one edge, so the offset is their delay
  // difference as long as TREADY and PREADY are high at once, which is checked.
  task automatic race(input int port, input logic [18:0] user, input int beats,
                      input logic [647:0] data, input int offset, input logic [11:0] address,
                      input logic [31:0] value);
    longint stop_at;
    race_port = port;
    race_offset = offset;
    race_address = address;
    race_first = -1;
    race_last = -1;
    race_write = -1;
    race_record = -1;
    race_mismatch = 1'b0;
    race_armed = 1'b1;
    @(posedge clk);
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(posedge clk);
        @(negedge clk);
        push_packet(port, user, beats, data);
      end
      begin
        repeat (offset > 0 ? offset : 0) @(posedge clk);
        apb_write(address, value);
      end
    join
    stop_at = cycle + step_limit;
    while ((race_last < 0 || race_record < 0) && cycle < stop_at) begin
      @(posedge clk);
      service();
    end
    race_armed = 1'b0;
    if (race_last < 0 || race_record < 0) begin
      fail($sformatf("race at offset %0d: TLAST or the released record never came", offset));
      race_mismatch = 1'b1;
      return;
    end
    if (race_write - race_first != longint'(offset))
      fail($sformatf("race: the write completed %0d cycles after the first beat, not %0d",
                     race_write - race_first, offset));

    // The record is taken no earlier than the write completes and no later
    // than its AW handshake. A release in the cycle of the first beat may fall
    // on either side of its checks, and the store follows TLAST by a few cycles
    // that the specification leaves open, so a release after TLAST may come
    // before or after it.
    race_orders[RACE_FREE] = race_write <= race_first;
    race_orders[RACE_FLIGHT] = race_record >= race_first;
    race_orders[RACE_STORED] = race_record > race_last;
    $display("race at offset %0d: first beat %0d, TLAST %0d, write %0d, record AW %0d: %s", offset,
             race_first, race_last, race_write, race_record, race_text(race_orders));
  endtask

  // One expected value for each order, and the orders left must agree with
  // every read. A read that fails leaves the orders as they were, so that the
  // reads after it are judged on their own.
  task automatic race_read(input logic [11:0] address, input logic [31:0] mask,
                           input logic [31:0] values[3]);
    logic [31:0] data;
    logic error;
    logic [2:0] matching;
    apb_read(address, data, error);
    last_read = data;
    foreach (values[order]) matching[order] = (data & mask) === (values[order] & mask);
    if (error !== 1'b0) begin
      fail($sformatf("APB read of %h answered with PSLVERR %b", address, error));
    end else if ((race_orders & matching) == '0) begin
      fail($sformatf("race at offset %0d: register %h reads %h, expected %h, %h or %h under mask %h for the orders left (%s)",
                     race_offset, address, data, values[RACE_FREE], values[RACE_FLIGHT],
                     values[RACE_STORED], mask, race_text(race_orders)));
      race_mismatch = 1'b1;
    end else begin
      race_orders &= matching;
    end
  endtask

  // Case file

  int file;

  function automatic int read_int();
    int value;
    if ($fscanf(file, "%d", value) != 1) $fatal(1, "FAIL case %s: number expected", case_path);
    return value;
  endfunction

  function automatic logic [647:0] read_hex();
    logic [647:0] value;
    if ($fscanf(file, "%h", value) != 1) $fatal(1, "FAIL case %s: hex field expected", case_path);
    return value;
  endfunction

  // The payload reads of a published uci job that passes admission. A
  // one-segment job reads ceil(A/128) beats from its address. A two-segment
  // job reads segment 0's beats, then from the beat holding the first bit of
  // segment 1 to the one holding a(A-1), so one beat can be read twice.
  function automatic void expect_payload_reads(input int index);
    logic [255:0] value;
    logic [39:0] entry_address, address;
    int A, E, first;
    if (!uci_outcome.exists(index) || uci_outcome[index] == UCI_REFUSED || job_size == 0) return;
    entry_address = job_base + 40'(index % int'(job_size)) * 32;
    value = {u_mem.peek(entry_address + 16), u_mem.peek(entry_address)};
    A = int'(value[74:64]);
    E = int'(value[94:80]);
    address = value[167:128];
    if (A >= UCI_SEGMENT_A_ALWAYS || (A >= UCI_SEGMENT_A && E >= UCI_SEGMENT_E)) begin
      first = A / 2;
      u_mem.expect_payload(index, address, (first + 127) / 128);
      u_mem.expect_payload(index, address + 40'(16 * (first / 128)),
                           (A - 1) / 128 - first / 128 + 1, 1'b1);
    end else begin
      u_mem.expect_payload(index, address, (A + 127) / 128);
    end
  endfunction

  task automatic write_descriptor(input int index, input logic [255:0] value);
    u_mem.poke(job_base + 40'(index) * 32, value[127:0]);
    u_mem.poke(job_base + 40'(index) * 32 + 16, value[255:128]);
  endtask

  task automatic run_case();
    string keyword, rest;
    forever begin
      if ($fscanf(file, "%s", keyword) != 1) break;
      if (keyword.len() > 0 && keyword[0] == "#") begin
        void'($fgets(rest, file));
        continue;
      end
      case (keyword)
        "knob": begin
          string name;
          int value;
          void'($fscanf(file, "%s", name));
          value = read_int();
          case (name)
            "axi_ready": u_mem.ready_percent = value;
            "axi_latency": u_mem.latency_max = value;
            "axi_gap": u_mem.gap_percent = value;
            "demod_gap": begin
              u_demod0.gap_percent = value;
              u_demod1.gap_percent = value;
            end
            "stall_limit": begin
              u_demod0.stall_limit = value;
              u_demod1.stall_limit = value;
            end
            "uplink_ready": u_uplink.ready_percent = value;
            "consume_period": consume_period = value;
            "step_limit": step_limit = value;
            default: $fatal(1, "FAIL case %s: unknown knob %s", case_path, name);
          endcase
        end
        "axierr": begin
          int kind;
          logic [39:0] low, high;
          kind = read_int();
          low = 40'(read_hex());
          high = 40'(read_hex());
          u_mem.add_error(kind == 1, low, high, kind == 2);
        end
        "write": begin
          logic [11:0] address;
          logic [31:0] data;
          address = 12'(read_hex());
          data = 32'(read_hex());
          apb_write(address, data);
        end
        "read": begin
          logic [11:0] address;
          logic [31:0] value, mask;
          address = 12'(read_hex());
          value = 32'(read_hex());
          mask = 32'(read_hex());
          apb_check(address, value, mask);
        end
        "readany": begin
          logic [11:0] address;
          logic [31:0] mask, data;
          logic [31:0] allowed[$];
          logic error;
          int count;
          bit matched;
          address = 12'(read_hex());
          mask = 32'(read_hex());
          count = read_int();
          repeat (count) allowed.push_back(32'(read_hex()));
          apb_read(address, data, error);
          last_read = data;
          matched = 1'b0;
          foreach (allowed[i]) if ((data & mask) === (allowed[i] & mask)) matched = 1'b1;
          if (error !== 1'b0) fail($sformatf("APB read of %h answered with PSLVERR %b", address, error));
          else if (!matched)
            fail($sformatf("register %h reads %h, none of its %0d allowed values under mask %h",
                           address, data, count, mask));
        end
        "readerr": begin
          logic [11:0] address;
          logic [31:0] data;
          logic error;
          address = 12'(read_hex());
          apb_read(address, data, error);
          if (error !== 1'b1 || data !== 0) fail($sformatf("read of unmapped %h gave %h, PSLVERR %b", address, data, error));
        end
        "writeerr": begin
          logic [11:0] address;
          logic [31:0] data, unused;
          logic error, timed_out;
          address = 12'(read_hex());
          data = 32'(read_hex());
          u_apb.access(1'b1, address, data, 4'hF, unused, error, timed_out);
          if (timed_out || error !== 1'b1) fail($sformatf("write to unmapped %h not answered with PSLVERR", address));
        end
        "desc": begin
          int index;
          index = read_int();
          write_descriptor(index, 256'(read_hex()));
        end
        "descd": begin
          int index, offset;
          logic [255:0] value;
          index = read_int();
          offset = read_int();
          value = 256'(read_hex());
          value[63:32] = 32'(calibration + offset);
          write_descriptor(index, value);
        end
        "mem": begin
          logic [39:0] address;
          address = 40'(read_hex());
          u_mem.poke(address, 128'(read_hex()));
        end
        "prod": begin
          int value;
          value = read_int();
          apb_write(REG_JOB_PROD, 32'(value));
          prod_cycle = cycle;
          if (job_size != 0) begin
            int count;
            count = published + (value - published % int'(job_size) + int'(job_size)) % int'(job_size);
            for (int index = published; index < count; index++) begin
              published_at[index] = prod_cycle;
              expect_payload_reads(index);
            end
            published = count;
          end
        end
        "waitcons": begin
          int value;
          logic [31:0] data;
          logic error;
          longint stop_at;
          value = read_int();
          stop_at = cycle + step_limit;
          do begin
            wait_cycles(16);
            apb_read(REG_JOB_CONS, data, error);
          end while (data[15:0] !== 16'(value) && cycle < stop_at);
          if (data[15:0] !== 16'(value)) fail($sformatf("JOB_CONS stays at %0d, expected %0d", data[15:0], value));
        end
        "waitreg": begin
          logic [11:0] address;
          logic [31:0] value, mask, data;
          logic error;
          longint stop_at;
          address = 12'(read_hex());
          value = 32'(read_hex());
          mask = 32'(read_hex());
          stop_at = cycle + step_limit;
          do begin
            wait_cycles(16);
            apb_read(address, data, error);
          end while ((data & mask) !== (value & mask) && cycle < stop_at);
          if ((data & mask) !== (value & mask))
            fail($sformatf("register %h stays at %h, waited for %h under mask %h", address, data,
                           value, mask));
        end
        "waitrec": begin
          int index, limit;
          bit found;
          index = read_int();
          limit = read_int();
          wait_record(index, found);
          if (found && limit > 0 && seen_cycle[index] - prod_cycle > limit)
            fail($sformatf("record %0d came %0d cycles after the ring was written, limit %0d", index,
                           seen_cycle[index] - prod_cycle, limit));
        end
        "calib": begin
          int index;
          index = read_int();
          if (seen_record.exists(index)) calibration = seen_cycle[index] - prod_cycle;
          $display("calibration: record %0d came %0d cycles after the ring was written", index, calibration);
        end
        "calibreg": begin
          logic [11:0] address;
          logic [31:0] value, mask, data;
          logic error;
          longint stop_at;
          address = 12'(read_hex());
          value = 32'(read_hex());
          mask = 32'(read_hex());
          stop_at = cycle + step_limit;

          // Back-to-back reads, so the figure is within one APB access of the change
          do apb_read(address, data, error);
          while ((data & mask) !== (value & mask) && cycle < stop_at);
          if ((data & mask) !== (value & mask)) begin
            fail($sformatf("register %h stays at %h, waited for %h under mask %h, no calibration",
                           address, data, value, mask));
          end else begin
            calibration = cycle - prod_cycle;
            $display("calibration: register %h reached %h %0d cycles after the ring was written",
                     address, value, calibration);
          end
        end
        "waitpkt": begin
          longint stop_at;
          stop_at = cycle + step_limit;
          while (!(u_demod0.idle() && u_demod1.idle()) && cycle < stop_at) begin
            @(posedge clk);
            service();
          end
          if (!(u_demod0.idle() && u_demod1.idle())) fail("demodulator packets not taken");
        end
        "wait": wait_cycles(read_int());
        "pkt": begin
          int port, beats;
          logic [18:0] user;
          logic [647:0] data;
          port = read_int();
          user = 19'(read_hex());
          beats = read_int();
          data = read_hex();
          push_packet(port, user, beats, data);
        end
        "race": begin
          int port, beats, offset;
          logic [18:0] user;
          logic [647:0] data;
          logic [11:0] address;
          port = read_int();
          user = 19'(read_hex());
          beats = read_int();
          data = read_hex();
          offset = read_int();
          address = 12'(read_hex());
          race(port, user, beats, data, offset, address, 32'(read_hex()));
        end
        "raceread": begin
          logic [11:0] address;
          logic [31:0] mask;
          logic [31:0] values[3];
          address = 12'(read_hex());
          mask = 32'(read_hex());
          foreach (values[order]) values[order] = 32'(read_hex());
          race_read(address, mask, values);
        end
        "racereport":
          if (race_mismatch) $display("race at offset %0d: a read agrees with no order", race_offset);
          else $display("race at offset %0d: the reads agree with %s", race_offset, race_text(race_orders));
        "expect": begin
          int index, count;
          index = read_int();
          expect_optional[index] = read_int() != 0;
          expect_uplink[index] = read_int();
          count = read_int();
          if (count > 8) $fatal(1, "FAIL case %s: more than 8 alternatives", case_path);
          expect_count[index] = count;
          for (int alternative = 0; alternative < count; alternative++) begin
            expect_value[index*8+alternative] = 256'(read_hex());
            expect_mask[index*8+alternative] = 256'(read_hex());
          end
        end
        "member": begin
          int index, count;
          index = read_int();
          count = read_int();
          repeat (count) member_of[read_int()] = index;
        end
        "uci": begin
          int index;
          logic [UPLINK_BITS_MAX-1:0] bits;
          index = read_int();
          uci_order.push_back(index);
          uci_payload_bits[index] = read_int();
          uci_coded_bits[index] = read_int();
          uci_outcome[index] = read_int();
          if ($fscanf(file, "%h", bits) != 1) $fatal(1, "FAIL case %s: uplink bits expected", case_path);
          if (uci_outcome[index] == UCI_SENT) begin
            if (expect_uplink[index] != (uci_coded_bits[index] + 7) / 8)
              $fatal(1, "FAIL case %s: uci job %0d has %0d beats in its expect line", case_path,
                     index, expect_uplink[index]);
            u_uplink.expect_packet(index, expect_value[index*8][15:8], uci_coded_bits[index], bits);
          end
        end
        "consumer": consumer_on = read_int() != 0;
        "softreset": soft_reset(0);
        "softresetheld": soft_reset(read_int());
        "waitbeats": begin
          int index, count;
          longint stop_at;
          index = read_int();
          count = read_int();
          stop_at = cycle + step_limit;
          while (u_uplink.beats_taken(index) < count && cycle < stop_at) begin
            @(posedge clk);
            service();
          end
          if (u_uplink.beats_taken(index) < count)
            fail($sformatf("uci job %0d sent %0d beats, waited for %0d", index,
                           u_uplink.beats_taken(index), count));
        end
        "waitread": begin
          int index, count;
          longint stop_at;
          index = read_int();
          count = read_int();
          stop_at = cycle + step_limit;
          while (u_mem.payload_bursts_taken(index) < count && cycle < stop_at) begin
            @(posedge clk);
            service();
          end
          if (u_mem.payload_bursts_taken(index) < count)
            fail($sformatf("uci job %0d issued %0d payload bursts, waited for %0d", index,
                           u_mem.payload_bursts_taken(index), count));
        end
        "uplinkhold": begin
          int index, beat_number, cycles;
          index = read_int();
          beat_number = read_int();
          cycles = read_int();
          u_uplink.hold(index, beat_number, cycles);
        end
        "holdcount": begin
          int count;
          count = read_int();
          if (u_uplink.holds_done != count)
            fail($sformatf("%0d TREADY holds met their beat, expected %0d", u_uplink.holds_done,
                           count));
        end
        "waituplink": begin
          int index, limit;
          longint stop_at;
          index = read_int();
          limit = read_int();
          stop_at = cycle + step_limit;
          while (!u_uplink.started(index) && cycle < stop_at) begin
            @(posedge clk);
            service();
          end
          if (!u_uplink.started(index)) begin
            fail($sformatf("uci job %0d sent no beat, no figure", index));
          end else begin
            $display("uci job %0d: first beat presented %0d cycles and taken %0d cycles after the ring was written",
                     index, u_uplink.presented_at[index] - prod_cycle,
                     u_uplink.first_at[index] - prod_cycle);
            if (u_uplink.presented_at[index] - prod_cycle > limit)
              fail($sformatf("uci job %0d started later than %0d cycles", index, limit));
          end
        end
        "uplinkgap": begin
          int count, index, previous;
          longint widest;
          bit complete;
          count = read_int();
          widest = 0;
          complete = 1'b1;
          for (int job = 0; job < count; job++) begin
            previous = index;
            index = read_int();
            if (!u_uplink.finished(index) || (job > 0 && !u_uplink.finished(previous))) begin
              complete = 1'b0;
            end else if (job > 0) begin
              $display("uci job %0d (E %0d): %0d idle cycles after a packet of %0d beats", index,
                       uci_coded_bits[index], u_uplink.idle_before[index],
                       u_uplink.beats_of[previous]);
              if (u_uplink.idle_before[index] > widest) widest = u_uplink.idle_before[index];
            end
          end
          if (!complete) fail("uplinkgap: a packet is missing, no figure");
          else
            $display("uplink gap between back-to-back packets, sink always ready: at most %0d idle cycles over %0d packets",
                     widest, count - 1);
        end
        "cutcheck": begin
          int count;
          count = read_int();
          if (u_uplink.cut_packets != count)
            fail($sformatf("%0d uplink packets cut by reset, expected %0d", u_uplink.cut_packets,
                           count));
        end
        "hardreset": hard_reset(read_int());
        "hardresetrecord": begin
          int count, length, responses, records_before;
          longint stop_at;
          count = read_int();
          length = read_int();
          stop_at = cycle + step_limit;
          responses = 0;

          // Both valid and ready at a falling edge mean a response at the next
          // rising edge, which is where hard_reset starts the reset
          while (responses < count && cycle < stop_at) begin
            @(negedge clk);
            if (axi_bvalid === 1'b1 && axi_bready === 1'b1) responses++;
          end
          if (responses < count) begin
            fail($sformatf("%0d record write responses before the hard reset, waited for %0d",
                           responses, count));
          end else if (axi_bresp !== 2'b00) begin
            fail("the record write response at the reset edge is an error");
          end else begin
            // The pulse now showing is checked at the coming edge
            records_before = records + int'(record_valid === 1'b1 && record_error === 1'b0);
            hard_reset(length);
            if (records != records_before + 1)
              fail($sformatf("%0d records checked for the response before the reset, expected 1",
                             records - records_before));
          end
        end
        "done": begin
          longint stop_at;
          stop_at = cycle + step_limit;
          while (!all_seen() && cycle < stop_at) begin
            @(posedge clk);
            service();
          end
          foreach (expect_count[index])
            if (!expect_optional[index] && !seen_record.exists(index))
              fail($sformatf("no record for ring index %0d", index));
          // Stay a while to catch late duplicates
          wait_cycles(500);
        end
        "histstate": begin
          // A keep whose slot expired around its pass, then two combines naming its entry, one
          // under the keep's tag and one under the tag the entry held before. The masks and the
          // last HIST_VALID read must agree on one of the three outcomes.
          int keep, fresh, stale, entry;
          bit in_fresh, in_stale, valid, decoded;
          keep = read_int();
          fresh = read_int();
          stale = read_int();
          entry = read_int();
          if (!seen_record.exists(keep) || !seen_record.exists(fresh) || !seen_record.exists(stale)) begin
            fail("histstate: a record is missing");
          end else begin
            in_fresh = seen_record[fresh][148+entry];
            in_stale = seen_record[stale][148+entry];
            valid = last_read[entry];
            decoded = seen_record[keep][7:4] < 4'd2;
            if (in_fresh && !in_stale && valid) history_written++;
            else if (!in_fresh && !in_stale && !valid && !decoded) history_cut++;
            else if (!in_fresh && in_stale && valid && !decoded) history_untouched++;
            else
              fail($sformatf("keep %0d: status %0d, entry %0d combined under the new tag %b and the old tag %b, HIST_VALID %h",
                             keep, seen_record[keep][7:4], entry, in_fresh, in_stale, last_read));
          end
        end
        "histcut": begin
          int least;
          least = read_int();
          $display("keeps around an expiry: %0d before the pass, %0d cut in the pass, %0d after it",
                   history_untouched, history_cut, history_written);
          if (history_cut < least)
            fail($sformatf("%0d keeps cut in their pass, fewer than %0d", history_cut, least));
        end
        "keptholds": begin
          // Every keep reported kept must still be found by a later combine
          int combine, entry, count, index, kept, late;
          combine = read_int();
          entry = read_int();
          count = read_int();
          kept = 0;
          late = 0;
          repeat (count) begin
            index = read_int();
            if (!seen_record.exists(index)) fail($sformatf("keptholds: no record %0d", index));
            else if (seen_record[index][7:4] == 4'd2) late++;
            else if (seen_record[index][7:4] < 4'd2 && seen_record[index][146]) kept++;
          end
          if (!seen_record.exists(combine)) fail($sformatf("keptholds: no record %0d", combine));
          else if (kept > 0 && !seen_record[combine][148+entry])
            fail($sformatf("entry %0d reported kept %0d times, but combine %0d skipped it", entry, kept,
                           combine));
          if (kept > 0 && late > 0) kept_with_late++;
        end
        "keptlate": begin
          int least;
          least = read_int();
          $display("slots with a keep reported kept and a late keep of the same burst: %0d",
                   kept_with_late);
          if (kept_with_late < least)
            fail($sformatf("%0d such slots, fewer than %0d", kept_with_late, least));
        end
        "cyclediff": begin
          int first, second;
          string label;
          first = read_int();
          second = read_int();
          void'($fscanf(file, "%s", label));
          if (!seen_record.exists(first) || !seen_record.exists(second) ||
              seen_record[first][111:88] == '0 || seen_record[second][111:88] == '0)
            fail($sformatf("%s: record %0d or %0d missing or without cycles, no figure", label, first,
                           second));
          else
            $display("%s = %0d cycles (cycles fields %0d and %0d)", label,
                     int'(seen_record[first][111:88]) - int'(seen_record[second][111:88]),
                     seen_record[first][111:88], seen_record[second][111:88]);
        end
        "reccount": begin
          int count;
          count = read_int();
          if (records_completed != count)
            fail($sformatf("%0d records written, expected %0d", records_completed, count));
        end
        "samestatus": begin
          int first, second;
          first = read_int();
          second = read_int();
          if (!seen_record.exists(first) || !seen_record.exists(second))
            fail($sformatf("samestatus: record %0d or %0d not written", first, second));
          else if (seen_record[first][7:4] !== seen_record[second][7:4])
            fail($sformatf("records %0d and %0d have status %0d and %0d, expected the same", first,
                           second, seen_record[first][7:4], seen_record[second][7:4]));
        end
        "cntlate": begin
          int late;
          late = 0;
          foreach (seen_record[index])
            if (seen_record[index][3:0] == 4'(REC_RESULT) && seen_record[index][7:4] == 4'd2) late++;
          apb_check(12'h108, 32'(late), 32'hFFFF_FFFF);
        end
        "irq": begin
          logic [31:0] status, enable, mask;
          logic error;
          mask = 32'(read_hex());
          apb_read(12'h010, enable, error);
          apb_read(12'h00C, status, error);
          if ((status & mask) !== mask) fail($sformatf("IRQ_STATUS %h lacks bits %h", status, mask));
          if (|(status & enable) && irq !== 1'b1) fail("o_irq low with an enabled status bit set");
          apb_write(12'h00C, status);
          wait_cycles(2);
          apb_read(12'h00C, status, error);
          if ((status & mask) !== 0) fail($sformatf("IRQ_STATUS %h after clearing", status));
          if (!(|(status & enable)) && irq !== 1'b0) fail("o_irq high with no enabled status bit set");
        end
        "norecords": begin
          int count, records_before;
          count = read_int();
          records_before = records;
          wait_cycles(count);
          if (records != records_before) fail($sformatf("%0d records while none may come", records - records_before));
        end
        "level16": begin
          int index, limit, figure;
          index = read_int();
          limit = read_int();
          if (seen_record.exists(index)) begin
            figure = int'(seen_record[index][111:88]);
            $display("level16 dispatch-to-record = %0d cycles (record cycles field, list size %0d; ring write to record %0d cycles)",
                     figure, seen_record[index][87:84], seen_cycle[index] - prod_cycle);
            if (figure > limit || figure == 0)
              fail($sformatf("level-16 candidate took %0d cycles, target %0d", figure, limit));
          end else begin
            fail("level-16 record missing, no figure");
          end
        end
        "measure": begin
          int index, group;
          index = read_int();
          group = read_int();
          if (seen_record.exists(index) && !$isunknown(seen_record[index][111:88])) begin
            $display("record %0d: cycles field %0d (group %0d)", index, seen_record[index][111:88], group);
            group_sum[group] += seen_record[index][111:88];
            group_count[group]++;
          end else begin
            fail($sformatf("record %0d missing or its cycles field unknown, no figure", index));
            group_sum[group] += 64'd1 << 40;
            group_count[group]++;
          end
        end
        "faster": begin
          int fast, standard;
          string label;
          longint fast_mean, standard_mean;
          fast = read_int();
          standard = read_int();
          void'($fscanf(file, "%s", label));
          if (group_count[fast] == 0 || group_count[standard] == 0 ||
              group_sum[fast] >= (64'd1 << 40) || group_sum[standard] >= (64'd1 << 40)) begin
            fail($sformatf("%s: a figure is missing, no comparison", label));
          end else begin
            fast_mean = group_sum[fast] / group_count[fast];
            standard_mean = group_sum[standard] / group_count[standard];
            $display("%s: %0d cycles against %0d cycles (%0d and %0d measurements)", label,
                     fast_mean, standard_mean, group_count[fast], group_count[standard]);
            if (fast_mean >= standard_mean)
              fail($sformatf("%s: %0d cycles is not below %0d cycles", label, fast_mean, standard_mean));
          end
        end
        "latestarted": begin
          int least;
          least = read_int();
          $display("late records from started decodes: %0d, longest cycles field %0d", late_started,
                   late_started_longest);
          if (late_started < least)
            fail($sformatf("%0d late records from started decodes, fewer than %0d", late_started, least));
        end
        "resolve": begin
          int index, group;
          longint last;
          index = read_int();
          group = read_int();
          last = (u_demod0.last_beat_cycle > u_demod1.last_beat_cycle) ? u_demod0.last_beat_cycle : u_demod1.last_beat_cycle;
          if (seen_record.exists(index)) begin
            $display("slot of record %0d resolved %0d cycles after the last LLR write", index,
                     seen_cycle[index] - last);
            group_sum[group] += seen_cycle[index] - last;
            group_count[group]++;
          end else begin
            group_sum[group] += 64'd1 << 40;
            group_count[group]++;
          end
        end
        "target": begin
          int group, limit;
          string label;
          longint mean;
          group = read_int();
          limit = read_int();
          void'($fscanf(file, "%s", label));
          mean = group_count[group] ? group_sum[group] / group_count[group] : 0;
          if (label == bound_label) bound_met = 1'b1;
          if (group_sum[group] >= (64'd1 << 40)) begin
            fail($sformatf("%s: a slot never resolved, no figure", label));
          end else if (label == bound_label) begin
            $display("%s = %0d cycles (%0d slots, listed figure %0d, target under %0d)", label,
                     mean, group_count[group], bound_cycles, limit);
            if (group_count[group] == 0 || mean > bound_cycles)
              fail($sformatf("%s is worse than its listed figure of %0d cycles", label,
                             bound_cycles));
          end else begin
            $display("%s = %0d cycles (%0d slots, target under %0d)", label, mean,
                     group_count[group], limit);
            if (group_count[group] == 0 || mean >= limit)
              fail($sformatf("%s missed its target of %0d cycles", label, limit));
          end
        end
        default: $fatal(1, "FAIL case %s: unknown step %s", case_path, keyword);
      endcase
    end
  endtask

  initial begin
    string bound_text;
    foreach (group_sum[i]) begin
      group_sum[i] = 0;
      group_count[i] = 0;
    end
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "FAIL no +case= given");
    if ($value$plusargs("bound=%s", bound_text) && !parse_bound(bound_text))
      $fatal(1, "FAIL +bound=%s is not LABEL:CYCLES", bound_text);
    file = $fopen(case_path, "r");
    if (file == 0) $fatal(1, "FAIL cannot open %s", case_path);
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_case();
    $fclose(file);
    if (bound_label != "" && !bound_met)
      fail($sformatf("no target step is named %s, so +bound= was never checked", bound_label));
    close_epoch();
    errors += u_mem.errors + u_demod0.errors + u_demod1.errors + u_uplink.errors;
    if (u_mem.writes_after_error > 0)
      $display("note: %0d record writes issued after a write error", u_mem.writes_after_error);
    $display("records: %0d, results ok %0d, nodci %0d, late %0d, error %0d", records, status_seen[0],
             status_seen[1], status_seen[2], status_seen[3]);
    if (errors == 0) $display("PASS tb_top %s (%0d records)", case_path, records);
    else $error("FAIL tb_top %s: %0d errors", case_path, errors);
    $finish;
  end

  // Watchdog over the whole case
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3000000;
    wait (cycle >= limit);
    $display("FAIL tb_top: still running after %0d cycles", limit);
    $finish;
  end

endmodule
