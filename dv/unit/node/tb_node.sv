// rsl_sc_node against a behavioural sort of each lane and a model of its two input rows
module tb_node #(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE
);
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;

  localparam int CYCLES_PER_MIX = 4000;
  localparam int MIXES = 6;
  localparam int T_MAX = LIST_SIZE;
  localparam int POS_W = NODE_POS_W;
  localparam int MAG_W = NODE_MAG_W;

  typedef logic [LIST_SIZE-1:0][NODE_LLRS-1:0][LLR_W-1:0] row_t;

  typedef struct {
    int                                         frame;
    int                                         stage;
    int                                         due;
    logic [LIST_SIZE-1:0][NODE_LLRS-1:0]        beta;
    logic [LIST_SIZE-1:0]                       parity;
    logic [LIST_SIZE-1:0][T_MAX-1:0][POS_W-1:0] position;
    logic [LIST_SIZE-1:0][T_MAX-1:0][MAG_W-1:0] magnitude;
  } expect_t;

  logic                                              clk = 1'b0;
  logic                                              rst_n = 1'b0;
  int                                                cycle = 0;
  int                                                errors = 0;

  logic    [   FRAMES-1:0]                           in_load;
  logic    [   FRAMES-1:0][  N_LOG_W-1:0]            in_stage;
  row_t    [   FRAMES-1:0]                           in_row;
  logic    [  FRAME_W-1:0]                           in_older;
  logic    [   FRAMES-1:0]                           in_flush;
  logic                                              out_valid;
  logic    [  FRAME_W-1:0]                           out_frame;
  logic    [  N_LOG_W-1:0]                           out_stage;
  logic    [LIST_SIZE-1:0][NODE_LLRS-1:0]            out_beta;
  logic    [LIST_SIZE-1:0]                           out_parity;
  logic    [LIST_SIZE-1:0][    T_MAX-1:0][POS_W-1:0] out_position;
  logic    [LIST_SIZE-1:0][    T_MAX-1:0][MAG_W-1:0] out_magnitude;

  // Model of the input rows and of the results in flight
  bit                                                pending             [FRAMES];
  bit                                                waited              [FRAMES];
  row_t                                              model_row           [FRAMES];
  int                                                model_stage         [FRAMES];
  expect_t                                           in_flight           [     $];
  bit                                                serve_valid;
  int                                                serve_frame;

  // Counts of the cases the test must reach
  int                                                checked = 0;
  int                                                both_loads = 0;
  int                                                back_to_back = 0;
  int                                                flushed_pending = 0;
  int                                                flushed_flight = 0;
  int                                                size_count          [     3];
  int                                                pinned_rows = 0;
  int                                                zero_rows = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rsl_sc_node #(
      .LIST_SIZE(LIST_SIZE)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_load     (in_load),
      .i_stage    (in_stage),
      .i_row      (in_row),
      .i_older    (in_older),
      .i_flush    (in_flush),
      .o_valid    (out_valid),
      .o_frame    (out_frame),
      .o_stage    (out_stage),
      .o_beta     (out_beta),
      .o_parity   (out_parity),
      .o_position (out_position),
      .o_magnitude(out_magnitude)
  );

  // Reference: a selection sort of each lane on (magnitude, position)
  function automatic expect_t reference(input row_t row, input int stage);
    expect_t result;
    int size;
    size = 1 << stage;
    result.stage = stage;
    result.beta = '0;
    result.parity = '0;
    result.position = '0;
    result.magnitude = '0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      int magnitude[NODE_LLRS];
      bit used[NODE_LLRS];
      for (int i = 0; i < size; i++) begin
        int value;
        value = $signed(row[p][i]);
        magnitude[i] = (value < 0) ? -value : value;
        used[i] = 1'b0;
        result.beta[p][i] = (value < 0);
        result.parity[p] ^= (value < 0);
      end
      for (int t = 0; t < T_MAX && t < size; t++) begin
        int pick;
        pick = -1;
        for (int i = 0; i < size; i++) begin
          if (!used[i] && (pick < 0 || magnitude[i] < magnitude[pick])) pick = i;
        end
        used[pick] = 1'b1;
        result.position[p][t] = POS_W'(pick);
        result.magnitude[p][t] = MAG_W'(magnitude[pick]);
      end
    end
    return result;
  endfunction

  function automatic logic [LLR_W-1:0] llr_of(input int value);
    return LLR_W'(value);
  endfunction

  // One row in the style of the current mix. Positions past the node size
  // carry garbage, which the unit must ignore.
  function automatic row_t random_row(input int mix, input int stage);
    row_t row;
    int   size;
    size = 1 << stage;
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int i = 0; i < NODE_LLRS; i++) begin
        int value;
        case (mix)
          0: value = $urandom_range(254) - 127;
          1: value = $urandom_range(1) ? 127 : -127;
          2: value = ($urandom_range(2) == 0) ? $urandom_range(254) - 127 : 0;
          3: value = $urandom_range(6) - 3;
          4: value = ($urandom_range(3) == 0) ? 0 : ($urandom_range(1) ? 127 : -127);
          default: value = $urandom_range(40) - 20;
        endcase
        if (i >= size) value = $urandom_range(255) - 128;
        row[p][i] = llr_of(value);
      end
    end
    return row;
  endfunction

  // Model step at the end of a cycle, after the results of that cycle were checked
  task automatic model_step();
    bit next_pending[FRAMES];
    if (serve_valid && !in_flush[serve_frame]) begin
      expect_t entry;
      entry = reference(model_row[serve_frame], model_stage[serve_frame]);
      entry.frame = serve_frame;
      entry.due = cycle + 2;
      in_flight.push_back(entry);
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (in_flush[f]) begin
        if (pending[f] && !(serve_valid && serve_frame == f)) flushed_pending++;
        for (int k = in_flight.size() - 1; k >= 0; k--) begin
          if (in_flight[k].frame == f && in_flight[k].due > cycle) begin
            in_flight.delete(k);
            flushed_flight++;
          end
        end
      end
    end
    for (int f = 0; f < FRAMES; f++) begin
      next_pending[f] = in_flush[f] ? 1'b0 : (in_load[f] ? 1'b1 :
                                              ((serve_valid && serve_frame == f) ? 1'b0 : pending[f]));
      waited[f] = pending[f] && !(serve_valid && serve_frame == f) && !in_flush[f];
      if (in_load[f]) begin
        model_row[f]   = in_row[f];
        model_stage[f] = in_stage[f];
      end
    end
    for (int f = 0; f < FRAMES; f++) pending[f] = next_pending[f];
  endtask

  // Results of the ending cycle, then the model
  always @(posedge clk) begin
    if (rst_n) begin
      if (in_flight.size() != 0 && in_flight[0].due < cycle) begin
        $display("FAIL cycle %0d: result of frame %0d due at cycle %0d is missing", cycle,
                 in_flight[0].frame, in_flight[0].due);
        errors++;
        void'(in_flight.pop_front());
      end
      if ($isunknown(out_valid)) begin
        $display("FAIL cycle %0d: result valid unknown", cycle);
        errors++;
      end
      if (out_valid === 1'b1) begin
        if (in_flight.size() == 0 || in_flight[0].due != cycle) begin
          $display("FAIL cycle %0d: result of frame %0d not expected", cycle, out_frame);
          errors++;
        end else begin
          expect_t expected;
          int      size;
          expected = in_flight.pop_front();
          size = 1 << expected.stage;
          if (out_frame !== expected.frame || out_stage !== expected.stage) begin
            $display("FAIL cycle %0d: frame %0d stage %0d, expected frame %0d stage %0d", cycle,
                     out_frame, out_stage, expected.frame, expected.stage);
            errors++;
          end
          for (int p = 0; p < LIST_SIZE; p++) begin
            if (out_beta[p] !== expected.beta[p] || out_parity[p] !== expected.parity[p]) begin
              $display("FAIL cycle %0d: lane %0d decisions %h parity %b, expected %h %b", cycle, p,
                       out_beta[p], out_parity[p], expected.beta[p], expected.parity[p]);
              errors++;
            end
            for (int t = 0; t < T_MAX && t < size; t++) begin
              if (out_position[p][t] !== expected.position[p][t] ||
                  out_magnitude[p][t] !== expected.magnitude[p][t]) begin
                $display("FAIL cycle %0d: lane %0d entry %0d is %0d/%0d, expected %0d/%0d", cycle,
                         p, t, out_position[p][t], out_magnitude[p][t], expected.position[p][t],
                         expected.magnitude[p][t]);
                errors++;
              end
            end
          end
          checked++;
          size_count[expected.stage-FAST_STAGE_LO]++;
        end
      end
      model_step();
    end
  end

  // Inputs of one cycle
  task automatic drive_cycle(input int mix, input bit idle);
    int load_percent;
    int flush_percent;
    if ($urandom_range(99) < 10) in_older = ~in_older;
    serve_valid = pending[0] || pending[1];
    if (waited[0]) serve_frame = 0;
    else if (waited[1]) serve_frame = 1;
    else serve_frame = pending[in_older] ? in_older : 1 - in_older;

    // Mixes 0 and 5 load often, so rows follow back to back and collide
    load_percent  = (mix == 0 || mix == 5) ? 70 : 35;
    flush_percent = (mix == 5) ? 8 : 2;
    for (int f = 0; f < FRAMES; f++) begin
      bit free;
      free = !pending[f] || (serve_valid && serve_frame == f);
      in_load[f] = !idle && free && ($urandom_range(99) < load_percent);
      in_flush[f] = !idle && ($urandom_range(99) < flush_percent);
      if (in_load[f]) begin
        in_stage[f] = N_LOG_W'(FAST_STAGE_LO + $urandom_range(FAST_STAGE_HI - FAST_STAGE_LO));
        in_row[f]   = random_row(mix, in_stage[f]);
        if (pending[f]) back_to_back++;
        if (mix == 1) pinned_rows++;
        if (mix == 2 || mix == 4) zero_rows++;
      end else begin
        in_stage[f] = 'x;
        in_row[f]   = 'x;
      end
    end
    if (&in_load) both_loads++;
  endtask

  initial begin
    in_load  = '0;
    in_stage = '0;
    in_row   = '0;
    in_older = '0;
    in_flush = '0;
    for (int f = 0; f < FRAMES; f++) begin
      pending[f] = 1'b0;
      waited[f]  = 1'b0;
    end
    serve_valid = 1'b0;
    serve_frame = 0;
    for (int s = 0; s < 3; s++) size_count[s] = 0;
    // A reset of one edge, released right after it, checks that no assertion
    // starts from the register values before the reset
    if ($test$plusargs("short_reset")) begin
      @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end

    for (int mix = 0; mix < MIXES; mix++) begin
      for (int c = 0; c < CYCLES_PER_MIX; c++) begin
        @(negedge clk);
        drive_cycle(mix, 1'b0);
      end
    end
    repeat (8) begin
      @(negedge clk);
      drive_cycle(0, 1'b1);
    end
    @(posedge clk);

    $display("tb_node: %0d results checked (stage 2, 3, 4: %0d, %0d, %0d)", checked, size_count[0],
             size_count[1], size_count[2]);
    $display("tb_node: %0d cycles with both frames loading, %0d back-to-back loads", both_loads,
             back_to_back);
    $display("tb_node: %0d flushed rows waiting, %0d flushed results in flight", flushed_pending,
             flushed_flight);
    $display("tb_node: %0d rows pinned at 127, %0d rows with zeros", pinned_rows, zero_rows);
    if (in_flight.size() != 0) begin
      $display("FAIL tb_node: %0d results never came", in_flight.size());
      errors++;
    end
    if (checked < 1000 || both_loads == 0 || back_to_back == 0 || flushed_pending == 0 ||
        flushed_flight == 0 || size_count[0] == 0 || size_count[1] == 0 || size_count[2] == 0 ||
        pinned_rows == 0 || zero_rows == 0) begin
      $display("FAIL tb_node: a required case was not reached");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL tb_node: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_node");
    $finish;
  end

endmodule
