// Demodulator port of the LLR gather
//
// Beats pass two registers before they are written. The first beat's TUSER is
// mapped to a buffer unit at the port and kept for the packet. While a beat
// moves from the first register to the second, the parent checks the accept
// rules against the unit state and we register the result, so the bank write
// starts from flops. A first beat that passes the check locks its unit until
// the packet's last beat leaves, and the other port drops a packet for a
// locked unit, so only a packet that will be stored ever holds a unit. A
// change of the packet's region register stops the packet wherever it is,
// because its unit was mapped with the old base.
module rsl_gather_stream
  import rsl_pkg::*;
#(
    parameter bit FIRST_PRIORITY = 1'b1,
    parameter int BANK_ADDR_W = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_active,

    input logic [REGIONS-1:0][UNIT_W-1:0] i_region_base,
    input logic [REGIONS-1:0][UNIT_W-1:0] i_region_count,
    input logic [REGIONS-1:0]             i_region_moved,

    input  logic                    i_tvalid,
    output logic                    o_tready,
    input  logic [DEMOD_DATA_W-1:0] i_tdata,
    input  logic [DEMOD_USER_W-1:0] i_tuser,
    input  logic                    i_tlast,

    // Gather priority: no beat moves or is taken this cycle
    input logic i_hold,

    // Unit lock of the other port, for two packets to one unit at once
    input  logic              i_other_lock_valid,
    input  logic [UNIT_W-1:0] i_other_lock_unit,
    input  logic              i_other_pass,
    input  logic [UNIT_W-1:0] i_other_pass_unit,
    output logic              o_lock_valid,
    output logic [UNIT_W-1:0] o_lock_unit,
    output logic              o_pass,
    output logic [UNIT_W-1:0] o_pass_unit,

    // Packet of the beat in the first register, for the accept check
    output logic [    UNIT_W-1:0] o_check_unit,
    output logic [  REGION_W-1:0] o_check_region,
    output logic [SLOT_TAG_W-1:0] o_check_tag,
    input  logic                  i_check_ok,
    input  logic                  i_check_cancel,

    // Beat in the second register
    output logic                    o_beat_valid,
    output logic [DEMOD_DATA_W-1:0] o_beat_data,
    output logic [             1:0] o_beat_bank,
    output logic [ BANK_ADDR_W-1:0] o_beat_addr,
    output logic                    o_beat_first,
    output logic [      UNIT_W-1:0] o_unit,
    output logic [    REGION_W-1:0] o_region,
    output logic [  SLOT_TAG_W-1:0] o_tag,

    // The parent lets the second register go and cancels its packet
    input  logic i_go,
    input  logic i_cancel,
    output logic o_write,
    output logic o_store_start,
    output logic o_complete,
    output logic o_drop
);

  localparam logic [3:0] LAST_BEAT = 4'(UNIT_BEATS - 1);
  localparam logic [3:0] TOO_LONG = 4'(UNIT_BEATS);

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

  demod_user_t user;
  logic [UNIT_W-1:0] start_unit;
  logic start_unit_ok;
  logic accept;
  logic first;
  logic dup;

  logic in_packet_r;
  logic [3:0] port_beat_r;
  logic unit_ok_r;
  logic [UNIT_W-1:0] unit_r;
  logic [REGION_W-1:0] region_r;
  logic [SLOT_TAG_W-1:0] tag_r;
  logic store_r;
  logic lock_valid_r;
  logic drop_r;

  logic a_valid_r;
  logic [DEMOD_DATA_W-1:0] a_data_r;
  logic [3:0] a_beat_r;
  logic a_first_r;
  logic a_last_r;

  logic b_valid_r;
  logic [DEMOD_DATA_W-1:0] b_data_r;
  logic [3:0] b_beat_r;
  logic [BANK_ADDR_W-1:0] b_addr_r;
  logic b_first_r;
  logic b_last_r;
  logic b_store_r;
  logic [UNIT_W-1:0] b_unit_r;
  logic [REGION_W-1:0] b_region_r;
  logic [SLOT_TAG_W-1:0] b_tag_r;

  logic b_exit;
  logic a_move;
  logic a_storing;
  logic b_storing;
  logic port_moved;
  logic beat_moved;

  // Port side
  assign user = demod_user_t'(i_tuser);
  assign start_unit = i_region_base[user.region] + UNIT_W'(user.unit);
  assign start_unit_ok = ({1'b0, user.unit} < i_region_count[user.region]) &&
      ({1'b0, i_region_base[user.region]} + (UNIT_W + 1)'(user.unit) < (UNIT_W + 1)'(LLR_UNITS));

  assign port_moved = i_region_moved[region_r];
  assign beat_moved = i_region_moved[b_region_r];

  assign b_exit = b_valid_r && i_go;
  assign a_move = a_valid_r && (!b_valid_r || b_exit) && !i_hold;
  assign o_tready = i_active && !i_clear && !i_hold && (!a_valid_r || a_move);
  assign accept = i_tvalid && o_tready;
  assign first = !in_packet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      in_packet_r <= 1'b0;
      port_beat_r <= '0;
    end else if (accept) begin
      in_packet_r <= !i_tlast;
      port_beat_r <= i_tlast ? '0 : (port_beat_r == TOO_LONG) ? TOO_LONG : port_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && first) begin
      unit_r   <= start_unit;
      region_r <= user.region;
      tag_r    <= user.slot_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_ok_r <= 1'b0;
    end else if (accept && first) begin
      unit_ok_r <= start_unit_ok;
    end else if (port_moved) begin
      unit_ok_r <= 1'b0;
    end
  end

  // First register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_valid_r <= 1'b0;
    end else if (accept) begin
      a_valid_r <= 1'b1;
    end else if (a_move) begin
      a_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      a_data_r  <= i_tdata;
      a_beat_r  <= port_beat_r;
      a_first_r <= first;
      a_last_r  <= i_tlast;
    end
  end

  // Accept decision on the way to the second register. A unit locked by the
  // other port, or passing its check in this cycle with priority, is a duplicate.
  assign dup = (i_other_lock_valid && (i_other_lock_unit == unit_r)) ||
      (!FIRST_PRIORITY && i_other_pass && (i_other_pass_unit == unit_r));
  assign a_storing = (a_first_r ? (i_check_ok && unit_ok_r && !dup) : store_r) && !i_check_cancel &&
      !port_moved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      store_r <= 1'b0;
    end else if (a_move) begin
      store_r <= a_storing && !a_last_r;
    end else if (i_check_cancel || port_moved) begin
      store_r <= 1'b0;
    end
  end

  // Second register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      b_valid_r <= 1'b0;
    end else if (a_move) begin
      b_valid_r <= 1'b1;
    end else if (b_exit) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_move) begin
      b_data_r   <= a_data_r;
      b_beat_r   <= a_beat_r;
      b_addr_r   <= beat_addr(unit_r, a_beat_r);
      b_first_r  <= a_first_r;
      b_last_r   <= a_last_r;
      b_store_r  <= a_storing;
      b_unit_r   <= unit_r;
      b_region_r <= region_r;
      b_tag_r    <= tag_r;
    end else if (i_cancel || beat_moved) begin
      b_store_r <= 1'b0;
    end
  end

  // Unit lock from a passed check to the last beat leaving the second register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lock_valid_r <= 1'b0;
    end else if (a_move && a_first_r) begin
      lock_valid_r <= a_storing;
    end else if (b_exit && b_last_r) begin
      lock_valid_r <= 1'b0;
    end
  end

  assign b_storing = b_store_r && !i_cancel && !beat_moved;
  assign o_write = b_exit && b_storing && (b_beat_r <= LAST_BEAT);
  assign o_store_start = b_exit && b_first_r && b_storing;
  assign o_complete = b_exit && b_last_r && b_storing && (b_beat_r == LAST_BEAT);

  // Drops are counted a cycle late, to keep the claim and release inputs off
  // the path to the host's counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else begin
      drop_r <= b_exit && b_last_r && !o_complete;
    end
  end

  assign o_drop = drop_r;

  assign o_lock_valid = lock_valid_r;
  assign o_lock_unit = b_unit_r;
  assign o_pass = a_move && a_first_r && a_storing;
  assign o_pass_unit = unit_r;
  assign o_check_unit = unit_r;
  assign o_check_region = region_r;
  assign o_check_tag = tag_r;

  assign o_beat_valid = b_valid_r;
  assign o_beat_data = b_data_r;
  assign o_beat_bank = {b_unit_r[0], b_beat_r[0]};
  assign o_beat_addr = b_addr_r;
  assign o_beat_first = b_first_r;
  assign o_unit = b_unit_r;
  assign o_region = b_region_r;
  assign o_tag = b_tag_r;

  // Assertions
`ifndef SYNTHESIS
  a_tready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tready)
  else $error("rsl_gather_stream: TREADY in the cycle after reset");

  a_no_write_past_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |-> b_beat_r <= LAST_BEAT)
  else $error("rsl_gather_stream: write beyond the ninth beat");

  a_lock_covers_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      b_valid_r && b_store_r |-> lock_valid_r)
  else $error("rsl_gather_stream: stored beat without a unit lock");

  a_lock_only_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      a_move && a_first_r && !a_storing |=> !lock_valid_r)
  else $error("rsl_gather_stream: failed first beat holds a unit lock");

  a_no_tready_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_tready)
  else $error("rsl_gather_stream: TREADY during gather priority");

  a_known_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> !$isunknown(
      {i_tuser, i_tlast}
  ))
  else $error("rsl_gather_stream: unknown TUSER or TLAST");

  a_tready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_tready))
  else $error("rsl_gather_stream: unknown TREADY");
`endif

endmodule
