// Result writer: staging of each candidate's best outcome and record formatting
//
// We keep one staging word per table entry with the open fields, the best ok
// merged so far and, once the candidate is complete, its start time. Commands
// are taken while records wait for the host, because a complete only queues
// its entry and the records without a staging word wait in a short queue of
// their own. Records leave in command order, and every record the host takes
// is reported back so the sequencer can free its entry or end its slot.
module rsl_result_writer
  import rsl_seq_pkg::*;
#(
    parameter int TABLE_ENTRIES = rsl_pkg::TABLE_ENTRIES
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    input  logic       [         TIME_W-1:0] i_time,
    // Staging commands from the sequencer
    input  logic                             i_stage_valid,
    output logic                             o_stage_ready,
    input  stage_cmd_t                       i_stage,
    // UCI completions from the encoder
    input  logic                             i_uci_done_valid,
    output logic                             o_uci_done_ready,
    input  uci_done_t                        i_uci_done,
    // Records to the host
    output logic                             o_rec_valid,
    input  logic                             i_rec_ready,
    output logic       [rsl_pkg::DESC_W-1:0] o_rec,
    // Hand-offs and queue room back to the sequencer
    output logic                             o_handoff_valid,
    output handoff_t                         o_handoff,
    output logic                             o_direct_room
);

  import rsl_pkg::*;

  localparam int INDEX_W = $clog2(TABLE_ENTRIES);
  localparam int COUNT_W = 8;
  localparam int DIRECT_DEPTH = 8;
  localparam int DIRECT_COUNT_W = $clog2(DIRECT_DEPTH + 1);
  localparam int QUEUE_DEPTH = TABLE_ENTRIES + DIRECT_DEPTH;

  // Admission records stop four short of full, so a slot_done still finds
  // room behind the one command that may already sit in the channel.
  localparam int DIRECT_ROOM_LIMIT = DIRECT_DEPTH - 4;
  localparam int UCI_LIMIT = DIRECT_DEPTH - SLOT_CONTEXTS;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [SLOT_W-1:0]       slot;
    logic [RING_INDEX_W-1:0] ring_index;
    logic                    ok;
    logic [RNTI_W-1:0]       rnti;
    logic [A_W-1:0]          a;
    logic [PM_W-1:0]         metric;
    logic [LIST_FIELD_W-1:0] list_size;
    logic                    size_index;
    logic [RNTI_SLOT_W-1:0]  rnti_slot;
    logic [A_MAX-1:0]        payload;
    logic                    started;
    logic [TIME_W-1:0]       start_time;
    logic                    history;
  } stage_word_t;

  // Record order: a table entry, or the head of the direct queue
  typedef struct packed {
    logic               direct;
    logic [INDEX_W-1:0] entry;
    logic               slot_ctx;
    logic               fast_nodes;
    logic               adaptive_list;
    logic               late_unless_ok;
  } token_t;

  // Records without a staging word: error, late at admission, slot_done, uci_done
  typedef struct packed {
    rec_kind_e               kind;
    status_e                 status;
    logic                    counted;
    logic                    slot_ctx;
    logic                    fast_nodes;
    logic                    adaptive_list;
    logic [TAG_W-1:0]        tag;
    logic [SLOT_W-1:0]       slot;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [RNTI_W-1:0]       rnti;
    logic [A_W-1:0]          a;
    logic [CYCLES_W-1:0]     cycles;
  } direct_t;

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_MERGE,
    WRITER_COMPLETE,
    WRITER_UCI
  } writer_state_e;

  typedef struct packed {
    logic [COUNT_W-1:0] ok;
    logic [COUNT_W-1:0] nodci;
    logic [COUNT_W-1:0] late;
    logic [COUNT_W-1:0] error;
  } slot_counts_t;

  logic                               clear_r;
  writer_state_e                      state_r;
  writer_state_e                      state_nxt;
  /* verilator lint_off UNUSEDSIGNAL */
  stage_cmd_t                         command_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               uci_turn_r;
  logic                               uci_turn_nxt;
  uci_done_t                          uci_done_r;
  logic          [        TIME_W-1:0] uci_time_r;
  logic          [        TIME_W-1:0] time_r;

  logic                               wr_en;
  logic          [       INDEX_W-1:0] wr_addr;
  stage_word_t                        wr_data;
  logic                               rd_en;
  logic          [       INDEX_W-1:0] rd_addr;
  stage_word_t                        rd_data;

  logic                               intake_free;
  logic                               stage_room;
  logic                               uci_room;
  logic                               stage_take;
  logic                               uci_take;
  logic                               store_take;

  // Queues
  logic                               token_push;
  token_t                             token_in;
  logic                               token_in_ready;
  logic                               token_valid;
  token_t                             token_head;
  logic                               direct_push;
  direct_t                            direct_in;
  logic                               direct_in_ready;
  logic                               direct_valid;
  direct_t                            direct_head;
  logic                               direct_pop;
  logic          [DIRECT_COUNT_W-1:0] direct_count_r;
  logic          [DIRECT_COUNT_W-1:0] direct_count_nxt;
  logic                               direct_room_r;

  // Emission: read the store, then format
  logic                               emit_read;
  logic                               format_valid_r;
  token_t                             format_token_r;
  logic                               record_room;
  logic                               rec_valid_r;
  logic                               rec_valid_nxt;
  logic          [        DESC_W-1:0] rec_r;
  logic          [        DESC_W-1:0] rec_nxt;
  handoff_t                           rec_handoff_r;
  handoff_t                           rec_handoff_nxt;
  slot_counts_t  [ SLOT_CONTEXTS-1:0] counts_r;
  slot_counts_t  [ SLOT_CONTEXTS-1:0] counts_nxt;
  logic                               handoff_valid_r;
  handoff_t                           handoff_r;

  // The history fields of a pbch record (bits 151:144) are payload bits 39:32.
  // A pbch payload has 32 bits, so the staging word keeps the fields there
  // and grows by the history flag only, to 256 bits and four macro columns.
  localparam int HIST_BYTE_LSB = PBCH_A;
  localparam int HIST_BYTE_W = 8;

  function automatic logic [HIST_BYTE_W-1:0] hist_byte(input logic [HIST_ENTRY_W-1:0] keep_entry,
                                                       input hist_report_t report);
    logic [HIST_BYTE_W-1:0] value;
    value = '0;
    value[HIST_ENTRY_W-1:0] = keep_entry;
    value[HIST_ENTRY_W] = report.kept;
    value[HIST_BYTE_W-1-:HIST_ENTRIES] = report.combined_mask;
    return value;
  endfunction

  // Payload bits at and above A are cleared
  function automatic logic [A_MAX-1:0] payload_mask(input logic [A_W-1:0] a);
    logic [A_MAX-1:0] mask;
    for (int k = 0; k < A_MAX; k++) begin
      mask[k] = (k < int'(a));
    end
    return mask;
  endfunction

  // Slot counts stop at 255 instead of wrapping
  function automatic slot_counts_t count_status(input slot_counts_t counts, input status_e status);
    slot_counts_t result;
    result = counts;
    case (status)
      STATUS_OK: if (counts.ok != '1) result.ok = counts.ok + 1'b1;
      STATUS_NODCI: if (counts.nodci != '1) result.nodci = counts.nodci + 1'b1;
      STATUS_LATE: if (counts.late != '1) result.late = counts.late + 1'b1;
      default: if (counts.error != '1) result.error = counts.error + 1'b1;
    endcase
    return result;
  endfunction

  // Staging store
  rsl_ram_1r1w #(
      .WIDTH($bits(stage_word_t)),
      .DEPTH(TABLE_ENTRIES)
  ) u_stage_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // Command intake
  //
  // Both readies come from registers only. The turn register offers the
  // intake to one channel at a time, and the room check is the same for every
  // staging op, so neither ready needs the other side's valid or op.
  assign intake_free = (state_r == WRITER_IDLE) && !clear_r;
  assign stage_room = direct_count_r < DIRECT_COUNT_W'(DIRECT_DEPTH);
  assign uci_room = direct_count_r < DIRECT_COUNT_W'(UCI_LIMIT);

  assign o_stage_ready = intake_free && !uci_turn_r && stage_room;
  assign o_uci_done_ready = intake_free && uci_turn_r && uci_room;
  assign stage_take = i_stage_valid && o_stage_ready;
  assign uci_take = i_uci_done_valid && o_uci_done_ready;

  // The turn rests with the staging channel and moves to a waiting completion
  // once no command waits or one has just been taken. It comes back when the
  // completion is taken or gone, and also when a command waits and the
  // completion has no room, so a slot_done is not held behind it.
  always_comb begin
    if (uci_turn_r) begin
      uci_turn_nxt = i_uci_done_valid && !uci_take && !(i_stage_valid && !uci_room);
    end else begin
      uci_turn_nxt = i_uci_done_valid && (stage_take || !i_stage_valid);
    end
  end

  assign store_take = stage_take && ((i_stage.op == STAGE_MERGE) || (i_stage.op == STAGE_COMPLETE));

  // A record is formatted only into an empty output register. Refilling it in
  // the cycle the host takes it would put the host's ring check and our store
  // read on one path, and the host needs two cycles a record anyway.
  assign record_room = !rec_valid_r;

  // The store read port serves merges and completes first, emission the other cycles
  assign emit_read = token_valid && !format_valid_r && record_room && !store_take && !clear_r;
  assign rd_en = store_take || (emit_read && !token_head.direct);
  assign rd_addr = store_take ? INDEX_W'(i_stage.entry) : token_head.entry;

  // Store writes: open directly, merge and complete one cycle after their read
  always_comb begin
    stage_word_t merged;
    logic better;
    wr_en   = 1'b0;
    wr_addr = INDEX_W'(i_stage.entry);
    wr_data = '0;
    merged  = rd_data;
    better  = 1'b0;

    if (stage_take && (i_stage.op == STAGE_OPEN)) begin
      wr_en = 1'b1;
      wr_data.tag = i_stage.tag;
      wr_data.slot = i_stage.slot;
      wr_data.ring_index = i_stage.ring_index;
      wr_data.rnti = i_stage.rnti;
      wr_data.a = i_stage.a;
    end

    if (state_r == WRITER_MERGE) begin
      if (!rd_data.ok) begin
        better = 1'b1;
      end else if (command_r.metric != rd_data.metric) begin
        better = command_r.metric < rd_data.metric;
      end else if (command_r.size_index != rd_data.size_index) begin
        better = command_r.size_index < rd_data.size_index;
      end else begin
        better = command_r.rnti_slot < rd_data.rnti_slot;
      end
      merged.ok = 1'b1;
      merged.rnti = command_r.rnti;
      merged.a = command_r.a;
      merged.metric = command_r.metric;
      merged.list_size = command_r.list_size;
      merged.size_index = command_r.size_index;
      merged.rnti_slot = command_r.rnti_slot;
      merged.payload = command_r.payload;
      wr_en = better && (command_r.status == STATUS_OK);
      wr_addr = INDEX_W'(command_r.entry);
      wr_data = merged;
    end

    if (state_r == WRITER_COMPLETE) begin
      wr_en = 1'b1;
      wr_addr = INDEX_W'(command_r.entry);
      wr_data = rd_data;
      wr_data.started = command_r.started;
      wr_data.start_time = command_r.start_time;
      if (command_r.hist.history) begin
        wr_data.history = 1'b1;
        wr_data.payload[HIST_BYTE_LSB+:HIST_BYTE_W] =
            hist_byte(command_r.hist.keep_entry, command_r.hist.report);
      end
    end
  end

  // Queue pushes: direct records at intake, completes and UCI completions a cycle later.
  // A complete's token waits for its write-back, so the emission read finds the start time.
  always_comb begin
    state_nxt   = state_r;
    token_push  = 1'b0;
    token_in    = '0;
    direct_push = 1'b0;
    direct_in   = '0;

    if (stage_take) begin
      direct_in.status = i_stage.status;
      direct_in.counted = i_stage.counted;
      direct_in.slot_ctx = i_stage.slot_ctx;
      direct_in.fast_nodes = i_stage.fast_nodes;
      direct_in.adaptive_list = i_stage.adaptive_list;
      direct_in.tag = i_stage.tag;
      direct_in.slot = i_stage.slot;
      direct_in.ring_index = i_stage.ring_index;
      direct_in.rnti = i_stage.rnti;
      direct_in.a = i_stage.a;
      token_in.slot_ctx = i_stage.slot_ctx;
      case (i_stage.op)
        STAGE_MERGE: state_nxt = WRITER_MERGE;
        STAGE_COMPLETE: state_nxt = WRITER_COMPLETE;
        STAGE_RECORD: begin
          token_push = 1'b1;
          token_in.direct = 1'b1;
          direct_push = 1'b1;
          direct_in.kind = REC_RESULT;
        end
        STAGE_SLOT_DONE: begin
          token_push = 1'b1;
          token_in.direct = 1'b1;
          direct_push = 1'b1;
          direct_in.kind = REC_SLOT_DONE;
          direct_in.status = STATUS_OK;
        end
        STAGE_UCI_ERROR: begin
          token_push = 1'b1;
          token_in.direct = 1'b1;
          direct_push = 1'b1;
          direct_in.kind = REC_UCI_DONE;
          direct_in.status = STATUS_ERROR;
          direct_in.counted = 1'b0;
        end
        default: ;
      endcase
    end

    if (uci_take) begin
      state_nxt = WRITER_UCI;
    end

    if (state_r == WRITER_MERGE) begin
      state_nxt = WRITER_IDLE;
    end

    if (state_r == WRITER_COMPLETE) begin
      state_nxt = WRITER_IDLE;
      token_push = 1'b1;
      token_in.entry = INDEX_W'(command_r.entry);
      token_in.slot_ctx = command_r.slot_ctx;
      token_in.fast_nodes = command_r.fast_nodes;
      token_in.adaptive_list = command_r.adaptive_list;
      token_in.late_unless_ok = (command_r.rule == RULE_LATE_UNLESS_OK);
    end

    // Cycles from the time taken with the completion, off the input path
    if (state_r == WRITER_UCI) begin
      state_nxt = WRITER_IDLE;
      token_push = 1'b1;
      token_in.direct = 1'b1;
      direct_push = 1'b1;
      direct_in.kind = REC_UCI_DONE;
      direct_in.status = uci_done_r.status;
      direct_in.tag = uci_done_r.tag;
      direct_in.ring_index = uci_done_r.ring_index;
      direct_in.cycles = elapsed_cycles(uci_time_r, uci_done_r.admit_time);
    end
  end

  rsl_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_token_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear_r),
      .i_in_valid (token_push),
      .o_in_ready (token_in_ready),
      .i_in_data  (token_in),
      .o_out_valid(token_valid),
      .i_out_ready(emit_read),
      .o_out_data (token_head)
  );

  rsl_fifo #(
      .WIDTH($bits(direct_t)),
      .DEPTH(DIRECT_DEPTH)
  ) u_direct_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear_r),
      .i_in_valid (direct_push),
      .o_in_ready (direct_in_ready),
      .i_in_data  (direct_in),
      .o_out_valid(direct_valid),
      .i_out_ready(direct_pop),
      .o_out_data (direct_head)
  );

  assign direct_pop = format_valid_r && format_token_r.direct;

  always_comb begin
    direct_count_nxt = direct_count_r;
    if (direct_push && !direct_pop) direct_count_nxt = direct_count_r + 1'b1;
    if (!direct_push && direct_pop) direct_count_nxt = direct_count_r - 1'b1;
  end

  // Record formatting, one cycle after the store read
  always_comb begin
    result_rec_t result;
    slot_done_rec_t slot_done;
    uci_done_rec_t uci_done;
    status_e status;
    rec_valid_nxt = rec_valid_r && !i_rec_ready;
    rec_nxt = rec_r;
    rec_handoff_nxt = rec_handoff_r;
    counts_nxt = counts_r;
    result = '0;
    slot_done = '0;
    uci_done = '0;
    status = STATUS_OK;

    if (format_valid_r && !format_token_r.direct) begin
      if (rd_data.ok) begin
        status = STATUS_OK;
      end else if (!format_token_r.late_unless_ok) begin
        status = STATUS_NODCI;
      end else begin
        status = STATUS_LATE;
      end
      result.kind = REC_RESULT;
      result.status = status;
      result.tag = rd_data.tag;
      result.slot = rd_data.slot;
      result.ring_index = rd_data.ring_index;
      result.rnti = rd_data.rnti;
      result.a = rd_data.a;
      result.metric = rd_data.ok ? rd_data.metric : '0;
      result.fast_nodes = format_token_r.fast_nodes;
      result.adaptive_list = format_token_r.adaptive_list;
      result.list_size = rd_data.ok ? rd_data.list_size : LIST_FIELD_W'(LIST_SIZE);
      result.cycles = rd_data.started ? elapsed_cycles(time_r, rd_data.start_time) : '0;
      result.payload = rd_data.ok ? PAYLOAD_FIELD_W'(rd_data.payload & payload_mask(rd_data.a)) :
          '0;
      if (rd_data.history && (status != STATUS_LATE)) begin
        result.payload[HIST_BYTE_LSB+:HIST_BYTE_W] = rd_data.payload[HIST_BYTE_LSB+:HIST_BYTE_W];
      end
      rec_valid_nxt = 1'b1;
      rec_nxt = DESC_W'(result);
      rec_handoff_nxt = '0;
      rec_handoff_nxt.frees_entry = 1'b1;
      rec_handoff_nxt.entry = ENTRY_W'(format_token_r.entry);
      rec_handoff_nxt.slot_ctx = format_token_r.slot_ctx;
      counts_nxt[format_token_r.slot_ctx] = count_status(counts_r[format_token_r.slot_ctx], status);
    end

    if (format_valid_r && format_token_r.direct) begin
      rec_valid_nxt = 1'b1;
      rec_handoff_nxt = '0;
      rec_handoff_nxt.slot_ctx = direct_head.slot_ctx;
      case (direct_head.kind)
        REC_SLOT_DONE: begin
          slot_done.kind = REC_SLOT_DONE;
          slot_done.status = STATUS_OK;
          slot_done.tag = direct_head.tag;
          slot_done.slot = direct_head.slot;
          slot_done.ring_index = direct_head.ring_index;
          slot_done.fast_nodes = direct_head.fast_nodes;
          slot_done.adaptive_list = direct_head.adaptive_list;
          slot_done.ok_count = counts_r[direct_head.slot_ctx].ok;
          slot_done.nodci_count = counts_r[direct_head.slot_ctx].nodci;
          slot_done.late_count = counts_r[direct_head.slot_ctx].late;
          slot_done.error_count = counts_r[direct_head.slot_ctx].error;
          rec_nxt = DESC_W'(slot_done);
          rec_handoff_nxt.ends_slot = 1'b1;
          counts_nxt[direct_head.slot_ctx] = '0;
        end
        REC_UCI_DONE: begin
          uci_done.kind = REC_UCI_DONE;
          uci_done.status = direct_head.status;
          uci_done.tag = direct_head.tag;
          uci_done.ring_index = direct_head.ring_index;
          uci_done.cycles = direct_head.cycles;
          rec_nxt = DESC_W'(uci_done);
        end
        default: begin
          result.kind = REC_RESULT;
          result.status = direct_head.status;
          result.tag = direct_head.tag;
          result.slot = direct_head.slot;
          result.ring_index = direct_head.ring_index;
          result.rnti = direct_head.rnti;
          result.a = direct_head.a;
          result.fast_nodes = direct_head.fast_nodes;
          result.adaptive_list = direct_head.adaptive_list;
          result.list_size = LIST_FIELD_W'(LIST_SIZE);
          rec_nxt = DESC_W'(result);
          if (direct_head.counted) begin
            counts_nxt[direct_head.slot_ctx] =
                count_status(counts_r[direct_head.slot_ctx], direct_head.status);
          end
        end
      endcase
    end
  end

  // Soft reset, one cycle after the host like every other unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      state_r         <= WRITER_IDLE;
      uci_turn_r      <= 1'b0;
      direct_count_r  <= '0;
      direct_room_r   <= 1'b0;
      format_valid_r  <= 1'b0;
      rec_valid_r     <= 1'b0;
      counts_r        <= '0;
      handoff_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      uci_turn_r <= uci_turn_nxt;
      direct_count_r <= direct_count_nxt;
      direct_room_r <= direct_count_nxt < DIRECT_COUNT_W'(DIRECT_ROOM_LIMIT);
      format_valid_r <= emit_read;
      rec_valid_r <= rec_valid_nxt;
      counts_r <= counts_nxt;
      handoff_valid_r <= rec_valid_r && i_rec_ready &&
          (rec_handoff_r.frees_entry || rec_handoff_r.ends_slot);
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r         <= rec_nxt;
    time_r        <= i_time;
    rec_handoff_r <= rec_handoff_nxt;
    handoff_r     <= rec_handoff_r;
    if (emit_read) format_token_r <= token_head;
    if (uci_take) begin
      uci_done_r <= i_uci_done;
      uci_time_r <= i_time;
    end
    if (stage_take) command_r <= i_stage;
  end

  assign o_rec_valid = rec_valid_r && !clear_r;
  assign o_rec = rec_r;
  assign o_handoff_valid = handoff_valid_r && !clear_r;
  assign o_handoff = handoff_r;
  assign o_direct_room = direct_room_r && !clear_r;

  // Assertions
`ifndef SYNTHESIS
  // A reset of one edge is seen released by the disable, so this check
  // starts only in a cycle sampled out of reset
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      (i_rst_n && o_rec_valid && !i_rec_ready) |=> (o_rec_valid && $stable(
      o_rec
  )))
  else $error("rsl_result_writer: record changed while waiting");

  a_format_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      format_valid_r |-> !rec_valid_r)
  else $error("rsl_result_writer: record formatted over a waiting one");

  // The queues refuse a push under the clear, which drops it anyway. The
  // sampled clear keeps a clear of one edge, which the disable sees released
  // already, out of these checks.
  a_token_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      !clear_r && token_push |-> token_in_ready)
  else $error("rsl_result_writer: record queue overflow");

  a_direct_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r)
      !clear_r && direct_push |-> direct_in_ready)
  else $error("rsl_result_writer: direct record queue overflow");

  a_direct_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r) direct_pop |-> direct_valid)
  else $error("rsl_result_writer: direct record missing at its turn");

  a_known_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_r) i_stage_valid |-> !$isunknown(
      i_stage.op
  ))
  else $error("rsl_result_writer: unknown staging command");
`endif

endmodule
