// UCI job queue of the sequencer, stored in a 1R1W RAM with the head in a register
module rsl_seq_uci_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_nxt;
  logic               read_pending_r;
  logic               head_valid_r;
  logic               head_valid_nxt;
  logic [  WIDTH-1:0] head_data_r;
  logic [  WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] total;
  logic               push;
  logic               pop;
  logic               read;

  assign total = stored_r + COUNT_W'(read_pending_r) + COUNT_W'(head_valid_r);
  assign o_in_ready = (total < COUNT_W'(DEPTH)) && !i_clear;
  assign push = i_in_valid && o_in_ready;
  assign pop = head_valid_r && i_out_ready;
  assign read = (stored_r != '0) && !read_pending_r && (!head_valid_r || pop) && !i_clear;

  // One read at a time, so the head refills every other cycle at most
  always_comb begin
    stored_nxt = stored_r;
    if (push && !read) stored_nxt = stored_r + 1'b1;
    if (!push && read) stored_nxt = stored_r - 1'b1;
    head_valid_nxt = head_valid_r && !pop;
    if (read_pending_r) head_valid_nxt = 1'b1;
  end

  rsl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_in_data),
      .i_rd_en  (read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      read_pending_r <= 1'b0;
      head_valid_r   <= 1'b0;
    end else begin
      if (push) wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      if (read) rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      stored_r       <= stored_nxt;
      read_pending_r <= read;
      head_valid_r   <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) head_data_r <= rd_data;
  end

  assign o_out_valid = head_valid_r && !i_clear;
  assign o_out_data  = head_data_r;

  // Assertions
`ifndef SYNTHESIS
  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) total <= COUNT_W'(DEPTH))
  else $error("rsl_seq_uci_queue: more jobs than entries");

  a_head_free_on_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      read_pending_r |-> !head_valid_r)
  else $error("rsl_seq_uci_queue: refill over a waiting head");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (i_rst_n && o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out_data
  )))
  else $error("rsl_seq_uci_queue: head changed while waiting");
`endif

endmodule
