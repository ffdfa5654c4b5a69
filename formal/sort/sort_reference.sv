// Reference sort of the sorter's proofs and benches: the selected request and the check of its result
module sort_reference #(
    parameter int LIST_SIZE = 4,
    parameter int PM_W = 6,
    parameter int COST_W = 6,
    parameter int SOURCES = 1,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int CANDIDATES = 2 * LIST_SIZE
) (
    input logic clk,
    input logic rst_n,

    // Request, all sources
    input logic                                             in_valid,
    input logic                                             in_frame,
    input logic [   SOURCES-1:0]                            in_select,
    input logic [   SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] in_metric,
    input logic [   SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] in_cost,
    input logic [   SOURCES-1:0][LIST_SIZE-1:0]             in_cost_bit,
    input logic [   SOURCES-1:0][LIST_SIZE-1:0]             in_active,
    input logic [   SOURCES-1:0]                            in_list_two,
    input logic [CANDIDATES-1:0][   COST_W-1:0]             in_next_cost,
    input logic [CANDIDATES-1:0]                            in_next_cost_bit,

    // The selected source
    output logic [LIST_SIZE-1:0][  PM_W-1:0] request_metric,
    output logic [LIST_SIZE-1:0][COST_W-1:0] request_cost,
    output logic [LIST_SIZE-1:0]             request_cost_bit,
    output logic [LIST_SIZE-1:0]             request_active,
    output logic                             request_list_two,

    // Result of the request two cycles back
    input  logic                             out_frame,
    input  logic [LIST_SIZE-1:0][PATH_W-1:0] out_parent,
    input  logic [LIST_SIZE-1:0]             out_bit,
    input  logic [LIST_SIZE-1:0][  PM_W-1:0] out_metric,
    input  logic [LIST_SIZE-1:0]             out_active,
    input  logic                             out_list_two,
    input  logic [LIST_SIZE-1:0][COST_W-1:0] out_next_cost,
    input  logic [LIST_SIZE-1:0]             out_next_cost_bit,
    output logic                             valid_d2,
    output logic                             sort_ok
);

  localparam int INDEX_W = PATH_W + 1;
  localparam int VALUE_W = ((PM_W > COST_W) ? PM_W : COST_W) + 1;
  localparam logic [VALUE_W-1:0] METRIC_LIMIT = VALUE_W'((1 << PM_W) - 1);

  // Selected request
  always_comb begin
    request_metric   = '0;
    request_cost     = '0;
    request_cost_bit = '0;
    request_active   = '0;
    request_list_two = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (in_select[s]) begin
        request_metric   = request_metric | in_metric[s];
        request_cost     = request_cost | in_cost[s];
        request_cost_bit = request_cost_bit | in_cost_bit[s];
        request_active   = request_active | in_active[s];
        request_list_two = request_list_two | in_list_two[s];
      end
    end
  end

  // Requests delayed by two cycles
  logic                              valid_d1;
  logic                              frame_d1;
  logic                              frame_d2;
  logic [ LIST_SIZE-1:0][  PM_W-1:0] metric_d1;
  logic [ LIST_SIZE-1:0][  PM_W-1:0] metric_d2;
  logic [ LIST_SIZE-1:0][COST_W-1:0] cost_d1;
  logic [ LIST_SIZE-1:0][COST_W-1:0] cost_d2;
  logic [ LIST_SIZE-1:0]             cost_bit_d1;
  logic [ LIST_SIZE-1:0]             cost_bit_d2;
  logic [ LIST_SIZE-1:0]             active_d1;
  logic [ LIST_SIZE-1:0]             active_d2;
  logic                              list_two_d1;
  logic                              list_two_d2;
  logic [CANDIDATES-1:0][COST_W-1:0] next_cost_d1;
  logic [CANDIDATES-1:0][COST_W-1:0] next_cost_d2;
  logic [CANDIDATES-1:0]             next_cost_bit_d1;
  logic [CANDIDATES-1:0]             next_cost_bit_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
    end else begin
      valid_d1 <= in_valid;
      valid_d2 <= valid_d1;
    end
    frame_d1         <= in_frame;
    frame_d2         <= frame_d1;
    metric_d1        <= request_metric;
    metric_d2        <= metric_d1;
    cost_d1          <= request_cost;
    cost_d2          <= cost_d1;
    cost_bit_d1      <= request_cost_bit;
    cost_bit_d2      <= cost_bit_d1;
    active_d1        <= request_active;
    active_d2        <= active_d1;
    list_two_d1      <= request_list_two;
    list_two_d2      <= list_two_d1;
    next_cost_d1     <= in_next_cost;
    next_cost_d2     <= next_cost_d1;
    next_cost_bit_d1 <= in_next_cost_bit;
    next_cost_bit_d2 <= next_cost_bit_d1;
  end

  // Candidate values of the delayed request
  logic [CANDIDATES-1:0][VALUE_W-1:0] value;
  logic [CANDIDATES-1:0]              candidate_valid;

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      value[c] = VALUE_W'(metric_d2[c/2]);
      if (c[0] == cost_bit_d2[c/2]) value[c] = value[c] + VALUE_W'(cost_d2[c/2]);
      candidate_valid[c] = active_d2[c/2];
    end
  end

  // Survivors must be the smallest valid candidates in rank order, ties to
  // the lower index, and no more of them than the request's limit
  logic [ LIST_SIZE-1:0][INDEX_W-1:0] survivor;
  logic [CANDIDATES-1:0]              taken;
  logic [     INDEX_W:0]              valid_count;
  logic [     INDEX_W:0]              active_count;
  logic [     INDEX_W:0]              limit;

  always_comb begin
    taken = '0;
    valid_count = '0;
    active_count = '0;
    limit = list_two_d2 ? (INDEX_W + 1)'(2) : (INDEX_W + 1)'(LIST_SIZE);
    sort_ok = (out_frame == frame_d2) && (out_list_two == list_two_d2);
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
    if (active_count != ((valid_count < limit) ? valid_count : limit)) sort_ok = 1'b0;
    for (int j = 0; j < LIST_SIZE; j++) begin
      if (out_active[j]) begin
        logic [VALUE_W-1:0] gap;
        gap = value[survivor[j]] - value[survivor[0]];
        if (!candidate_valid[survivor[j]]) sort_ok = 1'b0;
        if (out_next_cost[j] != next_cost_d2[survivor[j]]) sort_ok = 1'b0;
        if (out_next_cost_bit[j] != next_cost_bit_d2[survivor[j]]) sort_ok = 1'b0;
        if (j > 0 && !out_active[j-1]) sort_ok = 1'b0;
        if (out_metric[j] != ((gap > METRIC_LIMIT) ? METRIC_LIMIT[PM_W-1:0] : gap[PM_W-1:0])) begin
          sort_ok = 1'b0;
        end
        for (int c = 0; c < CANDIDATES; c++) begin
          if (candidate_valid[c] && !taken[c] &&
              (value[c] < value[survivor[j]] ||
               (value[c] == value[survivor[j]] && INDEX_W'(c) < survivor[j]))) begin
            sort_ok = 1'b0;
          end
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

endmodule
