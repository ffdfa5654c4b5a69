// Proof harness for rsl_metric_sort at reduced sizes, optionally with the engine's chained sort
module sort_formal #(
    parameter int LIST_SIZE = 4,
    parameter int PM_W = 6,
    parameter int LLR_W = 5,
    parameter int SOURCES = 1,
    parameter bit CHAIN = 1'b0
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             in_valid,
    input logic                                             in_frame,
    input logic [    SOURCES-1:0]                           in_select,
    input logic [    SOURCES-1:0][LIST_SIZE-1:0][ PM_W-1:0] in_metric,
    input logic [    SOURCES-1:0][LIST_SIZE-1:0][LLR_W-1:0] in_llr,
    input logic [    SOURCES-1:0][LIST_SIZE-1:0]            in_active,
    input logic [2*LIST_SIZE-1:0][    LLR_W-1:0]            in_next_llr
);

  localparam int PATH_W = $clog2(LIST_SIZE);
  localparam int CANDIDATES = 2 * LIST_SIZE;
  localparam int INDEX_W = PATH_W + 1;
  localparam int VALUE_W = ((PM_W > LLR_W) ? PM_W : LLR_W) + 1;
  localparam logic [VALUE_W-1:0] METRIC_LIMIT = VALUE_W'((1 << PM_W) - 1);

  logic                                           out_valid;
  logic                                           out_frame;
  logic [LIST_SIZE-1:0][   PATH_W-1:0]            out_parent;
  logic [LIST_SIZE-1:0]                           out_bit;
  logic [LIST_SIZE-1:0][     PM_W-1:0]            out_metric;
  logic [LIST_SIZE-1:0]                           out_active;
  logic [LIST_SIZE-1:0][    LLR_W-1:0]            out_next_llr;

  // With CHAIN set, source 0 is wired to the sorter's own outputs as in the
  // engine, so a chained request sorts the previous survivors with the
  // second-bit LLRs they carried. Its in_* inputs are then unused.
  logic [  SOURCES-1:0][LIST_SIZE-1:0][ PM_W-1:0] source_metric;
  logic [  SOURCES-1:0][LIST_SIZE-1:0][LLR_W-1:0] source_llr;
  logic [  SOURCES-1:0][LIST_SIZE-1:0]            source_active;

  always_comb begin
    source_metric = in_metric;
    source_llr    = in_llr;
    source_active = in_active;
    if (CHAIN) begin
      source_metric[0] = out_metric;
      source_llr[0]    = out_next_llr;
      source_active[0] = out_active;
    end
  end

  rsl_metric_sort #(
      .LIST_SIZE(LIST_SIZE),
      .PM_W     (PM_W),
      .LLR_W    (LLR_W),
      .FRAME_W  (1),
      .SOURCES  (SOURCES)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .i_frame   (in_frame),
      .i_select  (in_select),
      .i_metric  (source_metric),
      .i_llr     (source_llr),
      .i_active  (source_active),
      .i_next_llr(in_next_llr),
      .o_valid   (out_valid),
      .o_frame   (out_frame),
      .o_parent  (out_parent),
      .o_bit     (out_bit),
      .o_metric  (out_metric),
      .o_active  (out_active),
      .o_next_llr(out_next_llr)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // One source per request
  always_comb begin
    if (started && in_valid) assume (in_select != '0 && (in_select & (in_select - 1'b1)) == '0);
  end

  // The selected request
  logic [LIST_SIZE-1:0][ PM_W-1:0] request_metric;
  logic [LIST_SIZE-1:0][LLR_W-1:0] request_llr;
  logic [LIST_SIZE-1:0]            request_active;

  always_comb begin
    request_metric = '0;
    request_llr    = '0;
    request_active = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (in_select[s]) begin
        request_metric = request_metric | source_metric[s];
        request_llr    = request_llr | source_llr[s];
        request_active = request_active | source_active[s];
      end
    end
  end

  // Requests delayed by two cycles
  logic                             valid_d1;
  logic                             valid_d2;
  logic                             frame_d1;
  logic                             frame_d2;
  logic [ LIST_SIZE-1:0][ PM_W-1:0] metric_d1;
  logic [ LIST_SIZE-1:0][ PM_W-1:0] metric_d2;
  logic [ LIST_SIZE-1:0][LLR_W-1:0] llr_d1;
  logic [ LIST_SIZE-1:0][LLR_W-1:0] llr_d2;
  logic [ LIST_SIZE-1:0]            active_d1;
  logic [ LIST_SIZE-1:0]            active_d2;
  logic [CANDIDATES-1:0][LLR_W-1:0] next_llr_d1;
  logic [CANDIDATES-1:0][LLR_W-1:0] next_llr_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
    end else begin
      valid_d1 <= in_valid;
      valid_d2 <= valid_d1;
    end
    frame_d1  <= in_frame;
    frame_d2  <= frame_d1;
    metric_d1 <= request_metric;
    metric_d2 <= metric_d1;
    llr_d1    <= request_llr;
    llr_d2    <= llr_d1;
    active_d1 <= request_active;
    active_d2 <= active_d1;
    next_llr_d1 <= in_next_llr;
    next_llr_d2 <= next_llr_d1;
  end

  // Candidate values of the delayed request
  logic [CANDIDATES-1:0][VALUE_W-1:0] value;
  logic [CANDIDATES-1:0]              candidate_valid;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      logic [LLR_W-1:0] magnitude;
      magnitude = llr_d2[p][LLR_W-1] ? LLR_W'(-llr_d2[p]) : llr_d2[p];
      value[2*p] = VALUE_W'(metric_d2[p]) + (llr_d2[p][LLR_W-1] ? VALUE_W'(magnitude) : '0);
      value[2*p+1] = VALUE_W'(metric_d2[p]) + (llr_d2[p][LLR_W-1] ? '0 : VALUE_W'(magnitude));
      candidate_valid[2*p] = active_d2[p];
      candidate_valid[2*p+1] = active_d2[p];
    end
  end

  // Survivors must be the smallest valid candidates in rank order
  logic [ LIST_SIZE-1:0][INDEX_W-1:0] survivor;
  logic [CANDIDATES-1:0]              taken;
  logic [     INDEX_W:0]              valid_count;
  logic [     INDEX_W:0]              active_count;
  logic                               sort_ok;

  always_comb begin
    taken = '0;
    valid_count = '0;
    active_count = '0;
    sort_ok = (out_frame == frame_d2);
    for (int j = 0; j < LIST_SIZE; j++) begin
      survivor[j] = {out_parent[j], out_bit[j]};
      if (out_active[j]) begin
        taken[survivor[j]] = 1'b1;
        active_count = active_count + 1'b1;
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      if (candidate_valid[c]) valid_count = valid_count + 1'b1;
    end
    if (active_count != ((valid_count < LIST_SIZE) ? valid_count : LIST_SIZE)) sort_ok = 1'b0;
    for (int j = 0; j < LIST_SIZE; j++) begin
      if (out_active[j]) begin
        logic [VALUE_W-1:0] gap;
        gap = value[survivor[j]] - value[survivor[0]];
        if (!candidate_valid[survivor[j]]) sort_ok = 1'b0;
        if (out_next_llr[j] != next_llr_d2[survivor[j]]) sort_ok = 1'b0;
        if (j > 0 && !out_active[j-1]) sort_ok = 1'b0;
        if (out_metric[j] != ((gap > METRIC_LIMIT) ? METRIC_LIMIT[PM_W-1:0] : gap[PM_W-1:0])) begin
          sort_ok = 1'b0;
        end
        for (int c = 0; c < CANDIDATES; c++) begin
          if (candidate_valid[c] && !taken[c] && value[c] < value[survivor[j]]) sort_ok = 1'b0;
        end
        for (int k = j + 1; k < LIST_SIZE; k++) begin
          if (out_active[k] && !((value[survivor[j]] < value[survivor[k]]) ||
                                 ((value[survivor[j]] == value[survivor[k]]) &&
                                  (survivor[j] < survivor[k])))) begin
            sort_ok = 1'b0;
          end
        end
      end
    end
  end

  a_latency :
  assert property (@(posedge clk) !started || (out_valid == valid_d2));

  a_smallest :
  assert property (@(posedge clk) !started || !out_valid || sort_ok);

  // Reachability of a full list with a saturated metric
  c_saturated :
  cover property (@(posedge clk) started && out_valid && (&out_active) &&
                  (out_metric[LIST_SIZE-1] == METRIC_LIMIT[PM_W-1:0]));

`ifndef SYNTHESIS
  // Simulation forms of the two proved properties
  a_latency_sim :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 out_valid == $past(in_valid, 2));

  a_smallest_sim :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> sort_ok);
`endif

endmodule
