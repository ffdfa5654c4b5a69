// Cover points of the mother-code buffers at the engine's start logic
module cover_buffers
  import rsl_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [MOTHER_BUFFERS-1:0] held,
    input logic [MOTHER_BUFFERS-1:0] waiting,
    input logic                      start_any,
    input logic [MOTHER_BUFFERS-1:0] start_mask
);

  logic frames_held;

  assign frames_held = $countones(held) == FRAMES;

  // A full buffer waits while both frames hold theirs
  third_buffer_full_frames_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frames_held && waiting != '0);

  // A start passes over a lower-indexed buffer that filled later
  start_passes_lower_buffer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  start_any && (waiting & (start_mask - 1'b1)) != '0);

endmodule

bind rsl_sc_engine_start cover_buffers u_cover_buffers (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .held      (bound_r & i_mother_full),
    .waiting   (waiting),
    .start_any (start_any),
    .start_mask(MOTHER_BUFFERS'(1) << start_buffer)
);
