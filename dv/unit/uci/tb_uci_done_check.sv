// Completion checker for the UCI encoder test, with random ready
module tb_uci_done_check
  import rsl_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   done_valid,
    output logic                   done_ready,
    input  rsl_seq_pkg::uci_done_t done,
    input  int                     packets_taken
);
  timeunit 1ns; timeprecision 1ps;

  localparam int REPORT_LIMIT = 20;

  typedef struct {
    int                     job;
    rsl_seq_pkg::uci_done_t done;
    int                     packet;
    bit                     optional;
  } completion_t;

  int ready_percent = 70;
  bit always_ready = 1'b0;
  int errors = 0;
  int cycle = 0;
  int taken = 0;
  int late_offers = 0;
  completion_t expected[$];

  bit previous_rst_n = 1'b1;
  bit previous_stall = 1'b0;
  rsl_seq_pkg::uci_done_t previous_done;
  bit head_waiting = 1'b0;
  int head_packet = -1;

  function automatic void fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("FAIL tb_uci_done_check: %s (cycle %0d)", message, cycle);
  endfunction

  // packet is the uplink packet whose TLAST must come first, or -1 for an error
  function automatic void expect_done(input int job, input rsl_seq_pkg::uci_done_t done,
                                      input int packet);
    expected.push_back('{job: job, done: done, packet: packet, optional: 1'b0});
  endfunction

  // A soft reset keeps the completions of packets that have started or ended
  // as optional and drops the others
  function automatic void soft_reset(input int packets_started);
    completion_t kept[$];
    foreach (expected[index]) begin
      if (expected[index].packet >= 0 && expected[index].packet < packets_started) begin
        kept.push_back(expected[index]);
        kept[$].optional = 1'b1;
      end
    end
    expected = kept;
  endfunction

  function automatic bit idle();
    foreach (expected[index]) if (!expected[index].optional) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string show(input rsl_seq_pkg::uci_done_t value);
    return $sformatf(
        "status %0d tag %0d ring index %0d time %0d",
        value.status,
        value.tag,
        value.ring_index,
        value.admit_time
    );
  endfunction

  task automatic check_done();
    while (expected.size() != 0 && expected[0].optional && expected[0].done !== done) begin
      void'(expected.pop_front());
    end
    if (expected.size() == 0) begin
      fail($sformatf("completion with none expected: %s", show(done)));
      return;
    end
    if (done !== expected[0].done) begin
      fail(
          $sformatf(
          "job %0d: completion %s, expected %s", expected[0].job, show(done), show(expected[0].done)
          ));
    end
    if (expected[0].packet >= 0 && packets_taken <= expected[0].packet) begin
      fail($sformatf("job %0d: ok completion before its TLAST", expected[0].job));
    end
    void'(expected.pop_front());
    taken++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!previous_rst_n) begin
      if (done_valid !== 1'b0) fail("completion offered in reset");
    end else if (rst_n) begin
      if (clear && done_valid !== 1'b0) fail("completion offered during a soft reset");
      if (previous_stall && !clear && (done_valid !== 1'b1 || done !== previous_done)) begin
        fail("completion changed or withdrawn while ready was low");
      end

      // An ok completion whose predecessors are all taken is due in the cycle
      // after its TLAST
      if (head_waiting && packets_taken > head_packet && !clear) begin
        if (done_valid !== 1'b1) begin
          fail($sformatf("job %0d: no completion in the cycle after its TLAST", expected[0].job));
          late_offers++;
        end
        head_waiting = 1'b0;
      end
    end

    if (!rst_n) begin
      expected.delete();
      previous_stall = 1'b0;
      head_waiting   = 1'b0;
    end else begin
      previous_stall = done_valid === 1'b1 && !done_ready && !clear;
      previous_done  = done;
      if (done_valid === 1'b1 && done_ready && !clear) check_done();
      head_waiting = expected.size() != 0 && !expected[0].optional && expected[0].packet >= 0 &&
          packets_taken <= expected[0].packet && !clear;
      head_packet = head_waiting ? expected[0].packet : -1;
    end
    previous_rst_n = rst_n;

    done_ready <= always_ready || $urandom_range(0, 99) < ready_percent;
  end

endmodule
