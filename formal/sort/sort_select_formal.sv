// Proof harness for the sorter's request select against a one-source sorter given the same request
module sort_select_formal #(
    parameter int LIST_SIZE = 4,
    parameter int PM_W = 6,
    parameter int COST_W = 6
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              in_valid,
    input logic                                              in_frame,
    input logic [            2:0]                            in_select,
    input logic [            2:0][LIST_SIZE-1:0][  PM_W-1:0] in_metric,
    input logic [            2:0][LIST_SIZE-1:0][COST_W-1:0] in_cost,
    input logic [            2:0][LIST_SIZE-1:0]             in_cost_bit,
    input logic [            2:0][LIST_SIZE-1:0]             in_active,
    input logic [2*LIST_SIZE-1:0][   COST_W-1:0]             in_next_cost,
    input logic [2*LIST_SIZE-1:0]                            in_next_cost_bit
);

  localparam int SOURCES = 3;
  localparam int PATH_W = $clog2(LIST_SIZE);

  // Sorter with the chained sort as source 0, as in the engine
  logic                                            select_valid;
  logic                                            select_frame;
  logic [LIST_SIZE-1:0][   PATH_W-1:0]             select_parent;
  logic [LIST_SIZE-1:0]                            select_bit;
  logic [LIST_SIZE-1:0][     PM_W-1:0]             select_metric;
  logic [LIST_SIZE-1:0]                            select_active;
  logic                                            select_list_two;
  logic [LIST_SIZE-1:0][   COST_W-1:0]             select_next_cost;
  logic [LIST_SIZE-1:0]                            select_next_cost_bit;
  logic [  SOURCES-1:0][LIST_SIZE-1:0][  PM_W-1:0] source_metric;
  logic [  SOURCES-1:0][LIST_SIZE-1:0][COST_W-1:0] source_cost;
  logic [  SOURCES-1:0][LIST_SIZE-1:0]             source_cost_bit;
  logic [  SOURCES-1:0][LIST_SIZE-1:0]             source_active;

  always_comb begin
    source_metric      = in_metric;
    source_cost        = in_cost;
    source_cost_bit    = in_cost_bit;
    source_active      = in_active;
    source_metric[0]   = select_metric;
    source_cost[0]     = select_next_cost;
    source_cost_bit[0] = select_next_cost_bit;
    source_active[0]   = select_active;
  end

  rsl_metric_sort #(
      .LIST_SIZE(LIST_SIZE),
      .PM_W     (PM_W),
      .COST_W   (COST_W),
      .FRAME_W  (1),
      .SOURCES  (SOURCES)
  ) u_select (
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
      .o_valid        (select_valid),
      .o_frame        (select_frame),
      .o_parent       (select_parent),
      .o_bit          (select_bit),
      .o_metric       (select_metric),
      .o_active       (select_active),
      .o_list_two     (select_list_two),
      .o_next_cost    (select_next_cost),
      .o_next_cost_bit(select_next_cost_bit)
  );

  // The selected request, from the shared reference. Its result check is not
  // used here, since this proof compares against a one-source sorter.
  logic [LIST_SIZE-1:0][  PM_W-1:0] request_metric;
  logic [LIST_SIZE-1:0][COST_W-1:0] request_cost;
  logic [LIST_SIZE-1:0]             request_cost_bit;
  logic [LIST_SIZE-1:0]             request_active;
  logic                             reference_valid;
  logic                             reference_ok;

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
      .out_frame        (select_frame),
      .out_parent       (select_parent),
      .out_bit          (select_bit),
      .out_metric       (select_metric),
      .out_active       (select_active),
      .out_next_cost    (select_next_cost),
      .out_next_cost_bit(select_next_cost_bit),
      .valid_d2         (reference_valid),
      .sort_ok          (reference_ok)
  );

  // Sorter of the selected request alone
  logic                             single_valid;
  logic                             single_frame;
  logic [LIST_SIZE-1:0][PATH_W-1:0] single_parent;
  logic [LIST_SIZE-1:0]             single_bit;
  logic [LIST_SIZE-1:0][  PM_W-1:0] single_metric;
  logic [LIST_SIZE-1:0]             single_active;
  logic                             single_list_two;
  logic [LIST_SIZE-1:0][COST_W-1:0] single_next_cost;
  logic [LIST_SIZE-1:0]             single_next_cost_bit;

  rsl_metric_sort #(
      .LIST_SIZE(LIST_SIZE),
      .PM_W     (PM_W),
      .COST_W   (COST_W),
      .FRAME_W  (1),
      .SOURCES  (1)
  ) u_single (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (in_valid),
      .i_frame        (in_frame),
      .i_select       (1'b1),
      .i_metric       (request_metric),
      .i_cost         (request_cost),
      .i_cost_bit     (request_cost_bit),
      .i_active       (request_active),
      .i_list_two     ('0),
      .i_next_cost    (in_next_cost),
      .i_next_cost_bit(in_next_cost_bit),
      .o_valid        (single_valid),
      .o_frame        (single_frame),
      .o_parent       (single_parent),
      .o_bit          (single_bit),
      .o_metric       (single_metric),
      .o_active       (single_active),
      .o_list_two     (single_list_two),
      .o_next_cost    (single_next_cost),
      .o_next_cost_bit(single_next_cost_bit)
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

  // Stage 1 of a request holds the selected source's values and order. This
  // reads the sorter's stage-1 flops by name, so the induction can take it
  // as given for the result one cycle later.
  logic stage1_same;
  logic result_same;

  assign stage1_same =
      (u_select.stage1_valid_r == u_single.stage1_valid_r) &&
      (!u_select.stage1_valid_r ||
       ((u_select.stage1_frame_r == u_single.stage1_frame_r) &&
        (u_select.stage1_value_r == u_single.stage1_value_r) &&
        (u_select.stage1_candidate_valid_r == u_single.stage1_candidate_valid_r) &&
        (u_select.stage1_precede_r == u_single.stage1_precede_r) &&
        (u_select.stage1_next_cost_r == u_single.stage1_next_cost_r) &&
        (u_select.stage1_next_cost_bit_r == u_single.stage1_next_cost_bit_r)));

  assign result_same =
      (select_valid == single_valid) &&
      (!select_valid ||
       ((select_frame == single_frame) && (select_parent == single_parent) &&
        (select_bit == single_bit) && (select_metric == single_metric) &&
        (select_active == single_active) && (select_next_cost == single_next_cost) &&
        (select_next_cost_bit == single_next_cost_bit)));

  // These are immediate assertions because the clocked form is checked a step
  // late, which puts the stage-1 lemma in the same step as the result it backs
`ifdef FORMAL
  always_comb begin
    if (started) begin
      a_stage1 : assert (stage1_same);
      a_result : assert (result_same);
    end
  end
`endif

  // Reachability of a full list from a chained sort of a chained sort's result, with
  // each chain taken from a valid result as in the engine
  logic [3:0] chain_history;
  logic       chain_taken;

  assign chain_taken = in_valid && in_select[0] && select_valid;

  always_ff @(posedge clk) chain_history <= {chain_history[2:0], chain_taken};

  c_chained :
  cover property (@(posedge clk) started && select_valid && chain_history[1] && chain_history[3] &&
                  (&select_active) && (select_metric[LIST_SIZE-1] != '0));

`ifndef FORMAL
  // Simulation forms of the two proved properties
  a_stage1_sim :
  assert property (@(posedge clk) disable iff (!rst_n) u_select.stage1_valid_r |-> stage1_same);

  a_result_sim :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid |-> result_same);
`endif

endmodule
