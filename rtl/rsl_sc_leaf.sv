// Leaf unit: both bit LLRs of a stage-1 node in one operation
module rsl_sc_leaf
  import rsl_pkg::FRAME_W, rsl_pkg::LLR_MAX, rsl_pkg::LLR_W;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_issue,
    input logic [  FRAME_W-1:0]            i_frame,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_first,
    input logic [LIST_SIZE-1:0][LLR_W-1:0] i_second,

    // First bit, and second bit for a first bit of 0 and of 1
    output logic                            o_valid,
    output logic [  FRAME_W-1:0]            o_frame,
    output logic [LIST_SIZE-1:0][LLR_W-1:0] o_llr0,
    output logic [LIST_SIZE-1:0][LLR_W-1:0] o_llr1_zero,
    output logic [LIST_SIZE-1:0][LLR_W-1:0] o_llr1_one
);

  localparam int MAG_W = LLR_W - 1;

  logic                            valid_r;
  logic [  FRAME_W-1:0]            frame_r;
  logic [LIST_SIZE-1:0][LLR_W-1:0] first_r;
  logic [LIST_SIZE-1:0][LLR_W-1:0] second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_issue;
    end
  end

  // The operands load in every cycle because the issue comes late from the
  // grant, and only a result flagged by o_valid is used
  always_ff @(posedge i_clk) begin
    frame_r  <= i_frame;
    first_r  <= i_first;
    second_r <= i_second;
  end

  assign o_valid = valid_r;
  assign o_frame = frame_r;

  function automatic logic [LLR_W-1:0] saturate(input logic signed [LLR_W:0] value);
    if (value > $signed((LLR_W + 1)'(LLR_MAX))) return LLR_W'(LLR_MAX);
    if (value < -$signed((LLR_W + 1)'(LLR_MAX))) return LLR_W'(-LLR_MAX);
    return value[LLR_W-1:0];
  endfunction

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      logic signed [LLR_W:0] a;
      logic signed [LLR_W:0] b;
      logic [MAG_W-1:0] a_mag;
      logic [MAG_W-1:0] b_mag;
      logic [MAG_W-1:0] low;
      a = $signed({first_r[p][LLR_W-1], first_r[p]});
      b = $signed({second_r[p][LLR_W-1], second_r[p]});
      a_mag = first_r[p][LLR_W-1] ? MAG_W'(-first_r[p]) : first_r[p][MAG_W-1:0];
      b_mag = second_r[p][LLR_W-1] ? MAG_W'(-second_r[p]) : second_r[p][MAG_W-1:0];
      low = (a_mag < b_mag) ? a_mag : b_mag;
      o_llr0[p] = (first_r[p][LLR_W-1] ^ second_r[p][LLR_W-1]) ? -LLR_W'(low) : LLR_W'(low);
      o_llr1_zero[p] = saturate(b + a);
      o_llr1_one[p] = saturate(b - a);
    end
  end

endmodule
