// Sequencer and result writer channel formats

package rsl_seq_pkg;

  import rsl_pkg::*;

  localparam int DEC_SIZES = 2;
  localparam int RNTI_SLOT_W = 2;
  localparam int TIME_W = 32;
  localparam int IN_FLIGHT_MAX = 3;
  localparam int IN_FLIGHT_W = 2;
  localparam int CRC_LONG_A_MIN = 20;
  localparam int CRC_LONG_W = 11;
  localparam int CRC_SHORT_W = 6;
  localparam int UCI_PC_W = 3;

  // Decode key fields shared by every size of a candidate
  typedef struct packed {
    dec_kind_e                kind;
    logic [REGION_W-1:0]      region;
    logic [REGION_UNIT_W-1:0] first_unit;
    logic [AL_W-1:0]          level;
    logic [E_W-1:0]           e;
    logic                     link_en;
    logic [REGION_W-1:0]      link_region;
    logic [REGION_UNIT_W-1:0] link_unit;
  } geometry_t;

  // Candidate handed from admission to the table. A history candidate keeps
  // or combines PBCH history, and a solo candidate never shares a decode.
  typedef struct packed {
    logic                              slot_ctx;
    logic                              history;
    logic                              solo;
    geometry_t                         geometry;
    logic                              two_sizes;
    logic [DEC_SIZES-1:0][A_W-1:0]     a;
    logic [2:0]                        rnti_count;
    logic [RNTI_SLOTS-1:0][RNTI_W-1:0] rnti;
  } candidate_t;

  // What admission turns the head descriptor into
  typedef enum logic [2:0] {
    ACTION_OPEN,
    ACTION_CLOSE,
    ACTION_DECODE,
    ACTION_RECORD,
    ACTION_UCI,
    ACTION_UCI_ERROR
  } action_e;

  // History request and SFN check of a pbch decode, as stored per entry
  typedef struct packed {
    logic          sfn_check;
    logic [1:0]    sfn_bits;
    hist_request_t request;
  } hist_job_t;

  // History fields of a record: the keep entry and the report of the pass
  typedef struct packed {
    logic                    history;
    logic [HIST_ENTRY_W-1:0] keep_entry;
    hist_report_t            report;
  } hist_fields_t;

  // Staging commands from the sequencer to the result writer
  typedef enum logic [2:0] {
    STAGE_OPEN      = 3'd0,
    STAGE_MERGE     = 3'd1,
    STAGE_COMPLETE  = 3'd2,
    STAGE_RECORD    = 3'd3,
    STAGE_SLOT_DONE = 3'd4,
    STAGE_UCI_ERROR = 3'd5
  } stage_op_e;

  typedef enum logic [1:0] {
    RULE_BEST           = 2'd0,
    RULE_LATE_UNLESS_OK = 2'd1
  } complete_rule_e;

  typedef struct packed {
    stage_op_e               op;
    logic [ENTRY_W-1:0]      entry;
    logic                    slot_ctx;
    logic                    fast_nodes;
    logic                    adaptive_list;
    logic                    counted;
    status_e                 status;
    complete_rule_e          rule;
    logic [TAG_W-1:0]        tag;
    logic [SLOT_W-1:0]       slot;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [RNTI_W-1:0]       rnti;
    logic [A_W-1:0]          a;
    logic [PM_W-1:0]         metric;
    logic [LIST_FIELD_W-1:0] list_size;
    logic                    size_index;
    logic [RNTI_SLOT_W-1:0]  rnti_slot;
    logic                    started;
    logic [TIME_W-1:0]       start_time;
    hist_fields_t            hist;
    logic [A_MAX-1:0]        payload;
  } stage_cmd_t;

  // Record handed to the host, back from the writer to the sequencer
  typedef struct packed {
    logic               frees_entry;
    logic [ENTRY_W-1:0] entry;
    logic               ends_slot;
    logic               slot_ctx;
  } handoff_t;

  // UCI job to the encoder and its completion back to the writer
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [UCI_A_W-1:0]      a;
    logic [UCI_JOB_E_W-1:0]  e;
    logic [AXI_ADDR_W-1:0]   address;
    logic [TIME_W-1:0]       admit_time;
  } uci_job_t;

  typedef struct packed {
    status_e                 status;
    logic [TAG_W-1:0]        tag;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [TIME_W-1:0]       admit_time;
  } uci_done_t;

  // RNTI sets of decodes
  typedef logic [RNTI_SLOTS-1:0][RNTI_W-1:0] rnti_set_t;
  typedef logic [RNTI_SLOTS-1:0][RNTI_SLOT_W-1:0] rnti_map_t;

  // RNTI union of a decode's set with a candidate's RNTIs
  typedef struct packed {
    logic                  fits;
    rnti_set_t             rnti;
    logic [RNTI_SLOTS-1:0] valid;
    rnti_map_t             map;
  } rnti_union_t;

  // One bit per table entry. A smaller table passes its vectors zero-extended.
  typedef logic [TABLE_ENTRIES-1:0] entry_vector_t;

  // Lowest set bit of an entry vector, 0 when none is set
  function automatic logic [ENTRY_W-1:0] first_index(input entry_vector_t vector);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int i = TABLE_ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) index = ENTRY_W'(i);
    end
    return index;
  endfunction

  // Elapsed cycles between two readings of the free-running time, saturated
  function automatic logic [CYCLES_W-1:0] elapsed_cycles(input logic [TIME_W-1:0] now,
                                                         input logic [TIME_W-1:0] start);
    logic [TIME_W-1:0] difference;
    difference = now - start;
    if (difference[TIME_W-1:CYCLES_W] != '0) return '1;
    return difference[CYCLES_W-1:0];
  endfunction

endpackage
