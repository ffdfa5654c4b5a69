// Cover points of the result writer's history fields
module cover_writer (
    input logic i_clk,
    input logic i_rst_n,
    input logic format,
    input logic history,
    input logic ok,
    input logic late
);

  history_record_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) format && history && ok);
  history_record_nodci :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) format && history && !ok && !late);
  history_record_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) format && history && !ok && late);

endmodule

bind rsl_result_writer cover_writer u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n && !i_clear),
    .format (format_valid_r && !format_token_r.direct),
    .history(rd_data.history),
    .ok     (rd_data.ok),
    .late   (format_token_r.late_unless_ok)
);
