// Cover points of rate recovery: levels, sizes, mother codes and modes
module cover_rate
  import rsl_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       job_take,
    input dec_job_t                   job,
    input logic                       fill_done,
    input dec_kind_e                  fill_kind,
    input logic         [N_LOG_W-1:0] fill_n_log2,
    input select_mode_e               fill_mode,
    input logic                       abort_fill,
    input logic                       history_waiting
);

  logic dci_take;

  assign dci_take = job_take && (job.kind == DEC_DCI);

  // Aggregation levels
  level_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.units == 1);
  level_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.units == 2);
  level_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.units == 4);
  level_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.units == 8);
  level_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.units == 16);

  // Payload sizes
  a_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.a == 1);
  a_12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.a == 12);
  a_39 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.a == 39);
  a_57 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.a == 57);
  a_140 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dci_take && job.a == 140);

  // Mother code sizes, counted when the last LLR is written
  n_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_n_log2 == 5);
  n_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_n_log2 == 6);
  n_128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_n_log2 == 7);
  n_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_n_log2 == 8);
  n_512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_n_log2 == 9);

  // Bit selection modes; puncturing and shortening lie on either side of K/E = 7/16
  repetition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_mode == SELECT_REPEAT);
  puncturing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_mode == SELECT_PUNCTURE);
  shortening :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_mode == SELECT_SHORTEN);

  pbch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_done && fill_kind == DEC_PBCH);

  // A partly filled buffer dropped by an abort of its slot context
  abort_in_rate_recovery :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_fill);

  // A history candidate's header waits behind another candidate's pass
  history_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) history_waiting);

endmodule

bind rsl_rate_recover cover_rate u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .job_take(job_take),
    .job(i_job),
    .fill_done(state_r == ST_FILL && beat_take && i_llr_last && !abort_fill && !clear_r),
    .fill_kind(job_r.kind),
    .fill_n_log2(n_log2_r),
    .fill_mode(mode_r),
    .abort_fill(state_r != ST_IDLE && abort_fill && !clear_r),
    .history_waiting(state_r == ST_PASS && i_job_valid &&
                     (i_job.hist.keep || i_job.hist.combine_mask != '0))
);
