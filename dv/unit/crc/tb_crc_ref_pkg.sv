// CRC24C arithmetic of the CRC unit benches' references
package tb_crc_ref_pkg;

  import rsl_pkg::CRC_W;

  // gCRC24C of TS 38.212 section 5.1, with its x^24 term
  localparam logic [CRC_W:0] GENERATOR = 25'h1B2B117;

  // Bit d is the coefficient of x^d
  function automatic logic [CRC_W-1:0] crc_row(input int r);
    logic [CRC_W:0] value;
    value = 1;
    for (int i = 0; i < r; i++) begin
      value = value << 1;
      if (value[CRC_W]) value = value ^ GENERATOR;
    end
    return value[CRC_W-1:0];
  endfunction

  function automatic logic [CRC_W-1:0] crc_shift(input logic [CRC_W-1:0] register, input bit b);
    logic feedback;
    feedback = register[CRC_W-1] ^ b;
    register = register << 1;
    if (feedback) register = register ^ GENERATOR[CRC_W-1:0];
    return register;
  endfunction

  // Register after 24 ones and A zeros
  function automatic logic [CRC_W-1:0] dci_init(input int a);
    logic [CRC_W-1:0] register;
    register = '0;
    for (int i = 0; i < CRC_W; i++) register = crc_shift(register, 1'b1);
    for (int i = 0; i < a; i++) register = crc_shift(register, 1'b0);
    return register;
  endfunction

endpackage
