// Stand-in for the PBCH code unit in unit tests: code words from a table the testbench loads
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

  localparam int LATENCY = 2;

  logic [N_MAX-1:0] code_table[logic     [DIFF_WORD_W-1:0]];
  logic             valid_r   [LATENCY];
  logic [N_MAX-1:0] code_r    [LATENCY];

  function automatic void load(input logic [DIFF_WORD_W-1:0] word, input logic [N_MAX-1:0] code);
    code_table[word] = code;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) valid_r[stage] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      for (int stage = 1; stage < LATENCY; stage++) valid_r[stage] <= valid_r[stage-1];
    end
    code_r[0] <= 'x;
    if (i_valid && i_rst_n) begin
      if (code_table.exists(i_word)) begin
        code_r[0] <= code_table[i_word];
      end else begin
        $display("FAIL rsl_pbch_code: no table entry for word %08h", i_word);
      end
    end
    for (int stage = 1; stage < LATENCY; stage++) code_r[stage] <= code_r[stage-1];
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_code  = code_r[LATENCY-1];

endmodule
