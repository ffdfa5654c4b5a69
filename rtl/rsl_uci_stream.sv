// Uplink stream of the UCI back end
//
// The reader fetches the words of each written buffer half in job order into
// a three-word queue, running ahead into the next half as soon as it is
// written, so a packet whose half is ready follows the one before with no
// gap. The loader cuts the head word into bytes and fills the output
// register whenever it is empty or being taken. A two-segment packet is
// segment 0's half and then segment 1's half, and where the join falls
// inside a byte, every byte of segment 1 is shifted up by the join's offset
// with its top bits carried into the next beat. Under a stop we finish only
// the packet whose first beat is out, and the back end flushes the rest once
// it has ended.
module rsl_uci_stream
  import rsl_pkg::*;
  import rsl_uci_pkg::*;
#(
    parameter int ADDR_W = $clog2(UCI_BUFFER_WORDS),
    parameter int BEAT_W = UCI_E_W - $clog2(UPLINK_DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,
    input logic i_flush,

    // Written halves, with the index of their last coded bit (E - 1) and tag,
    // and the halves whose job is written in full
    input  logic [1:0]                            i_ready,
    input  logic [1:0]                            i_complete,
    input  logic [1:0][              UCI_E_W-1:0] i_half_last,
    input  logic [1:0][                TAG_W-1:0] i_half_tag,
    // Loader's last beat in each half, and the packet's bits in that beat
    input  logic [1:0][               BEAT_W-1:0] i_half_end,
    input  logic [1:0][                      3:0] i_half_end_bits,
    // Segment 0 of a two-segment job, ending inside a byte, and the join's
    // offset in a byte, held in both halves of the job
    input  logic [1:0]                            i_half_joined,
    input  logic [1:0]                            i_half_mix,
    input  logic [1:0][$clog2(UPLINK_DATA_W)-1:0] i_half_shift,
    output logic                                  o_read_done,
    output logic                                  o_read_half,
    output logic                                  o_packet_start,
    output logic                                  o_start_half,
    output logic                                  o_segment_done,
    output logic                                  o_packet_done,
    output logic                                  o_packet_half,

    // Buffer read port
    output logic                        o_rd_en,
    output logic [          ADDR_W-1:0] o_rd_addr,
    input  logic [UCI_BUFFER_WIDTH-1:0] i_rd_data,

    // Uplink
    output logic                     o_uplink_tvalid,
    input  logic                     i_uplink_tready,
    output logic [UPLINK_DATA_W-1:0] o_uplink_tdata,
    output logic [UPLINK_USER_W-1:0] o_uplink_tuser,
    output logic                     o_uplink_tlast,
    output logic                     o_uplink_busy
);

  localparam int WORD_W = UCI_BUFFER_WIDTH;
  localparam int WORD_LOG2 = $clog2(WORD_W);
  localparam int BYTE_LOG2 = $clog2(UPLINK_DATA_W);
  localparam int BYTES = WORD_W / UPLINK_DATA_W;
  localparam int HALF_WORD_W = $clog2(UCI_BUFFER_HALF_WORDS);
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  // Reader
  logic                               rd_half_r;
  logic         [    HALF_WORD_W-1:0] rd_word_r;
  logic                               rd_pending_r;
  logic         [    HALF_WORD_W-1:0] rd_last_word;
  logic                               rd_allowed;
  logic                               read;

  // Word queue, head at entry 0
  logic         [         WORD_W-1:0] queue_r         [QUEUE_DEPTH];
  logic         [         WORD_W-1:0] queue_nxt       [QUEUE_DEPTH];
  logic         [        QUEUE_W-1:0] queue_count_r;
  logic         [        QUEUE_W-1:0] queue_count_nxt;
  logic         [        QUEUE_W-1:0] queue_kept;
  logic         [          QUEUE_W:0] queue_used;

  // Loader and output register
  logic                               ld_half_r;
  logic         [         BEAT_W-1:0] ld_beat_r;
  logic                               ld_active_r;
  logic         [         BEAT_W-1:0] ld_last_beat;
  logic         [                1:0] ld_last_match;
  logic         [                1:0] ld_end_match;
  logic                               ld_beat_last;
  logic                               ld_end;
  logic                               ld_packet_end;
  logic                               ld_tail_r;
  logic                               ld_mix;
  logic                               ld_word_ok;
  logic                               load;
  logic                               pop;
  logic                               take;
  logic                               take_half_r;
  logic                               in_packet_r;
  logic                               tvalid_r;
  logic         [  UPLINK_DATA_W-1:0] tdata_r;
  uplink_user_t                       tuser_r;
  logic                               tlast_r;
  logic                               tsegment_end_r;

  // Join of two segments
  logic         [  UPLINK_DATA_W-1:0] head_byte;
  logic         [  UPLINK_DATA_W-1:0] join_source;
  logic         [      BYTE_LOG2-1:0] join_shift;
  logic         [2*UPLINK_DATA_W-2:0] join_shifted;
  logic         [  UPLINK_DATA_W-2:0] carry_r;

  // Reader: one word a cycle while the queue has room for it
  assign queue_used = (QUEUE_W + 1)'(queue_count_r) + (QUEUE_W + 1)'(rd_pending_r);
  assign rd_last_word = HALF_WORD_W'(i_half_last[rd_half_r] >> WORD_LOG2);
  assign rd_allowed = !i_stop ||
      (ld_active_r && ((rd_half_r == ld_half_r) || i_half_joined[ld_half_r]));
  assign read = i_ready[rd_half_r] && rd_allowed && (queue_used < (QUEUE_W + 1)'(QUEUE_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_half_r    <= 1'b0;
      rd_word_r    <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= read;
      if (read) begin
        if (rd_word_r == rd_last_word) begin
          rd_word_r <= '0;
          rd_half_r <= !rd_half_r;
        end else begin
          rd_word_r <= rd_word_r + 1'b1;
        end
      end
    end
  end

  assign o_rd_en = read;
  assign o_rd_addr = {rd_half_r, rd_word_r};
  assign o_read_done = read && (rd_word_r == rd_last_word);
  assign o_read_half = rd_half_r;

  // Loader. The half's words end on its last byte, and its share of the
  // packet on its end beat. Segment 1's share can reach one beat past its
  // words, a tail beat with only carried bits. The join of the two segments
  // inside a byte takes segment 1's first byte from the second queue entry.
  // Both halves are compared and the loader's half picks one, which keeps
  // the select off the compare's path.
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      ld_last_match[half] = (ld_beat_r == BEAT_W'(i_half_last[half] >> BYTE_LOG2));
      ld_end_match[half]  = (ld_beat_r == i_half_end[half]);
    end
  end

  assign ld_last_beat = BEAT_W'(i_half_last[ld_half_r] >> BYTE_LOG2);
  assign ld_beat_last = ld_last_match[ld_half_r];
  assign ld_end = ld_end_match[ld_half_r];
  assign ld_packet_end = ld_end && !i_half_joined[ld_half_r];
  assign ld_mix = ld_end && i_half_mix[ld_half_r];
  assign ld_word_ok = ld_tail_r ||
      ((queue_count_r != '0) && (!ld_mix || (queue_count_r >= QUEUE_W'(2))));
  assign load = (!tvalid_r || i_uplink_tready) && ld_word_ok && (!i_stop || ld_active_r) &&
      (ld_active_r || i_complete[ld_half_r]);
  assign pop = load && !ld_tail_r &&
      (ld_beat_last || (ld_beat_r[BYTE_LOG2-1:0] == BYTE_LOG2'(BYTES - 1)));
  assign take = tvalid_r && i_uplink_tready;

  // Beat data. Segment 1's bytes move up by the join's offset, and segment
  // 0's last, partial byte is ORed under segment 1's first one.
  assign head_byte = queue_r[0][int'(ld_beat_r[BYTE_LOG2-1:0])*UPLINK_DATA_W+:UPLINK_DATA_W];

  always_comb begin
    join_source = ld_tail_r ? '0 : head_byte;
    join_shift  = i_half_shift[ld_half_r];
    if (ld_mix) begin
      join_source = queue_r[1][UPLINK_DATA_W-1:0];
    end else if (i_half_joined[ld_half_r]) begin
      join_shift = '0;
    end
    join_shifted = (2 * UPLINK_DATA_W - 1)'(join_source) << join_shift;
  end

  // Queue: shift on a pop, append the word read in the cycle before. Both
  // outcomes are formed ahead of the pop, which comes late in the cycle.
  always_comb begin
    logic [WORD_W-1:0] kept_word;
    logic [WORD_W-1:0] shifted_word;
    queue_kept = queue_count_r - QUEUE_W'(pop);
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      kept_word = queue_r[entry];
      if (rd_pending_r && QUEUE_W'(entry) == queue_count_r) kept_word = i_rd_data;
      shifted_word = queue_r[entry];
      if (entry + 1 < QUEUE_DEPTH) shifted_word = queue_r[entry+1];
      if (rd_pending_r && QUEUE_W'(entry + 1) == queue_count_r) shifted_word = i_rd_data;
      queue_nxt[entry] = pop ? shifted_word : kept_word;
    end
    queue_count_nxt = queue_kept + QUEUE_W'(rd_pending_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // Output register and packet state. The end of segment 0's half moves
  // the loader on to segment 1's half within the packet, past the byte
  // that the join has already used.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ld_half_r   <= 1'b0;
      ld_beat_r   <= '0;
      ld_active_r <= 1'b0;
      take_half_r <= 1'b0;
      in_packet_r <= 1'b0;
      tvalid_r    <= 1'b0;
      carry_r     <= '0;
      ld_tail_r   <= 1'b0;
    end else begin
      if (load) begin
        tvalid_r  <= 1'b1;
        ld_tail_r <= ld_beat_last && !ld_end;
        carry_r   <= ld_packet_end ? '0 : join_shifted[2*UPLINK_DATA_W-2:UPLINK_DATA_W];
        if (ld_packet_end) begin
          ld_beat_r   <= '0;
          ld_half_r   <= !ld_half_r;
          ld_active_r <= 1'b0;
        end else if (ld_end) begin
          ld_beat_r   <= BEAT_W'(ld_mix);
          ld_half_r   <= !ld_half_r;
          ld_active_r <= 1'b1;
        end else begin
          ld_beat_r   <= ld_beat_r + 1'b1;
          ld_active_r <= 1'b1;
        end
      end else if (i_uplink_tready) begin
        tvalid_r <= 1'b0;
      end
      if (take && (tlast_r || tsegment_end_r)) take_half_r <= !take_half_r;
      if (take && tlast_r) in_packet_r <= 1'b0;
      if (load && !ld_active_r) in_packet_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      tdata_r <= join_shifted[UPLINK_DATA_W-1:0] | UPLINK_DATA_W'(carry_r) |
          (ld_mix ? head_byte : '0);
      tuser_r.valid_bits <= ld_packet_end ? i_half_end_bits[ld_half_r] : 4'(UPLINK_DATA_W);
      tuser_r.tag <= i_half_tag[ld_half_r];
    end
  end

  // TLAST is a control output, so it leaves reset known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlast_r        <= 1'b0;
      tsegment_end_r <= 1'b0;
    end else if (load) begin
      tlast_r        <= ld_packet_end;
      tsegment_end_r <= ld_end && i_half_joined[ld_half_r];
    end
  end

  assign o_packet_start  = load && !ld_active_r;
  assign o_start_half    = ld_half_r;
  assign o_segment_done  = take && tsegment_end_r;
  assign o_packet_done   = take && tlast_r;
  assign o_packet_half   = take_half_r;
  assign o_uplink_tvalid = tvalid_r;
  assign o_uplink_tdata  = tdata_r;
  assign o_uplink_tuser  = tuser_r;
  assign o_uplink_tlast  = tlast_r;
  assign o_uplink_busy   = in_packet_r;

  // Assertions
`ifndef SYNTHESIS
  // A reset of one edge is seen released by the disable, so these checks
  // start only in a cycle sampled out of reset
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_uplink_tvalid && !i_uplink_tready |=> o_uplink_tvalid)
  else $error("rsl_uci_stream: TVALID dropped before TREADY");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_uplink_tvalid && !i_uplink_tready |=> $stable(
      {o_uplink_tdata, o_uplink_tuser, o_uplink_tlast}
  ))
  else $error("rsl_uci_stream: beat changed while stalled");

  a_busy_with_tvalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_uplink_tvalid |-> o_uplink_busy)
  else $error("rsl_uci_stream: beat presented outside a packet");

  a_read_from_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |-> i_ready[rd_half_r])
  else $error("rsl_uci_stream: read from a half that is not written");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_used <= (QUEUE_W + 1)'(QUEUE_DEPTH))
  else $error("rsl_uci_stream: word queue overrun");

  // Half and word of every queue entry, to check what the loader takes
  logic [HALF_WORD_W:0] queue_word_r   [QUEUE_DEPTH];
  logic [HALF_WORD_W:0] pending_word_r;
  logic [HALF_WORD_W:0] expected_word;

  always_ff @(posedge i_clk) begin
    logic [QUEUE_W-1:0] kept;
    pending_word_r <= {rd_half_r, rd_word_r};
    kept = queue_count_r - QUEUE_W'(pop);
    if (pop) begin
      for (int entry = 0; entry + 1 < QUEUE_DEPTH; entry++) begin
        queue_word_r[entry] <= queue_word_r[entry+1];
      end
    end
    if (rd_pending_r) queue_word_r[kept] <= pending_word_r;
  end

  assign expected_word = {ld_half_r, HALF_WORD_W'(ld_beat_r >> (WORD_LOG2 - BYTE_LOG2))};

  a_load_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      load && !ld_tail_r |-> queue_word_r[0] == expected_word)
  else
    $error(
        "rsl_uci_stream: beat %0d of half %0d from word %0h", ld_beat_r, ld_half_r, queue_word_r[0]
    );

  a_join_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      load && ld_mix |-> ld_beat_last && (queue_word_r[1] == {!ld_half_r, HALF_WORD_W'(0)}))
  else $error("rsl_uci_stream: join of half %0d with word %0h", ld_half_r, queue_word_r[1]);

  a_tail_after_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      load && ld_tail_r |-> ld_packet_end && (ld_beat_r == ld_last_beat + 1'b1))
  else $error("rsl_uci_stream: beat %0d past the words of half %0d", ld_beat_r, ld_half_r);

  a_joined_ends_on_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      load && ld_end && i_half_joined[ld_half_r] |-> ld_beat_last && ld_active_r)
  else $error("rsl_uci_stream: segment 0 ends on beat %0d before its last byte", ld_beat_r);

  a_carry_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_packet_start |-> carry_r == '0)
  else $error("rsl_uci_stream: packet starts with carried bits");

  a_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !o_uplink_tvalid)
  else $error("rsl_uci_stream: flush with a beat out");
`endif

endmodule
