// Dispatcher of the candidate table
//
// Of the decodes that are pending, whose units are ready and whose slot is
// eligible, we pick the one of the oldest entry through the age matrix, size
// 0 before size 1, and register the pick. One cycle later the pick is loaded
// into the job register if the decode is still pending and fewer than three
// decodes are in flight. The table marks the decode running from the load.
module rsl_seq_dispatch
  import rsl_seq_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    // Entry state
    input logic [ENTRIES-1:0][DEC_SIZES-1:0] i_pending,
    input logic [ENTRIES-1:0][1:0] i_ready,
    input logic [ENTRIES-1:0] i_start_hold,
    input logic [ENTRIES-1:0][ENTRIES-1:0] i_older,
    input logic [ENTRIES-1:0] i_ctx,
    input logic [ENTRIES-1:0][rsl_pkg::GEN_W-1:0] i_gen,
    input geometry_t [ENTRIES-1:0] i_geometry,
    input logic [ENTRIES-1:0][DEC_SIZES-1:0][rsl_pkg::A_W-1:0] i_a,
    input rnti_set_t [ENTRIES-1:0][DEC_SIZES-1:0] i_dec_rnti,
    input logic [ENTRIES-1:0][DEC_SIZES-1:0][rsl_pkg::RNTI_SLOTS-1:0] i_dec_valid,
    // Slot contexts and modes
    input logic [rsl_pkg::REGIONS-1:0][rsl_pkg::UNIT_W-1:0] i_region_base,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_slot_eligible,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_expire,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_abort_fire,
    input logic i_dispatch_hold,
    input logic i_early_term,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_slot_fast_nodes,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0] i_slot_adaptive_list,
    // Pick, with the history request read for it
    output logic o_pick_valid,
    output logic [INDEX_W-1:0] o_pick_entry,
    input hist_job_t i_pick_hist,
    // Load of the job register
    output logic o_load,
    output logic [INDEX_W-1:0] o_load_entry,
    output logic o_load_size,
    // Accepted outcome
    input logic i_outcome_take,
    input logic i_outcome_ctx,
    // Job to gather
    output logic o_job_valid,
    input logic i_job_ready,
    output rsl_pkg::dec_job_t o_job,
    output logic o_decode_started
);

  import rsl_pkg::*;

  function automatic logic [UNIT_W-1:0] buffer_unit(input logic [UNIT_W-1:0] base,
                                                    input logic [REGION_UNIT_W-1:0] unit);
    return base + UNIT_W'(unit);
  endfunction

  logic     [      ENTRIES-1:0][  DEC_SIZES-1:0] eligible;
  logic     [      ENTRIES-1:0]                  request;
  logic     [      INDEX_W-1:0]                  dispatch_index;

  logic                                          select_valid_r;
  logic                                          select_valid_nxt;
  logic     [      INDEX_W-1:0]                  select_entry_r;
  logic     [      INDEX_W-1:0]                  select_entry_nxt;
  logic                                          select_size_r;
  logic                                          select_size_nxt;
  logic                                          job_valid_r;
  logic                                          job_valid_nxt;
  dec_job_t                                      job_r;
  dec_job_t                                      job_nxt;
  logic     [SLOT_CONTEXTS-1:0][IN_FLIGHT_W-1:0] in_flight_r;
  logic     [SLOT_CONTEXTS-1:0][IN_FLIGHT_W-1:0] in_flight_nxt;
  logic     [    IN_FLIGHT_W:0]                  in_flight_total;
  logic                                          job_load;
  logic                                          job_taken_r;

  assign in_flight_total = (IN_FLIGHT_W + 1)'(in_flight_r[0]) + (IN_FLIGHT_W + 1)'(in_flight_r[1]);

  // Eligibility
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < DEC_SIZES; s++) begin
        eligible[i][s] = i_pending[i][s] && i_ready[i][0] &&
            (i_ready[i][1] || !i_geometry[i].link_en) &&
            i_slot_eligible[i_ctx[i]] && !i_start_hold[i];
      end
      request[i] = |eligible[i];
    end
  end

  // Oldest eligible entry
  rsl_seq_oldest #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_oldest (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_check  (1'b1),
      .i_request(request),
      .i_older  (i_older),
      .o_index  (dispatch_index)
  );

  assign job_load = select_valid_r && !job_valid_r && i_pending[select_entry_r][select_size_r] &&
      !i_dispatch_hold && !i_expire[i_ctx[select_entry_r]] &&
      (in_flight_total < (IN_FLIGHT_W + 1)'(IN_FLIGHT_MAX));

  // Pick, then load
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    geometry_t load_geometry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic load_ctx;

    load_geometry    = i_geometry[select_entry_r];
    load_ctx         = i_ctx[select_entry_r];

    select_valid_nxt = select_valid_r;
    select_entry_nxt = select_entry_r;
    select_size_nxt  = select_size_r;
    job_valid_nxt    = job_valid_r;
    job_nxt          = job_r;
    in_flight_nxt    = in_flight_r;

    // A job whose slot expires before gather takes it is dropped, so the
    // abort need not wait for it
    if (job_valid_r && (i_job_ready || i_expire[job_r.tag.slot_ctx])) begin
      job_valid_nxt = 1'b0;
    end

    if (job_load) begin
      job_valid_nxt = 1'b1;
      job_nxt.tag.slot_ctx = load_ctx;
      job_nxt.tag.entry = ENTRY_W'(select_entry_r);
      job_nxt.tag.size_index = select_size_r;
      job_nxt.tag.gen = i_gen[select_entry_r];
      job_nxt.kind = load_geometry.kind;
      job_nxt.base_unit =
          buffer_unit(i_region_base[load_geometry.region], load_geometry.first_unit);
      job_nxt.units = load_geometry.level;
      job_nxt.link_en = load_geometry.link_en;
      job_nxt.link_base_unit =
          buffer_unit(i_region_base[load_geometry.link_region], load_geometry.link_unit);
      job_nxt.e = load_geometry.e;
      job_nxt.a = i_a[select_entry_r][select_size_r];
      job_nxt.rnti_valid = i_dec_valid[select_entry_r][select_size_r];
      job_nxt.rnti = i_dec_rnti[select_entry_r][select_size_r];
      job_nxt.early_term = i_early_term;
      job_nxt.fast_nodes = i_slot_fast_nodes[load_ctx];
      job_nxt.adaptive_list = i_slot_adaptive_list[load_ctx];
      job_nxt.sfn_check = i_pick_hist.sfn_check;
      job_nxt.sfn_bits = i_pick_hist.sfn_bits;
      job_nxt.hist = i_pick_hist.request;
      in_flight_nxt[load_ctx] = in_flight_r[load_ctx] + 1'b1;
    end

    if (select_valid_r && (job_load || !job_valid_r)) begin
      select_valid_nxt = 1'b0;
    end

    if (!select_valid_r && !job_valid_r && (|request) && !i_dispatch_hold) begin
      select_valid_nxt = 1'b1;
      select_entry_nxt = dispatch_index;
      select_size_nxt  = !eligible[dispatch_index][0];
    end

    // In flight until the outcome is accepted or the context aborts
    if (i_outcome_take) begin
      in_flight_nxt[i_outcome_ctx] = in_flight_nxt[i_outcome_ctx] - 1'b1;
    end

    for (int c = 0; c < SLOT_CONTEXTS; c++) begin
      if (i_abort_fire[c]) in_flight_nxt[c] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      select_valid_r <= 1'b0;
      job_valid_r    <= 1'b0;
      in_flight_r    <= '0;
    end else begin
      select_valid_r <= select_valid_nxt;
      job_valid_r    <= job_valid_nxt;
      in_flight_r    <= in_flight_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    select_entry_r <= select_entry_nxt;
    select_size_r  <= select_size_nxt;
    job_r          <= job_nxt;
  end

  // A decode counts as started once gather takes it, because a job whose slot
  // expires in the job register never runs. Registered to keep gather's ready
  // off the path to the host's counters.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      job_taken_r <= 1'b0;
    end else begin
      job_taken_r <= job_valid_r && i_job_ready;
    end
  end

  assign o_pick_valid = select_valid_nxt;
  assign o_pick_entry = select_entry_nxt;
  assign o_load = job_load;
  assign o_load_entry = select_entry_r;
  assign o_load_size = select_size_r;
  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  assign o_decode_started = job_taken_r;

  // Assertions
`ifndef SYNTHESIS
  // No history candidate starts while an older one is still pending
  a_history_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      job_load |-> !i_start_hold[select_entry_r])
  else $error("rsl_seq_dispatch: history candidate dispatched ahead of an older one");

  a_dispatch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      job_load |-> i_ready[select_entry_r][0] &&
                   (i_ready[select_entry_r][1] || !i_geometry[select_entry_r].link_en))
  else $error("rsl_seq_dispatch: dispatch of a decode whose units are not ready");

  a_in_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      in_flight_total <= (IN_FLIGHT_W + 1)'(IN_FLIGHT_MAX))
  else $error("rsl_seq_dispatch: more than three decodes in flight");

  // A reset or clear of one edge is seen released by the disable, so this
  // check starts only in a cycle sampled out of both
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (i_rst_n && !i_clear && o_job_valid && !i_job_ready && !i_expire[o_job.tag.slot_ctx]) |=>
      (o_job_valid && $stable(
      o_job
  )))
  else $error("rsl_seq_dispatch: job changed while waiting");
`endif

endmodule
