// UCI encoder widths and the hand-off between its front and back ends

package rsl_uci_pkg;

  import rsl_pkg::*;

  // Code sizes
  localparam int UCI_N_LOG_MAX = 10;
  localparam int UCI_CRC_SHORT_W = 6;
  localparam int UCI_CRC_LONG_W = 11;
  localparam int UCI_CRC_LONG_A_MIN = 20;
  localparam int UCI_PC_BITS = 3;
  localparam int UCI_PC_K_MIN = 18;
  localparam int UCI_PC_K_MAX = 25;
  localparam int UCI_PC_WM_LIMIT = 192;

  // Payload fetch, 128-bit beats
  localparam int UCI_PAY_BEATS_MAX = 8;
  localparam int UCI_PAY_BEAT_W = 4;

  // Coded-bit interleaver and output buffer
  localparam int UCI_T_MAX = 128;
  localparam int UCI_T_W = 8;
  localparam int UCI_BUFFER_WIDTH = 64;
  localparam int UCI_BUFFER_HALF_WORDS = UCI_E_MAX / UCI_BUFFER_WIDTH;
  localparam int UCI_BUFFER_WORDS = 2 * UCI_BUFFER_HALF_WORDS;

  // One encoded code block from the front end. The codeword bits travel
  // beside it, y(n) of TS 38.212 section 5.4.1.1 in bit n and zero from N up.
  // A two-segment job hands over segment 0 and then segment 1, each with the
  // segment's E_r in e, or a single code with error set. e_odd marks a
  // two-segment job whose E is odd, so its packet ends with one zero bit.
  typedef struct packed {
    logic [TAG_W-1:0]               tag;
    logic [RING_INDEX_W-1:0]        ring_index;
    logic [rsl_seq_pkg::TIME_W-1:0] admit_time;
    logic [UCI_E_W-1:0]             e;
    logic [N_LOG_W-1:0]             n_log2;
    select_mode_e                   mode;
    logic                           two_segments;
    logic                           segment;
    logic                           e_odd;
    logic                           error;
  } uci_code_t;

endpackage
