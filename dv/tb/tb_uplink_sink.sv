// Uplink sink: random TREADY, checks every beat against the expected packets

module tb_uplink_sink (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_tvalid,
    output logic        o_tready,
    input  logic [ 7:0] i_tdata,
    input  logic [11:0] i_tuser,
    input  logic        i_tlast
);

  // E = 16,385 of a two-segment job in whole beats
  localparam int BITS_MAX = 16392;

  int ready_percent = 100;
  int errors = 0;
  longint cycle = 0;

  // Packets still to come, in admission order
  int expect_index[$];
  logic [7:0] expect_tag[$];
  int expect_count[$];
  logic [BITS_MAX-1:0] expect_bits[$];

  // The packet on the wire
  logic in_packet = 1'b0;
  logic presenting = 1'b0;
  int beat = 0;
  int current = -1;
  logic [7:0] current_tag;
  int current_count = 0;
  logic [BITS_MAX-1:0] current_bits;
  longint current_presented = 0;
  int wrong_beats = 0;

  // Finished packets, by job index
  longint presented_at[int];
  longint first_at[int];
  longint last_at[int];
  int beats_of[int];
  longint previous_last = -1;
  longint idle_before[int];
  longint newest_presented = -1;
  longint last_tlast = -1;
  int cut_packets = 0;

  // TREADY held low for a number of cycles from the presentation of one beat
  int hold_index[$];
  int hold_beat[$];
  int hold_cycles[$];
  int hold_left = 0;
  int holds_done = 0;

  // A packet runs at one beat a cycle, so a beat follows every beat without TLAST
  logic beat_due = 1'b0;
  int bubbles = 0;

  function automatic void fail(input string text);
    $display("FAIL uplink at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic void hold(input int index, input int beat_number, input int cycles);
    hold_index.push_back(index);
    hold_beat.push_back(beat_number);
    hold_cycles.push_back(cycles);
  endfunction

  function automatic void release_hold();
    hold_index.delete();
    hold_beat.delete();
    hold_cycles.delete();
    hold_left = 0;
  endfunction

  // Starts a hold when the next beat to be presented is one that is to be held
  function automatic void start_hold();
    int index, next_beat;
    if (in_packet) begin
      index = current;
      next_beat = beat;
    end else if (expect_index.size() > 0) begin
      index = expect_index[0];
      next_beat = 0;
    end else begin
      return;
    end
    foreach (hold_index[i])
      if (hold_index[i] == index && hold_beat[i] == next_beat) begin
        hold_left = hold_cycles[i];
        hold_index.delete(i);
        hold_beat.delete(i);
        hold_cycles.delete(i);
        holds_done++;
        return;
      end
  endfunction

  function automatic void expect_packet(input int index, input logic [7:0] tag, input int count,
                                        input logic [BITS_MAX-1:0] bits);
    expect_index.push_back(index);
    expect_tag.push_back(tag);
    expect_count.push_back(count);
    expect_bits.push_back(bits);
  endfunction

  // Beats taken so far of a job's packet, -1 if it has not started
  function automatic int beats_taken(input int index);
    if (beats_of.exists(index)) return beats_of[index];
    if (in_packet && current == index) return beat;
    return -1;
  endfunction

  function automatic bit finished(input int index);
    return last_at.exists(index);
  endfunction

  function automatic bit started(input int index);
    return beats_taken(index) >= 0;
  endfunction

  function automatic void clear();
    expect_index.delete();
    expect_tag.delete();
    expect_count.delete();
    expect_bits.delete();
    presented_at.delete();
    first_at.delete();
    last_at.delete();
    beats_of.delete();
    idle_before.delete();
    previous_last = -1;
  endfunction

  function automatic void check_beat();
    int valid, last_beat;
    logic [7:0] wanted;
    if (!in_packet) begin
      in_packet = 1'b1;
      beat = 0;
      wrong_beats = 0;
      bubbles = 0;
      if (expect_index.size() == 0) begin
        fail($sformatf("packet with tag %0d matches no job still to send", i_tuser[7:0]));
        current = -1;
        current_count = BITS_MAX;
        current_tag = i_tuser[7:0];
        current_bits = '0;
      end else begin
        current = expect_index.pop_front();
        current_tag = expect_tag.pop_front();
        current_count = expect_count.pop_front();
        current_bits = expect_bits.pop_front();
        if (i_tuser[7:0] !== current_tag) begin
          fail($sformatf("job %0d has tag %0d, expected %0d", current, i_tuser[7:0], current_tag));
          current_tag = i_tuser[7:0];
        end
      end
      first_at[current] = cycle;
      presented_at[current] = current_presented;
      idle_before[current] = (previous_last < 0) ? -1 : current_presented - previous_last - 1;
    end else if (i_tuser[7:0] !== current_tag && current >= 0) begin
      fail($sformatf(
           "job %0d with tag %0d has a beat of tag %0d", current, current_tag, i_tuser[7:0]));
    end

    // An unexpected packet is reported once
    last_beat = (current_count + 7) / 8 - 1;
    valid = (beat == last_beat) ? current_count - 8 * beat : 8;
    if (current >= 0 && beat == last_beat + 1) begin
      fail($sformatf("job %0d runs past its %0d beats", current, last_beat + 1));
    end else if (current >= 0 && beat <= last_beat) begin
      if (i_tuser[11:8] !== 4'(valid))
        fail($sformatf(
             "job %0d beat %0d has %0d valid bits, not %0d", current, beat, i_tuser[11:8], valid));
      if (i_tlast !== (beat == last_beat))
        fail($sformatf("job %0d beat %0d of %0d has TLAST %b", current, beat, last_beat + 1, i_tlast
             ));

      // Unused bits of the last beat are 0, as in the expected bits. Only the
      // first wrong beat of a packet is shown.
      wanted = current_bits[8*beat+:8];
      if (i_tdata !== wanted) begin
        if (wrong_beats == 0)
          fail($sformatf("job %0d beat %0d is %h, expected %h", current, beat, i_tdata, wanted));
        wrong_beats++;
      end
    end
    beat++;

    beat_due = !i_tlast;
    if (i_tlast) begin
      if (wrong_beats > 1) fail($sformatf("job %0d has %0d wrong beats", current, wrong_beats));
      last_at[current] = cycle;
      beats_of[current] = beat;
      previous_last = cycle;
      last_tlast = cycle;
      in_packet = 1'b0;
    end
  endfunction

  // Beats hold while stalled
  logic held = 1'b0;
  logic [20:0] held_beat;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      o_tready <= 1'b0;
      if (in_packet) begin
        cut_packets++;
        $display("uplink: reset cut job %0d after %0d of %0d beats", current, beat,
                 (current_count + 7) / 8);
      end
      in_packet = 1'b0;
      presenting = 1'b0;
      held = 1'b0;
      beat = 0;
      previous_last = -1;
      beat_due = 1'b0;
      hold_left = 0;
    end else begin
      if ($isunknown(i_tvalid)) fail("TVALID unknown");
      if (beat_due && i_tvalid !== 1'b1) begin
        // Only the first gap of a packet is shown
        if (bubbles == 0)
          fail($sformatf("job %0d has no beat in the cycle after beat %0d was taken", current,
                         beat - 1));
        bubbles++;
      end
      beat_due = 1'b0;
      if (held && (i_tvalid !== 1'b1 || {i_tlast, i_tuser, i_tdata} !== held_beat))
        fail("beat changed or withdrawn before it was accepted");
      if (i_tvalid === 1'b1 && !in_packet && !presenting) begin
        presenting = 1'b1;
        current_presented = cycle;
        newest_presented = cycle;
      end
      if (i_tvalid === 1'b1 && o_tready) begin
        if ($isunknown({i_tlast, i_tuser, i_tdata})) fail("beat with unknown bits");
        presenting = 1'b0;
        check_beat();
      end
      held = i_tvalid === 1'b1 && !o_tready;
      held_beat = {i_tlast, i_tuser, i_tdata};
      if (hold_left == 0) start_hold();
      if (hold_left > 0) begin
        hold_left--;
        o_tready <= 1'b0;
      end else begin
        o_tready <= ($urandom_range(99) < ready_percent);
      end
    end
  end

endmodule
