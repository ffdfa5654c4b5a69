// Cover points of one SC frame's early termination
module cover_frame
  import rsl_pkg::*;
#(
    parameter int ET_DELAY = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic start,
    input logic crc_bit,
    input logic et_stop
);

  // Which CRC bit in decoding order each early-termination check looks at
  logic [K_W-1:0] crc_bits_r;
  logic [ET_DELAY:0] first_check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      crc_bits_r    <= '0;
      first_check_r <= '0;
    end else begin
      if (crc_bit) crc_bits_r <= crc_bits_r + 1'b1;
      first_check_r <= {first_check_r[ET_DELAY-1:0], crc_bit && crc_bits_r == '0};
    end
  end

  early_termination :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) et_stop);

  all_paths_fail_first_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) et_stop && first_check_r[ET_DELAY]);

endmodule

bind rsl_sc_frame cover_frame #(
    .ET_DELAY(ET_DELAY)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .start  (i_start),
    .crc_bit(crc_bit),
    .et_stop(et_stop && !i_flush)
);
