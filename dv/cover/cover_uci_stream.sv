// Cover points of the UCI stream at the join of two segments
module cover_uci_stream (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       load,
    input logic       join_in_byte,
    input logic       tail_beat,
    input logic       segment_end,
    input logic       tvalid,
    input logic       tready,
    input logic       tlast,
    input logic [3:0] valid_bits
);

  // Whether the beat on the port holds a join inside its byte, and whether
  // the packet on the port has passed its segment end
  logic join_out_r;
  logic two_segments_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_out_r     <= 1'b0;
      two_segments_r <= 1'b0;
    end else begin
      if (load) join_out_r <= join_in_byte;
      if (tvalid && tready && segment_end) two_segments_r <= 1'b1;
      if (tvalid && tready && tlast) two_segments_r <= 1'b0;
    end
  end

  // Segment boundary inside a beat, and on a byte edge
  uci_join_inside_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tvalid && tready && join_out_r);
  uci_join_on_byte_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  tvalid && tready && segment_end && !join_out_r);

  // A stall on the beat that holds the join
  uci_join_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tvalid && !tready && join_out_r);

  // Segment 1 ends one beat past its own words
  uci_join_tail_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load && tail_beat);

  // The zero bit of an odd E, the last valid bit of a two-segment packet
  uci_odd_zero_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  tvalid && tready && tlast && two_segments_r && valid_bits[0]);

endmodule

bind rsl_uci_stream cover_uci_stream u_cover_uci_stream (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .load        (load),
    .join_in_byte(ld_mix),
    .tail_beat   (ld_tail_r),
    .segment_end (tsegment_end_r),
    .tvalid      (o_uplink_tvalid),
    .tready      (i_uplink_tready),
    .tlast       (o_uplink_tlast),
    .valid_bits  (tuser_r.valid_bits)
);
