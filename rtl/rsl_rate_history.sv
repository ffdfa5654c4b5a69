// PBCH history and the combine pass over one mother-code buffer
//
// The history holds four bursts of 512 mother-code LLRs in one single-port
// macro, 16 rows of 32 LLRs an entry, with valid bits and tags in flops. A
// pass first forms the code word of every combined entry, then walks the 16
// rows: it reads each combined entry's row, writes the own row to the keep
// entry when keeping, and sums the own row with the flipped entry rows at full
// width before one saturation, handing the row back to rate recovery.
module rsl_rate_history
  import rsl_pkg::*;
#(
    parameter int ROW_LLRS = 32,
    parameter int ROWS = N_MAX / ROW_LLRS,
    parameter int ROW_W = $clog2(ROWS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_clear,
    input  logic                                        i_start,
    input  hist_request_t                               i_request,
    input  dec_tag_t                                    i_tag,
    input  logic                                        i_abort,
    output logic          [       ROW_W-1:0]            o_own_row,
    input  logic signed   [    ROW_LLRS-1:0][LLR_W-1:0] i_own_llr,
    output logic                                        o_row_valid,
    output logic          [       ROW_W-1:0]            o_row,
    output logic signed   [    ROW_LLRS-1:0][LLR_W-1:0] o_row_llr,
    output logic                                        o_busy,
    output logic                                        o_done,
    output logic          [HIST_ENTRIES-1:0]            o_valid,
    output dec_tag_t                                    o_report_tag,
    output hist_report_t                                o_report
);

  localparam int ADDR_W = HIST_ENTRY_W + ROW_W;
  localparam int LANE_W = $clog2(ROW_LLRS);
  localparam int ROW_BITS = ROW_LLRS * LLR_W;
  localparam int FLIGHT_W = $clog2(HIST_ENTRIES + 1) + 1;
  localparam logic signed [HIST_SUM_W-1:0] SUM_POS_MAX = HIST_SUM_W'(LLR_MAX);
  localparam logic signed [HIST_SUM_W-1:0] SUM_NEG_MAX = -HIST_SUM_W'(LLR_MAX);

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_CODE,
    PASS_ROWS,
    PASS_DRAIN
  } pass_state_e;

  typedef logic signed [ROW_LLRS-1:0][LLR_W-1:0] row_t;
  typedef logic signed [HIST_SUM_W-1:0] sum_t;

  // Entries
  logic        [HIST_ENTRIES-1:0]                  valid_r;
  logic        [HIST_ENTRIES-1:0]                  valid_nxt;
  logic        [HIST_ENTRIES-1:0][BURST_TAG_W-1:0] tag_r;
  logic        [HIST_ENTRIES-1:0][BURST_TAG_W-1:0] tag_nxt;

  // Pass control
  pass_state_e                                     state_r;
  pass_state_e                                     state_nxt;
  logic                                            keep_r;
  logic        [HIST_ENTRY_W-1:0]                  keep_entry_r;
  logic        [ BURST_TAG_W-1:0]                  keep_tag_r;
  logic        [HIST_ENTRIES-1:0][DIFF_WORD_W-1:0] words_r;
  dec_tag_t                                        job_tag_r;
  logic        [HIST_ENTRIES-1:0]                  combined_r;
  logic        [HIST_ENTRIES-1:0]                  combined_nxt;
  logic                                            writes_r;
  logic                                            writes_nxt;
  logic                                            stop;
  logic                                            finish;
  logic        [       ROW_W-1:0]                  row_r;
  logic        [       ROW_W-1:0]                  row_nxt;
  logic        [HIST_ENTRIES-1:0]                  reads_left_r;
  logic        [HIST_ENTRIES-1:0]                  reads_left_nxt;
  logic                                            write_left_r;
  logic                                            write_left_nxt;
  logic                                            row_first;
  logic                                            issue_read;
  logic                                            issue_write;
  logic        [HIST_ENTRY_W-1:0]                  read_entry;

  // Code words
  logic        [HIST_ENTRIES-1:0]                  feed_left_r;
  logic        [HIST_ENTRIES-1:0]                  feed_left_nxt;
  logic        [HIST_ENTRIES-1:0]                  code_wait_r;
  logic        [HIST_ENTRIES-1:0]                  code_wait_nxt;
  logic                                            code_feed_r;
  logic                                            code_feed_nxt;
  logic        [ DIFF_WORD_W-1:0]                  code_word_r;
  logic        [ DIFF_WORD_W-1:0]                  code_word_nxt;
  logic                                            code_valid;
  logic        [       N_MAX-1:0]                  code_out;
  logic        [       N_MAX-1:0]                  code_r           [HIST_ENTRIES];
  logic        [    FLIGHT_W-1:0]                  flight_r;
  logic        [    FLIGHT_W-1:0]                  flight_nxt;
  logic        [    FLIGHT_W-1:0]                  stale_r;
  logic        [    FLIGHT_W-1:0]                  stale_nxt;
  logic                                            code_store;
  logic        [HIST_ENTRY_W-1:0]                  code_entry;

  // Macro access stage
  logic                                            mem_en_r;
  logic                                            mem_we_r;
  logic        [      ADDR_W-1:0]                  mem_addr_r;
  logic        [    ROW_BITS-1:0]                  mem_rdata;
  row_t                                            own_issue_r;
  logic                                            access_read_r;
  logic                                            access_first_r;
  logic                                            access_last_r;
  logic        [HIST_ENTRY_W-1:0]                  access_entry_r;
  logic        [       ROW_W-1:0]                  access_row_r;

  // Sum stage
  row_t                                            own_sum_r;
  logic                                            sum_read_r;
  logic                                            sum_first_r;
  logic                                            sum_last_r;
  logic        [HIST_ENTRY_W-1:0]                  sum_entry_r;
  logic        [       ROW_W-1:0]                  sum_row_r;
  sum_t                                            total_r          [    ROW_LLRS];
  sum_t                                            total_nxt        [    ROW_LLRS];
  logic                                            row_done_r;
  logic        [       ROW_W-1:0]                  row_done_index_r;

  function automatic logic [HIST_ENTRY_W-1:0] lowest(input logic [HIST_ENTRIES-1:0] mask);
    logic [HIST_ENTRY_W-1:0] entry;
    entry = '0;
    for (int index = HIST_ENTRIES - 1; index >= 0; index--) begin
      if (mask[index]) entry = HIST_ENTRY_W'(index);
    end
    return entry;
  endfunction

  function automatic logic [HIST_ENTRIES-1:0] without_lowest(input logic [HIST_ENTRIES-1:0] mask);
    return mask & (mask - HIST_ENTRIES'(1));
  endfunction

  assign stop = (state_r != PASS_IDLE) && (i_abort || i_clear);

  // Row schedule: the combined entries' reads in entry order, then the keep write
  assign row_first = (reads_left_r == combined_r) && (write_left_r == writes_r);
  assign issue_read = (state_r == PASS_ROWS) && (reads_left_r != '0) && !stop;
  assign issue_write = (state_r == PASS_ROWS) && (reads_left_r == '0) && write_left_r && !stop;
  assign read_entry = lowest(reads_left_r);
  assign finish = (state_r == PASS_DRAIN) && !mem_en_r && !sum_read_r && !row_done_r && !stop;

  // Pass control
  always_comb begin
    state_nxt      = state_r;
    combined_nxt   = combined_r;
    writes_nxt     = writes_r;
    valid_nxt      = valid_r;
    tag_nxt        = tag_r;
    row_nxt        = row_r;
    reads_left_nxt = reads_left_r;
    write_left_nxt = write_left_r;
    feed_left_nxt  = feed_left_r;
    code_feed_nxt  = 1'b0;
    code_word_nxt  = code_word_r;

    unique case (state_r)
      PASS_IDLE: begin
        if (i_start) begin
          for (int entry = 0; entry < HIST_ENTRIES; entry++) begin
            combined_nxt[entry] = i_request.combine_mask[entry] && valid_r[entry] &&
                (tag_r[entry] == i_request.diff_tag[entry]);
          end
          writes_nxt = i_request.keep && !(valid_r[i_request.keep_entry] &&
              tag_r[i_request.keep_entry] == i_request.keep_tag);
          if (writes_nxt) valid_nxt[i_request.keep_entry] = 1'b0;
          feed_left_nxt = combined_nxt;
          row_nxt = '0;
          state_nxt = PASS_CODE;
        end
      end
      PASS_CODE: begin
        if (feed_left_r != '0) begin
          code_feed_nxt = 1'b1;
          code_word_nxt = words_r[lowest(feed_left_r)];
          feed_left_nxt = without_lowest(feed_left_r);
        end else if (code_wait_r == '0) begin
          reads_left_nxt = combined_r;
          write_left_nxt = writes_r;
          state_nxt = (combined_r == '0 && !writes_r) ? PASS_DRAIN : PASS_ROWS;
        end
      end
      PASS_ROWS: begin
        if (issue_read) reads_left_nxt = without_lowest(reads_left_r);
        if (issue_write) write_left_nxt = 1'b0;
        if (without_lowest(reads_left_r) == '0 && (!write_left_r || issue_write)) begin
          reads_left_nxt = combined_r;
          write_left_nxt = writes_r;
          row_nxt = row_r + ROW_W'(1);
          if (row_r == ROW_W'(ROWS - 1)) state_nxt = PASS_DRAIN;
        end
      end
      PASS_DRAIN: begin
        if (finish) begin
          if (writes_r) begin
            valid_nxt[keep_entry_r] = 1'b1;
            tag_nxt[keep_entry_r]   = keep_tag_r;
          end
          state_nxt = PASS_IDLE;
        end
      end
      default: ;
    endcase

    // A keep cut short leaves its entry invalid, as cleared at the start
    if (stop) begin
      state_nxt = PASS_IDLE;
      feed_left_nxt = '0;
      code_feed_nxt = 1'b0;
    end
    if (i_clear) valid_nxt = '0;
  end

  // Code words come back in feed order, after any stale ones of a stopped pass
  assign code_store = code_valid && (stale_r == '0);
  assign code_entry = lowest(code_wait_r);

  always_comb begin
    flight_nxt = flight_r + FLIGHT_W'(code_feed_r) - FLIGHT_W'(code_valid);
    stale_nxt = stale_r - FLIGHT_W'(code_valid && (stale_r != '0));
    code_wait_nxt = code_wait_r;
    if (state_r == PASS_IDLE && i_start) code_wait_nxt = combined_nxt;
    else if (code_store) code_wait_nxt = without_lowest(code_wait_r);
    if (stop) begin
      stale_nxt = flight_nxt;
      code_wait_nxt = '0;
    end
  end

  rsl_pbch_code u_code (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(code_feed_r),
      .i_word (code_word_r),
      .o_valid(code_valid),
      .o_code (code_out)
  );

  always_ff @(posedge i_clk) begin
    if (code_store) code_r[code_entry] <= code_out;
  end

  // History macro, addressed by entry and row
  rsl_ram_sp #(
      .WIDTH(ROW_BITS),
      .DEPTH(HIST_ENTRIES * ROWS)
  ) u_history (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (mem_en_r),
      .i_we   (mem_we_r),
      .i_addr (mem_addr_r),
      .i_wdata(own_issue_r),
      .o_rdata(mem_rdata)
  );

  assign o_own_row = row_r;

  always_ff @(posedge i_clk) begin
    if (issue_read) mem_addr_r <= {read_entry, row_r};
    if (issue_write) mem_addr_r <= {keep_entry_r, row_r};
    if ((issue_read || issue_write) && row_first) own_issue_r <= i_own_llr;
    access_first_r <= row_first;
    access_last_r  <= (without_lowest(reads_left_r) == '0);
    access_entry_r <= read_entry;
    access_row_r   <= row_r;
    if (access_read_r && access_first_r) own_sum_r <= own_issue_r;
    sum_first_r      <= access_first_r;
    sum_last_r       <= access_last_r;
    sum_entry_r      <= access_entry_r;
    sum_row_r        <= access_row_r;
    total_r          <= total_nxt;
    row_done_index_r <= sum_row_r;
  end

  function automatic sum_t clamp(input sum_t total);
    sum_t clamped;
    clamped = total;
    if (total > SUM_POS_MAX) clamped = SUM_POS_MAX;
    else if (total < SUM_NEG_MAX) clamped = SUM_NEG_MAX;
    return clamped;
  endfunction

  // Full-width sum of the own row and the flipped entry rows
  always_comb begin
    sum_t value;
    sum_t base;
    logic flip;
    for (int lane = 0; lane < ROW_LLRS; lane++) begin
      value = sum_t'($signed(mem_rdata[lane*LLR_W+:LLR_W]));
      flip = code_r[sum_entry_r][{sum_row_r, LANE_W'(lane)}];
      base = sum_first_r ? sum_t'($signed(own_sum_r[lane])) : total_r[lane];
      total_nxt[lane] = sum_read_r ? base + (flip ? -value : value) : total_r[lane];
    end
  end

  // One saturation, on the way back to the mother buffer
  always_comb begin
    for (int lane = 0; lane < ROW_LLRS; lane++) o_row_llr[lane] = LLR_W'(clamp(total_r[lane]));
  end

  // A row finished in the cycle of a stop still goes back, because its buffer
  // is freed in the same cycle, and this keeps the abort input off the buffer's
  // write enables
  assign o_row_valid = row_done_r;
  assign o_row = row_done_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= PASS_IDLE;
      combined_r    <= '0;
      writes_r      <= 1'b0;
      row_r         <= '0;
      reads_left_r  <= '0;
      write_left_r  <= 1'b0;
      valid_r       <= '0;
      tag_r         <= '0;
      feed_left_r   <= '0;
      code_wait_r   <= '0;
      code_feed_r   <= 1'b0;
      flight_r      <= '0;
      stale_r       <= '0;
      mem_en_r      <= 1'b0;
      mem_we_r      <= 1'b0;
      access_read_r <= 1'b0;
      sum_read_r    <= 1'b0;
      row_done_r    <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      combined_r    <= combined_nxt;
      writes_r      <= writes_nxt;
      row_r         <= row_nxt;
      reads_left_r  <= reads_left_nxt;
      write_left_r  <= write_left_nxt;
      valid_r       <= valid_nxt;
      tag_r         <= tag_nxt;
      feed_left_r   <= feed_left_nxt;
      code_wait_r   <= code_wait_nxt;
      code_feed_r   <= code_feed_nxt;
      flight_r      <= flight_nxt;
      stale_r       <= stale_nxt;
      mem_en_r      <= issue_read || issue_write;
      mem_we_r      <= issue_write;
      access_read_r <= issue_read;
      sum_read_r    <= access_read_r && !stop;
      row_done_r    <= sum_read_r && sum_last_r && !stop;
    end
  end

  always_ff @(posedge i_clk) begin
    code_word_r <= code_word_nxt;
    if (state_r == PASS_IDLE && i_start) begin
      keep_r       <= i_request.keep;
      keep_entry_r <= i_request.keep_entry;
      keep_tag_r   <= i_request.keep_tag;
      words_r      <= i_request.diff_word;
      job_tag_r    <= i_tag;
    end
  end

  assign o_busy = (state_r != PASS_IDLE);
  assign o_done = finish;
  assign o_valid = valid_r;
  assign o_report_tag = job_tag_r;
  assign o_report.kept = keep_r;
  assign o_report.combined_mask = combined_r;

  // Checks
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == PASS_IDLE)
  else $error("history pass started while another runs");

  a_no_read_of_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_read && writes_r |-> read_entry != keep_entry_r)
  else $error("history pass reads the entry that it keeps into");

  a_code_before_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == PASS_ROWS |-> code_wait_r == '0 && feed_left_r == '0)
  else $error("history rows started before every code word was in");

  a_code_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   code_valid |-> stale_r != '0 || code_wait_r != '0)
  else $error("code word that no pass asked for");

  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   flight_r <= FLIGHT_W'(HIST_ENTRIES) && stale_r <= flight_r)
  else $error("code words in flight out of range");

  a_keep_outside_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start && i_request.keep |-> !i_request.combine_mask[i_request.keep_entry])
  else $error("history pass keeps into an entry of its own combine mask");
`endif

endmodule
