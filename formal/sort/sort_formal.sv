// Proof harness for rsl_metric_sort at reduced sizes, optionally with the engine's chained sort
module sort_formal #(
    parameter int LIST_SIZE = 4,
    parameter int PM_W = 6,
    parameter int COST_W = 6,
    parameter int SOURCES = 1,
    parameter bit CHAIN = 1'b0
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              in_valid,
    input logic                                              in_frame,
    input logic [    SOURCES-1:0]                            in_select,
    input logic [    SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] in_metric,
    input logic [    SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] in_cost,
    input logic [    SOURCES-1:0][LIST_SIZE-1:0]             in_cost_bit,
    input logic [    SOURCES-1:0][LIST_SIZE-1:0]             in_active,
    input logic [2*LIST_SIZE-1:0][   COST_W-1:0]             in_next_cost,
    input logic [2*LIST_SIZE-1:0]                            in_next_cost_bit
);

  localparam int PATH_W = $clog2(LIST_SIZE);
  localparam logic [PM_W-1:0] METRIC_LIMIT = PM_W'((1 << PM_W) - 1);

  logic                                            out_valid;
  logic                                            out_frame;
  logic [LIST_SIZE-1:0][   PATH_W-1:0]             out_parent;
  logic [LIST_SIZE-1:0]                            out_bit;
  logic [LIST_SIZE-1:0][     PM_W-1:0]             out_metric;
  logic [LIST_SIZE-1:0]                            out_active;
  logic                                            out_list_two;
  logic [LIST_SIZE-1:0][   COST_W-1:0]             out_next_cost;
  logic [LIST_SIZE-1:0]                            out_next_cost_bit;

  // With CHAIN set, source 0 is wired to the sorter's own outputs as in the
  // engine, so a chained request sorts the previous survivors with the
  // costs they carried. Its in_* inputs are then unused.
  logic [  SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] source_metric;
  logic [  SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] source_cost;
  logic [  SOURCES-1:0][LIST_SIZE-1:0]             source_cost_bit;
  logic [  SOURCES-1:0][LIST_SIZE-1:0]             source_active;

  always_comb begin
    source_metric   = in_metric;
    source_cost     = in_cost;
    source_cost_bit = in_cost_bit;
    source_active   = in_active;
    if (CHAIN) begin
      source_metric[0]   = out_metric;
      source_cost[0]     = out_next_cost;
      source_cost_bit[0] = out_next_cost_bit;
      source_active[0]   = out_active;
    end
  end

  rsl_metric_sort #(
      .LIST_SIZE(LIST_SIZE),
      .PM_W     (PM_W),
      .COST_W   (COST_W),
      .FRAME_W  (1),
      .SOURCES  (SOURCES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (in_valid),
      .i_frame        (in_frame),
      .i_select       (in_select),
      .i_metric       (source_metric),
      .i_cost         (source_cost),
      .i_cost_bit     (source_cost_bit),
      .i_active       (source_active),
      .i_list_two     ('0),
      .i_next_cost    (in_next_cost),
      .i_next_cost_bit(in_next_cost_bit),
      .o_valid        (out_valid),
      .o_frame        (out_frame),
      .o_parent       (out_parent),
      .o_bit          (out_bit),
      .o_metric       (out_metric),
      .o_active       (out_active),
      .o_list_two     (out_list_two),
      .o_next_cost    (out_next_cost),
      .o_next_cost_bit(out_next_cost_bit)
  );

  // Reference sort
  logic [LIST_SIZE-1:0][  PM_W-1:0] request_metric;
  logic [LIST_SIZE-1:0][COST_W-1:0] request_cost;
  logic [LIST_SIZE-1:0]             request_cost_bit;
  logic [LIST_SIZE-1:0]             request_active;
  logic                             valid_d2;
  logic                             sort_ok;

  sort_reference #(
      .LIST_SIZE(LIST_SIZE),
      .PM_W     (PM_W),
      .COST_W   (COST_W),
      .SOURCES  (SOURCES)
  ) u_reference (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_frame         (in_frame),
      .in_select        (in_select),
      .in_metric        (source_metric),
      .in_cost          (source_cost),
      .in_cost_bit      (source_cost_bit),
      .in_active        (source_active),
      .in_next_cost     (in_next_cost),
      .in_next_cost_bit (in_next_cost_bit),
      .request_metric   (request_metric),
      .request_cost     (request_cost),
      .request_cost_bit (request_cost_bit),
      .request_active   (request_active),
      .out_frame        (out_frame),
      .out_parent       (out_parent),
      .out_bit          (out_bit),
      .out_metric       (out_metric),
      .out_active       (out_active),
      .out_next_cost    (out_next_cost),
      .out_next_cost_bit(out_next_cost_bit),
      .valid_d2         (valid_d2),
      .sort_ok          (sort_ok)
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

  a_latency :
  assert property (@(posedge clk) !started || (out_valid == valid_d2));

  a_smallest :
  assert property (@(posedge clk) !started || !out_valid || sort_ok);

  // Reachability of a full list with a saturated metric
  c_saturated :
  cover property (@(posedge clk) started && out_valid && (&out_active) &&
                  (out_metric[LIST_SIZE-1] == METRIC_LIMIT));

`ifndef SYNTHESIS
  // Simulation forms of the two proved properties
  a_latency_sim :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 out_valid == $past(in_valid, 2));

  a_smallest_sim :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> sort_ok);
`endif

endmodule
