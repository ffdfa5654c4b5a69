// CRC of a UCI payload, one 128-bit beat a cycle
//
// We run the payload through the CRC a whole beat at a time, with the bits
// above A as zeros, which gives the CRC of a followed by Z zeros (Z below 128).
// Since g(0) is 1, x has an inverse mod g, and seven constant matrix steps,
// one per bit of Z, multiply the register by x^-Z to leave the CRC of a alone.
module rsl_uci_crc #(
    parameter int               WIDTH  = 11,
    parameter logic [WIDTH-1:0] POLY   = WIDTH'(11'h621),
    parameter int               BEAT_W = 128
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_cancel,
    input  logic                      i_start,
    input  logic [$clog2(BEAT_W)-1:0] i_pad,
    input  logic                      i_beat_valid,
    input  logic [        BEAT_W-1:0] i_beat_data,
    input  logic                      i_beat_last,
    output logic                      o_valid,
    output logic [         WIDTH-1:0] o_crc
);

  localparam int PAD_W = $clog2(BEAT_W);
  localparam int FIRST_GROUP_STEPS = (PAD_W + 1) / 2;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [WIDTH-1:0][BEAT_W-1:0] data_rows_t;
  typedef logic [WIDTH-1:0][WIDTH-1:0] square_rows_t;
  typedef logic [PAD_W-1:0][WIDTH-1:0][WIDTH-1:0] inverse_rows_t;

  // Constant matrices, row j giving the inputs that feed register bit j
  function automatic word_t times_x(input word_t value);
    return {value[WIDTH-2:0], 1'b0} ^ (value[WIDTH-1] ? POLY : '0);
  endfunction

  function automatic word_t times_x_inverse(input word_t value);
    word_t inverse;
    inverse = {1'b1, POLY[WIDTH-1:1]};
    return {1'b0, value[WIDTH-1:1]} ^ (value[0] ? inverse : '0);
  endfunction

  // Beat bit t enters with weight x^(WIDTH + BEAT_W - 1 - t)
  function automatic data_rows_t beat_data_rows();
    data_rows_t rows;
    word_t column;
    column = word_t'(1);
    for (int i = 0; i < WIDTH; i++) column = times_x(column);
    for (int t = BEAT_W - 1; t >= 0; t--) begin
      for (int j = 0; j < WIDTH; j++) rows[j][t] = column[j];
      column = times_x(column);
    end
    return rows;
  endfunction

  // The register moves on by x^BEAT_W
  function automatic square_rows_t beat_register_rows();
    square_rows_t rows;
    word_t column;
    for (int i = 0; i < WIDTH; i++) begin
      column = word_t'(1) << i;
      for (int step = 0; step < BEAT_W; step++) column = times_x(column);
      for (int j = 0; j < WIDTH; j++) rows[j][i] = column[j];
    end
    return rows;
  endfunction

  // Step k multiplies by x^-(2^k)
  function automatic inverse_rows_t pad_inverse_rows();
    inverse_rows_t rows;
    word_t column;
    for (int k = 0; k < PAD_W; k++) begin
      for (int i = 0; i < WIDTH; i++) begin
        column = word_t'(1) << i;
        for (int step = 0; step < (1 << k); step++) column = times_x_inverse(column);
        for (int j = 0; j < WIDTH; j++) rows[k][j][i] = column[j];
      end
    end
    return rows;
  endfunction

  localparam data_rows_t DATA_ROWS = beat_data_rows();
  localparam square_rows_t REGISTER_ROWS = beat_register_rows();
  localparam inverse_rows_t INVERSE_ROWS = pad_inverse_rows();

  function automatic word_t unpad(input word_t value, input logic [PAD_W-1:0] pad, input int first,
                                  input int last);
    word_t result;
    word_t stepped;
    result = value;
    for (int k = first; k < last; k++) begin
      for (int j = 0; j < WIDTH; j++) stepped[j] = ^(result & INVERSE_ROWS[k][j]);
      if (pad[k]) result = stepped;
    end
    return result;
  endfunction

  logic  [PAD_W-1:0] pad_r;
  word_t             crc_r;
  word_t             crc_nxt;
  logic              beats_done_r;
  logic              first_valid_r;
  word_t             first_r;
  logic              second_valid_r;
  word_t             second_r;

  // Beat update
  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      crc_nxt[j] = ^(crc_r & REGISTER_ROWS[j]) ^ ^(i_beat_data & DATA_ROWS[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      pad_r <= i_pad;
      crc_r <= '0;
    end else if (i_beat_valid) begin
      crc_r <= crc_nxt;
    end
  end

  // Padding removal, two register stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      beats_done_r   <= 1'b0;
      first_valid_r  <= 1'b0;
      second_valid_r <= 1'b0;
    end else begin
      beats_done_r   <= i_beat_valid && i_beat_last;
      first_valid_r  <= beats_done_r;
      second_valid_r <= first_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    first_r  <= unpad(crc_r, pad_r, 0, FIRST_GROUP_STEPS);
    second_r <= unpad(first_r, pad_r, FIRST_GROUP_STEPS, PAD_W);
  end

  assign o_valid = second_valid_r;
  assign o_crc   = second_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_beat_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_cancel) !(i_start && i_beat_valid))
  else $error("rsl_uci_crc: beat in the start cycle");
`endif

endmodule
