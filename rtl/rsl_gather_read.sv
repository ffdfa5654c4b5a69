// Gather of one decode from the LLR buffer
//
// We take a job from the sequencer, hand its header to the decoder core and
// then read its units beat by beat, two beats a cycle where the banks allow.
// A linked job reads the partner's beats too and sums them, in the same cycle
// when the two units sit in banks of different parity and over two cycles
// otherwise. LLRs are packed into beats of 16 and the read stops at E. A read
// that finds its banks taken by the streams for two cycles asks for priority
// in the third. An abort of the job's slot context or a clear drops the job.
module rsl_gather_read
  import rsl_pkg::*;
#(
    parameter int BANKS = 4,
    parameter int BANK_ADDR_W = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_active,

    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  dec_job_t i_job,

    input logic i_abort_valid,
    input logic i_abort_slot_ctx,

    output logic     o_core_job_valid,
    input  logic     i_core_job_ready,
    output dec_job_t o_core_job,

    output logic                                         o_llr_valid,
    input  logic                                         i_llr_ready,
    output logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0] o_llr,
    output logic                                         o_llr_last,

    // Bank reads; data returns in the next cycle
    input  logic [BANKS-1:0]                   i_bank_busy,
    output logic                               o_bank_priority,
    output logic [BANKS-1:0]                   o_bank_read,
    output logic [BANKS-1:0][ BANK_ADDR_W-1:0] o_bank_addr,
    input  logic [BANKS-1:0][DEMOD_DATA_W-1:0] i_bank_data,

    // Units read this cycle, for the valid-bit check
    output logic              o_read_own,
    output logic [UNIT_W-1:0] o_read_own_unit,
    output logic              o_read_partner,
    output logic [UNIT_W-1:0] o_read_partner_unit
);

  localparam int GROUP_LLRS = 4;
  localparam int GROUPS = 20;
  localparam int GROUP_W = $clog2(GROUPS + 1);
  localparam int BEAT_GROUPS = BEAT_LLRS / GROUP_LLRS;
  localparam int OUT_GROUPS = GATHER_LLRS / GROUP_LLRS;
  localparam int IN_GROUPS = 2 * BEAT_GROUPS;
  localparam int IN_SLOTS = 8;
  localparam int IN_SLOT_W = 3;
  localparam int LLR_COUNT_W = E_W + 1;
  localparam logic [3:0] LAST_BEAT = 4'(UNIT_BEATS - 1);
  localparam logic [1:0] WAIT_LIMIT = 2'd2;
  localparam logic signed [IN_LLR_W-1:0] IN_LLR_MIN = -(2 ** (IN_LLR_W - 1));

  typedef enum logic [1:0] {
    GATHER_IDLE,
    GATHER_HEADER,
    GATHER_READ,
    GATHER_DRAIN
  } gather_state_e;

  // What the returning read data is for
  typedef enum logic [1:0] {
    DATA_OWN,
    DATA_SUM,
    DATA_HOLD,
    DATA_HELD_SUM
  } data_use_e;

  typedef logic signed [SUM_LLR_W-1:0] llr_t;
  typedef llr_t [GROUP_LLRS-1:0] group_t;

  // Bank word of one beat: even beats of a unit pair take 5 words, odd ones 4
  function automatic logic [BANK_ADDR_W-1:0] beat_addr(input logic [UNIT_W-1:0] unit,
                                                       input logic [3:0] beat);
    logic [BANK_ADDR_W-1:0] pair;
    pair = BANK_ADDR_W'(unit >> 1);
    if (beat[0]) begin
      return (pair << 2) + BANK_ADDR_W'(beat >> 1);
    end
    return (pair << 2) + pair + BANK_ADDR_W'(beat >> 1);
  endfunction

  function automatic llr_t widen(input logic [IN_LLR_W-1:0] value);
    logic signed [IN_LLR_W-1:0] clipped;
    clipped = (signed'(value) == IN_LLR_MIN) ? IN_LLR_MIN + 1'b1 : signed'(value);
    return llr_t'(clipped);
  endfunction

  gather_state_e state_r;
  dec_job_t job_r;
  logic [LLR_COUNT_W-1:0] e_r;
  logic [UNIT_W-1:0] own_unit_r;
  logic [UNIT_W-1:0] partner_unit_r;
  logic [3:0] beat_r;
  logic held_phase_r;
  logic [LLR_COUNT_W-1:0] issued_r;
  logic [LLR_COUNT_W-1:0] out_left_r;

  logic rd_valid_r;
  data_use_e rd_use_r;
  logic rd_two_r;
  logic rd_beat_odd_r;
  logic rd_own_odd_r;
  logic rd_partner_odd_r;
  logic [1:0][DEMOD_DATA_W-1:0] held_r;
  logic [1:0] wait_r;

  group_t [GROUPS-1:0] buffer_r;
  logic [GROUP_W-1:0] count_r;

  logic drop;
  logic take_job;
  logic header_fire;
  logic [LLR_COUNT_W-1:0] job_e;
  logic same_parity;
  logic two;
  logic read_own;
  logic read_partner;
  data_use_e use_now;
  logic [BANKS-1:0] need;
  logic [GROUP_W-1:0] inflight;
  logic [GROUP_W-1:0] incoming;
  logic room;
  logic ready_to_read;
  logic blocked;
  logic issue;
  logic [3:0] beat_step;
  logic [LLR_COUNT_W-1:0] issued_next;
  logic last_chunk;

  logic out_valid;
  logic out_fire;
  logic [GROUP_W-1:0] base_count;
  logic append;
  logic [GROUP_W-1:0] append_groups;
  group_t [IN_SLOTS-1:0] in_groups;
  logic [1:0][DEMOD_DATA_W-1:0] own_beats;
  logic [1:0][DEMOD_DATA_W-1:0] partner_beats;

  assign drop = i_clear || (i_abort_valid && (i_abort_slot_ctx == job_r.tag.slot_ctx));

  // Job intake, E of 0 meaning 108 LLRs per unit
  assign o_job_ready = i_active && !i_clear && (state_r == GATHER_IDLE);
  assign take_job = i_job_valid && o_job_ready &&
      !(i_abort_valid && (i_abort_slot_ctx == i_job.tag.slot_ctx));
  assign job_e = (i_job.e != '0) ? LLR_COUNT_W'(i_job.e) :
      (LLR_COUNT_W'(i_job.units) << 6) + (LLR_COUNT_W'(i_job.units) << 5) +
      (LLR_COUNT_W'(i_job.units) << 3) + (LLR_COUNT_W'(i_job.units) << 2);

  // Read step: one or two beats of the job, own and partner
  assign same_parity = job_r.link_en && (own_unit_r[0] == partner_unit_r[0]);
  assign two = (beat_r < LAST_BEAT) && (issued_r + LLR_COUNT_W'(BEAT_LLRS) < e_r);
  assign read_own = !same_parity || !held_phase_r;
  assign read_partner = job_r.link_en && (!same_parity || held_phase_r);

  always_comb begin
    if (!job_r.link_en) begin
      use_now = DATA_OWN;
    end else if (!same_parity) begin
      use_now = DATA_SUM;
    end else if (!held_phase_r) begin
      use_now = DATA_HOLD;
    end else begin
      use_now = DATA_HELD_SUM;
    end
  end

  always_comb begin
    need = '0;
    o_bank_addr = '0;
    if (read_own) begin
      need[{own_unit_r[0], beat_r[0]}] = 1'b1;
      o_bank_addr[{own_unit_r[0], beat_r[0]}] = beat_addr(own_unit_r, beat_r);
      if (two) begin
        need[{own_unit_r[0], !beat_r[0]}] = 1'b1;
        o_bank_addr[{own_unit_r[0], !beat_r[0]}] = beat_addr(own_unit_r, beat_r + 1'b1);
      end
    end
    if (read_partner) begin
      need[{partner_unit_r[0], beat_r[0]}] = 1'b1;
      o_bank_addr[{partner_unit_r[0], beat_r[0]}] = beat_addr(partner_unit_r, beat_r);
      if (two) begin
        need[{partner_unit_r[0], !beat_r[0]}] = 1'b1;
        o_bank_addr[{partner_unit_r[0], !beat_r[0]}] = beat_addr(partner_unit_r, beat_r + 1'b1);
      end
    end
  end

  // Room is counted before this cycle's output, so the data always fits
  assign inflight = (rd_valid_r && (rd_use_r != DATA_HOLD)) ?
      (rd_two_r ? GROUP_W'(IN_GROUPS) : GROUP_W'(BEAT_GROUPS)) : '0;
  assign incoming = (use_now == DATA_HOLD) ? '0 :
      (two ? GROUP_W'(IN_GROUPS) : GROUP_W'(BEAT_GROUPS));
  assign room = (count_r + inflight + incoming) <= GROUP_W'(GROUPS);
  assign ready_to_read = (state_r == GATHER_READ) && !drop && room;
  assign blocked = ready_to_read && ((need & i_bank_busy) != '0);
  assign issue = ready_to_read && ((need & i_bank_busy) == '0);
  assign o_bank_read = issue ? need : '0;

  // Cycles blocked by stream writes. Priority lasts one cycle even when the
  // packer has no room then, so a stalled core never holds the streams.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop || state_r != GATHER_READ) begin
      wait_r <= '0;
    end else if (issue || o_bank_priority) begin
      wait_r <= '0;
    end else if (blocked) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  assign o_bank_priority = (wait_r == WAIT_LIMIT);

  assign beat_step = two ? 4'd2 : 4'd1;
  assign issued_next = issued_r + (two ? LLR_COUNT_W'(2 * BEAT_LLRS) : LLR_COUNT_W'(BEAT_LLRS));
  assign last_chunk = issued_next >= e_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= GATHER_IDLE;
      rd_valid_r <= 1'b0;
    end else if (state_r != GATHER_IDLE && drop) begin
      state_r    <= GATHER_IDLE;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= issue;
      unique case (state_r)
        GATHER_IDLE: begin
          if (take_job) state_r <= GATHER_HEADER;
        end
        GATHER_HEADER: begin
          if (header_fire) state_r <= GATHER_READ;
        end
        GATHER_READ: begin
          if (issue && use_now != DATA_HOLD && last_chunk) state_r <= GATHER_DRAIN;
        end
        GATHER_DRAIN: begin
          if (out_fire && o_llr_last) state_r <= GATHER_IDLE;
        end
        default: state_r <= GATHER_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      job_r          <= i_job;
      job_r.e        <= E_W'(job_e);
      e_r            <= job_e;
      own_unit_r     <= i_job.base_unit;
      partner_unit_r <= i_job.link_base_unit;
      beat_r         <= '0;
      held_phase_r   <= 1'b0;
      issued_r       <= '0;
    end else if (issue) begin
      if (use_now == DATA_HOLD) begin
        held_phase_r <= 1'b1;
      end else begin
        held_phase_r <= 1'b0;
        issued_r     <= issued_next;
        if (beat_r + beat_step > LAST_BEAT) begin
          beat_r         <= '0;
          own_unit_r     <= own_unit_r + 1'b1;
          partner_unit_r <= partner_unit_r + 1'b1;
        end else begin
          beat_r <= beat_r + beat_step;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_use_r         <= use_now;
      rd_two_r         <= two;
      rd_beat_odd_r    <= beat_r[0];
      rd_own_odd_r     <= own_unit_r[0];
      rd_partner_odd_r <= partner_unit_r[0];
    end
  end

  // Returning beats, first beat of the step in element 0
  assign own_beats[0] = i_bank_data[{rd_own_odd_r, rd_beat_odd_r}];
  assign own_beats[1] = i_bank_data[{rd_own_odd_r, !rd_beat_odd_r}];
  assign partner_beats[0] = i_bank_data[{rd_partner_odd_r, rd_beat_odd_r}];
  assign partner_beats[1] = i_bank_data[{rd_partner_odd_r, !rd_beat_odd_r}];

  always_ff @(posedge i_clk) begin
    if (rd_valid_r && rd_use_r == DATA_HOLD) begin
      held_r <= own_beats;
    end
  end

  always_comb begin
    in_groups = '0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < BEAT_LLRS; i++) begin
        llr_t own_llr;
        llr_t partner_llr;
        own_llr = widen((rd_use_r == DATA_HELD_SUM) ? held_r[b][IN_LLR_W*i+:IN_LLR_W] :
                        own_beats[b][IN_LLR_W*i+:IN_LLR_W]);
        partner_llr = widen(partner_beats[b][IN_LLR_W*i+:IN_LLR_W]);
        if (rd_use_r == DATA_OWN) begin
          in_groups[b*BEAT_GROUPS+i/GROUP_LLRS][i%GROUP_LLRS] = own_llr;
        end else begin
          in_groups[b*BEAT_GROUPS+i/GROUP_LLRS][i%GROUP_LLRS] = own_llr + partner_llr;
        end
      end
    end
  end

  // Packing into beats of 16
  assign append = rd_valid_r && (rd_use_r != DATA_HOLD);
  assign append_groups = rd_two_r ? GROUP_W'(IN_GROUPS) : GROUP_W'(BEAT_GROUPS);

  assign out_valid = (state_r == GATHER_READ || state_r == GATHER_DRAIN) &&
      (out_left_r != '0) &&
      ((LLR_COUNT_W'(count_r) << 2) >= ((out_left_r < LLR_COUNT_W'(GATHER_LLRS)) ?
                                        out_left_r : LLR_COUNT_W'(GATHER_LLRS)));
  assign o_llr_last = out_left_r <= LLR_COUNT_W'(GATHER_LLRS);
  assign o_llr_valid = out_valid;

  // A beat taken in the cycle of a drop is discarded by the core. The packer
  // ignores the drop here, because a drop empties it anyway.
  assign out_fire = out_valid && i_llr_ready;

  always_comb begin
    for (int i = 0; i < GATHER_LLRS; i++) begin
      o_llr[i] = (o_llr_last && (LLR_COUNT_W'(i) >= out_left_r)) ? '0 :
          buffer_r[i/GROUP_LLRS][i%GROUP_LLRS];
    end
  end

  assign base_count = out_fire ? (o_llr_last ? '0 : count_r - GROUP_W'(OUT_GROUPS)) : count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop || take_job) begin
      count_r <= '0;
    end else begin
      count_r <= base_count + (append ? append_groups : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      out_left_r <= job_e;
    end else if (out_fire) begin
      out_left_r <= o_llr_last ? '0 : out_left_r - LLR_COUNT_W'(GATHER_LLRS);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_t kept;
      kept = buffer_r[g];
      if (out_fire) begin
        kept = (g + OUT_GROUPS < GROUPS) ? buffer_r[g+OUT_GROUPS] : '0;
      end
      if (append && (GROUP_W'(g) >= base_count) && (GROUP_W'(g) < base_count + append_groups)) begin
        kept = in_groups[IN_SLOT_W'(GROUP_W'(g)-base_count)];
      end
      buffer_r[g] <= kept;
    end
  end

  // No header passes in a cycle with any abort, whatever its slot context,
  // because the core takes no job then
  assign o_core_job_valid = (state_r == GATHER_HEADER);
  assign header_fire = o_core_job_valid && i_core_job_ready && !i_abort_valid && !i_clear;
  assign o_core_job = job_r;

  assign o_read_own = issue && read_own;
  assign o_read_own_unit = own_unit_r;
  assign o_read_partner = issue && read_partner;
  assign o_read_partner_unit = partner_unit_r;

  // Assertions
`ifndef SYNTHESIS
  a_packer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= GROUP_W'(GROUPS))
  else $error("rsl_gather_read: packer overflow");

  a_no_bank_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bank_read & i_bank_busy) == '0)
  else $error("rsl_gather_read: read of a bank a stream writes");

  // The sampled reset and drop in the antecedent keep a reset or an abort of
  // one edge, which the disable sees released already, from starting a check
  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
      i_rst_n && !drop && o_llr_valid && !i_llr_ready |=> o_llr_valid && $stable(
      {o_llr, o_llr_last}
  ))
  else $error("rsl_gather_read: LLR beat changed while waiting");

  a_header_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
      i_rst_n && !drop && o_core_job_valid && !header_fire |=> o_core_job_valid && $stable(
      o_core_job
  ))
  else $error("rsl_gather_read: header changed while waiting");

  a_bank_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r == WAIT_LIMIT |-> !blocked)
  else $error("rsl_gather_read: read blocked for more than two cycles");

  a_priority_issues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_priority && ready_to_read |-> issue)
  else $error("rsl_gather_read: no read in a priority cycle");

  a_job_has_llrs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_job |-> job_e != '0)
  else $error("rsl_gather_read: job without LLRs");

  a_units_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_read_own |-> {1'b0, own_unit_r} < (UNIT_W + 1)'(LLR_UNITS)) and
      (o_read_partner |-> {1'b0, partner_unit_r} < (UNIT_W + 1)'(LLR_UNITS)))
  else $error("rsl_gather_read: read beyond the buffer");
`endif

endmodule
