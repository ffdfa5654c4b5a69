// AXI4 memory slave with random latency, READY backpressure and error ranges

module tb_axi_mem (
    input logic i_clk,
    input logic i_rst_n,

    // Write address and data
    input  logic [  1:0] i_awid,
    input  logic [ 39:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic [  1:0] i_awburst,
    input  logic [  3:0] i_awcache,
    input  logic [  2:0] i_awprot,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    input  logic         i_wvalid,
    output logic         o_wready,
    output logic [  1:0] o_bid,
    output logic [  1:0] o_bresp,
    output logic         o_bvalid,
    input  logic         i_bready,

    // Read address and data
    input  logic [  1:0] i_arid,
    input  logic [ 39:0] i_araddr,
    input  logic [  7:0] i_arlen,
    input  logic [  2:0] i_arsize,
    input  logic [  1:0] i_arburst,
    input  logic [  3:0] i_arcache,
    input  logic [  2:0] i_arprot,
    input  logic         i_arvalid,
    output logic         o_arready,
    output logic [  1:0] o_rid,
    output logic [127:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast,
    output logic         o_rvalid,
    input  logic         i_rready,

    // Ring layout as firmware programmed it
    input logic [39:0] i_job_base,
    input logic [15:0] i_job_size,
    input logic [39:0] i_res_base,
    input logic [15:0] i_res_size,
    input logic [15:0] i_res_cons,
    input logic        i_epoch_clear,

    // A record write that completed, with its response
    output logic         o_record_valid,
    output logic [ 15:0] o_record_entry,
    output logic [255:0] o_record_data,
    output logic         o_record_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int JOB_READS_MAX = 2;
  localparam int RECORD_WRITES_MAX = 4;

  typedef struct packed {
    logic [1:0]  id;
    logic [39:0] address;
    logic [7:0]  length;
    longint      due;
  } burst_t;

  typedef struct packed {
    logic [1:0]   id;
    logic [1:0]   response;
    longint       due;
    logic [39:0]  address;
    logic [255:0] data;
  } response_t;

  // Knobs
  int ready_percent = 100;
  int latency_max = 0;
  int gap_percent = 0;

  // Error ranges, [low, high) for reads and writes
  logic [39:0] read_error_low[$];
  logic [39:0] read_error_high[$];
  logic [1:0] read_error_response[$];
  logic [39:0] write_error_low[$];
  logic [39:0] write_error_high[$];

  logic [127:0] memory[logic [35:0]];
  burst_t reads[$];

  // Payload bursts still to come, in job order, and the count per job
  int payload_job[$];
  logic [39:0] payload_address[$];
  int payload_beats[$];
  bit payload_after[$];
  int payload_left[int];
  int payload_taken[int];
  int payload_open = 0;
  longint payload_closed_at = -1;
  burst_t writes[$];
  logic [128:0] write_beats[$];
  response_t responses[$];

  longint cycle = 0;
  int errors = 0;
  int read_beat = 0;

  initial o_record_valid = 1'b0;
  int job_reads_open = 0;
  int record_writes_open = 0;
  int next_entry = 0;
  int records_done = 0;
  int writes_after_error = 0;
  logic result_error_seen = 1'b0;

  function automatic void fail(input string text);
    $display("FAIL axi memory at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic void poke(input logic [39:0] address, input logic [127:0] data);
    memory[address[39:4]] = data;
  endfunction

  function automatic logic [127:0] peek(input logic [39:0] address);
    if (memory.exists(address[39:4])) return memory[address[39:4]];
    return '0;
  endfunction

  function automatic void add_error(input logic write, input logic [39:0] low,
                                    input logic [39:0] high, input logic decode_error = 1'b0);
    if (write) begin
      write_error_low.push_back(low);
      write_error_high.push_back(high);
    end else begin
      read_error_low.push_back(low);
      read_error_high.push_back(high);
      read_error_response.push_back(decode_error ? RESP_DECERR : RESP_SLVERR);
    end
  endfunction

  function automatic logic [1:0] read_response(input logic [39:0] address);
    foreach (read_error_low[i])
      if (address >= read_error_low[i] && address < read_error_high[i])
        return read_error_response[i];
    return RESP_OKAY;
  endfunction

  function automatic logic in_error(input logic write, input logic [39:0] address);
    if (write) begin
      foreach (write_error_low[i])
        if (address >= write_error_low[i] && address < write_error_high[i]) return 1'b1;
    end else begin
      foreach (read_error_low[i])
        if (address >= read_error_low[i] && address < read_error_high[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A read of the given beats from a 16-byte aligned address, as bursts that
  // split only where a 4 KB page ends. With after set, the read is requested
  // only once every earlier payload burst has returned its last beat.
  function automatic void expect_payload(input int index, input logic [39:0] address,
                                         input int beats, input bit after = 1'b0);
    int room, length;
    if (!payload_left.exists(index)) payload_left[index] = 0;
    while (beats > 0) begin
      room = (4096 - int'(address[11:0])) / 16;
      length = (beats < room) ? beats : room;
      payload_job.push_back(index);
      payload_address.push_back(address);
      payload_beats.push_back(length);
      payload_after.push_back(after);
      payload_left[index]++;
      address += 40'(16 * length);
      beats -= length;
      after = 1'b0;
    end
  endfunction

  function automatic int payload_bursts_left(input int index);
    return payload_left.exists(index) ? payload_left[index] : 0;
  endfunction

  function automatic int payload_bursts_taken(input int index);
    return payload_taken.exists(index) ? payload_taken[index] : 0;
  endfunction

  function automatic void clear_payload();
    payload_job.delete();
    payload_address.delete();
    payload_beats.delete();
    payload_after.delete();
    payload_left.delete();
    payload_taken.delete();
  endfunction

  // A read that matches a later burst than the next one skips the bursts
  // before it, which then stay unread, and one that matches none is left out.
  function automatic void check_payload_read(input burst_t read);
    int index, found;
    found = -1;
    foreach (payload_job[i])
      if (read.address === payload_address[i] && int'(read.length) + 1 == payload_beats[i]) begin
        found = i;
        break;
      end
    if (found < 0) begin
      if (payload_job.size() == 0)
        fail($sformatf("payload read at %h of %0d beats, but no job has a read left",
                       read.address, read.length + 1));
      else
        fail($sformatf("payload read at %h of %0d beats, job %0d reads %0d beats at %h next",
                       read.address, read.length + 1, payload_job[0], payload_beats[0],
                       payload_address[0]));
      return;
    end
    if (found > 0)
      fail($sformatf("payload read at %h of %0d beats of job %0d, ahead of %0d bursts, the next of job %0d at %h",
                     read.address, read.length + 1, payload_job[found], found, payload_job[0],
                     payload_address[0]));
    if (payload_after[found] && (payload_open > 0 || payload_closed_at == cycle))
      fail($sformatf("payload read at %h of job %0d requested before the earlier payload burst returned its last beat",
                     read.address, payload_job[found]));
    repeat (found) begin
      void'(payload_job.pop_front());
      void'(payload_address.pop_front());
      void'(payload_beats.pop_front());
      void'(payload_after.pop_front());
    end
    index = payload_job.pop_front();
    void'(payload_address.pop_front());
    void'(payload_beats.pop_front());
    void'(payload_after.pop_front());
    payload_left[index]--;
    payload_taken[index] = payload_bursts_taken(index) + 1;
  endfunction

  function automatic longint due_time();
    return cycle + ((latency_max > 0) ? longint'($urandom_range(latency_max)) : 0);
  endfunction

  function automatic logic chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Burst rules common to reads and writes
  function automatic void check_burst(input string name, input logic [39:0] address,
                                      input logic [7:0] length, input logic [2:0] size,
                                      input logic [1:0] burst, input logic [3:0] cache,
                                      input logic [2:0] prot);
    if ($isunknown({address, length}))
      fail($sformatf("%s at %h with length %h has unknown bits", name, address, length));
    if (size !== 3'd4) fail($sformatf("%s size %0d", name, size));
    if (burst !== 2'b01) fail($sformatf("%s burst type %0d", name, burst));
    if (cache !== 4'b0011) fail($sformatf("%s cache %b", name, cache));
    if (prot !== 3'b000) fail($sformatf("%s prot %b", name, prot));
    if (address[3:0] !== 4'h0) fail($sformatf("%s address %h not 16-byte aligned", name, address));
    if ((address[11:0] + 16 * (length + 1)) > 4096)
      fail($sformatf("%s at %h with %0d beats crosses 4 KB", name, address, length + 1));
  endfunction

  function automatic void check_read(input burst_t read);
    logic [39:0] job_end;
    job_end = i_job_base + 40'(i_job_size) * 32;
    check_burst("read", read.address, read.length, i_arsize, i_arburst, i_arcache, i_arprot);
    if (read.id == 2'd0) begin
      if (read.length[0] !== 1'b1 || read.length > 8'd7)
        fail($sformatf("job read of %0d beats", read.length + 1));
      if (read.address < i_job_base || read.address + 16 * (read.length + 1) > job_end)
        fail($sformatf("job read at %h outside the ring", read.address));
      if (read.address[4:0] !== 5'd0) fail($sformatf("job read at %h splits a descriptor", read.address));
      if (job_reads_open >= JOB_READS_MAX) fail("third job read outstanding");
    end else if (read.id == 2'd1) begin
      if (read.length > 8'd7) fail($sformatf("payload read of %0d beats", read.length + 1));
      check_payload_read(read);
    end else begin
      fail($sformatf("read ID %0d", read.id));
    end
  endfunction

  function automatic void check_write(input burst_t write);
    int entry;
    check_burst("write", write.address, write.length, i_awsize, i_awburst, i_awcache, i_awprot);
    if (write.id !== 2'd0) fail($sformatf("write ID %0d", write.id));
    if (write.length !== 8'd1) fail($sformatf("record write of %0d beats", write.length + 1));
    if (write.address < i_res_base || write.address >= i_res_base + 40'(i_res_size) * 32 ||
        write.address[4:0] !== 5'd0) begin
      fail($sformatf("write at %h is no result ring entry", write.address));
      return;
    end
    entry = int'((write.address - i_res_base) >> 5);
    if (entry != next_entry) fail($sformatf("record written to entry %0d, expected %0d", entry, next_entry));
    if ((entry + 1) % i_res_size == i_res_cons)
      fail($sformatf("record written to entry %0d while the ring is full (consumer at %0d)", entry,
                     i_res_cons));
    if (record_writes_open >= RECORD_WRITES_MAX) fail("fifth record write outstanding");
    if (result_error_seen) writes_after_error++;
    next_entry = (entry + 1) % i_res_size;
  endfunction

  // Master channels hold until accepted
  logic aw_held = 1'b0, w_held = 1'b0, ar_held = 1'b0;
  logic [52:0] aw_q, ar_q;
  logic [144:0] w_q;
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if ($isunknown({i_awvalid, i_wvalid, i_arvalid, i_bready, i_rready}))
        fail($sformatf("AWVALID %b WVALID %b ARVALID %b BREADY %b RREADY %b", i_awvalid, i_wvalid,
                       i_arvalid, i_bready, i_rready));
      if (aw_held && (i_awvalid !== 1'b1 || {i_awid, i_awaddr, i_awlen, i_awsize} !== aw_q))
        fail("write address changed before it was accepted");
      if (w_held && (i_wvalid !== 1'b1 || {i_wlast, i_wstrb, i_wdata} !== w_q))
        fail("write data changed before it was accepted");
      if (ar_held && (i_arvalid !== 1'b1 || {i_arid, i_araddr, i_arlen, i_arsize} !== ar_q))
        fail("read address changed before it was accepted");
    end
    aw_held <= i_rst_n && i_awvalid && !o_awready;
    w_held  <= i_rst_n && i_wvalid && !o_wready;
    ar_held <= i_rst_n && i_arvalid && !o_arready;
    aw_q    <= {i_awid, i_awaddr, i_awlen, i_awsize};
    w_q     <= {i_wlast, i_wstrb, i_wdata};
    ar_q    <= {i_arid, i_araddr, i_arlen, i_arsize};
  end

  // Read address
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      reads.delete();
      job_reads_open = 0;
      payload_open = 0;
    end else begin
      if (i_arvalid && o_arready) begin
        burst_t read;
        read.id = i_arid;
        read.address = i_araddr;
        read.length = i_arlen;
        read.due = due_time();
        check_read(read);
        if (read.id == 2'd0) job_reads_open++;
        if (read.id == 2'd1) payload_open++;
        reads.push_back(read);
      end
      o_arready <= chance(ready_percent);
    end
  end

  // Read data, all IDs in order
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rvalid  <= 1'b0;
      o_rid     <= '0;
      o_rdata   <= '0;
      o_rresp   <= '0;
      o_rlast   <= 1'b0;
      read_beat = 0;
    end else begin
      if (o_rvalid && i_rready) begin
        if (o_rlast) begin
          if (reads[0].id == 2'd0) job_reads_open--;
          if (reads[0].id == 2'd1) begin
            payload_open--;
            payload_closed_at = cycle;
          end
          void'(reads.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (!o_rvalid || i_rready) begin
        if (reads.size() > 0 && reads[0].due <= cycle && !chance(gap_percent)) begin
          logic [39:0] address;
          address = reads[0].address + 40'(16 * read_beat);
          o_rvalid <= 1'b1;
          o_rid    <= reads[0].id;
          o_rdata  <= peek(address);
          o_rresp  <= read_response(address);
          o_rlast  <= (read_beat == int'(reads[0].length));
        end else begin
          o_rvalid <= 1'b0;
          o_rdata  <= 'x;
          o_rlast  <= 1'bx;
        end
      end
    end
  end

  // Write address and data
  always @(posedge i_clk) begin
    if (i_epoch_clear) begin
      next_entry = 0;
      writes_after_error = 0;
    end
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      writes.delete();
      write_beats.delete();
    end else begin
      if (i_awvalid && o_awready) begin
        burst_t write;
        write.id = i_awid;
        write.address = i_awaddr;
        write.length = i_awlen;
        write.due = 0;
        check_write(write);
        record_writes_open++;
        writes.push_back(write);
      end
      if (i_wvalid && o_wready) begin
        if (i_wstrb !== '1) fail($sformatf("write strobes %h", i_wstrb));
        write_beats.push_back({i_wlast, i_wdata});
      end
      if (writes.size() > 0 && write_beats.size() > int'(writes[0].length)) begin
        response_t response;
        logic error;
        error = 1'b0;
        response.data = '0;
        for (int beat = 0; beat <= int'(writes[0].length); beat++) begin
          logic [128:0] item;
          item = write_beats.pop_front();
          if (item[128] !== (beat == int'(writes[0].length)))
            fail($sformatf("WLAST %b on beat %0d of %0d", item[128], beat, writes[0].length + 1));
          error |= in_error(1'b1, writes[0].address + 40'(16 * beat));
          if (beat < 2) response.data[128*beat+:128] = item[127:0];
        end
        if (!error)
          for (int beat = 0; beat <= int'(writes[0].length); beat++)
            if (beat < 2) poke(writes[0].address + 40'(16 * beat), response.data[128*beat+:128]);
        response.id = writes[0].id;
        response.response = error ? RESP_SLVERR : RESP_OKAY;
        response.address = writes[0].address;
        response.due = due_time();
        responses.push_back(response);
        void'(writes.pop_front());
      end
      o_awready <= chance(ready_percent);
      o_wready  <= chance(ready_percent);
    end
  end

  // Write response
  always @(posedge i_clk) begin
    o_record_valid <= 1'b0;
    if (!i_rst_n) begin
      o_bvalid <= 1'b0;
      o_bid    <= '0;
      o_bresp  <= '0;
      responses.delete();
      record_writes_open = 0;
      result_error_seen = 1'b0;
      records_done = 0;
    end else begin
      if (o_bvalid && i_bready) begin
        response_t done;
        done = responses.pop_front();
        record_writes_open--;
        o_record_valid <= 1'b1;
        o_record_entry <= 16'((done.address - i_res_base) >> 5);
        o_record_data  <= done.data;
        o_record_error <= (done.response != RESP_OKAY);
        if (done.response == RESP_OKAY) records_done++;
      end
      if (i_epoch_clear) begin
        result_error_seen = 1'b0;
        records_done = 0;
      end
      else if (o_bvalid && i_bready && o_bresp != RESP_OKAY) result_error_seen = 1'b1;
      if (!o_bvalid || i_bready) begin
        if (responses.size() > 0 && responses[0].due <= cycle &&
            !chance(gap_percent)) begin
          o_bvalid <= 1'b1;
          o_bid    <= responses[0].id;
          o_bresp  <= responses[0].response;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
