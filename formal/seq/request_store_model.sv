// Flop stand-in for the RAM wrapper in the proof, whose assertions the proof front end rejects
module rsl_ram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem_r    [DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
    if (i_rd_en) rd_data_r <= mem_r[i_rd_addr];
  end

  assign o_rd_data = rd_data_r;

  // The reset is unused, as in the wrapper's flop form
  logic unused_rst_n;
  assign unused_rst_n = i_rst_n;

endmodule
