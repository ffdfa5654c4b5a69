// Node hand-offs to the CRC unit, and how long each frame's queue was free before them
module tb_node_handoff
  import rsl_pkg::FRAMES;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [FRAMES-1:0] offered,
    input logic [FRAMES-1:0] queue_ready,
    input logic [FRAMES-1:0] taken
);

  localparam int FREE_NEVER = 1_000_000;

  longint              cycle;
  longint              last_busy  [FRAMES];
  int                  handoffs   [FRAMES];
  int                  held       [FRAMES];
  int                  fewest_free[FRAMES];
  logic   [FRAMES-1:0] offered_r;

  initial begin
    cycle = 0;
    for (int f = 0; f < FRAMES; f++) begin
      last_busy[f]   = 0;
      handoffs[f]    = 0;
      held[f]        = 0;
      fewest_free[f] = FREE_NEVER;
    end
  end

  always @(posedge i_clk) begin
    cycle++;
    for (int f = 0; f < FRAMES; f++) begin
      if (i_rst_n && offered[f] && !offered_r[f]) begin
        int free;
        free = queue_ready[f] ? int'(cycle - last_busy[f] - 1) : 0;
        handoffs[f]++;
        if (free < fewest_free[f]) fewest_free[f] = free;
      end
      if (i_rst_n && offered[f] && !taken[f]) held[f]++;
      if (!queue_ready[f]) last_busy[f] = cycle;
    end
    offered_r <= i_rst_n ? offered : '0;
  end

  final begin
    int total;
    total = 0;
    for (int f = 0; f < FRAMES; f++) begin
      $display(
          "frame %0d: %0d node hand-offs, its CRC queue free for at least %0d cycles before each, %0d cycles held",
          f, handoffs[f], fewest_free[f], held[f]);
      total += handoffs[f];
    end
    if (total == 0) $display("FAIL no node hand-off reached the CRC unit");
  end

endmodule

bind rsl_sc_engine tb_node_handoff u_node_handoff (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .offered    (node_crc_valid),
    .queue_ready(crc_node_ready),
    .taken      (node_crc_ready)
);
