// One frame's CRC work queue: one fast node, a few leaf bits behind it, and the step register.
//
// A node's information bits are consecutive in decoding order, so we walk them
// two at a time, looking both indices up through the frame's interleaver
// table, and hand the apply stage one step a cycle. The first step carries the
// node's survivor map and the later ones keep every path in place. Leaf bits
// that arrive while a node or older leaf bits are queued wait in a small FIFO,
// and otherwise go straight into the step register, as in standard decoding.
module rsl_crc_et_queue
  import rsl_pkg::K_MAX, rsl_pkg::K_W, rsl_pkg::NODE_LLRS;
#(
    parameter int LIST_SIZE = rsl_pkg::LIST_SIZE,
    // A power of two, so that the FIFO pointers wrap by themselves
    parameter int LEAF_DEPTH = 4,
    localparam int PATH_W = $clog2(LIST_SIZE),
    localparam int NODE_COUNT_W = $clog2(NODE_LLRS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Drop everything queued or in the step register
    input logic i_drop,

    // One fast node
    input  logic                                   i_node_valid,
    input  logic [         K_W-1:0]                i_node_first,
    input  logic [NODE_COUNT_W-1:0]                i_node_count,
    input  logic [   LIST_SIZE-1:0][NODE_LLRS-1:0] i_node_bits,
    input  logic [   LIST_SIZE-1:0][   PATH_W-1:0] i_node_parent,
    input  logic [   LIST_SIZE-1:0]                i_node_active,
    output logic                                   o_node_ready,

    // Lookups of the node's next two bits in the frame's interleaver table
    output logic [    1:0]          o_lookup_valid,
    output logic [K_W-1:0]          o_lookup_first,
    input  logic [    1:0][K_W-1:0] i_lookup_index,

    // One leaf bit, its index already mapped to the original bit
    input logic                             i_bit_valid,
    input logic [LIST_SIZE-1:0][PATH_W-1:0] i_bit_parent,
    input logic [LIST_SIZE-1:0]             i_bit,
    input logic [LIST_SIZE-1:0]             i_bit_active,
    input logic [      K_W-1:0]             i_bit_index,

    // Step register: one or two bits, applied in order after the remap
    output logic                                o_step_valid,
    output logic                                o_step_last,
    output logic                                o_step_second,
    output logic [          1:0][      K_W-1:0] o_step_index,
    output logic [          1:0][LIST_SIZE-1:0] o_step_bit,
    output logic [LIST_SIZE-1:0][   PATH_W-1:0] o_step_parent,
    output logic [LIST_SIZE-1:0]                o_step_active,
    output logic                                o_busy
);

  localparam int LEAF_PTR_W = $clog2(LEAF_DEPTH);
  localparam int LEAF_COUNT_W = $clog2(LEAF_DEPTH + 1);
  localparam logic [LEAF_COUNT_W-1:0] LEAF_FULL = LEAF_COUNT_W'(LEAF_DEPTH);

  typedef struct packed {
    logic [LIST_SIZE-1:0][PATH_W-1:0] parent;
    logic [LIST_SIZE-1:0]             bits;
    logic [LIST_SIZE-1:0]             active;
    logic [K_W-1:0]                   index;
  } leaf_entry_t;

  // Node register
  logic                                   node_valid_r;
  logic                                   node_head_r;
  logic [         K_W-1:0]                node_first_r;
  logic [NODE_COUNT_W-1:0]                node_left_r;
  logic [   LIST_SIZE-1:0][NODE_LLRS-1:0] node_bits_r;
  logic [   LIST_SIZE-1:0][   PATH_W-1:0] node_parent_r;
  logic [   LIST_SIZE-1:0]                node_active_r;
  logic                                   node_last;

  assign node_last = node_left_r <= NODE_COUNT_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_valid_r <= 1'b0;
    end else if (i_drop) begin
      node_valid_r <= 1'b0;
    end else if (i_node_valid) begin
      node_valid_r <= 1'b1;
    end else if (node_valid_r && node_last) begin
      node_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_node_valid) begin
      node_head_r   <= 1'b1;
      node_first_r  <= i_node_first;
      node_left_r   <= i_node_count;
      node_bits_r   <= i_node_bits;
      node_parent_r <= i_node_parent;
      node_active_r <= i_node_active;
    end else if (node_valid_r) begin
      node_head_r  <= 1'b0;
      node_first_r <= node_first_r + K_W'(2);
      node_left_r  <= node_left_r - NODE_COUNT_W'(2);
      for (int p = 0; p < LIST_SIZE; p++) begin
        node_bits_r[p] <= node_bits_r[p] >> 2;
      end
    end
  end

  // Leaf FIFO
  leaf_entry_t                    leaf_store_r  [LEAF_DEPTH];
  logic        [  LEAF_PTR_W-1:0] leaf_rd_ptr_r;
  logic        [  LEAF_PTR_W-1:0] leaf_wr_ptr_r;
  logic        [LEAF_COUNT_W-1:0] leaf_count_r;
  leaf_entry_t                    leaf_in;
  logic                           leaf_direct;
  logic                           leaf_push;
  logic                           leaf_pop;

  assign leaf_in = '{
          parent: i_bit_parent,
          bits: i_bit,
          active: i_bit_active,
          index: i_bit_index
      };
  assign leaf_direct = i_bit_valid && !node_valid_r && leaf_count_r == '0;
  assign leaf_push = i_bit_valid && !leaf_direct;
  assign leaf_pop = !node_valid_r && leaf_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_rd_ptr_r <= '0;
      leaf_wr_ptr_r <= '0;
      leaf_count_r  <= '0;
    end else if (i_drop) begin
      leaf_rd_ptr_r <= '0;
      leaf_wr_ptr_r <= '0;
      leaf_count_r  <= '0;
    end else begin
      if (leaf_push) leaf_wr_ptr_r <= leaf_wr_ptr_r + LEAF_PTR_W'(1);
      if (leaf_pop) leaf_rd_ptr_r <= leaf_rd_ptr_r + LEAF_PTR_W'(1);
      leaf_count_r <= leaf_count_r + LEAF_COUNT_W'(leaf_push) - LEAF_COUNT_W'(leaf_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (leaf_push) leaf_store_r[leaf_wr_ptr_r] <= leaf_in;
  end

  assign o_node_ready = !node_valid_r && leaf_count_r == '0;
  assign o_busy = node_valid_r || leaf_count_r != '0;

  // Index lookups of the node's next two bits
  assign o_lookup_valid = {node_valid_r && node_left_r >= NODE_COUNT_W'(2), node_valid_r};
  assign o_lookup_first = node_first_r;

  // Step register
  leaf_entry_t leaf_head;

  assign leaf_head = leaf_store_r[leaf_rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_step_valid <= 1'b0;
    end else begin
      o_step_valid <= !i_drop && (node_valid_r || leaf_pop || leaf_direct);
    end
  end

  always_ff @(posedge i_clk) begin
    if (node_valid_r) begin
      o_step_last   <= node_last;
      o_step_second <= node_left_r >= NODE_COUNT_W'(2);
      o_step_index  <= i_lookup_index;
      for (int p = 0; p < LIST_SIZE; p++) begin
        o_step_bit[0][p] <= node_bits_r[p][0];
        o_step_bit[1][p] <= node_bits_r[p][1];
        o_step_parent[p] <= node_head_r ? node_parent_r[p] : PATH_W'(p);
      end
      o_step_active <= node_active_r;
    end else begin
      leaf_entry_t leaf;
      leaf = leaf_pop ? leaf_head : leaf_in;
      o_step_last   <= 1'b1;
      o_step_second <= 1'b0;
      o_step_index  <= {leaf.index, leaf.index};
      o_step_bit    <= {leaf.bits, leaf.bits};
      o_step_parent <= leaf.parent;
      o_step_active <= leaf.active;
    end
  end

`ifndef SYNTHESIS
  a_node_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_valid |-> o_node_ready)
  else $error("rsl_crc_et_queue: node handed while the queue is busy");

  a_node_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_node_valid |-> i_node_count != '0 && i_node_count <= NODE_COUNT_W'(NODE_LLRS))
  else $error("rsl_crc_et_queue: node count out of range");

  a_node_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_node_valid |-> 32'(i_node_first) + 32'(i_node_count) <= K_MAX)
  else $error("rsl_crc_et_queue: node runs past the interleaver table");

  a_node_or_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_node_valid && i_bit_valid))
  else $error("rsl_crc_et_queue: node and leaf bit in one cycle");

  a_lookup_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lookup_valid[0] |-> 32'(o_lookup_first) + 32'(o_lookup_valid[1]) < K_MAX)
  else $error("rsl_crc_et_queue: lookup past the interleaver table");

  a_lookup_with_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_valid[1] |-> o_lookup_valid[0]);

  a_leaf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   leaf_push && !leaf_pop |-> leaf_count_r < LEAF_FULL)
  else $error("rsl_crc_et_queue: leaf bit lost to a full FIFO");
`endif

endmodule
