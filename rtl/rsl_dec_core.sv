// Decoder core: rate recovery, code construction and the SC tree engine
module rsl_dec_core
  import rsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  dec_job_t i_job,

    input  logic                                         i_llr_valid,
    output logic                                         o_llr_ready,
    input  logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0] i_llr,
    input  logic                                         i_llr_last,

    input  logic i_abort_valid,
    input  logic i_abort_slot_ctx,
    output logic o_abort_busy,

    output logic         o_outcome_valid,
    input  logic         i_outcome_ready,
    output dec_outcome_t o_outcome,
    output logic         o_second_pass,

    output logic [FRAMES-1:0] o_frames_busy,

    output logic         [HIST_ENTRIES-1:0] o_hist_valid,
    output logic                            o_hist_report_valid,
    output dec_tag_t                        o_hist_report_tag,
    output hist_report_t                    o_hist_report
);

  localparam int BUFFER_W = $clog2(MOTHER_BUFFERS);

  logic                                                    construct_start;
  logic         [      BUFFER_W-1:0]                       construct_entry;
  logic         [MOTHER_BUFFERS-1:0][N_MAX-1:0][LLR_W-1:0] mother_llr;
  logic         [MOTHER_BUFFERS-1:0]                       mother_full;
  dec_job_t     [MOTHER_BUFFERS-1:0]                       mother_job;
  logic         [MOTHER_BUFFERS-1:0]                       mother_release;
  code_tables_t                                            tables          [MOTHER_BUFFERS];
  logic         [MOTHER_BUFFERS-1:0]                       tables_valid;
  logic         [MOTHER_BUFFERS-1:0]                       tables_release;

  // The constructor takes only A, E, kind and the slot context of the job,
  // and the engine keeps its own order of full buffers
  /* verilator lint_off UNUSEDSIGNAL */
  dec_job_t                                                construct_job;
  logic         [      BUFFER_W-1:0]                       mother_older;
  logic                                                    construct_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  rsl_rate_recover u_rate_recover (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_job_valid        (i_job_valid),
      .o_job_ready        (o_job_ready),
      .i_job              (i_job),
      .i_llr_valid        (i_llr_valid),
      .o_llr_ready        (o_llr_ready),
      .i_llr              (i_llr),
      .i_llr_last         (i_llr_last),
      .o_construct_start  (construct_start),
      .o_construct_entry  (construct_entry),
      .o_construct_job    (construct_job),
      .o_mother_llr       (mother_llr),
      .o_buffer_full      (mother_full),
      .o_buffer_job       (mother_job),
      .o_buffer_older     (mother_older),
      .i_release          (mother_release),
      .i_abort_valid      (i_abort_valid),
      .i_abort_slot_ctx   (i_abort_slot_ctx),
      .o_hist_valid       (o_hist_valid),
      .o_hist_report_valid(o_hist_report_valid),
      .o_hist_report_tag  (o_hist_report_tag),
      .o_hist_report      (o_hist_report)
  );

  rsl_code_construct u_code_construct (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_start         (construct_start),
      .i_entry         (construct_entry),
      .i_a             (construct_job.a),
      .i_e             (construct_job.e),
      .i_kind          (construct_job.kind),
      .i_slot_ctx      (construct_job.tag.slot_ctx),
      .i_abort_valid   (i_abort_valid),
      .i_abort_slot_ctx(i_abort_slot_ctx),
      .i_tables_release(tables_release),
      .o_tables        (tables),
      .o_tables_valid  (tables_valid),
      .o_busy          (construct_busy)
  );

  rsl_sc_engine u_engine (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_mother_llr    (mother_llr),
      .i_mother_full   (mother_full),
      .i_mother_job    (mother_job),
      .o_mother_release(mother_release),
      .i_tables        (tables),
      .i_tables_valid  (tables_valid),
      .o_tables_release(tables_release),
      .i_abort_valid   (i_abort_valid),
      .i_abort_slot_ctx(i_abort_slot_ctx),
      .o_abort_busy    (o_abort_busy),
      .o_outcome_valid (o_outcome_valid),
      .i_outcome_ready (i_outcome_ready),
      .o_outcome       (o_outcome),
      .o_second_pass   (o_second_pass),
      .o_frames_busy   (o_frames_busy)
  );

`ifndef SYNTHESIS
  // Abort busy lasts at most 8 cycles
  localparam int ABORT_BUSY_MAX = 8;

  int abort_busy_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_abort_busy) abort_busy_cycles <= 0;
    else abort_busy_cycles <= abort_busy_cycles + 1;
  end

  a_abort_busy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_busy_cycles < ABORT_BUSY_MAX);
`endif

endmodule
