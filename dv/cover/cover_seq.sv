// Cover points of the slot sequencer: dispatch, sharing, table, expiry and modes
module cover_seq
  import rsl_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                job_take,
    input dec_job_t                            job,
    input logic                                shared,
    input logic            [        ENTRY_W:0] entries_used,
    input logic                                outcome_take,
    input logic                                outcome_ctx,
    input logic            [SLOT_CONTEXTS-1:0] expire,
    input logic                                open_admit,
    input slot_open_desc_t                     open_desc,
    input logic                                ctrl_fast_nodes,
    input logic                                ctrl_adaptive_list,
    input logic                                error_admit,
    input pbch_desc_t                          pbch_desc
);

  // A decode carrying both RNTIs of the pair
  logic ffff_fffe;

  always_comb begin
    logic has_ffff;
    logic has_fffe;
    has_ffff = 1'b0;
    has_fffe = 1'b0;
    for (int i = 0; i < RNTI_SLOTS; i++) begin
      if (job.rnti_valid[i] && job.rnti[i] == 16'hFFFF) has_ffff = 1'b1;
      if (job.rnti_valid[i] && job.rnti[i] == 16'hFFFE) has_fffe = 1'b1;
    end
    ffff_fffe = job_take && has_ffff && has_fffe;
  end

  // An outcome taken in the expiry cycle of its slot context, and one a cycle later
  logic [SLOT_CONTEXTS-1:0] expire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expire_r <= '0;
    else expire_r <= expire;
  end

  linked_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && job.link_en);
  second_payload_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && job.tag.size_index);
  four_rntis :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && &job.rnti_valid);
  shared_decode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) shared);
  shared_ffff_fffe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ffff_fffe);
  table_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) entries_used == (ENTRY_W + 1)'(TABLE_ENTRIES));
  outcome_at_expiry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) outcome_take && expire[outcome_ctx]);
  outcome_after_expiry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) outcome_take && expire_r[outcome_ctx]);
  history_keep_in_mask_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      error_admit && (pbch_desc.kind == DESC_PBCH) && pbch_desc.keep &&
      pbch_desc.combine_mask[pbch_desc.keep_entry]);
  descriptor_mode_over_ctrl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      open_admit && open_desc.mode_valid &&
      ({open_desc.adaptive_list, open_desc.fast_nodes} != {ctrl_adaptive_list, ctrl_fast_nodes}));

endmodule

bind rsl_slot_seq cover_seq u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .job_take          (o_job_valid && i_job_ready),
    .job               (o_job),
    .shared            (o_count_shared),
    .entries_used      (o_entries_used),
    .outcome_take      (i_outcome_valid && o_outcome_ready),
    .outcome_ctx       (i_outcome.tag.slot_ctx),
    .expire            (clear_r ? '0 : expire_now),
    .open_admit        (admit_take && (action_r == rsl_seq_pkg::ACTION_OPEN) && !clear_r),
    .open_desc         (open_desc),
    .ctrl_fast_nodes   (i_fast_nodes),
    .ctrl_adaptive_list(i_adaptive_list),
    .error_admit       (admit_grant && (admit_cmd.status == STATUS_ERROR) && !clear_r),
    .pbch_desc         (pbch_desc)
);
