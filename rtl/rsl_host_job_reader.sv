// Job ring reader
//
// We fetch descriptors in bursts of one to four into an eight-entry buffer
// toward the sequencer, with at most two bursts in flight. Room is reserved
// when a burst is requested, so read data is never refused. A burst becomes
// visible only after its last beat returns without error, so an error drops
// the whole burst, halts the reader and leaves JOB_CONS at its first entry.
module rsl_host_job_reader
  import rsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_clear_done,
    input logic i_enable,

    input logic [  AXI_ADDR_W-1:0] i_base,
    input logic [RING_INDEX_W-1:0] i_size,
    input logic [RING_INDEX_W-1:0] i_prod,

    // Burst requests toward the AXI master
    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [ AXI_LEN_W-1:0] o_ar_len,

    // Read data of ID 0, always taken
    input logic                  i_r_valid,
    input logic [AXI_DATA_W-1:0] i_r_data,
    input logic [           1:0] i_r_resp,
    input logic                  i_r_last,

    // Descriptors toward the sequencer
    output logic                    o_desc_valid,
    input  logic                    i_desc_ready,
    output logic [      DESC_W-1:0] o_desc,
    output logic [RING_INDEX_W-1:0] o_desc_index,

    output logic [RING_INDEX_W-1:0] o_cons,
    output logic                    o_halted,
    output logic                    o_error,
    output logic                    o_idle
);

  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int ENTRIES = 8;
  localparam int PTR_W = 4;
  localparam int MAX_BURST = 4;
  localparam int MAX_OUTSTANDING = 2;
  localparam int COUNT_W = 4;
  localparam int PAGE_ENTRIES = 4096 / DESC_BYTES;
  localparam int PAGE_ENTRY_W = $clog2(PAGE_ENTRIES);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Saturate a ring distance at MAX_BURST
  function automatic count_t cap(input logic [RING_INDEX_W:0] value);
    return (value > (RING_INDEX_W + 1)'(MAX_BURST)) ? count_t'(MAX_BURST) : count_t'(value);
  endfunction

  function automatic count_t smaller(input count_t a, input count_t b);
    return (a < b) ? a : b;
  endfunction

  logic [DESC_W-1:0] entry_data_r[ENTRIES];
  logic [RING_INDEX_W-1:0] entry_index_r[ENTRIES];

  ptr_t rd_ptr_r;
  ptr_t wr_ptr_r;
  ptr_t commit_ptr_r;
  ptr_t alloc_ptr_r;
  logic half_r;
  logic burst_error_r;
  logic halted_r;
  logic [1:0] outstanding_r;
  logic [RING_INDEX_W-1:0] fetch_r;
  logic [RING_INDEX_W-1:0] write_index_r;
  logic [RING_INDEX_W-1:0] cons_r;
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_LEN_W-1:0] ar_len_r;

  logic [RING_INDEX_W:0] available;
  logic [RING_INDEX_W:0] to_ring_end;
  logic [PAGE_ENTRY_W:0] to_page_end;
  count_t room;
  count_t burst;
  logic [AXI_ADDR_W-1:0] fetch_addr;
  logic [AXI_ADDR_W-1:0] fetch_addr_r;
  logic pending_r;
  count_t ring_limit;
  count_t ring_limit_r;
  count_t page_limit_r;
  logic request;
  logic ar_out;
  logic ar_fire;
  logic beat;
  logic burst_done;
  logic beat_error;
  logic desc_fire;
  logic [RING_INDEX_W-1:0] fetch_next;
  logic [RING_INDEX_W:0] fetch_sum;

  // Burst limits, registered every cycle. They lag fetch_r by one cycle, which
  // is harmless because a request always leaves ar_valid_r set for at least
  // the cycle after it.
  assign available = {1'b0, i_prod - fetch_r};
  assign to_ring_end = {1'b0, i_size} - {1'b0, fetch_r};
  assign fetch_addr = i_base + (AXI_ADDR_W'(fetch_r) << $clog2(DESC_BYTES));
  assign to_page_end = (PAGE_ENTRY_W + 1)'(PAGE_ENTRIES) - (PAGE_ENTRY_W + 1)'(fetch_addr[11:$clog2(
      DESC_BYTES
  )]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= (i_prod != fetch_r) && (i_size > 16'd1);
    end
  end

  // With the producer behind the fetch index, what is available reaches past
  // the ring's end, so the end alone limits the burst. This keeps the wrapped
  // sum off the path.
  always_comb begin
    ring_limit = cap(to_ring_end);
    if (i_prod >= fetch_r) begin
      ring_limit = smaller(cap(available), ring_limit);
    end
  end

  always_ff @(posedge i_clk) begin
    ring_limit_r <= ring_limit;
    page_limit_r <= cap((RING_INDEX_W + 1)'(to_page_end));
    fetch_addr_r <= fetch_addr;
  end

  assign room = count_t'(ENTRIES) - count_t'(alloc_ptr_r - rd_ptr_r);
  assign burst = smaller(ring_limit_r, smaller(page_limit_r, room));

  assign request = i_enable && !halted_r && !i_clear && !ar_valid_r && pending_r &&
      (outstanding_r < 2'(MAX_OUTSTANDING)) && (burst != '0);

  assign fetch_sum = {1'b0, fetch_r} + (RING_INDEX_W + 1)'(burst);
  assign fetch_next = (fetch_sum >= {1'b0, i_size}) ? '0 : fetch_sum[RING_INDEX_W-1:0];

  // A burst not yet handed to the AXI master is dropped on a halt or a soft
  // reset. Its reserved room comes back with the clear of the ring state.
  assign ar_out = ar_valid_r && !halted_r && !i_clear;
  assign ar_fire = ar_out && i_ar_ready;

  // Burst request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (request) begin
      ar_valid_r <= 1'b1;
    end else if (ar_fire || halted_r || i_clear) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request) begin
      ar_addr_r <= fetch_addr_r;
      ar_len_r  <= AXI_LEN_W'(2 * burst - 1);
    end
  end

  // Returning beats, two to a descriptor
  assign beat = i_r_valid;
  assign burst_done = beat && i_r_last;
  assign beat_error = beat && (i_r_resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});

  always_ff @(posedge i_clk) begin
    if (beat && !half_r) begin
      entry_data_r[wr_ptr_r[PTR_W-2:0]][AXI_DATA_W-1:0] <= i_r_data;
      entry_index_r[wr_ptr_r[PTR_W-2:0]] <= write_index_r;
    end
    if (beat && half_r) begin
      entry_data_r[wr_ptr_r[PTR_W-2:0]][DESC_W-1:AXI_DATA_W] <= i_r_data;
    end
  end

  assign desc_fire = o_desc_valid && i_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_done) begin
      rd_ptr_r      <= '0;
      wr_ptr_r      <= '0;
      commit_ptr_r  <= '0;
      alloc_ptr_r   <= '0;
      half_r        <= 1'b0;
      burst_error_r <= 1'b0;
      halted_r      <= 1'b0;
      outstanding_r <= '0;
      fetch_r       <= '0;
      write_index_r <= '0;
      cons_r        <= '0;
    end else begin
      if (request) begin
        alloc_ptr_r <= alloc_ptr_r + ptr_t'(burst);
        fetch_r     <= fetch_next;
      end

      case ({
        ar_fire, burst_done
      })
        2'b10:   outstanding_r <= outstanding_r + 1'b1;
        2'b01:   outstanding_r <= outstanding_r - 1'b1;
        default: ;
      endcase

      // Data of a halted ring or of a soft reset is dropped
      if (beat) begin
        half_r <= !half_r;
        if (half_r) begin
          wr_ptr_r      <= wr_ptr_r + 1'b1;
          write_index_r <= (write_index_r + 1'b1 == i_size) ? '0 : write_index_r + 1'b1;
        end
        if (burst_done) begin
          burst_error_r <= 1'b0;
          if (!burst_error_r && !beat_error && !halted_r && !i_clear) begin
            commit_ptr_r <= wr_ptr_r + ptr_t'(half_r);
          end
        end else if (beat_error) begin
          burst_error_r <= 1'b1;
        end
      end

      if (beat_error) begin
        halted_r <= 1'b1;
      end

      if (desc_fire) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
        cons_r   <= (cons_r + 1'b1 == i_size) ? '0 : cons_r + 1'b1;
      end
    end
  end

  assign o_ar_valid   = ar_out;
  assign o_ar_addr    = ar_addr_r;
  assign o_ar_len     = ar_len_r;
  assign o_desc_valid = (rd_ptr_r != commit_ptr_r) && !i_clear;
  assign o_desc       = entry_data_r[rd_ptr_r[PTR_W-2:0]];
  assign o_desc_index = entry_index_r[rd_ptr_r[PTR_W-2:0]];
  assign o_cons       = cons_r;
  assign o_halted     = halted_r;
  assign o_error      = beat_error;
  assign o_idle       = !ar_valid_r && (outstanding_r == '0);

  // Assertions
`ifndef SYNTHESIS
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= 2'(MAX_OUTSTANDING))
  else $error("rsl_host_job_reader: more than two bursts outstanding");

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptr_t'(alloc_ptr_r - rd_ptr_r) <= ptr_t'(ENTRIES))
  else $error("rsl_host_job_reader: buffer over-reserved");

  a_no_beat_without_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> outstanding_r != '0)
  else $error("rsl_host_job_reader: read data with no burst outstanding");

  // A reset, halt or soft reset of one edge is seen released by the disable,
  // so these checks start only in a cycle sampled out of all three
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || halted_r || i_clear)
      i_rst_n && !halted_r && !i_clear && ar_valid_r && !i_ar_ready |=> ar_valid_r && $stable(
      {ar_addr_r, ar_len_r}
  ))
  else $error("rsl_host_job_reader: request changed while waiting");

  a_no_burst_when_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r || i_clear |-> !o_ar_valid)
  else $error("rsl_host_job_reader: burst offered after a halt or during a soft reset");

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rst_n && o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      {o_desc, o_desc_index}
  ))
  else $error("rsl_host_job_reader: descriptor changed while waiting");
`endif

endmodule
