// Proof harness: each admitted candidate gets exactly one record, at a table of four entries
module seq_formal
  import rsl_pkg::*;
  import rsl_seq_pkg::*;
#(
    parameter int ENTRIES = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           desc_valid,
    input logic         [         DESC_W-1:0]             desc,
    input logic         [   RING_INDEX_W-1:0]             desc_index,
    input logic                                           job_halted,
    input logic                                           fast_nodes,
    input logic                                           adaptive_list,
    input logic         [        REGIONS-1:0][UNIT_W-1:0] region_base,
    input logic         [        REGIONS-1:0][UNIT_W-1:0] region_count,
    input logic                                           range_ok,
    input logic                                           job_ready,
    input logic                                           abort_busy,
    input logic                                           outcome_valid,
    input dec_outcome_t                                   outcome,
    input logic                                           hist_report_valid,
    input dec_tag_t                                       hist_report_tag,
    input hist_report_t                                   hist_report,
    input logic                                           stage_ready,
    input logic                                           uci_ready,
    input logic                                           direct_room,
    input logic                                           take_valid,
    input logic                                           take_slot_done,
    input logic         [$clog2(ENTRIES)-1:0]             take_entry,
    input logic                                           take_ctx
);

  localparam int INDEX_W = $clog2(ENTRIES);

  logic                        desc_ready;
  logic                        claim_valid;
  logic       [   REGIONS-1:0] claim_regions;
  logic       [SLOT_TAG_W-1:0] claim_tag;
  logic                        release_valid;
  logic       [   REGIONS-1:0] release_regions;
  logic                        range_valid;
  logic       [    UNIT_W-1:0] range_base;
  logic       [      AL_W-1:0] range_count;
  logic       [SLOT_TAG_W-1:0] range_tag;
  logic                        job_valid;
  dec_job_t                    job;
  logic                        abort_valid;
  logic                        abort_slot_ctx;
  logic                        outcome_ready;
  logic                        stage_valid;
  stage_cmd_t                  stage;
  logic                        uci_valid;
  uci_job_t                    uci;
  logic                        count_decode;
  logic                        count_shared;
  logic                        count_late;
  logic                        bad_desc;
  logic       [     ENTRY_W:0] entries_used;
  logic       [           1:0] open_slots;
  logic                        busy;
  logic       [    TIME_W-1:0] time_now;
  logic                        handoff_valid_r = 1'b0;
  handoff_t                    handoff_r;

  rsl_slot_seq #(
      .TABLE_ENTRIES(ENTRIES)
  ) u_seq (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_clear          (1'b0),
      .i_desc_valid     (desc_valid),
      .o_desc_ready     (desc_ready),
      .i_desc           (desc),
      .i_desc_index     (desc_index),
      .i_job_halted     (job_halted),
      .i_early_term     (1'b0),
      .i_fast_nodes     (fast_nodes),
      .i_adaptive_list  (adaptive_list),
      .i_region_base    (region_base),
      .i_region_count   (region_count),
      .o_claim_valid    (claim_valid),
      .o_claim_regions  (claim_regions),
      .o_claim_tag      (claim_tag),
      .o_release_valid  (release_valid),
      .o_release_regions(release_regions),
      .o_range_valid    (range_valid),
      .o_range_base     (range_base),
      .o_range_count    (range_count),
      .o_range_tag      (range_tag),
      .i_range_ok       (range_ok),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (job),
      .o_abort_valid    (abort_valid),
      .o_abort_slot_ctx (abort_slot_ctx),
      .i_abort_busy     (abort_busy),
      .i_outcome_valid  (outcome_valid),
      .o_outcome_ready  (outcome_ready),
      .i_outcome        (outcome),
      .i_hist_report_valid(hist_report_valid),
      .i_hist_report_tag(hist_report_tag),
      .i_hist_report    (hist_report),
      .o_stage_valid    (stage_valid),
      .i_stage_ready    (stage_ready),
      .o_stage          (stage),
      .i_handoff_valid  (handoff_valid_r),
      .i_handoff        (handoff_r),
      .i_direct_room    (direct_room),
      .o_uci_valid      (uci_valid),
      .i_uci_ready      (uci_ready),
      .o_uci            (uci),
      .o_count_decode   (count_decode),
      .o_count_shared   (count_shared),
      .o_count_late     (count_late),
      .o_bad_desc       (bad_desc),
      .o_entries_used   (entries_used),
      .o_open_slots     (open_slots),
      .o_busy           (busy),
      .o_time           (time_now)
  );

  // Environment: reset first, the host holds a descriptor until it is taken
  logic started = 1'b0;
  logic held_valid = 1'b0;
  logic [DESC_W-1:0] held_desc;
  logic [RING_INDEX_W-1:0] held_index;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    held_valid <= desc_valid && !desc_ready && rst_n;
    held_desc <= desc;
    held_index <= desc_index;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (held_valid) assume (desc_valid && (desc == held_desc) && (desc_index == held_index));
  end

  // Record flag per entry: set by open, cleared by complete
  logic [ENTRIES-1:0] open_flag = '0;
  logic [ENTRIES-1:0] open_ctx = '0;
  logic stage_fire;
  logic [INDEX_W-1:0] stage_entry;

  assign stage_fire  = stage_valid && stage_ready && rst_n;
  assign stage_entry = INDEX_W'(stage.entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_flag <= '0;
    end else if (stage_fire) begin
      if (stage.op == STAGE_OPEN) begin
        open_flag[stage_entry] <= 1'b1;
        open_ctx[stage_entry]  <= stage.slot_ctx;
      end
      if (stage.op == STAGE_COMPLETE) open_flag[stage_entry] <= 1'b0;
    end
  end

  // Exactly once: no open over an open entry, no complete without an open,
  // and no slot_done while one of its candidates has no record
  always_ff @(posedge clk) begin
    if (started && rst_n && stage_fire) begin
      if (stage.op == STAGE_OPEN) assert (!open_flag[stage_entry]);
      if (stage.op == STAGE_COMPLETE) assert (open_flag[stage_entry]);
      if (stage.op == STAGE_MERGE) assert (open_flag[stage_entry]);
      if (stage.op == STAGE_SLOT_DONE) begin
        for (int e = 0; e < ENTRIES; e++) begin
          assert (!(open_flag[e] && (open_ctx[e] == stage.slot_ctx)));
        end
      end
    end
  end

  // Writer stand-in. A complete's record and a slot_done wait for the host,
  // which takes any waiting record at any time, a slot_done only after the
  // records of its slot. The hand-off follows one cycle after the take.
  logic [ENTRIES-1:0] record_waiting = '0;
  logic [SLOT_CONTEXTS-1:0] done_waiting = '0;
  logic [ENTRIES-1:0] reused = '0;
  logic take_record;
  logic take_done;
  logic ctx_records_waiting;

  always_comb begin
    ctx_records_waiting = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (record_waiting[e] && (open_ctx[e] == take_ctx)) ctx_records_waiting = 1'b1;
    end
  end

  assign take_record = take_valid && !take_slot_done && record_waiting[take_entry];
  assign take_done = take_valid && take_slot_done && done_waiting[take_ctx] && !ctx_records_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_waiting  <= '0;
      done_waiting    <= '0;
      handoff_valid_r <= 1'b0;
    end else begin
      if (take_record) record_waiting[take_entry] <= 1'b0;
      if (take_done) done_waiting[take_ctx] <= 1'b0;
      if (stage_fire && (stage.op == STAGE_COMPLETE)) record_waiting[stage_entry] <= 1'b1;
      if (stage_fire && (stage.op == STAGE_SLOT_DONE)) done_waiting[stage.slot_ctx] <= 1'b1;
      if (take_record) reused[take_entry] <= 1'b1;
      handoff_valid_r <= take_record || take_done;
    end
    handoff_r.frees_entry <= take_record;
    handoff_r.entry <= ENTRY_W'(take_entry);
    handoff_r.ends_slot <= take_done;
    handoff_r.slot_ctx <= take_ctx;
  end

  // An entry or a slot context is reused only after its record was handed back
  always_ff @(posedge clk) begin
    if (started && rst_n && stage_fire) begin
      if (stage.op == STAGE_OPEN) assert (!record_waiting[stage_entry]);
      if (stage.op == STAGE_COMPLETE) assert (!record_waiting[stage_entry]);
      if (stage.op == STAGE_SLOT_DONE) assert (!done_waiting[stage.slot_ctx]);
    end
  end

  // Gather's view of the regions. A region is claimed again only in a cycle
  // after gather has seen its release, never together with it.
  logic [REGIONS-1:0] region_held = '0;
  logic [REGIONS-1:0] region_released = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_held     <= '0;
      region_released <= '0;
    end else begin
      region_held <= (region_held & ~(release_valid ? release_regions : '0)) |
          (claim_valid ? claim_regions : '0);
      if (release_valid) region_released <= region_released | release_regions;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n && claim_valid) assert ((claim_regions & region_held) == '0);
  end

  // Reachability of a full round trip, of an entry reused after its hand-off
  // and of a region claimed again after its release
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (stage_fire && (stage.op == STAGE_COMPLETE));
      cover (stage_fire && (stage.op == STAGE_OPEN) && reused[stage_entry]);
      cover (release_valid);
      cover (claim_valid && ((claim_regions & region_released) != '0));
    end
  end

endmodule
