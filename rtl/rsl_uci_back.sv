// Back end of the UCI encoder
//
// A code from the front end is copied into the walker, which writes its
// selected and interleaved bits into one half of a two-half buffer, while the
// stream sends the other half on the uplink. A two-segment job walks each
// segment into its own half, and the stream sends both halves as one packet.
// Completions wait in job order in a small queue, one entry per job, so a
// stalled completion holds back later completions but never the stream. A
// soft reset lets a started packet finish and then flushes everything at once.
module rsl_uci_back
  import rsl_pkg::*;
  import rsl_uci_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Code from the front end
    input  logic                      i_code_valid,
    output logic                      o_code_ready,
    input  uci_code_t                 i_code,
    input  logic      [UCI_N_MAX-1:0] i_code_bits,

    // Uplink stream
    output logic                     o_uplink_tvalid,
    input  logic                     i_uplink_tready,
    output logic [UPLINK_DATA_W-1:0] o_uplink_tdata,
    output logic [UPLINK_USER_W-1:0] o_uplink_tuser,
    output logic                     o_uplink_tlast,
    output logic                     o_uplink_busy,

    // Completions
    output logic                   o_done_valid,
    input  logic                   i_done_ready,
    output rsl_seq_pkg::uci_done_t o_done
);

  localparam int ADDR_W = $clog2(UCI_BUFFER_WORDS);
  localparam int HALF_WORD_W = $clog2(UCI_BUFFER_HALF_WORDS);
  localparam int DONE_DEPTH = 4;
  localparam int DONE_PTR_W = $clog2(DONE_DEPTH);
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int BYTE_LOG2 = $clog2(UPLINK_DATA_W);
  localparam int BEAT_W = UCI_E_W - BYTE_LOG2;

  typedef struct packed {
    logic                           error;
    logic [TAG_W-1:0]               tag;
    logic [RING_INDEX_W-1:0]        ring_index;
    logic [rsl_seq_pkg::TIME_W-1:0] admit_time;
  } done_entry_t;

  // Soft reset
  logic                                              stopping_r;
  logic                                              stop;
  logic                                              flush;

  // Code hand-off
  logic                                              take;
  logic                                              walk_idle;
  logic                                              walk_load;
  logic                                              code_segment_1;
  logic        [           TAG_W-1:0]                job_tag_r;
  logic        [         UCI_E_W-1:0]                job_last_r;
  logic                                              job_two_r;
  logic                                              job_segment_r;
  logic                                              job_odd_r;

  // Where the loader ends in a half, for the half a job claims
  logic        [       BYTE_LOG2-1:0]                job_shift;
  logic        [                 3:0]                job_tail;
  logic        [          BEAT_W-1:0]                job_bytes;
  logic        [          BEAT_W-1:0]                job_end;
  logic        [                 3:0]                job_end_bits;

  // Buffer halves: owned from the walker's claim until the stream has sent
  // their last bit, written from the walk's end until the stream has read
  // every word, and complete from the end of the job's last walk until the
  // packet's first beat
  logic        [                 1:0]                owned_r;
  logic        [                 1:0]                owned_nxt;
  logic        [                 1:0]                written_r;
  logic        [                 1:0]                written_nxt;
  logic        [                 1:0]                complete_r;
  logic        [                 1:0]                complete_nxt;
  logic                                              write_half_r;
  logic        [                 1:0][  UCI_E_W-1:0] half_last_r;
  logic        [                 1:0][    TAG_W-1:0] half_tag_r;
  logic        [                 1:0][   BEAT_W-1:0] half_end_r;
  logic        [                 1:0][          3:0] half_end_bits_r;
  logic        [                 1:0]                half_joined_r;
  logic        [                 1:0]                half_mix_r;
  logic        [                 1:0][BYTE_LOG2-1:0] half_shift_r;
  logic                                              walk_claim;
  logic                                              walk_done;
  logic                                              read_done;
  logic                                              read_half;
  logic                                              packet_start;
  logic                                              start_half;
  logic                                              segment_done;
  logic                                              packet_done;
  logic                                              packet_half;

  // Buffer ports
  logic                                              wr_en;
  logic        [          ADDR_W-1:0]                wr_addr;
  logic        [UCI_BUFFER_WIDTH-1:0]                wr_data;
  logic                                              rd_en;
  logic        [          ADDR_W-1:0]                rd_addr;
  logic        [UCI_BUFFER_WIDTH-1:0]                rd_data;

  // Completion queue
  done_entry_t                                       done_r          [DONE_DEPTH];
  logic        [      DONE_PTR_W-1:0]                done_head_r;
  logic        [      DONE_PTR_W-1:0]                done_tail_r;
  logic        [    DONE_COUNT_W-1:0]                done_count_r;
  logic        [    DONE_COUNT_W-1:0]                finished_r;
  logic                                              done_push;
  logic                                              done_pop;
  done_entry_t                                       done_head;

  // Soft reset: stop at once, flush when no packet is out
  assign stop  = i_clear || stopping_r;
  assign flush = stop && !o_uplink_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopping_r <= 1'b0;
    end else begin
      stopping_r <= stop && o_uplink_busy;
    end
  end

  // Code hand-off. An error job needs no walker, so it only waits for room
  // in the completion queue. Segment 1 of a job needs only the walker,
  // because the job's completion entry came with segment 0, so a job we
  // have begun never waits on the completions.
  assign code_segment_1 = i_code.two_segments && i_code.segment;
  assign o_code_ready = !stop && (code_segment_1 ? walk_idle :
      (done_count_r != DONE_COUNT_W'(DONE_DEPTH)) && (i_code.error || walk_idle));
  assign take = i_code_valid && o_code_ready;
  assign walk_load = take && !i_code.error;

  always_ff @(posedge i_clk) begin
    if (walk_load) begin
      job_tag_r     <= i_code.tag;
      job_last_r    <= i_code.e - 1'b1;
      job_two_r     <= i_code.two_segments;
      job_segment_r <= i_code.segment;
      job_odd_r     <= i_code.e_odd;
    end
  end

  // Loader's end in the half. With E_r = 8q + d, the packet of a two-segment
  // job has 2q + ceil((2d + odd)/8) beats, and segment 1's half starts at
  // beat q, so its last beat is q - 1 + ceil((2d + odd)/8) of that half.
  // Segment 0's half and a one-segment job's half end on their last byte.
  assign job_shift = BYTE_LOG2'(job_last_r) + 1'b1;
  assign job_tail  = {job_shift, 1'b0} + 4'(job_odd_r);
  assign job_bytes = BEAT_W'((job_last_r + 1'b1) >> BYTE_LOG2);

  always_comb begin
    job_end      = BEAT_W'(job_last_r >> BYTE_LOG2);
    job_end_bits = 4'(job_last_r[BYTE_LOG2-1:0]) + 1'b1;
    if (job_two_r && job_segment_r) begin
      job_end_bits = 4'(BYTE_LOG2'(job_tail - 1'b1)) + 1'b1;
      if (job_tail == '0) begin
        job_end = job_bytes - 1'b1;
      end else if (job_tail <= 4'(UPLINK_DATA_W)) begin
        job_end = job_bytes;
      end else begin
        job_end = job_bytes + 1'b1;
      end
    end
  end

  rsl_uci_walk #(
      .ADDR_W(ADDR_W)
  ) u_walk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_stop     (stop),
      .i_load     (walk_load),
      .o_idle     (walk_idle),
      .i_e        (i_code.e),
      .i_n_log2   (i_code.n_log2),
      .i_mode     (i_code.mode),
      .i_bits     (i_code_bits),
      .i_half_free(!owned_r[write_half_r]),
      .i_half     (write_half_r),
      .o_claim    (walk_claim),
      .o_done     (walk_done),
      .o_wr_en    (wr_en),
      .o_wr_addr  (wr_addr),
      .o_wr_data  (wr_data)
  );

  // Half ownership. Segment 0's half is freed once the beat with its last
  // bit is taken, so the next job can walk into it while segment 1 is sent.
  always_comb begin
    owned_nxt    = owned_r;
    written_nxt  = written_r;
    complete_nxt = complete_r;
    if (walk_claim) owned_nxt[write_half_r] = 1'b1;
    if (walk_done) written_nxt[write_half_r] = 1'b1;
    if (walk_done && !job_two_r) complete_nxt[write_half_r] = 1'b1;
    if (walk_done && job_two_r && job_segment_r) complete_nxt[!write_half_r] = 1'b1;
    if (read_done) written_nxt[read_half] = 1'b0;
    if (packet_start) complete_nxt[start_half] = 1'b0;
    if (segment_done || packet_done) owned_nxt[packet_half] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      owned_r      <= '0;
      written_r    <= '0;
      complete_r   <= '0;
      write_half_r <= 1'b0;
    end else begin
      owned_r    <= owned_nxt;
      written_r  <= written_nxt;
      complete_r <= complete_nxt;
      if (walk_done) write_half_r <= !write_half_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_claim) begin
      half_last_r[write_half_r]     <= job_last_r;
      half_tag_r[write_half_r]      <= job_tag_r;
      half_end_r[write_half_r]      <= job_end;
      half_end_bits_r[write_half_r] <= job_end_bits;
      half_shift_r[write_half_r]    <= job_two_r ? job_shift : '0;
    end
  end

  // The loader's control reads these flags, so they leave reset known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_joined_r <= '0;
      half_mix_r    <= '0;
    end else if (walk_claim) begin
      half_joined_r[write_half_r] <= job_two_r && !job_segment_r;
      half_mix_r[write_half_r]    <= job_two_r && !job_segment_r && (job_shift != '0);
    end
  end

  // Two-job buffer, one half per job
  rsl_ram_1r1w #(
      .WIDTH(UCI_BUFFER_WIDTH),
      .DEPTH(UCI_BUFFER_WORDS)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  rsl_uci_stream #(
      .ADDR_W(ADDR_W),
      .BEAT_W(BEAT_W)
  ) u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stop         (stop),
      .i_flush        (flush),
      .i_ready        (written_r),
      .i_complete     (complete_r),
      .i_half_last    (half_last_r),
      .i_half_tag     (half_tag_r),
      .i_half_end     (half_end_r),
      .i_half_end_bits(half_end_bits_r),
      .i_half_joined  (half_joined_r),
      .i_half_mix     (half_mix_r),
      .i_half_shift   (half_shift_r),
      .o_read_done    (read_done),
      .o_read_half    (read_half),
      .o_packet_start (packet_start),
      .o_start_half   (start_half),
      .o_segment_done (segment_done),
      .o_packet_done  (packet_done),
      .o_packet_half  (packet_half),
      .o_rd_en        (rd_en),
      .o_rd_addr      (rd_addr),
      .i_rd_data      (rd_data),
      .o_uplink_tvalid(o_uplink_tvalid),
      .i_uplink_tready(i_uplink_tready),
      .o_uplink_tdata (o_uplink_tdata),
      .o_uplink_tuser (o_uplink_tuser),
      .o_uplink_tlast (o_uplink_tlast),
      .o_uplink_busy  (o_uplink_busy)
  );

  // Completions in job order. The head is offered at once for an error job
  // and, for a streamed job, once a finished packet is counted for it.
  assign done_push = take && !code_segment_1;
  assign done_head = done_r[done_head_r];
  assign o_done_valid = !stop && (done_count_r != '0) && (done_head.error || (finished_r != '0));
  assign done_pop = o_done_valid && i_done_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stop) begin
      done_head_r  <= '0;
      done_tail_r  <= '0;
      done_count_r <= '0;
      finished_r   <= '0;
    end else begin
      if (done_push) done_tail_r <= done_tail_r + 1'b1;
      if (done_pop) done_head_r <= done_head_r + 1'b1;
      done_count_r <= done_count_r + DONE_COUNT_W'(done_push) - DONE_COUNT_W'(done_pop);
      finished_r <= finished_r + DONE_COUNT_W'(packet_done) -
          DONE_COUNT_W'(done_pop && !done_head.error);
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_push) begin
      done_r[done_tail_r] <= '{
          error: i_code.error,
          tag: i_code.tag,
          ring_index: i_code.ring_index,
          admit_time: i_code.admit_time
      };
    end
  end

  assign o_done.status     = done_head.error ? STATUS_ERROR : STATUS_OK;
  assign o_done.tag        = done_head.tag;
  assign o_done.ring_index = done_head.ring_index;
  assign o_done.admit_time = done_head.admit_time;

  // Assertions
`ifndef SYNTHESIS
  logic [DONE_COUNT_W-1:0] streamed_count;
  logic [       TAG_W-1:0] next_packet_tag;

  // Streamed jobs in the queue, and the tag of the oldest one without a
  // finished packet
  always_comb begin
    logic [DONE_PTR_W-1:0] slot;
    streamed_count  = '0;
    next_packet_tag = '0;
    for (int offset = 0; offset < DONE_DEPTH; offset++) begin
      slot = done_head_r + DONE_PTR_W'(offset);
      if (DONE_COUNT_W'(offset) < done_count_r && !done_r[slot].error) begin
        if (streamed_count == finished_r) next_packet_tag = done_r[slot].tag;
        streamed_count = streamed_count + 1'b1;
      end
    end
  end

  a_finished_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop) finished_r <= streamed_count)
  else $error("rsl_uci_back: more finished packets than streamed jobs");

  a_packet_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      packet_done |-> (finished_r < streamed_count) && (half_tag_r[packet_half] == next_packet_tag))
  else $error("rsl_uci_back: packet with tag %0h ends out of job order", half_tag_r[packet_half]);

  // A reset of one edge is seen released by the disable, so this check
  // starts only in a cycle sampled out of reset
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      i_rst_n && o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ))
  else $error("rsl_uci_back: completion changed while waiting");

  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      wr_en |-> owned_r[wr_addr[HALF_WORD_W]] && !written_r[wr_addr[HALF_WORD_W]])
  else
    $error("rsl_uci_back: write into half %0d that the walker does not own", wr_addr[HALF_WORD_W]);

  a_write_not_streamed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en |-> !(rd_en && (rd_addr[HALF_WORD_W] == wr_addr[HALF_WORD_W])) &&
      !(o_uplink_busy && (packet_half == wr_addr[HALF_WORD_W])))
  else $error("rsl_uci_back: write into half %0d while it is streamed", wr_addr[HALF_WORD_W]);

  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> owned_r[rd_addr[HALF_WORD_W]])
  else $error("rsl_uci_back: read from a half that no job owns");

  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_claim |-> !owned_r[write_half_r])
  else $error("rsl_uci_back: claim of an owned half");

  // Segment 1 comes right after its own segment 0, with the same code
  logic                     expecting_r;
  uci_code_t                expected_r;
  logic         [UCI_E_W:0] half_e_r      [2];
  logic         [UCI_E_W:0] packet_bits_r;
  uplink_user_t             beat_user;

  assign beat_user = o_uplink_tuser;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stop) begin
      expecting_r <= 1'b0;
    end else if (take) begin
      expecting_r <= i_code.two_segments && !i_code.segment && !i_code.error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      expected_r         <= i_code;
      expected_r.segment <= 1'b1;
    end
  end

  a_segment_1_after_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      take && code_segment_1 |-> expecting_r && (i_code == expected_r))
  else $error("rsl_uci_back: segment 1 of tag %0h does not match its segment 0", i_code.tag);

  a_segment_0_then_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      take && expecting_r |-> code_segment_1)
  else
    $error(
        "rsl_uci_back: code with tag %0h between the segments of tag %0h",
        i_code.tag,
        expected_r.tag
    );

  a_segment_error_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      take && i_code.error |-> !i_code.segment)
  else $error("rsl_uci_back: error code for segment 1");

  a_one_segment_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      take && !i_code.two_segments |-> !i_code.segment && !i_code.e_odd)
  else $error("rsl_uci_back: one-segment code with segment fields set");

  // Segment 1 neither needs nor takes a completion entry
  a_segment_1_no_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop)
      i_rst_n && take && code_segment_1 |=>
      done_count_r == $past(
      done_count_r
  ) - DONE_COUNT_W'($past(
      done_pop
  )))
  else $error("rsl_uci_back: segment 1 took a completion entry");

  a_start_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packet_start |-> complete_r[start_half] && owned_r[start_half] &&
      (!half_joined_r[start_half] || owned_r[!start_half]))
  else $error("rsl_uci_back: packet started in half %0d before its job was written", start_half);

  a_segment_done_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      segment_done |-> half_joined_r[packet_half] && owned_r[!packet_half])
  else $error("rsl_uci_back: segment end in half %0d that is not joined", packet_half);

  // The job's E of each half, and the packet's beats against it: every
  // beat but the last carries 8 bits, and the packet E bits
  always_ff @(posedge i_clk) begin
    if (walk_claim) begin
      half_e_r[write_half_r] <= job_two_r ?
          (UCI_E_W + 1)'({job_last_r + 1'b1, 1'b0}) + (UCI_E_W + 1)'(job_odd_r) :
          (UCI_E_W + 1)'(job_last_r) + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      packet_bits_r <= '0;
    end else if (o_uplink_tvalid && i_uplink_tready) begin
      packet_bits_r <= o_uplink_tlast ? '0 : packet_bits_r + (UCI_E_W + 1)'(UPLINK_DATA_W);
    end
  end

  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_uplink_tvalid && !o_uplink_tlast |-> beat_user.valid_bits ==
      4'(UPLINK_DATA_W))
  else $error("rsl_uci_back: beat inside a packet with %0d bits", beat_user.valid_bits);

  a_packet_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_uplink_tvalid && i_uplink_tready && o_uplink_tlast |->
      packet_bits_r + (UCI_E_W + 1)'(beat_user.valid_bits) ==
      half_e_r[packet_half])
  else
    $error(
        "rsl_uci_back: packet of %0d bits for E %0d",
        packet_bits_r + (UCI_E_W + 1)'(beat_user.valid_bits),
        half_e_r[packet_half]
    );

  a_packet_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_uplink_tvalid |-> beat_user.tag == half_tag_r[packet_half])
  else
    $error(
        "rsl_uci_back: beat of tag %0h in the packet of tag %0h",
        beat_user.tag,
        half_tag_r[packet_half]
    );
`endif

endmodule
