// LLR gather: the 336-unit LLR buffer, its two demodulator ports and the
// gather of a decode's units toward the decoder core
//
// The buffer is four single-port banks, split by unit parity and beat parity,
// so a unit's beats alternate between two banks and neighbouring units use the
// other two. Stream 0, stream 1 and the gather share the banks in that order
// of priority, except that a gather read blocked for two cycles holds both
// streams for one. Each unit has a valid bit, the slot tag of its data and the
// region it was written through, all in flops, and the accept rules for a
// packet are checked against them before its first beat is written. A change
// of a region register invalidates the units written through that region and
// drops its packets in flight, because their buffer units were mapped with the
// old base.
module rsl_llr_gather
  import rsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [REGIONS-1:0][UNIT_W-1:0] i_region_base,
    input logic [REGIONS-1:0][UNIT_W-1:0] i_region_count,

    // Demodulator streams
    input  logic [1:0]                   i_stream_tvalid,
    output logic [1:0]                   o_stream_tready,
    input  logic [1:0][DEMOD_DATA_W-1:0] i_stream_tdata,
    input  logic [1:0][DEMOD_USER_W-1:0] i_stream_tuser,
    input  logic [1:0]                   i_stream_tlast,
    output logic [1:0]                   o_drop,

    // Region ownership from the sequencer
    input logic                  i_claim_valid,
    input logic [   REGIONS-1:0] i_claim_regions,
    input logic [SLOT_TAG_W-1:0] i_claim_tag,
    input logic                  i_release_valid,
    input logic [   REGIONS-1:0] i_release_regions,

    // Range query, answered one cycle later
    input  logic                  i_range_valid,
    input  logic [    UNIT_W-1:0] i_range_base,
    input  logic [      AL_W-1:0] i_range_count,
    input  logic [SLOT_TAG_W-1:0] i_range_tag,
    output logic                  o_range_ok,

    // Dispatch
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  dec_job_t i_job,
    input  logic     i_abort_valid,
    input  logic     i_abort_slot_ctx,

    // Decoder core
    output logic                                         o_core_job_valid,
    input  logic                                         i_core_job_ready,
    output dec_job_t                                     o_core_job,
    output logic                                         o_llr_valid,
    input  logic                                         i_llr_ready,
    output logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0] o_llr,
    output logic                                         o_llr_last
);

  localparam int BANKS = 4;
  localparam int BANK_ADDR_W = 10;
  localparam int PAIRS = LLR_UNITS / 2;
  localparam int EVEN_DEPTH = PAIRS * ((UNIT_BEATS + 1) / 2);
  localparam int ODD_DEPTH = PAIRS * (UNIT_BEATS / 2);

  logic active_r;
  logic clear_r;

  // A new owner of the region with another tag stops a packet. A release does
  // not, because a packet in flight in a held region carries the holder's tag
  // and passes the free region's check as well.
  function automatic logic stops(input logic claim_valid, input logic [REGIONS-1:0] claim_regions,
                                 input logic [SLOT_TAG_W-1:0] claim_tag,
                                 input logic [REGION_W-1:0] packet_region,
                                 input logic [SLOT_TAG_W-1:0] packet_tag);
    return claim_valid && claim_regions[packet_region] && (claim_tag != packet_tag);
  endfunction

  // Unit state
  logic [LLR_UNITS-1:0] valid_r;
  logic [LLR_UNITS-1:0][SLOT_TAG_W-1:0] tag_r;
  logic [LLR_UNITS-1:0][REGION_W-1:0] unit_region_r;

  // Unit state over the whole index range, for lookups by an unchecked unit
  logic [2**UNIT_W-1:0] valid_padded;
  logic [2**UNIT_W-1:0][SLOT_TAG_W-1:0] tag_padded;

  // Region state
  logic [REGIONS-1:0] held_r;
  logic [REGIONS-1:0][SLOT_TAG_W-1:0] held_tag_r;
  logic [REGIONS-1:0][UNIT_W-1:0] seen_base_r;
  logic [REGIONS-1:0][UNIT_W-1:0] seen_count_r;
  logic [REGIONS-1:0] region_moved;

  // Streams
  logic [1:0] lock_valid;
  logic [1:0][UNIT_W-1:0] lock_unit;
  logic [1:0] pass;
  logic [1:0][UNIT_W-1:0] pass_unit;
  logic [1:0][UNIT_W-1:0] check_unit;
  logic [1:0][REGION_W-1:0] check_region;
  logic [1:0][SLOT_TAG_W-1:0] check_tag;
  logic [1:0] check_ok;
  logic [1:0] check_cancel;
  logic [1:0] beat_valid;
  logic [1:0][DEMOD_DATA_W-1:0] beat_data;
  logic [1:0][1:0] stream_bank;
  logic [1:0][BANK_ADDR_W-1:0] stream_addr;
  logic [1:0] beat_first;
  logic [1:0][UNIT_W-1:0] unit;
  logic [1:0][REGION_W-1:0] region;
  logic [1:0][SLOT_TAG_W-1:0] tag;
  logic [1:0] go;
  logic [1:0] cancel;
  logic [1:0] write;
  logic [1:0] store_start;
  logic [1:0] complete;

  // Banks
  logic [BANKS-1:0] bank_busy;
  logic gather_priority;
  logic [BANKS-1:0] gather_read;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] gather_addr;
  logic [BANKS-1:0][DEMOD_DATA_W-1:0] bank_data;
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [BANKS-1:0][DEMOD_DATA_W-1:0] bank_wdata;

  logic read_own;
  logic [UNIT_W-1:0] read_own_unit;
  logic read_partner;
  logic [UNIT_W-1:0] read_partner_unit;

  logic [LLR_UNITS-1:0] range_match;
  logic [15:0] range_shifted;
  logic [15:0] range_window;
  logic range_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Clear, registered so that no port follows i_clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= i_clear;
    end
  end

  // Region register changes. The copy is loaded in every cycle, reset
  // included, so it matches the registers when reset ends.
  always_ff @(posedge i_clk) begin
    seen_base_r  <= i_region_base;
    seen_count_r <= i_region_count;
  end

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      region_moved[r] = (seen_base_r[r] != i_region_base[r]) ||
          (seen_count_r[r] != i_region_count[r]);
    end
  end

  // Demodulator ports
  for (genvar s = 0; s < 2; s++) begin : g_streams
    rsl_gather_stream #(
        .FIRST_PRIORITY(s == 0),
        .BANK_ADDR_W   (BANK_ADDR_W)
    ) u_stream (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_clear           (clear_r),
        .i_active          (active_r),
        .i_region_base     (i_region_base),
        .i_region_count    (i_region_count),
        .i_region_moved    (region_moved),
        .i_tvalid          (i_stream_tvalid[s]),
        .o_tready          (o_stream_tready[s]),
        .i_tdata           (i_stream_tdata[s]),
        .i_tuser           (i_stream_tuser[s]),
        .i_tlast           (i_stream_tlast[s]),
        .i_hold            (gather_priority),
        .i_other_lock_valid(lock_valid[1-s]),
        .i_other_lock_unit (lock_unit[1-s]),
        .i_other_pass      (pass[1-s]),
        .i_other_pass_unit (pass_unit[1-s]),
        .o_lock_valid      (lock_valid[s]),
        .o_lock_unit       (lock_unit[s]),
        .o_pass            (pass[s]),
        .o_pass_unit       (pass_unit[s]),
        .o_check_unit      (check_unit[s]),
        .o_check_region    (check_region[s]),
        .o_check_tag       (check_tag[s]),
        .i_check_ok        (check_ok[s]),
        .i_check_cancel    (check_cancel[s]),
        .o_beat_valid      (beat_valid[s]),
        .o_beat_data       (beat_data[s]),
        .o_beat_bank       (stream_bank[s]),
        .o_beat_addr       (stream_addr[s]),
        .o_beat_first      (beat_first[s]),
        .o_unit            (unit[s]),
        .o_region          (region[s]),
        .o_tag             (tag[s]),
        .i_go              (go[s]),
        .i_cancel          (cancel[s]),
        .o_write           (write[s]),
        .o_store_start     (store_start[s]),
        .o_complete        (complete[s]),
        .o_drop            (o_drop[s])
    );

    // Accept rules of a first beat. A unit that either stream completes in
    // this cycle counts as valid already, with the tag of that packet, so a
    // packet right behind is dropped.
    always_comb begin
      logic [SLOT_TAG_W-1:0] age;
      logic [1:0][SLOT_TAG_W-1:0] completing_age;
      logic [1:0] completing;
      logic unit_valid;
      logic older;
      age   = check_tag[s] - tag_padded[check_unit[s]];
      older = (age != '0) && !age[SLOT_TAG_W-1];
      for (int k = 0; k < 2; k++) begin
        completing[k] = complete[k] && (unit[k] == check_unit[s]);
        completing_age[k] = check_tag[s] - tag[k];
        if (completing[k]) begin
          older = (completing_age[k] != '0) && !completing_age[k][SLOT_TAG_W-1];
        end
      end
      unit_valid = valid_padded[check_unit[s]] || (completing != '0);
      if (held_r[check_region[s]]) begin
        check_ok[s] = (held_tag_r[check_region[s]] == check_tag[s]) && !unit_valid;
      end else begin
        check_ok[s] = !unit_valid || older;
      end
    end

    assign cancel[s] = stops(
        i_claim_valid,
        i_claim_regions,
        i_claim_tag,
        region[s],
        tag[s]
    );
    assign check_cancel[s] = stops(
        i_claim_valid,
        i_claim_regions,
        i_claim_tag,
        check_region[s],
        check_tag[s]
    );
  end

  // Stream 1 waits when stream 0 uses its bank, and both wait for the gather
  assign go[0] = !clear_r && !gather_priority;
  assign go[1] = !clear_r && !gather_priority &&
      !(beat_valid[0] && (stream_bank[0] == stream_bank[1]));

  always_comb begin
    bank_busy = '0;
    for (int s = 0; s < 2; s++) begin
      if (beat_valid[s] && !gather_priority) bank_busy[stream_bank[s]] = 1'b1;
    end
  end

  // Bank ports, the address following the stream beat that occupies the bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_en[b]    = gather_read[b];
      bank_we[b]    = 1'b0;
      bank_addr[b]  = gather_addr[b];
      bank_wdata[b] = beat_data[0];
      for (int s = 1; s >= 0; s--) begin
        if (beat_valid[s] && go[s] && stream_bank[s] == 2'(b)) begin
          bank_addr[b]  = stream_addr[s];
          bank_wdata[b] = beat_data[s];
        end
        if (write[s] && stream_bank[s] == 2'(b)) begin
          bank_en[b] = 1'b1;
          bank_we[b] = 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_banks
    rsl_ram_sp #(
        .WIDTH(DEMOD_DATA_W),
        .DEPTH(b[0] ? ODD_DEPTH : EVEN_DEPTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_data[b])
    );
  end

  // Unit valid bits, tags and regions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      valid_r <= '0;
    end else begin
      for (int u = 0; u < LLR_UNITS; u++) begin
        if (i_claim_valid && valid_r[u] && i_claim_regions[unit_region_r[u]] &&
            (tag_r[u] != i_claim_tag)) begin
          valid_r[u] <= 1'b0;
        end
        if (i_release_valid && valid_r[u] && i_release_regions[unit_region_r[u]]) begin
          valid_r[u] <= 1'b0;
        end
        if (valid_r[u] && region_moved[unit_region_r[u]]) valid_r[u] <= 1'b0;
        for (int s = 0; s < 2; s++) begin
          if (store_start[s] && unit[s] == UNIT_W'(u)) valid_r[u] <= 1'b0;
          if (complete[s] && unit[s] == UNIT_W'(u)) valid_r[u] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (complete[s]) begin
        tag_r[unit[s]]         <= tag[s];
        unit_region_r[unit[s]] <= region[s];
      end
    end
  end

  // Held regions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      held_r <= '0;
    end else begin
      for (int r = 0; r < REGIONS; r++) begin
        if (i_release_valid && i_release_regions[r]) held_r[r] <= 1'b0;
        if (i_claim_valid && i_claim_regions[r]) held_r[r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REGIONS; r++) begin
      if (i_claim_valid && i_claim_regions[r]) held_tag_r[r] <= i_claim_tag;
    end
  end

  assign valid_padded = (2 ** UNIT_W)'(valid_r);
  assign tag_padded   = (2 ** UNIT_W * SLOT_TAG_W)'(tag_r);

  // Range query
  always_comb begin
    for (int u = 0; u < LLR_UNITS; u++) begin
      range_match[u] = valid_r[u] && (tag_r[u] == i_range_tag);
    end
  end

  assign range_shifted = 16'(range_match >> i_range_base);
  assign range_window  = 16'((17'd1 << i_range_count) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_ok_r <= 1'b0;
    end else if (i_range_valid) begin
      range_ok_r <= (i_range_count != '0) && (i_range_count <= AL_W'(16)) &&
          (&(range_shifted | ~range_window));
    end
  end

  assign o_range_ok = range_ok_r;

  // Gather toward the core
  rsl_gather_read #(
      .BANKS      (BANKS),
      .BANK_ADDR_W(BANK_ADDR_W)
  ) u_read (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear_r),
      .i_active           (active_r),
      .i_job_valid        (i_job_valid),
      .o_job_ready        (o_job_ready),
      .i_job              (i_job),
      .i_abort_valid      (i_abort_valid),
      .i_abort_slot_ctx   (i_abort_slot_ctx),
      .o_core_job_valid   (o_core_job_valid),
      .i_core_job_ready   (i_core_job_ready),
      .o_core_job         (o_core_job),
      .o_llr_valid        (o_llr_valid),
      .i_llr_ready        (i_llr_ready),
      .o_llr              (o_llr),
      .o_llr_last         (o_llr_last),
      .i_bank_busy        (bank_busy),
      .o_bank_priority    (gather_priority),
      .o_bank_read        (gather_read),
      .o_bank_addr        (gather_addr),
      .i_bank_data        (bank_data),
      .o_read_own         (read_own),
      .o_read_own_unit    (read_own_unit),
      .o_read_partner     (read_partner),
      .o_read_partner_unit(read_partner_unit)
  );

  // Assertions
`ifndef SYNTHESIS
  a_read_valid_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_own |-> valid_r[read_own_unit])
  else $error("rsl_llr_gather: gather read of invalid unit %0d", read_own_unit);

  a_read_valid_partner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_partner |-> valid_r[read_partner_unit])
  else $error("rsl_llr_gather: gather read of invalid partner unit %0d", read_partner_unit);

  a_no_write_valid_unit_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write[0] && !beat_first[0] |-> !valid_r[unit[0]])
  else $error("rsl_llr_gather: stream 0 wrote valid unit %0d", unit[0]);

  a_no_write_valid_unit_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write[1] && !beat_first[1] |-> !valid_r[unit[1]])
  else $error("rsl_llr_gather: stream 1 wrote valid unit %0d", unit[1]);

  a_bank_single_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write[0] && write[1] && stream_bank[0] == stream_bank[1]) &&
      ((gather_read & bank_busy) == '0))
  else $error("rsl_llr_gather: bank port used twice in one cycle");

  a_streams_distinct_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write[0] && write[1] |-> unit[0] != unit[1])
  else $error("rsl_llr_gather: both streams write unit %0d", unit[0]);

  for (genvar s = 0; s < 2; s++) begin : g_stream_checks
    a_pass_not_completing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pass[s] |-> !(complete[0] && unit[0] == pass_unit[s]) &&
        !(complete[1] && unit[1] == pass_unit[s]))
    else $error("rsl_llr_gather: stream %0d passed unit %0d as it completes", s, pass_unit[s]);

    a_store_not_duplicate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        store_start[s] |-> !(valid_padded[unit[s]] && tag_padded[unit[s]] == tag[s]))
    else $error("rsl_llr_gather: stream %0d stores over valid unit %0d of its tag", s, unit[s]);
  end

  // Every valid unit lies in the present span of the region it was written through
  function automatic logic units_in_regions();
    for (int u = 0; u < LLR_UNITS; u++) begin
      if (valid_r[u] && !region_moved[unit_region_r[u]] &&
          ((UNIT_W'(u) < i_region_base[unit_region_r[u]]) ||
           ((UNIT_W + 1)'(u) >= {1'b0, i_region_base[unit_region_r[u]]} +
            {1'b0, i_region_count[unit_region_r[u]]}))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_valid_unit_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r) units_in_regions())
  else $error("rsl_llr_gather: valid unit outside the region it was written through");

  a_no_write_while_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_priority |-> write == '0)
  else $error("rsl_llr_gather: stream write during gather priority");
`endif

endmodule
