// PBCH difference code word: the 512-bit flip mask of a 32-bit difference word.
//
// The word is encoded as the PBCH payload would be. We append its CRC24C from
// a zero register, take the 56 bits through the input interleaver onto the
// information positions and run the polar transform over all 512 positions.
// The CRC and the interleaver fill a 56-bit register, the placement and the
// nine XOR stages fill the output register, so a word is taken every cycle and
// its code word appears PBCH_CODE_LATENCY cycles later. Both data registers
// load only with a word, so o_code holds until the next code word.
module rsl_pbch_code
  import rsl_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [DIFF_WORD_W-1:0] i_word,
    output logic                   o_valid,
    output logic [      N_MAX-1:0] o_code
);

  import rsl_pbch_pkg::*;

  typedef logic [N_MAX-1:0] code_t;

  function automatic code_t transform(input code_t value);
    code_t result;
    result = value;
    for (int stage = 0; stage < LOG_N_MAX; stage++) begin
      for (int n = 0; n < N_MAX; n++) begin
        if (((n >> stage) & 1) == 0) result[n] = result[n] ^ result[n+(1<<stage)];
      end
    end
    return result;
  endfunction

  logic  [ CRC_W-1:0] remainder;
  logic  [PBCH_K-1:0] block;
  logic  [PBCH_K-1:0] info_nxt;
  logic  [PBCH_K-1:0] info_r;
  logic               info_valid_r;
  code_t              u;
  code_t              code_nxt;
  code_t              code_r;
  logic               code_valid_r;

  // CRC and interleaver
  always_comb begin
    remainder = '0;
    for (int bit_index = 0; bit_index < PBCH_A; bit_index++) begin
      remainder = remainder ^ ({CRC_W{i_word[bit_index]}} & PBCH_CRC_ROW[bit_index]);
    end
  end

  always_comb begin
    block[PBCH_A-1:0] = i_word[PBCH_A-1:0];
    for (int j = 0; j < CRC_W; j++) begin
      block[PBCH_A+j] = remainder[CRC_W-1-j];
    end
    for (int k = 0; k < PBCH_K; k++) begin
      info_nxt[k] = block[PBCH_INTERLEAVER[k]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r <= 1'b0;
    end else begin
      info_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) info_r <= info_nxt;
  end

  // Placement and transform
  always_comb begin
    u = '0;
    for (int k = 0; k < PBCH_K; k++) begin
      u[PBCH_INFO_POSITION[k]] = info_r[k];
    end
  end

  assign code_nxt = transform(u);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_valid_r <= 1'b0;
    end else begin
      code_valid_r <= info_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_valid_r) code_r <= code_nxt;
  end

  assign o_valid = code_valid_r;
  assign o_code  = code_r;

  // Assertions
`ifndef SYNTHESIS
  a_valid_in_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("rsl_pbch_code: i_valid unknown out of reset");

  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> !$isunknown(
      i_word
  ))
  else $error("rsl_pbch_code: unknown input word");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("rsl_pbch_code: o_valid unknown out of reset");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_valid |-> ##PBCH_CODE_LATENCY o_valid)
  else $error("rsl_pbch_code: code word missing");

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid, PBCH_CODE_LATENCY
  ))
  else $error("rsl_pbch_code: code word without a word");

  a_code_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_code))
  else $error("rsl_pbch_code: unknown code word");

  a_zero_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_valid && i_word == '0 |-> ##PBCH_CODE_LATENCY o_code == '0)
  else $error("rsl_pbch_code: a zero word gives a nonzero code word");
`endif

endmodule
