// Cover points of the CRC unit's SFN check
module cover_crc_et
  import rsl_pkg::FRAMES;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    localparam int PATH_W = $clog2(LIST_SIZE)
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic [FRAMES-1:0]                            apply,
    input logic [FRAMES-1:0][LIST_SIZE-1:0]             sfn_clear,
    input logic [FRAMES-1:0][LIST_SIZE-1:0]             step_active,
    input logic [FRAMES-1:0][LIST_SIZE-1:0][PATH_W-1:0] step_parent,
    input logic [FRAMES-1:0][LIST_SIZE-1:0]             alive_any
);

  // A step's path whose source was alive and whose SFN bit differs
  logic [FRAMES-1:0] cleared;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      cleared[f] = 1'b0;
      for (int j = 0; j < LIST_SIZE; j++) begin
        if (apply[f] && sfn_clear[f][j] && step_active[f][j] && alive_any[f][step_parent[f][j]]) begin
          cleared[f] = 1'b1;
        end
      end
    end
  end

  sfn_check_clears_path :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |cleared);

endmodule

bind rsl_crc_et cover_crc_et #(
    .LIST_SIZE(LIST_SIZE)
) u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .apply      (apply),
    .sfn_clear  ({sfn_clear[1], sfn_clear[0]}),
    .step_active({step_active[1], step_active[0]}),
    .step_parent({step_parent[1], step_parent[0]}),
    .alive_any  (o_alive_any)
);
