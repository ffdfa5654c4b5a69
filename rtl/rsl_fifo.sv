// Synchronous FIFO with valid/ready on both sides
//
// The head entry sits in an output register and the rest in a small flop
// array, so o_out_valid, o_out_data and o_in_ready all come straight from
// flops. A push into an empty FIFO lands in the output register and is
// visible one cycle later. While i_clear is high the FIFO empties and both
// sides hold their handshake low.
module rsl_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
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

  localparam int STORE_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int PTR_WIDTH = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  // Rounded up to 2^n so that no pointer value reads past the end
  localparam int STORE_SLOTS = 1 << PTR_WIDTH;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [PTR_WIDTH-1:0] PTR_LAST = PTR_WIDTH'(STORE_DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] COUNT_FULL = COUNT_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic                   out_stalled;
  logic                   head_load;
  logic                   store_write;
  logic                   store_read;

  logic [  PTR_WIDTH-1:0] wr_ptr_r;
  logic [  PTR_WIDTH-1:0] wr_ptr_nxt;
  logic [  PTR_WIDTH-1:0] rd_ptr_r;
  logic [  PTR_WIDTH-1:0] rd_ptr_nxt;
  logic [COUNT_WIDTH-1:0] store_count_r;
  logic [COUNT_WIDTH-1:0] store_count_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic                   full_r;
  logic                   full_nxt;
  logic                   head_valid_r;
  logic                   head_valid_nxt;
  logic [      WIDTH-1:0] head_data_r;
  logic [      WIDTH-1:0] head_data_nxt;
  logic [      WIDTH-1:0] store_r         [STORE_SLOTS];

  assign push = i_in_valid && o_in_ready;
  assign pop = o_out_valid && i_out_ready;
  assign out_stalled = o_out_valid && !i_out_ready;

  // Head register refill
  assign head_load = !head_valid_r || pop;
  assign store_read = head_load && (store_count_r != '0);
  assign store_write = push && !(head_load && (store_count_r == '0));

  always_comb begin
    head_valid_nxt = head_valid_r;
    head_data_nxt  = head_data_r;
    if (head_load) begin
      if (store_count_r != '0) begin
        head_valid_nxt = 1'b1;
        head_data_nxt  = store_r[rd_ptr_r];
      end else begin
        head_valid_nxt = push;
        head_data_nxt  = i_in_data;
      end
    end
  end

  // Pointers and counts
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    if (store_write) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + 1'b1;
    end
    if (store_read) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + 1'b1;
    end
  end

  always_comb begin
    store_count_nxt = store_count_r;
    if (store_write && !store_read) begin
      store_count_nxt = store_count_r + 1'b1;
    end else if (store_read && !store_write) begin
      store_count_nxt = store_count_r - 1'b1;
    end
  end

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  assign full_nxt = (count_nxt == COUNT_FULL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      store_count_r <= '0;
      count_r       <= '0;
      full_r        <= 1'b0;
      head_valid_r  <= 1'b0;
    end else begin
      wr_ptr_r      <= wr_ptr_nxt;
      rd_ptr_r      <= rd_ptr_nxt;
      store_count_r <= store_count_nxt;
      count_r       <= count_nxt;
      full_r        <= full_nxt;
      head_valid_r  <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_data_r <= head_data_nxt;
  end

  // Store array, never written when DEPTH is 1
  always_ff @(posedge i_clk) begin
    if (store_write) begin
      store_r[wr_ptr_r] <= i_in_data;
    end
  end

  assign o_in_ready  = !full_r && !i_clear;
  assign o_out_valid = head_valid_r && !i_clear;
  assign o_out_data  = head_data_r;

  // Assertions
  default clocking @(posedge i_clk);
  endclocking

  a_no_push_when_full :
  assert property (disable iff (!i_rst_n) push |-> count_r < COUNT_FULL)
  else $error("rsl_fifo: push while full");

  a_no_pop_when_empty :
  assert property (disable iff (!i_rst_n) pop |-> count_r != '0)
  else $error("rsl_fifo: pop while empty");

  // A reset of one edge is seen released by the disable, so this check
  // starts only in a cycle sampled out of reset
  a_out_valid_held :
  assert property (disable iff (!i_rst_n) i_rst_n && out_stalled |=> o_out_valid || i_clear)
  else $error("rsl_fifo: output valid dropped while stalled");

  a_out_data_held :
  assert property (disable iff (!i_rst_n) out_stalled ##1 o_out_valid |-> $stable(o_out_data))
  else $error("rsl_fifo: output data changed while stalled");

  a_count_split :
  assert property (disable iff (!i_rst_n) count_r == store_count_r + COUNT_WIDTH'(head_valid_r))
  else $error("rsl_fifo: occupancy mismatch");

  a_store_bound :
  assert property (disable iff (!i_rst_n) store_count_r <= COUNT_WIDTH'(DEPTH - 1))
  else $error("rsl_fifo: store overflow");

endmodule
