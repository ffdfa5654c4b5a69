// Unit arbitration of the SC engine, and the partial-sum write of a rate-0 node.
//
// Each frame asks for one unit a cycle, and the frame that started first wins
// a conflict. The grant settles late, so we keep it away from the path
// memories: a rate-0 node completes with the grant of its last row, and we
// register that completion here and pass it to its path memory in the next
// cycle, beside the frame's own leaf-pair and fast-node completions.
module rsl_sc_engine_arbiter
  import rsl_pkg::FRAMES, rsl_pkg::FRAME_W, rsl_pkg::N_LOG_W, rsl_pkg::NODE_LLRS;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    parameter int ROW_LLRS = 32,
    localparam int GROUPS = $clog2(ROW_LLRS),
    localparam int UNIT_W = $clog2(GROUPS + 3)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FRAME_W-1:0] i_older,

    // Unit requests and grants
    input  logic [ FRAMES-1:0]             i_req_valid,
    input  logic [ FRAMES-1:0][UNIT_W-1:0] i_req_unit,
    input  logic [ FRAMES-1:0]             i_req_leaf,
    output logic [ FRAMES-1:0]             o_grant,
    output logic                           o_leaf_issue,
    output logic [FRAME_W-1:0]             o_leaf_frame,
    output logic                           o_final_issue,
    output logic [FRAME_W-1:0]             o_final_frame,

    // Restarts
    input  logic [FRAMES-1:0] i_restart_ready,
    output logic [FRAMES-1:0] o_restart_grant,

    // Fetch flags of the requested operation
    input logic [FRAMES-1:0]              i_fetch_last,
    input logic [FRAMES-1:0]              i_fetch_rate0,
    input logic [FRAMES-1:0]              i_fetch_rep,
    input logic [FRAMES-1:0][N_LOG_W-1:0] i_n_log2,
    input logic [FRAMES-1:0]              i_flush,
    input logic [FRAMES-1:0]              i_init,

    // Completions of each frame, and the writes to its path memory
    input  logic [FRAMES-1:0]                               i_done_valid,
    input  logic [FRAMES-1:0][  N_LOG_W-1:0]                i_done_stage,
    input  logic [FRAMES-1:0][  N_LOG_W-1:0]                i_done_target,
    // Checked only: a rate-0 write adds no partial sums of its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [FRAMES-1:0][LIST_SIZE-1:0][NODE_LLRS-1:0] i_done_beta,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [FRAMES-1:0]                               o_done_valid,
    output logic [FRAMES-1:0][  N_LOG_W-1:0]                o_done_stage,
    output logic [FRAMES-1:0][  N_LOG_W-1:0]                o_done_target
);

  localparam logic [UNIT_W-1:0] UNIT_LEAF = UNIT_W'(GROUPS);
  localparam logic [UNIT_W-1:0] UNIT_FINAL = UNIT_W'(GROUPS + 2);

  // Unit grant, first-started frame wins
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      o_grant[f] = i_req_valid[f];
      for (int o = 0; o < FRAMES; o++) begin
        if (o != f && i_req_valid[o] && i_req_unit[o] == i_req_unit[f] && i_older == FRAME_W'(o)) begin
          o_grant[f] = 1'b0;
        end
      end
    end
  end

  // Leaf unit. Its rows are picked by the frames' leaf requests, which start
  // at flops, rather than by the grant, which settles late. The older frame
  // wins as it does in the grant.
  logic [FRAMES-1:0] leaf_wins;

  always_comb begin
    o_leaf_issue = 1'b0;
    o_leaf_frame = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (o_grant[f] && i_req_unit[f] == UNIT_LEAF) o_leaf_issue = 1'b1;
      leaf_wins[f] = i_req_leaf[f] && (!i_req_leaf[FRAMES-1-f] || i_older == FRAME_W'(f));
      if (leaf_wins[f]) o_leaf_frame = FRAME_W'(f);
    end
  end

  // Final port of the CRC unit
  always_comb begin
    o_final_issue = 1'b0;
    o_final_frame = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (o_grant[f] && i_req_unit[f] == UNIT_FINAL) begin
        o_final_issue = 1'b1;
        o_final_frame = FRAME_W'(f);
      end
    end
  end

  // Restarts, one a cycle, the older frame first
  for (genvar f = 0; f < FRAMES; f++) begin : g_restart_grant
    assign o_restart_grant[f] = i_restart_ready[f] &&
                                !(i_restart_ready[FRAMES-1-f] && i_older == FRAME_W'(FRAMES - 1 - f));
  end

  // Rate-0 completions. The grant of a rate-0 node's last row completes the
  // node, and below the root its partial sums (all zero) fold up to the
  // target stage. Nothing reads that stage before the next operation's
  // write-back, two cycles after this grant at the earliest, so the write
  // can wait a cycle. A sort that remaps the paths in that cycle is no
  // hazard, since the fold of zero sums is the same on every path.
  logic [FRAMES-1:0]              rate0_done;
  logic [FRAMES-1:0]              rate0_write_r;
  logic [FRAMES-1:0][N_LOG_W-1:0] rate0_stage_r;
  logic [FRAMES-1:0][N_LOG_W-1:0] rate0_target_r;

  for (genvar f = 0; f < FRAMES; f++) begin : g_rate0_done
    assign rate0_done[f] = o_grant[f] && i_req_unit[f] < UNIT_LEAF && i_fetch_last[f] &&
                           i_fetch_rate0[f] && !i_fetch_rep[f] && i_done_target[f] < i_n_log2[f];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate0_write_r <= '0;
    end else begin
      rate0_write_r <= rate0_done & ~i_flush & ~i_init;
    end
  end

  always_ff @(posedge i_clk) begin
    rate0_stage_r  <= i_done_stage;
    rate0_target_r <= i_done_target;
  end

  // Path memory writes
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      o_done_valid[f]  = i_done_valid[f] || rate0_write_r[f];
      o_done_stage[f]  = rate0_write_r[f] ? rate0_stage_r[f] : i_done_stage[f];
      o_done_target[f] = rate0_write_r[f] ? rate0_target_r[f] : i_done_target[f];
    end
  end

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req_valid) == '0);

  a_grant_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(o_grant[0] && o_grant[1] && i_req_unit[0] == i_req_unit[1]));

  // The older frame wins a conflict, and a request without one is granted
  for (genvar f = 0; f < FRAMES; f++) begin : g_grant_check
    a_older_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_req_valid[f] && i_older == FRAME_W'(f)) |-> o_grant[f]);

    a_lone_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_req_valid[f] && !(i_req_valid[FRAMES-1-f] &&
                      i_req_unit[FRAMES-1-f] == i_req_unit[f])) |-> o_grant[f]);
  end

  // Both frames never ask for the leaf unit at once, as each gets there from
  // a grant of group E, so the leaf pick's older-frame rule is a safeguard
  a_leaf_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_req_leaf));

  a_leaf_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_leaf_issue |-> (o_grant[o_leaf_frame] && i_req_unit[o_leaf_frame] == UNIT_LEAF));

  a_final_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_final_issue |-> (o_grant[o_final_frame] && i_req_unit[o_final_frame] == UNIT_FINAL));

  a_restart_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_restart_grant
  ) && (o_restart_grant & ~i_restart_ready) == '0);

  // A rate-0 write lands in a cycle with no completion of the frame's own,
  // and the fold stays below the root
  for (genvar f = 0; f < FRAMES; f++) begin : g_rate0_check
    a_rate0_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rate0_write_r[f] |-> !i_done_valid[f] && i_done_beta[f] == '0)
    else $error("rsl_sc_engine_arbiter: rate-0 write of frame %0d meets another completion", f);

    a_rate0_fold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rate0_write_r[f] |-> rate0_stage_r[f] >= N_LOG_W'(2) &&
                     rate0_stage_r[f] <= rate0_target_r[f]);
  end
`endif

endmodule
