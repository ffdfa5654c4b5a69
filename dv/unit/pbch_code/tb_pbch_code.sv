// rsl_pbch_code and its package constants against the model's cases
module tb_pbch_code;
  timeunit 1ns; timeprecision 1ps;
  import rsl_pkg::*;
  import rsl_pbch_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int GAP_MAX = 4;
  localparam int RESETS = 12;
  localparam int RESET_CYCLES_MAX = 3;
  localparam int BURST_MAX = 12;

  typedef struct {
    int                     line;
    logic [DIFF_WORD_W-1:0] word;
    logic [N_MAX-1:0]       code;
  } case_t;

  typedef struct {
    int index;
    int cycle;
  } sent_t;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    in_valid = 1'b0;
  logic  [DIFF_WORD_W-1:0] in_word = '0;
  logic                    out_valid;
  logic  [      N_MAX-1:0] out_code;

  // Case of the word on the port, beside it
  int                      in_case = -1;

  case_t                   cases                 [     $];
  int                      file_interleaver      [PBCH_K];
  int                      file_position         [PBCH_K];
  logic  [      CRC_W-1:0] file_crc              [PBCH_A];
  int                      interleaver_count = 0;
  int                      position_count = 0;
  int                      crc_count = 0;

  sent_t                   sent                  [     $];
  int                      case_checks           [     $];
  logic  [      N_MAX-1:0] last_code;
  logic                    last_known = 1'b0;
  logic                    reset_seen = 1'b0;
  int                      cycle = 0;
  int                      errors = 0;
  int                      taken = 0;
  int                      checked = 0;
  int                      held = 0;
  int                      dropped = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_pbch_code: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  rsl_pbch_code u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_word (in_word),
      .o_valid(out_valid),
      .o_code (out_code)
  );

  task automatic fail(input string message);
    $display("FAIL tb_pbch_code: cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Case file
  task automatic load_cases(input string path);
    int fd;
    int line_number;
    string line;
    string kind;
    int index;
    int value;
    logic [CRC_W-1:0] crc;
    case_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_pbch_code: cannot open %s", path);
      $fatal(1);
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "interleaver" && $sscanf(
              line, "%s %d %d", kind, index, value
          ) == 3 && index >= 0 && index < PBCH_K) begin
        file_interleaver[index] = value;
        interleaver_count++;
      end else if (kind == "position" && $sscanf(
              line, "%s %d %d", kind, index, value
          ) == 3 && index >= 0 && index < PBCH_K) begin
        file_position[index] = value;
        position_count++;
      end else if (kind == "crc" && $sscanf(
              line, "%s %d %h", kind, index, crc
          ) == 3 && index >= 0 && index < PBCH_A) begin
        file_crc[index] = crc;
        crc_count++;
      end else if (kind == "word" && $sscanf(
              line, "%s %h %h", kind, entry.word, entry.code
          ) == 3) begin
        entry.line = line_number;
        cases.push_back(entry);
        case_checks.push_back(0);
      end else begin
        $display("FAIL tb_pbch_code: %s line %0d does not parse", path, line_number);
        $fatal(1);
      end
    end
    $fclose(fd);
    if (interleaver_count != PBCH_K || position_count != PBCH_K || crc_count != PBCH_A ||
        cases.size() == 0) begin
      $display(
          "FAIL tb_pbch_code: %s holds %0d interleaver, %0d position, %0d CRC and %0d word lines",
          path, interleaver_count, position_count, crc_count, cases.size());
      $fatal(1);
    end
  endtask

  // Package constants, entry by entry
  task automatic check_constants();
    for (int k = 0; k < PBCH_K; k++) begin
      if (int'(PBCH_INTERLEAVER[k]) != file_interleaver[k]) begin
        fail($sformatf(
             "PBCH_INTERLEAVER[%0d] is %0d, expected %0d",
             k,
             PBCH_INTERLEAVER[k],
             file_interleaver[k]
             ));
      end
      if (int'(PBCH_INFO_POSITION[k]) != file_position[k]) begin
        fail($sformatf(
             "PBCH_INFO_POSITION[%0d] is %0d, expected %0d",
             k,
             PBCH_INFO_POSITION[k],
             file_position[k]
             ));
      end
    end
    for (int i = 0; i < PBCH_A; i++) begin
      if (PBCH_CRC_ROW[i] !== file_crc[i]) begin
        fail($sformatf("PBCH_CRC_ROW[%0d] is %06h, expected %06h", i, PBCH_CRC_ROW[i], file_crc[i]
             ));
      end
    end
  endtask

  // Monitor. Outputs first, because they belong to words taken before this edge.
  always @(posedge clk) begin
    if (sent.size() != 0 && cycle > sent[0].cycle + PBCH_CODE_LATENCY) begin
      fail($sformatf(
           "code word of line %0d, taken at cycle %0d, is missing",
           cases[sent[0].index].line,
           sent[0].cycle
           ));
      void'(sent.pop_front());
    end

    if (reset_seen && $isunknown(out_valid)) begin
      fail("o_valid unknown out of reset");
    end else if (out_valid === 1'b1) begin
      if (sent.size() == 0) begin
        fail("code word without a word");
      end else begin
        sent_t head;
        head = sent.pop_front();
        if (cycle != head.cycle + PBCH_CODE_LATENCY) begin
          fail($sformatf(
               "code word of line %0d after %0d cycles", cases[head.index].line, cycle - head.cycle
               ));
        end
        if (out_code !== cases[head.index].code) begin
          fail($sformatf(
               "word %08h (line %0d): code word differs in %0d bits",
               cases[head.index].word,
               cases[head.index].line,
               $countones(
                   out_code ^ cases[head.index].code
               )
               ));
        end
        checked++;
        case_checks[head.index]++;
        last_code  = out_code;
        last_known = 1'b1;
      end
    end else if (out_valid === 1'b0 && last_known) begin
      if (out_code !== last_code) fail("code word not held while o_valid is low");
      held++;
    end

    if (!rst_n) begin
      dropped += sent.size();
      sent.delete();
      last_known = 1'b0;
      reset_seen = 1'b1;
    end else if (in_valid) begin
      sent.push_back('{in_case, cycle});
      taken++;
    end
  end

  // Driver, at the clock edge
  task automatic put(input int index);
    in_valid <= 1'b1;
    in_word  <= cases[index].word;
    in_case  <= index;
  endtask

  task automatic idle();
    in_valid <= 1'b0;
    in_word  <= $urandom();
    in_case  <= -1;
  endtask

  task automatic reset_for(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      if ($urandom_range(0, 1) == 1) put($urandom_range(0, cases.size() - 1));
      else idle();
      @(posedge clk);
    end
    rst_n <= 1'b1;
  endtask

  initial begin
    string path;
    int order[$];
    int burst;
    int reset_at;

    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/pbch/code.txt";
    load_cases(path);
    check_constants();

    // Reset with words on the port, then a word in the first cycle after it
    @(posedge clk);
    reset_for(3);

    // Back to back, in file order
    for (int index = 0; index < cases.size(); index++) begin
      put(index);
      @(posedge clk);
    end

    // Gaps with garbage on the word, in random order
    for (int index = 0; index < cases.size(); index++) order.push_back(index);
    for (int index = cases.size() - 1; index > 0; index--) begin
      int other;
      int swap;
      other = $urandom_range(0, index);
      swap = order[index];
      order[index] = order[other];
      order[other] = swap;
    end
    foreach (order[position]) begin
      put(order[position]);
      @(posedge clk);
      repeat ($urandom_range(
          0, GAP_MAX
      )) begin
        idle();
        @(posedge clk);
      end
    end

    // Resets under traffic, each followed by a word in its first cycle
    for (int round = 0; round < RESETS; round++) begin
      burst = $urandom_range(PBCH_CODE_LATENCY + 1, BURST_MAX);
      reset_at = $urandom_range(1, burst - 1);
      for (int step = 0; step < burst; step++) begin
        if (step == reset_at) begin
          reset_for($urandom_range(1, RESET_CYCLES_MAX));
        end
        put($urandom_range(0, cases.size() - 1));
        @(posedge clk);
      end
      repeat ($urandom_range(
          0, GAP_MAX
      )) begin
        idle();
        @(posedge clk);
      end
    end

    idle();
    repeat (PBCH_CODE_LATENCY + 3) @(posedge clk);

    // Totals
    if (sent.size() != 0) fail($sformatf("%0d code words never came", sent.size()));
    if (checked + dropped != taken) begin
      fail($sformatf(
           "%0d words taken, %0d code words checked and %0d dropped by a reset",
           taken,
           checked,
           dropped
           ));
    end
    foreach (case_checks[index]) begin
      if (case_checks[index] < 2) begin
        fail($sformatf("word of line %0d checked %0d times", cases[index].line, case_checks[index]
             ));
      end
    end
    if (dropped == 0 || held == 0) begin
      fail($sformatf("%0d words dropped by resets and %0d held cycles", dropped, held));
    end

    if (errors == 0) begin
      $display("PASS tb_pbch_code: %0d code words checked, %0d dropped by %0d resets", checked,
               dropped, RESETS + 1);
    end else begin
      $display("FAIL tb_pbch_code: %0d errors", errors);
    end
    $finish;
  end

endmodule
