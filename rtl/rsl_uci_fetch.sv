// Payload read of one UCI segment
//
// The read's beats are registered with every bit outside the segment cleared
// and go to the CRC as they are. Beside the CRC, each beat is funnelled with
// the beat before it into a 128-bit word of c, shifted up by 0 to 127 bits, so
// a segment that starts inside a beat, or behind a filler bit, lands at c(0).
module rsl_uci_fetch
  import rsl_pkg::*;
  import rsl_uci_pkg::*;
#(
    parameter int BEAT_W = AXI_DATA_W,
    parameter int WORDS  = UCI_N_MAX / AXI_DATA_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Segment to read, taken with i_start
    input logic                                    i_start,
    input logic [                  AXI_ADDR_W-1:0] i_addr,
    input logic [              UCI_PAY_BEAT_W-1:0] i_beats,
    input logic [              $clog2(BEAT_W)-1:0] i_first,
    input logic [$clog2(WORDS)+$clog2(BEAT_W)-1:0] i_end,
    input logic                                    i_filler,

    // Payload reads through the host
    output logic                  o_pay_req_valid,
    input  logic                  i_pay_req_ready,
    output logic [AXI_ADDR_W-1:0] o_pay_req_addr,
    output logic [           3:0] o_pay_req_beats,
    input  logic                  i_pay_valid,
    output logic                  o_pay_ready,
    input  logic [    BEAT_W-1:0] i_pay_data,
    input  logic                  i_pay_last,
    input  logic                  i_pay_error,

    // Beats for the CRC, and its padding
    output logic                      o_beat_valid,
    output logic                      o_beat_last,
    output logic [        BEAT_W-1:0] o_beat_data,
    output logic [$clog2(BEAT_W)-1:0] o_pad,
    output logic                      o_error,

    // Words of c
    output logic                     o_word_valid,
    output logic [$clog2(WORDS)-1:0] o_word_index,
    output logic [       BEAT_W-1:0] o_word,

    output logic o_busy
);

  localparam int BEAT_LOG2 = $clog2(BEAT_W);
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int END_W = WORD_INDEX_W + BEAT_LOG2;

  // Segment
  logic [     BEAT_LOG2-1:0] first_r;
  logic [         END_W-1:0] end_r;
  logic [       BEAT_LOG2:0] down_r;
  logic                      skip_r;

  // Request and beats
  logic                      req_valid_r;
  logic [    AXI_ADDR_W-1:0] req_addr_r;
  logic [UCI_PAY_BEAT_W-1:0] req_beats_r;
  logic [UCI_PAY_BEAT_W-1:0] beats_left_r;
  logic [  WORD_INDEX_W-1:0] beat_index_r;
  logic                      pay_take;
  logic [        BEAT_W-1:0] beat_mask;
  logic                      beat_valid_r;
  logic                      beat_last_r;
  logic [        BEAT_W-1:0] beat_data_r;

  // Words of c
  logic [        BEAT_W-1:0] previous_r;
  logic [        BEAT_W-1:0] current;
  logic                      flush_r;
  logic                      word_emit;
  logic [  WORD_INDEX_W-1:0] word_count_r;
  logic                      word_valid_r;
  logic [  WORD_INDEX_W-1:0] word_index_r;
  logic [        BEAT_W-1:0] word_r;

  // Segment set-up. Each word of c is cut D bits up in the pair of a beat and
  // the one before it. D is 128 when c starts at the read's first bit, 127
  // behind a filler bit, and the first bit for segment 1, whose beat 0 then
  // yields no word of its own.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      req_addr_r  <= i_addr;
      req_beats_r <= i_beats;
      first_r     <= i_first;
      end_r       <= i_end;
      if (i_filler) down_r <= (BEAT_LOG2 + 1)'(BEAT_W - 1);
      else if (i_first == '0) down_r <= (BEAT_LOG2 + 1)'(BEAT_W);
      else down_r <= (BEAT_LOG2 + 1)'(i_first);
    end
  end

  // Request
  assign o_pay_req_valid = req_valid_r && !i_clear;
  assign o_pay_req_addr  = req_addr_r;
  assign o_pay_req_beats = req_beats_r;
  assign o_pay_ready     = (beats_left_r != '0) && !i_clear;
  assign pay_take        = i_pay_valid && o_pay_ready;
  assign o_error         = pay_take && i_pay_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      req_valid_r  <= 1'b0;
      beats_left_r <= '0;
      beat_valid_r <= 1'b0;
    end else begin
      if (i_start) begin
        req_valid_r <= 1'b1;
      end else if (o_pay_req_valid && i_pay_req_ready) begin
        req_valid_r  <= 1'b0;
        beats_left_r <= req_beats_r;
      end else if (pay_take) begin
        beats_left_r <= beats_left_r - 1'b1;
      end
      beat_valid_r <= pay_take;
    end
  end

  // Bits outside the segment are cleared as the beat is registered
  always_comb begin
    if (beat_index_r < end_r[END_W-1:BEAT_LOG2]) begin
      beat_mask = '1;
    end else if (beat_index_r == end_r[END_W-1:BEAT_LOG2]) begin
      beat_mask = ~({BEAT_W{1'b1}} << end_r[BEAT_LOG2-1:0]);
    end else begin
      beat_mask = '0;
    end
    if (beat_index_r == '0) beat_mask = beat_mask & ({BEAT_W{1'b1}} << first_r);
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      beat_index_r <= '0;
    end else if (pay_take) begin
      beat_index_r <= beat_index_r + 1'b1;
    end
    if (pay_take) begin
      beat_last_r <= (beats_left_r == UCI_PAY_BEAT_W'(1));
      beat_data_r <= i_pay_data & beat_mask;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat_last  = beat_last_r;
  assign o_beat_data  = beat_data_r;
  assign o_pad        = BEAT_LOG2'(~end_r[BEAT_LOG2-1:0] + 1'b1);

  // Funnel into c. A shifted segment spills into one more word after its
  // last beat, which is flushed with zeros from above.
  assign current      = beat_valid_r ? beat_data_r : '0;
  assign word_emit    = (beat_valid_r && !skip_r) || flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      flush_r      <= 1'b0;
      word_valid_r <= 1'b0;
    end else begin
      flush_r      <= beat_valid_r && beat_last_r && (down_r != (BEAT_LOG2 + 1)'(BEAT_W));
      word_valid_r <= word_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      previous_r   <= '0;
      skip_r       <= !i_filler && (i_first != '0);
      word_count_r <= '0;
    end else begin
      if (beat_valid_r) begin
        previous_r <= beat_data_r;
        skip_r     <= 1'b0;
      end
      if (word_emit) word_count_r <= word_count_r + 1'b1;
    end
    word_index_r <= word_count_r;
    word_r       <= BEAT_W'({current, previous_r} >> down_r);
  end

  assign o_word_valid = word_valid_r;
  assign o_word_index = word_index_r;
  assign o_word = word_r;

  assign o_busy = req_valid_r || (beats_left_r != '0) || beat_valid_r || flush_r || word_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic [WORD_INDEX_W:0] words_r;

  always_ff @(posedge i_clk) begin
    if (i_start) words_r <= '0;
    else if (word_emit) words_r <= words_r + 1'b1;
  end

  a_pay_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_pay_req_valid && !i_pay_req_ready |=> o_pay_req_valid && $stable(
      {o_pay_req_addr, o_pay_req_beats}
  ))
  else $error("rsl_uci_fetch: payload request changed while waiting");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> !o_busy)
  else $error("rsl_uci_fetch: read started while the last one runs");

  a_beat_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_pay_valid |-> beats_left_r != '0)
  else $error("rsl_uci_fetch: payload beat with no request outstanding");

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      pay_take |-> i_pay_last == (beats_left_r == UCI_PAY_BEAT_W'(1)))
  else $error("rsl_uci_fetch: payload last flag at the wrong beat");

  a_job_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_pay_req_valid |-> o_pay_req_beats inside {[1 : UCI_PAY_BEATS_MAX]})
  else $error("rsl_uci_fetch: payload request of %0d beats", o_pay_req_beats);

  a_segment_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_pay_req_valid |-> 32'(first_r) < 32'(end_r) &&
      32'(end_r) <= BEAT_W * 32'(req_beats_r) && 32'(end_r) > BEAT_W * (32'(req_beats_r) - 1))
  else
    $error(
        "rsl_uci_fetch: segment bits %0d to %0d outside a read of %0d beats",
        first_r,
        end_r,
        req_beats_r
    );

  a_words_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      word_emit |-> words_r < (WORD_INDEX_W + 1)'(WORDS))
  else $error("rsl_uci_fetch: word of c beyond the register");
`endif

endmodule
