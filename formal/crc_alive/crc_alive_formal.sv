// Proof harness for rsl_crc_et at list size 4 against a model of each frame's active paths
module crc_alive_formal
  import rsl_pkg::A_W, rsl_pkg::CRC_W, rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::K_MAX;
  import rsl_pkg::K_W, rsl_pkg::NODE_LLRS, rsl_pkg::RNTI_SLOTS, rsl_pkg::RNTI_W;
  import rsl_pkg::dec_kind_e;
#(
    parameter int LIST_SIZE = 4,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int NODE_COUNT_W = $clog2(NODE_LLRS + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   in_clear,
    input logic                                   in_abort,
    input logic      [   FRAME_W-1:0]             in_abort_frame,
    input logic      [    FRAMES-1:0]             in_flush,
    input logic                                   in_start,
    input logic      [   FRAME_W-1:0]             in_start_frame,
    input logic      [       A_W-1:0]             in_a,
    input dec_kind_e                              in_kind,
    input logic      [     CRC_W-1:0]             in_crc_init,
    input logic      [RNTI_SLOTS-1:0][RNTI_W-1:0] in_rnti,
    input logic      [RNTI_SLOTS-1:0]             in_rnti_valid,
    input logic                                   in_sfn_check,
    input logic      [           1:0]             in_sfn_bits,
    input logic      [     K_MAX-1:0][   K_W-1:0] in_info_index,
    input logic      [    FRAMES-1:0]             in_restart,

    input logic                             in_bit_valid,
    input logic [  FRAME_W-1:0]             in_bit_frame,
    input logic [LIST_SIZE-1:0][PATH_W-1:0] in_parent,
    input logic [LIST_SIZE-1:0]             in_bit,
    input logic [LIST_SIZE-1:0]             in_active,
    input logic [      K_W-1:0]             in_index,

    input logic                                   in_node_valid,
    input logic [     FRAME_W-1:0]                in_node_frame,
    input logic [         K_W-1:0]                in_node_first,
    input logic [NODE_COUNT_W-1:0]                in_node_count,
    input logic [   LIST_SIZE-1:0][NODE_LLRS-1:0] in_node_bits,
    input logic [   LIST_SIZE-1:0][   PATH_W-1:0] in_node_parent,
    input logic [   LIST_SIZE-1:0]                in_node_active,

    // Paths a frame's own sorts make active in this cycle
    input logic [FRAMES-1:0][LIST_SIZE-1:0] in_grow
);

  localparam int LEAF_DEPTH = 4;
  localparam int LEAF_PTR_W = $clog2(LEAF_DEPTH);

  logic [FRAMES-1:0]                node_ready;
  logic [FRAMES-1:0][LIST_SIZE-1:0] alive_any;

  // Each frame's interleaver table, loaded at its start, with the frame's two
  // read ports
  logic [ K_MAX-1:0][K_W-1:0]          info_r       [FRAMES];
  logic [FRAMES-1:0][K_W-1:0]          lookup_first;
  logic [FRAMES-1:0][    1:0][K_W-1:0] lookup_index;

  always_ff @(posedge clk) begin
    for (int f = 0; f < FRAMES; f++) begin
      if (in_start && !in_clear && in_start_frame == FRAME_W'(f)) info_r[f] <= in_info_index;
    end
  end

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      for (int b = 0; b < 2; b++) begin
        logic [K_W:0] address;
        address = {1'b0, lookup_first[f]} + (K_W + 1)'(b);
        lookup_index[f][b] = (32'(address) < K_MAX) ? info_r[f][address] : '0;
      end
    end
  end

  // The winner does not touch the alive bits, so its inputs are tied off
  rsl_crc_et #(
      .LIST_SIZE(LIST_SIZE)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (in_clear),
      .i_abort             (in_abort),
      .i_abort_frame       (in_abort_frame),
      .i_flush             (in_flush),
      .i_start             (in_start),
      .i_start_frame       (in_start_frame),
      .i_a                 (in_a),
      .i_kind              (in_kind),
      .i_crc_init          (in_crc_init),
      .i_rnti              (in_rnti),
      .i_rnti_valid        (in_rnti_valid),
      .i_sfn_check         (in_sfn_check),
      .i_sfn_bits          (in_sfn_bits),
      .i_restart           (in_restart),
      .i_bit_valid         (in_bit_valid),
      .i_bit_frame         (in_bit_frame),
      .i_parent            (in_parent),
      .i_bit               (in_bit),
      .i_active            (in_active),
      .i_index             (in_index),
      .i_node_valid        (in_node_valid),
      .i_node_frame        (in_node_frame),
      .i_node_first        (in_node_first),
      .i_node_count        (in_node_count),
      .i_node_bits         (in_node_bits),
      .i_node_parent       (in_node_parent),
      .i_node_active       (in_node_active),
      .o_node_ready        (node_ready),
      .o_lookup_valid      (),
      .o_lookup_first      (lookup_first),
      .i_lookup_index      (lookup_index),
      .o_alive_any         (alive_any),
      .o_applied           (),
      .o_idle              (),
      .i_final_valid       (1'b0),
      .i_final_frame       ('0),
      .i_final_metric      ('0),
      .i_final_active      ('0),
      .o_final_valid       (),
      .o_final_frame       (),
      .o_final_ok_mask     (),
      .o_final_metric      (),
      .o_final_payload     (),
      .o_final_winner_valid(),
      .o_final_winner      ()
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Each frame's active paths, as its path metrics hold them. They are reset
  // to path 0 by the frame's start or restart and only grow after it. A hand-over
  // carries active paths of this cycle's sort or of an earlier one.
  logic [FRAMES-1:0]                start_now;
  logic [FRAMES-1:0]                handover;
  logic [FRAMES-1:0]                handover_r;
  logic [FRAMES-1:0][LIST_SIZE-1:0] active_r;
  logic [FRAMES-1:0][LIST_SIZE-1:0] active_now;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      start_now[f] = (in_start && !in_clear && in_start_frame == FRAME_W'(f)) ||
          (in_restart[f] && !in_clear);
      handover[f] = (in_bit_valid && in_bit_frame == FRAME_W'(f)) ||
          (in_node_valid && in_node_frame == FRAME_W'(f));
      active_now[f] = active_r[f] | in_grow[f];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r   <= '0;
      handover_r <= '0;
    end else begin
      handover_r <= handover;
      for (int f = 0; f < FRAMES; f++) begin
        active_r[f] <= start_now[f] ? LIST_SIZE'(1) : active_now[f];
      end
    end
  end

  // The engine's and the frames' side of the hand-over, each asserted there in simulation
  always_comb begin
    if (started && rst_n) begin
      if (in_node_valid) begin
        assume (node_ready[in_node_frame]);
        assume (in_node_count != '0 && in_node_count <= NODE_COUNT_W'(NODE_LLRS));
        assume (32'(in_node_first) + 32'(in_node_count) <= K_MAX);
        assume ((in_node_active & ~active_now[in_node_frame]) == '0);
      end
      if (in_bit_valid) assume ((in_active & ~active_now[in_bit_frame]) == '0);
      assume (!(in_node_valid && in_bit_valid && in_node_frame == in_bit_frame));
      assume ((handover & handover_r) == '0);
      if (in_start) assume (!in_restart[in_start_frame]);
    end
  end

  // Everything queued for a frame carries only active paths, and the leaf
  // FIFO never holds more than its four entries. These read the queues'
  // registers by name and let the induction close. While a node is queued,
  // the FIFO must also have room for every leaf bit that can still arrive
  // before the node's last step, one every other cycle.
  logic [FRAMES-1:0] queued_ok;
  logic [FRAMES-1:0] fifo_ok;
  logic [FRAMES-1:0] alive_ok;

  for (genvar f = 0; f < FRAMES; f++) begin : g_frame
    always_comb begin
      logic [  LEAF_PTR_W-1:0] offset;
      logic [NODE_COUNT_W-1:0] steps_left;
      logic [NODE_COUNT_W-1:0] bits_to_come;
      steps_left   = (u_dut.g_queue[f].u_queue.node_left_r + 1'b1) >> 1;
      bits_to_come = handover_r[f] ? steps_left >> 1 : (steps_left + 1'b1) >> 1;
      queued_ok[f] = 1'b1;
      if (u_dut.g_queue[f].u_queue.o_step_valid &&
          (u_dut.g_queue[f].u_queue.o_step_active & ~active_r[f]) != '0) begin
        queued_ok[f] = 1'b0;
      end
      if (u_dut.g_queue[f].u_queue.node_valid_r &&
          (u_dut.g_queue[f].u_queue.node_active_r & ~active_r[f]) != '0) begin
        queued_ok[f] = 1'b0;
      end
      for (int i = 0; i < LEAF_DEPTH; i++) begin
        offset = LEAF_PTR_W'(i) - u_dut.g_queue[f].u_queue.leaf_rd_ptr_r;
        if (32'(offset) < 32'(u_dut.g_queue[f].u_queue.leaf_count_r) &&
            (u_dut.g_queue[f].u_queue.leaf_store_r[i].active & ~active_r[f]) != '0) begin
          queued_ok[f] = 1'b0;
        end
      end
      fifo_ok[f] = u_dut.g_queue[f].u_queue.leaf_count_r <= 3'(LEAF_DEPTH) &&
          (u_dut.g_queue[f].u_queue.leaf_wr_ptr_r ==
           LEAF_PTR_W'(u_dut.g_queue[f].u_queue.leaf_rd_ptr_r +
                       u_dut.g_queue[f].u_queue.leaf_count_r)) &&
          !(u_dut.g_queue[f].u_queue.leaf_push && !u_dut.g_queue[f].u_queue.leaf_pop &&
            u_dut.g_queue[f].u_queue.leaf_count_r == 3'(LEAF_DEPTH));
      if (u_dut.g_queue[f].u_queue.node_valid_r &&
          (u_dut.g_queue[f].u_queue.node_left_r == '0 ||
           u_dut.g_queue[f].u_queue.node_left_r > NODE_COUNT_W'(NODE_LLRS) ||
           32'(u_dut.g_queue[f].u_queue.leaf_count_r) + 32'(bits_to_come) > LEAF_DEPTH)) begin
        fifo_ok[f] = 1'b0;
      end
      alive_ok[f] = (alive_any[f] & ~active_r[f]) == '0;
    end
  end

  // Each property is an immediate assertion, which the proof tool takes
  always_comb begin
    if (started && rst_n) begin
      a_alive_active : assert (&alive_ok);
      a_queued_active : assert (&queued_ok);
      a_leaf_fifo : assert (&fifo_ok);
    end
  end

  // A frame's leaf FIFO fills up behind a node, and a frame's last path is alive
  c_fifo_full :
  cover property (@(posedge clk) started && rst_n &&
                  u_dut.g_queue[0].u_queue.leaf_count_r == 3'(LEAF_DEPTH));

  c_restart_queued :
  cover property (@(posedge clk) started && rst_n && in_restart[0] &&
                  u_dut.g_queue[0].u_queue.node_valid_r);

  c_last_alive :
  cover property (@(posedge clk) started && rst_n && alive_any[1][LIST_SIZE-1]);

  // The SFN check clears an active path of a frame with a path alive
  c_sfn_clear :
  cover property (@(posedge clk) started && rst_n && u_dut.apply[0] &&
                  (u_dut.sfn_clear[0] & u_dut.step_active[0]) != '0 && alive_any[0] != '0);

endmodule
