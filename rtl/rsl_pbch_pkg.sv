// Constants of the fixed PBCH code (K = 56, E = 864, N = 512), derived from rsl_polar_pkg

package rsl_pbch_pkg;

  import rsl_pkg::N_MAX;
  import rsl_pkg::CRC_W;
  import rsl_pkg::PBCH_A;
  import rsl_polar_pkg::RELIABILITY;
  import rsl_polar_pkg::INTERLEAVER;
  import rsl_polar_pkg::CRC24C_ROW;
  import rsl_polar_pkg::RELIABILITY_LENGTH;
  import rsl_polar_pkg::INTERLEAVER_LENGTH;

  // Code sizes
  localparam int PBCH_K = PBCH_A + CRC_W;
  localparam int PBCH_N = N_MAX;
  localparam int PBCH_BIT_W = $clog2(PBCH_K);
  localparam int PBCH_POSITION_W = $clog2(PBCH_N);

  // Code word unit: a register after the CRC and placement, and one after the transform
  localparam int PBCH_CODE_LATENCY = 2;

  typedef logic [PBCH_BIT_W-1:0] pbch_interleaver_t[PBCH_K];
  typedef logic [PBCH_POSITION_W-1:0] pbch_positions_t[PBCH_K];
  typedef logic [CRC_W-1:0] pbch_crc_rows_t[PBCH_A];

  // Pi at K = 56: the entries of the K = 164 table from 164 - K up, in order, less 164 - K
  function automatic pbch_interleaver_t pbch_interleaver();
    pbch_interleaver_t table_out;
    int count;
    count = 0;
    for (int index = 0; index < INTERLEAVER_LENGTH; index++) begin
      if (int'(INTERLEAVER[index]) >= INTERLEAVER_LENGTH - PBCH_K) begin
        table_out[count] = PBCH_BIT_W'(int'(INTERLEAVER[index]) - (INTERLEAVER_LENGTH - PBCH_K));
        count++;
      end
    end
    return table_out;
  endfunction

  // The K most reliable indices below N, read back in increasing index order.
  // Nothing is pre-frozen because E >= N (repetition).
  function automatic pbch_positions_t pbch_info_positions();
    pbch_positions_t table_out;
    logic [PBCH_N-1:0] information;
    int count;
    information = '0;
    count = 0;
    for (int index = RELIABILITY_LENGTH - 1; index >= 0; index--) begin
      if (int'(RELIABILITY[index]) < PBCH_N && count < PBCH_K) begin
        information[PBCH_POSITION_W'(RELIABILITY[index])] = 1'b1;
        count++;
      end
    end
    count = 0;
    for (int position = 0; position < PBCH_N; position++) begin
      if (information[position]) begin
        table_out[count] = PBCH_POSITION_W'(position);
        count++;
      end
    end
    return table_out;
  endfunction

  // CRC24C with a zero register. Word bit i is the payload bit that enters
  // i-th, so it weighs x^(K - 1 - i) and adds row K - 1 - i to the remainder,
  // whose bit 23 - j is parity bit p(j) = c(A + j).
  function automatic pbch_crc_rows_t pbch_crc_rows();
    pbch_crc_rows_t table_out;
    for (int bit_index = 0; bit_index < PBCH_A; bit_index++) begin
      table_out[bit_index] = CRC24C_ROW[PBCH_K-1-bit_index];
    end
    return table_out;
  endfunction

  localparam pbch_interleaver_t PBCH_INTERLEAVER = pbch_interleaver();
  localparam pbch_positions_t PBCH_INFO_POSITION = pbch_info_positions();
  localparam pbch_crc_rows_t PBCH_CRC_ROW = pbch_crc_rows();

endpackage
