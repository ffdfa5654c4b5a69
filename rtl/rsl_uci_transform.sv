// Polar transform of the whole 1,024-bit u and the sub-block interleaver
//
// We always transform 1,024 positions. Positions from N up are zero in u and
// stay zero, so the first N outputs are those of the N-point transform. The
// ten butterfly stages are split in two halves of five with a register
// between, and the interleaver's select for the job's N follows the second.
module rsl_uci_transform
  import rsl_pkg::*;
#(
    parameter int N_MAX_LOG2 = 10
) (
    input  logic                       i_clk,
    input  logic                       i_first_load,
    input  logic [(1<<N_MAX_LOG2)-1:0] i_u,
    input  logic                       i_second_load,
    input  logic [        N_LOG_W-1:0] i_n_log2,
    output logic [(1<<N_MAX_LOG2)-1:0] o_y
);

  import rsl_polar_pkg::SUBBLOCK_PATTERN;

  localparam int N_CODE_MAX = 1 << N_MAX_LOG2;
  localparam int FIRST_STAGES = N_MAX_LOG2 / 2;
  localparam int SUBBLOCKS_LOG2 = 5;

  typedef logic [N_CODE_MAX-1:0] vector_t;

  function automatic vector_t butterflies(input vector_t value, input int first, input int last);
    vector_t result;
    result = value;
    for (int stage = first; stage < last; stage++) begin
      for (int n = 0; n < N_CODE_MAX; n++) begin
        if (((n >> stage) & 1) == 0) result[n] = result[n] ^ result[n+(1<<stage)];
      end
    end
    return result;
  endfunction

  vector_t half_r;
  vector_t x;
  vector_t y;
  vector_t y_r;

  always_ff @(posedge i_clk) begin
    if (i_first_load) half_r <= butterflies(i_u, 0, FIRST_STAGES);
  end

  assign x = butterflies(half_r, FIRST_STAGES, N_MAX_LOG2);

  // y(n) = x(J(n)), one candidate source per N
  always_comb begin
    y = '0;
    for (int n_log2 = SUBBLOCKS_LOG2; n_log2 <= N_MAX_LOG2; n_log2++) begin
      for (int n = 0; n < (1 << n_log2); n++) begin
        if (i_n_log2 == N_LOG_W'(n_log2)) begin
          y[n] = x[(int'(SUBBLOCK_PATTERN[n>>(n_log2-SUBBLOCKS_LOG2)])<<(n_log2-SUBBLOCKS_LOG2))|
                   (n&((1<<(n_log2-SUBBLOCKS_LOG2))-1))];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_second_load) y_r <= y;
  end

  assign o_y = y_r;

endmodule
