// Realgar-SCL widths, descriptor and record formats, unit interface types

package rsl_pkg;

  // Decoder core
  localparam int LIST_SIZE = 8;
  localparam int PATH_W = 3;
  localparam int N_MAX = 512;
  localparam int LOG_N_MAX = 9;
  localparam int LOG_N_MIN = 5;
  localparam int N_LOG_W = 4;
  localparam int IN_LLR_W = 6;
  localparam int SUM_LLR_W = 7;
  localparam int LLR_W = 8;
  localparam int LLR_MAX = 127;
  localparam int PM_W = 10;
  localparam int PM_MAX = 1023;
  localparam int FRAMES = 2;
  localparam int FRAME_W = 1;
  localparam int MOTHER_BUFFERS = 3;
  localparam int CRC_W = 24;
  localparam int CRC_ROWS = 188;
  localparam int RNTI_SLOTS = 4;
  localparam int RNTI_W = 16;
  localparam int A_MAX = 140;
  localparam int A_W = 8;
  localparam int K_MAX = 164;
  localparam int K_W = 8;
  localparam int E_W = 11;
  localparam int E_MAX = 1728;
  localparam int PBCH_A = 32;
  localparam int PBCH_E = 864;
  localparam int PBCH_UNITS = 8;
  // Payload bits a''(6) and a''(24) that the SFN check compares
  localparam int SFN_INDEX_LOW = 6;
  localparam int SFN_INDEX_HIGH = 24;

  // PBCH history: four entries of one burst's mother-code LLRs each
  localparam int HIST_ENTRIES = 4;
  localparam int HIST_ENTRY_W = 2;
  localparam int BURST_TAG_W = 8;
  localparam int DIFF_WORD_W = 32;
  localparam int HIST_SUM_W = 11;

  // Adaptive list: a first pass at a list of two, a second at the full list.
  // Outcomes and records give the list size as a number.
  localparam int FIRST_PASS_LIST = 2;
  localparam int LIST_FIELD_W = 4;

  // All-frozen node flags of stages 2 to 8, one vector per code
  localparam int FROZEN_NODE_STAGE_LO = 2;
  localparam int FROZEN_NODE_STAGE_HI = 8;
  localparam int FROZEN_NODES = 254;

  // Offset of stage s in the all-frozen node vector
  function automatic int frozen_node_offset(input int stage);
    int offset;
    offset = 0;
    for (int s = FROZEN_NODE_STAGE_LO; s < stage; s++) begin
      offset += N_MAX >> s;
    end
    return offset;
  endfunction

  // Fast nodes: node types of stages 2 to 8, in the same order as the
  // all-frozen node vector
  localparam int NODE_TYPE_W = 3;

  typedef enum logic [NODE_TYPE_W-1:0] {
    NODE_MIXED = 3'd0,
    NODE_RATE0 = 3'd1,
    NODE_REP   = 3'd2,
    NODE_RATE1 = 3'd3,
    NODE_SPC   = 3'd4
  } node_type_e;

  // Rate-1 and SPC nodes are decoded whole at stages 2 to 4, repetition
  // nodes at every stage from 2 up
  localparam int FAST_STAGE_LO = 2;
  localparam int FAST_STAGE_HI = 4;
  localparam int NODE_LLRS = 16;
  localparam int NODE_POS_W = 4;
  localparam int NODE_MAG_W = 7;
  localparam int NODE_SUM_W = 16;

  // Sort cost of one path, and the penalty each candidate carries
  localparam int COST_W = 10;
  localparam int COST_MAX = 1023;

  // Gather to rate recovery
  localparam int GATHER_LLRS = 16;

  // Candidate table and slots
  localparam int TABLE_ENTRIES = 64;
  localparam int ENTRY_W = 6;
  localparam int GEN_W = 4;
  localparam int SLOT_CONTEXTS = 2;
  localparam int SLOT_W = 16;
  localparam int SLOT_TAG_W = 8;
  localparam int DEADLINE_W = 32;
  localparam int RING_INDEX_W = 16;
  localparam int CYCLES_W = 24;
  localparam int TAG_W = 8;

  // LLR buffer
  localparam int LLR_UNITS = 336;
  localparam int UNIT_W = 9;
  localparam int UNIT_LLRS = 108;
  localparam int UNIT_BEATS = 9;
  localparam int BEAT_LLRS = 12;
  localparam int REGIONS = 8;
  localparam int REGION_W = 3;
  localparam int REGION_UNIT_W = 8;
  localparam int AL_W = 5;

  // Demodulator stream
  localparam int DEMOD_DATA_W = BEAT_LLRS * IN_LLR_W;
  localparam int DEMOD_USER_W = REGION_W + REGION_UNIT_W + SLOT_TAG_W;

  typedef struct packed {
    logic [SLOT_TAG_W-1:0]    slot_tag;
    logic [REGION_UNIT_W-1:0] unit;
    logic [REGION_W-1:0]      region;
  } demod_user_t;

  // Uplink stream
  localparam int UPLINK_DATA_W = 8;
  localparam int UPLINK_USER_W = 12;

  typedef struct packed {
    logic [3:0]       valid_bits;
    logic [TAG_W-1:0] tag;
  } uplink_user_t;

  // UCI encoder
  localparam int UCI_A_MIN = 12;
  localparam int UCI_A_MAX = 1706;
  localparam int UCI_A_W = 11;
  localparam int UCI_K_W = 10;
  localparam int UCI_E_MAX = 8192;
  localparam int UCI_E_W = 14;
  localparam int UCI_JOB_E_W = 15;
  localparam int UCI_N_MAX = 1024;

  // Two code blocks when A >= 1,013, or A >= 360 and E >= 1,088
  localparam int UCI_SEGMENT_A = 360;
  localparam int UCI_SEGMENT_E = 1088;
  localparam int UCI_SEGMENT_A_ALWAYS = 1013;

  // AXI4 master
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 2;
  localparam int AXI_LEN_W = 8;
  localparam logic [AXI_ID_W-1:0] AXI_ID_JOB = 2'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_PAYLOAD = 2'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RESULT = 2'd0;

  // APB4 slave
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Descriptors and records are two AXI beats
  localparam int DESC_W = 256;
  localparam int DESC_BYTES = 32;

  typedef enum logic [3:0] {
    DESC_NONE       = 4'd0,
    DESC_SLOT_OPEN  = 4'd1,
    DESC_DCI        = 4'd2,
    DESC_PBCH       = 4'd3,
    DESC_UCI        = 4'd4,
    DESC_SLOT_CLOSE = 4'd5
  } desc_kind_e;

  typedef struct packed {
    logic [180:0]          reserved2;
    logic                  adaptive_list;
    logic                  fast_nodes;
    logic                  mode_valid;
    logic [REGIONS-1:0]    region_mask;
    logic [DEADLINE_W-1:0] deadline;
    logic [SLOT_W-1:0]     slot;
    logic [TAG_W-1:0]      tag;
    logic [3:0]            reserved0;
    desc_kind_e            kind;
  } slot_open_desc_t;

  typedef struct packed {
    logic [223:0]      reserved2;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    logic [3:0]        reserved0;
    desc_kind_e        kind;
  } slot_close_desc_t;

  typedef struct packed {
    logic [63:0]              reserved5;
    logic [RNTI_W-1:0]        rnti3;
    logic [RNTI_W-1:0]        rnti2;
    logic [RNTI_W-1:0]        rnti1;
    logic [RNTI_W-1:0]        rnti0;
    logic [31:0]              reserved4;
    logic [REGION_UNIT_W-1:0] link_unit;
    logic [3:0]               reserved3;
    logic [REGION_W-1:0]      link_region;
    logic                     link_en;
    logic [A_W-1:0]           a1;
    logic [A_W-1:0]           a0;
    logic [4:0]               reserved2;
    logic [E_W-1:0]           e;
    logic [4:0]               reserved1b;
    logic [2:0]               rnti_count;
    logic [2:0]               reserved1a;
    logic [AL_W-1:0]          al;
    logic [REGION_UNIT_W-1:0] first_unit;
    logic [4:0]               reserved0b;
    logic [REGION_W-1:0]      region;
    logic [TAG_W-1:0]         tag;
    logic [3:0]               reserved0;
    desc_kind_e               kind;
  } dci_desc_t;

  typedef struct packed {
    logic [HIST_ENTRIES-1:0][DIFF_WORD_W-1:0] diff_word;
    logic [31:0]                              reserved3;
    logic [HIST_ENTRIES-1:0][BURST_TAG_W-1:0] diff_tag;
    logic [8:0]                               reserved2b;
    logic [1:0]                               sfn_bits;
    logic                                     sfn_check;
    logic [HIST_ENTRIES-1:0]                  combine_mask;
    logic [BURST_TAG_W-1:0]                   keep_tag;
    logic [4:0]                               reserved2a;
    logic [HIST_ENTRY_W-1:0]                  keep_entry;
    logic                                     keep;
    logic [REGION_UNIT_W-1:0]                 first_unit;
    logic [4:0]                               reserved0b;
    logic [REGION_W-1:0]                      region;
    logic [TAG_W-1:0]                         tag;
    logic [3:0]                               reserved0;
    desc_kind_e                               kind;
  } pbch_desc_t;

  // History request of a pbch decode; sfn_bits[0] is a''(6), [1] a''(24)
  typedef struct packed {
    logic                                     keep;
    logic [HIST_ENTRY_W-1:0]                  keep_entry;
    logic [BURST_TAG_W-1:0]                   keep_tag;
    logic [HIST_ENTRIES-1:0]                  combine_mask;
    logic [HIST_ENTRIES-1:0][BURST_TAG_W-1:0] diff_tag;
    logic [HIST_ENTRIES-1:0][DIFF_WORD_W-1:0] diff_word;
  } hist_request_t;

  // What a history pass did, for the record
  typedef struct packed {
    logic                    kept;
    logic [HIST_ENTRIES-1:0] combined_mask;
  } hist_report_t;

  typedef struct packed {
    logic [87:0]             reserved3;
    logic [AXI_ADDR_W-1:0]   address;
    logic [31:0]             reserved2;
    logic                    reserved1b;
    logic [UCI_JOB_E_W-1:0]  e;
    logic [4:0]              reserved1a;
    logic [UCI_A_W-1:0]      a;
    logic [47:0]             reserved0b;
    logic [TAG_W-1:0]        tag;
    logic [3:0]              reserved0;
    desc_kind_e              kind;
  } uci_desc_t;

  typedef enum logic [3:0] {
    REC_NONE      = 4'd0,
    REC_RESULT    = 4'd1,
    REC_SLOT_DONE = 4'd2,
    REC_UCI_DONE  = 4'd3
  } rec_kind_e;

  typedef enum logic [3:0] {
    STATUS_OK    = 4'd0,
    STATUS_NODCI = 4'd1,
    STATUS_LATE  = 4'd2,
    STATUS_ERROR = 4'd3
  } status_e;

  localparam int PAYLOAD_FIELD_W = 144;

  typedef struct packed {
    logic [PAYLOAD_FIELD_W-1:0] payload;
    logic [CYCLES_W-1:0]        cycles;
    logic [LIST_FIELD_W-1:0]    list_size;
    logic                       adaptive_list;
    logic                       fast_nodes;
    logic [PM_W-1:0]            metric;
    logic [A_W-1:0]             a;
    logic [RNTI_W-1:0]          rnti;
    logic [RING_INDEX_W-1:0]    ring_index;
    logic [SLOT_W-1:0]          slot;
    logic [TAG_W-1:0]           tag;
    status_e                    status;
    rec_kind_e                  kind;
  } result_rec_t;

  typedef struct packed {
    logic [159:0]            reserved2;
    logic [7:0]              error_count;
    logic [7:0]              late_count;
    logic [7:0]              nodci_count;
    logic [7:0]              ok_count;
    logic [13:0]             reserved1;
    logic                    adaptive_list;
    logic                    fast_nodes;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [SLOT_W-1:0]       slot;
    logic [TAG_W-1:0]        tag;
    status_e                 status;
    rec_kind_e               kind;
  } slot_done_rec_t;

  typedef struct packed {
    logic [143:0]            reserved2;
    logic [CYCLES_W-1:0]     cycles;
    logic [39:0]             reserved1;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [SLOT_W-1:0]       reserved0;
    logic [TAG_W-1:0]        tag;
    status_e                 status;
    rec_kind_e               kind;
  } uci_done_rec_t;

  // Register map (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS  = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE  = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CAUSE   = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_SIZE    = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_PROD    = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_CONS    = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RES_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_RES_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_RES_SIZE    = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_RES_PROD    = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RES_CONS    = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_REGION0     = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DECODES = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SHARED  = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LATE    = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROPPED = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SECOND  = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_HIST_VALID  = 12'h114;

  localparam logic [31:0] RSL_ID_VALUE = 32'h5253_4C01;

  // Control bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_EARLY_TERM = 1;
  localparam int CTRL_SOFT_RESET = 2;
  localparam int CTRL_FAST_NODES = 3;
  localparam int CTRL_ADAPTIVE_LIST = 4;

  // Status bits
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_SOFT_RESET_BUSY = 1;
  localparam int STATUS_JOB_HALTED = 2;
  localparam int STATUS_RES_HALTED = 3;

  // Interrupt bits
  localparam int IRQ_RESULT = 0;
  localparam int IRQ_SLOT_DONE = 1;
  localparam int IRQ_ERROR = 2;
  localparam int IRQ_UCI_DONE = 3;
  localparam int IRQ_BITS = 4;

  // Error cause bits
  localparam int ERR_JOB_AXI = 0;
  localparam int ERR_RES_AXI = 1;
  localparam int ERR_PAYLOAD_AXI = 2;
  localparam int ERR_STREAM0_DROP = 3;
  localparam int ERR_STREAM1_DROP = 4;
  localparam int ERR_BAD_DESC = 5;
  localparam int ERR_BITS = 6;

  // Dispatch tag: slot context, table entry, size index and generation
  typedef struct packed {
    logic               slot_ctx;
    logic [ENTRY_W-1:0] entry;
    logic               size_index;
    logic [GEN_W-1:0]   gen;
  } dec_tag_t;

  typedef enum logic {
    DEC_DCI  = 1'b0,
    DEC_PBCH = 1'b1
  } dec_kind_e;

  // One decode, as dispatched by the sequencer
  typedef struct packed {
    dec_tag_t                          tag;
    dec_kind_e                         kind;
    logic [UNIT_W-1:0]                 base_unit;
    logic [AL_W-1:0]                   units;
    logic                              link_en;
    logic [UNIT_W-1:0]                 link_base_unit;
    logic [E_W-1:0]                    e;
    logic [A_W-1:0]                    a;
    logic [RNTI_SLOTS-1:0]             rnti_valid;
    logic [RNTI_SLOTS-1:0][RNTI_W-1:0] rnti;
    logic                              early_term;
    logic                              fast_nodes;
    logic                              adaptive_list;
    logic                              sfn_check;
    logic [1:0]                        sfn_bits;
    hist_request_t                     hist;
  } dec_job_t;

  typedef enum logic [1:0] {
    OUTCOME_OK    = 2'd0,
    OUTCOME_NODCI = 2'd1,
    OUTCOME_ERROR = 2'd2
  } outcome_e;

  // One finished decode; payload bit k holds a(k)
  typedef struct packed {
    dec_tag_t              tag;
    outcome_e              status;
    logic [RNTI_SLOTS-1:0] ok_mask;
    logic [PM_W-1:0]       metric;
    logic                  early_stop;
    logic [LIST_FIELD_W-1:0] list_size;
    logic [A_MAX-1:0]      payload;
  } dec_outcome_t;

  // Code tables of one decode, built by the constructor
  typedef struct packed {
    logic                          error;
    logic [N_LOG_W-1:0]            n_log2;
    logic [K_W-1:0]                k;
    logic [A_W-1:0]                a;
    dec_kind_e                     kind;
    logic [CRC_W-1:0]              crc_init;
    logic [N_MAX-1:0]              frozen;
    logic [FROZEN_NODES-1:0]       frozen_node;
    node_type_e [FROZEN_NODES-1:0] node_type;
    logic [K_MAX-1:0][K_W-1:0]     info_index;
  } code_tables_t;

  // Mother code size of TS 38.212 section 5.3.1 (n_max 9)
  function automatic logic [N_LOG_W-1:0] mother_code_log2(input logic [K_W-1:0] k,
                                                          input logic [E_W-1:0] e);
    logic [N_LOG_W-1:0] ceil_log2_e;
    logic [N_LOG_W-1:0] n1;
    logic [N_LOG_W-1:0] n2;
    logic [N_LOG_W-1:0] n;
    ceil_log2_e = '0;
    for (int i = 0; i <= E_W; i++) begin
      if ((32'd1 << i) < 32'(e)) ceil_log2_e = N_LOG_W'(i + 1);
    end
    n1 = ceil_log2_e;
    if ((32'd8 * 32'(e) <= 32'd9 * (32'd1 << (ceil_log2_e - 1))) &&
        (32'd16 * 32'(k) < 32'd9 * 32'(e))) begin
      n1 = ceil_log2_e - 1'b1;
    end
    n2 = '0;
    for (int i = 0; i <= K_W + 3; i++) begin
      if ((32'd1 << i) < 32'd8 * 32'(k)) n2 = N_LOG_W'(i + 1);
    end
    n = (n2 < n1) ? n2 : n1;
    if (n > N_LOG_W'(LOG_N_MAX)) n = N_LOG_W'(LOG_N_MAX);
    if (n < N_LOG_W'(LOG_N_MIN)) n = N_LOG_W'(LOG_N_MIN);
    return n;
  endfunction

  // Bit selection mode of TS 38.212 section 5.4.1.2, sized for the UCI codes too
  typedef enum logic [1:0] {
    SELECT_REPEAT  = 2'd0,
    SELECT_PUNCTURE = 2'd1,
    SELECT_SHORTEN = 2'd2
  } select_mode_e;

  function automatic select_mode_e select_mode(input logic [N_LOG_W-1:0] n_log2,
                                               input logic [UCI_A_W-1:0] k,
                                               input logic [UCI_E_W-1:0] e);
    if (32'(e) >= (32'd1 << n_log2)) return SELECT_REPEAT;
    if (32'd16 * 32'(k) <= 32'd7 * 32'(e)) return SELECT_PUNCTURE;
    return SELECT_SHORTEN;
  endfunction

endpackage
