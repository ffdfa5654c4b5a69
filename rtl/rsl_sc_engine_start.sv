// Frame start, aborts and the outcome port of the SC engine.
//
// A decode starts in a free frame context from the oldest full buffer that no
// frame holds, once that buffer's code tables are valid, and we remember which
// frame started first, since it wins every conflict. The buffers are kept in
// the order in which they became full, for any number of buffers. Buffers and
// table entries are released from registers, one cycle after the frame gives
// the buffer back or starts. An abort flushes the frames of its slot context
// and releases nothing, because rate recovery and the constructor free that
// context's buffers and tables themselves. Outcomes leave the older frame first.
module rsl_sc_engine_start
  import rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::MOTHER_BUFFERS;
  import rsl_pkg::dec_job_t, rsl_pkg::dec_outcome_t, rsl_pkg::dec_tag_t;
#(
    localparam int BUFFER_W = $clog2(MOTHER_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Mother-code buffers and code tables
    input  logic     [MOTHER_BUFFERS-1:0] i_mother_full,
    // Only the slot context of each job matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_job_t [MOTHER_BUFFERS-1:0] i_mother_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [MOTHER_BUFFERS-1:0] o_mother_release,
    input  logic     [MOTHER_BUFFERS-1:0] i_tables_valid,
    output logic     [MOTHER_BUFFERS-1:0] o_tables_release,

    // Abort by slot context
    input  logic i_abort_valid,
    input  logic i_abort_slot_ctx,
    output logic o_abort_busy,

    // Frame contexts
    input  logic         [  FRAMES-1:0]               i_busy,
    input  logic         [  FRAMES-1:0]               i_running,
    input  dec_tag_t     [  FRAMES-1:0]               i_tag,
    input  logic         [  FRAMES-1:0]               i_owns_mother,
    input  logic         [  FRAMES-1:0]               i_release,
    input  logic         [  FRAMES-1:0]               i_done,
    input  dec_outcome_t [  FRAMES-1:0]               i_outcome,
    output logic         [  FRAMES-1:0]               o_start,
    output logic                                      o_start_any,
    output logic         [BUFFER_W-1:0]               o_start_buffer,
    output logic         [ FRAME_W-1:0]               o_start_frame,
    output logic         [  FRAMES-1:0][BUFFER_W-1:0] o_buffer,
    output logic         [ FRAME_W-1:0]               o_older,
    output logic         [  FRAMES-1:0]               o_flush,
    output logic         [  FRAMES-1:0]               o_taken,

    // Outcomes
    output logic         o_outcome_valid,
    input  logic         i_outcome_ready,
    output dec_outcome_t o_outcome
);

  // Frame start, oldest full buffer first
  logic [MOTHER_BUFFERS-1:0]               bound_r;
  logic [MOTHER_BUFFERS-1:0]               full_r;
  logic [MOTHER_BUFFERS-1:0]               filled;
  logic [MOTHER_BUFFERS-1:0]               preceded_by_r [MOTHER_BUFFERS];
  logic [MOTHER_BUFFERS-1:0]               preceded_by   [MOTHER_BUFFERS];
  logic [MOTHER_BUFFERS-1:0]               waiting;
  logic [MOTHER_BUFFERS-1:0]               oldest;
  logic [MOTHER_BUFFERS-1:0]               aborting;
  logic [MOTHER_BUFFERS-1:0]               eligible;
  logic                                    start_any;
  logic [      BUFFER_W-1:0]               start_buffer;
  logic [       FRAME_W-1:0]               start_frame;
  logic [       FRAME_W-1:0]               first_frame_r;
  logic [        FRAMES-1:0][BUFFER_W-1:0] buffer_r;
  logic [MOTHER_BUFFERS-1:0]               given_back;
  logic [MOTHER_BUFFERS-1:0]               mother_release_r;
  logic [MOTHER_BUFFERS-1:0]               tables_release_r;

  assign waiting = i_mother_full & ~bound_r;
  assign filled  = i_mother_full & ~full_r;

  // Age order. A buffer that becomes full comes after every buffer already
  // full, and buffers that fill in the same cycle go by index. The order is
  // corrected in the cycle of the fill, so that a start there sees it too.
  always_comb begin
    for (int b = 0; b < MOTHER_BUFFERS; b++) begin
      for (int other = 0; other < MOTHER_BUFFERS; other++) begin
        if (filled[b]) preceded_by[b][other] = (other != b) && (!filled[other] || other < b);
        else if (filled[other]) preceded_by[b][other] = 1'b0;
        else preceded_by[b][other] = preceded_by_r[b][other];
      end
      oldest[b] = waiting[b] && (waiting & preceded_by[b]) == '0;
    end
  end

  // A buffer whose slot context is aborted in this cycle must not start, because
  // rate recovery frees it and the constructor clears its tables in the same cycle.
  // The same rule drops a release of such a buffer.
  always_comb begin
    for (int b = 0; b < MOTHER_BUFFERS; b++) begin
      aborting[b] = i_abort_valid && i_mother_job[b].tag.slot_ctx == i_abort_slot_ctx;
    end
  end

  always_comb begin
    eligible = oldest & i_tables_valid & ~aborting;
    start_any = 1'b0;
    start_buffer = '0;
    for (int b = MOTHER_BUFFERS - 1; b >= 0; b--) begin
      if (eligible[b]) begin
        start_any = 1'b1;
        start_buffer = BUFFER_W'(b);
      end
    end
    start_frame = i_busy[0] ? FRAME_W'(1) : FRAME_W'(0);
    if (&i_busy || i_clear) start_any = 1'b0;
    for (int f = 0; f < FRAMES; f++) o_start[f] = start_any && start_frame == FRAME_W'(f);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r       <= '0;
      full_r        <= '0;
      preceded_by_r <= '{default: '0};
      buffer_r      <= '0;
      first_frame_r <= '0;
    end else begin
      // A released buffer is unbound at once, because the next job may fill
      // it again before its full flag has been seen low
      full_r <= i_mother_full & ~o_mother_release;
      preceded_by_r <= preceded_by;
      for (int b = 0; b < MOTHER_BUFFERS; b++) begin
        if (!i_mother_full[b] || o_mother_release[b] || aborting[b] || i_clear) begin
          bound_r[b] <= 1'b0;
        end
      end
      if (start_any) begin
        bound_r[start_buffer] <= 1'b1;
        buffer_r[start_frame] <= start_buffer;
        first_frame_r <= (|(i_busy & ~(FRAMES'(1) << start_frame))) ? ~start_frame : start_frame;
      end
    end
  end

  // Aborts
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      o_flush[f] = i_clear || (i_abort_valid && i_busy[f] && i_tag[f].slot_ctx == i_abort_slot_ctx);
    end
  end

  // Releases. A release reaches rate recovery one cycle after the frame
  // gives its buffer back. Rate recovery frees the buffers of an aborted slot
  // context in the abort cycle and can take the next job into one from the
  // cycle after, so a release that meets an abort of its buffer's context,
  // or a clear, is dropped here and never frees the new job's buffer.
  always_comb begin
    given_back = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (i_release[f]) given_back[buffer_r[f]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mother_release_r <= '0;
      tables_release_r <= '0;
    end else begin
      mother_release_r <= i_clear ? '0 : given_back & ~aborting;
      tables_release_r <= start_any ? (MOTHER_BUFFERS'(1) << start_buffer) : '0;
    end
  end

  assign o_mother_release = mother_release_r;
  assign o_tables_release = tables_release_r;

  // Outcomes, first-started frame first
  // The pick is held while the port stalls, since the older frame can finish
  // after the younger one is already presented
  logic [FRAME_W-1:0] out_frame;
  logic               out_hold_r;
  logic [FRAME_W-1:0] out_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_hold_r  <= 1'b0;
      out_frame_r <= '0;
    end else begin
      out_hold_r  <= o_outcome_valid && !i_outcome_ready;
      out_frame_r <= out_frame;
    end
  end

  always_comb begin
    if (out_hold_r && i_done[out_frame_r]) out_frame = out_frame_r;
    else out_frame = i_done[first_frame_r] ? first_frame_r : ~first_frame_r;
    o_outcome_valid = |i_done;
    o_outcome = i_outcome[out_frame];
    for (int f = 0; f < FRAMES; f++)
    o_taken[f] = i_outcome_ready && i_done[f] && out_frame == FRAME_W'(f);
  end

  always_comb begin
    o_abort_busy = 1'b0;
    for (int f = 0; f < FRAMES; f++) begin
      if (i_busy[f] && !i_running[f] && !i_done[f]) o_abort_busy = 1'b1;
    end
  end

  assign o_start_any    = start_any;
  assign o_start_buffer = start_buffer;
  assign o_start_frame  = start_frame;
  assign o_buffer       = buffer_r;
  assign o_older        = first_frame_r;

`ifndef SYNTHESIS
  // No start of a job of an aborting slot context, and no outcome of a slot
  // context once its abort has finished, until that context starts again
  logic [1:0] aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      aborted_r <= '0;
    end else begin
      if (start_any) aborted_r[i_mother_job[start_buffer].tag.slot_ctx] <= 1'b0;
      if (i_abort_valid) aborted_r[i_abort_slot_ctx] <= 1'b1;
    end
  end

  a_no_start_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_any |->
                   !(i_abort_valid && i_mother_job[start_buffer].tag.slot_ctx == i_abort_slot_ctx));

  a_no_outcome_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_outcome_valid && !o_abort_busy) |-> !aborted_r[o_outcome.tag.slot_ctx]);

  // Outcome held while stalled
  logic         outcome_stall_r;
  dec_outcome_t outcome_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outcome_stall_r <= 1'b0;
    else outcome_stall_r <= o_outcome_valid && !i_outcome_ready && !i_abort_valid && !i_clear;
    outcome_last_r <= o_outcome;
  end

  a_outcome_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   outcome_stall_r |-> (o_outcome_valid && o_outcome == outcome_last_r));

  // A buffer stays bound only while a frame owns it
  logic [MOTHER_BUFFERS-1:0] owned;

  always_comb begin
    owned = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (i_owns_mother[f]) owned[buffer_r[f]] = 1'b1;
    end
  end

  a_bound_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (bound_r & ~given_back & ~o_mother_release & ~owned) == '0);

  // Exactly one waiting buffer is the oldest
  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting != '0 |-> $onehot(oldest));

  // A mother buffer is released only while it is full
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   (o_mother_release & ~i_mother_full) == '0);

  // Rate recovery and the constructor drop an aborted context's buffers and
  // tables in the abort cycle, since the engine releases none of them
  logic [MOTHER_BUFFERS-1:0] aborted_full_r;
  logic [MOTHER_BUFFERS-1:0] aborted_tables_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_full_r   <= '0;
      aborted_tables_r <= '0;
    end else begin
      aborted_full_r   <= aborting & i_mother_full;
      aborted_tables_r <= aborting & i_tables_valid;
    end
  end

  a_abort_frees_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   (aborted_full_r & i_mother_full) == '0)
  else $error("rsl_sc_engine_start: buffer of an aborted slot context still full");

  a_abort_frees_tables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   (aborted_tables_r & i_tables_valid) == '0)
  else $error("rsl_sc_engine_start: tables of an aborted slot context still valid");
`endif

endmodule
