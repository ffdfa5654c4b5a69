// Cover points of the UCI front end's two-segment jobs
module cover_uci_front (
    input logic i_clk,
    input logic i_rst_n,
    input logic segment0_placed,
    input logic filler,
    input logic segment1_start,
    input logic segment1_shifted,
    input logic segment0_error,
    input logic segment1_error,
    input logic held_ready,
    input logic clear_between
);

  // Segment 0 of an odd A, which starts with the filler bit
  uci_segment_filler :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment0_placed && filler);
  uci_segment_no_filler :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment0_placed && !filler);

  // Segment 1 starting inside a beat, and on a beat boundary
  uci_segment1_shifted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment1_start && segment1_shifted);
  uci_segment1_aligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment1_start && !segment1_shifted);

  // Read errors in each segment
  uci_segment0_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment0_error);
  uci_segment1_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment1_error);

  // The back end ready while segment 0 is held back
  uci_segment0_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_ready);

  // Soft reset between the two segments of a job
  uci_clear_between_segments :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clear_between);

endmodule

bind rsl_uci_front cover_uci_front u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .segment0_placed (place_done && two_segments_r && !segment_r),
    .filler          (job_r.a[0]),
    .segment1_start  (fetch_start && !job_take),
    .segment1_shifted(split[$clog2(rsl_pkg::AXI_DATA_W)-1:0] != '0),
    .segment0_error  (beat_error && two_segments_r && !segment_r),
    .segment1_error  (beat_error && segment_r),
    .held_ready      (out_valid_r && out_held_r && i_code_ready),
    .clear_between   (i_clear && segment_r && state_r != ST_IDLE)
);
