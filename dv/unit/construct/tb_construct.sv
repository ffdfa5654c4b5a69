// rsl_code_construct unit test against tables from the Python reference
module tb_construct;
  import rsl_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int CASES_MAX = 2048;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int ABORT_PERCENT = 6;
  localparam int BUILD_CYCLES_LIMIT = 200;
  // Each build queued ahead beyond the first adds one build time
  localparam int BUILD_CYCLES_STEP = 100;

  typedef struct {
    int           line;
    int           a;
    int           e;
    dec_kind_e    kind;
    logic         slot_ctx;
    logic         no_abort;
    code_tables_t tables;
  } build_t;

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  logic                                      clear = 1'b0;
  logic                                      start = 1'b0;
  logic         [$clog2(MOTHER_BUFFERS)-1:0] start_entry = '0;
  logic         [                   A_W-1:0] start_a = '0;
  logic         [                   E_W-1:0] start_e = '0;
  dec_kind_e                                 start_kind = DEC_DCI;
  logic                                      start_slot_ctx = 1'b0;
  logic                                      abort_valid = 1'b0;
  logic                                      abort_slot_ctx = 1'b0;
  logic         [        MOTHER_BUFFERS-1:0] release_entry = '0;
  code_tables_t                              tables                [MOTHER_BUFFERS];
  logic         [        MOTHER_BUFFERS-1:0] tables_valid;
  logic                                      busy;

  build_t                                    queue                 [             $];
  int                                        cycle = 0;
  int                                        errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_construct: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  rsl_code_construct u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_start         (start),
      .i_entry         (start_entry),
      .i_a             (start_a),
      .i_e             (start_e),
      .i_kind          (start_kind),
      .i_slot_ctx      (start_slot_ctx),
      .i_abort_valid   (abort_valid),
      .i_abort_slot_ctx(abort_slot_ctx),
      .i_tables_release(release_entry),
      .o_tables        (tables),
      .o_tables_valid  (tables_valid),
      .o_busy          (busy)
  );

  // Case file
  task automatic load_cases(input string path);
    int fd;
    int line_number;
    string line;
    int a, e, kind, error, n_log2, k;
    logic [CRC_W-1:0] crc_init;
    logic [N_MAX-1:0] frozen;
    logic [FROZEN_NODES-1:0] frozen_node;
    logic [K_MAX*K_W-1:0] info_index;
    logic [FROZEN_NODES*NODE_TYPE_W-1:0] node_type;
    build_t build;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_construct: cannot open %s", path);
      $fatal(1);
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %h %h %h %h %h",
              a,
              e,
              kind,
              error,
              n_log2,
              k,
              crc_init,
              frozen,
              frozen_node,
              info_index,
              node_type
          ) != 11) begin
        $display("FAIL tb_construct: %s line %0d does not parse", path, line_number);
        $fatal(1);
      end
      build.line = line_number;
      build.a = a;
      build.e = e;
      build.kind = dec_kind_e'(kind[0]);
      build.slot_ctx = 1'b0;
      build.no_abort = 1'b0;
      build.tables.error = error[0];
      build.tables.n_log2 = N_LOG_W'(n_log2);
      build.tables.k = K_W'(k);
      build.tables.a = A_W'(a);
      build.tables.kind = dec_kind_e'(kind[0]);
      build.tables.crc_init = crc_init;
      build.tables.frozen = frozen;
      build.tables.frozen_node = frozen_node;
      build.tables.info_index = info_index;
      build.tables.node_type = node_type;
      queue.push_back(build);
    end
    $fclose(fd);
    if (queue.size() == 0) begin
      $display("FAIL tb_construct: no cases in %s", path);
      $fatal(1);
    end
  endtask

  task automatic check_tables(input build_t build, input code_tables_t got, input int entry);
    string where;
    where = $sformatf(
        "line %0d (A %0d, E %0d, kind %0d) entry %0d",
        build.line,
        build.a,
        build.e,
        build.kind,
        entry
    );
    if (got.error !== build.tables.error) begin
      $error("%s: error %0b, expected %0b", where, got.error, build.tables.error);
      errors++;
    end
    if (got.n_log2 !== build.tables.n_log2 || got.k !== build.tables.k ||
        got.a !== build.tables.a || got.kind !== build.tables.kind) begin
      $error("%s: n_log2 %0d k %0d a %0d kind %0d, expected %0d %0d %0d %0d", where, got.n_log2,
             got.k, got.a, got.kind, build.tables.n_log2, build.tables.k, build.tables.a,
             build.tables.kind);
      errors++;
    end
    if (got.crc_init !== build.tables.crc_init) begin
      $error("%s: crc_init %06h, expected %06h", where, got.crc_init, build.tables.crc_init);
      errors++;
    end
    if (got.frozen !== build.tables.frozen) begin
      $error("%s: frozen mask differs in %0d bits", where, $countones(
                                                               got.frozen ^ build.tables.frozen));
      errors++;
    end
    if (got.frozen_node !== build.tables.frozen_node) begin
      $error("%s: frozen_node differs in %0d bits", where,
             $countones(got.frozen_node ^ build.tables.frozen_node));
      errors++;
    end
    for (int node = 0; node < FROZEN_NODES; node++) begin
      if (got.node_type[node] !== build.tables.node_type[node]) begin
        $error("%s: node_type[%0d] %0d, expected %0d", where, node, got.node_type[node],
               build.tables.node_type[node]);
        errors++;
        break;
      end
    end
    for (int index = 0; index < K_MAX; index++) begin
      if (got.info_index[index] !== build.tables.info_index[index]) begin
        $error("%s: info_index[%0d] %0d, expected %0d", where, index, got.info_index[index],
               build.tables.info_index[index]);
        errors++;
        break;
      end
    end
  endtask

  initial begin
    string path;
    build_t in_flight[MOTHER_BUFFERS];
    logic [MOTHER_BUFFERS-1:0] occupied;
    logic [MOTHER_BUFFERS-1:0] checked;
    logic [MOTHER_BUFFERS-1:0] released;
    logic [MOTHER_BUFFERS-1:0] timed;
    int release_at[MOTHER_BUFFERS];
    int start_cycle[MOTHER_BUFFERS];
    int build_limit[MOTHER_BUFFERS];
    int queued_max;
    int total;
    int passed;
    int aborts;
    int clears;
    int next_start;
    int abort_at;
    int abort_check_at;
    logic abort_ctx;
    logic [MOTHER_BUFFERS-1:0] abort_dropped;
    int latency;
    int latency_512;
    int latency_min;
    int last_start;
    int dropped_starts;

    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/construct/tables.txt";
    load_cases(path);
    total = queue.size();
    passed = 0;
    aborts = 0;
    clears = 0;
    occupied = '0;
    checked = '0;
    timed = '0;
    next_start = 0;
    abort_at = -1;
    abort_check_at = -1;
    abort_ctx = 1'b0;
    abort_dropped = '0;
    latency_512 = 0;
    latency_min = BUILD_CYCLES_LIMIT;
    last_start = -2;
    dropped_starts = 0;
    queued_max = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (passed < total) begin
      @(posedge clk);
      start <= 1'b0;
      abort_valid <= 1'b0;
      release_entry <= '0;
      clear <= 1'b0;
      released = '0;

      // Entries that finished
      for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
        if (occupied[entry] && !checked[entry]) begin
          if (tables_valid[entry]) begin
            check_tables(in_flight[entry], tables[entry], entry);
            checked[entry] = 1'b1;
            release_at[entry] = cycle + $urandom_range(0, 4);
            passed++;
            latency = cycle - start_cycle[entry];
            if (timed[entry] && in_flight[entry].tables.n_log2 == N_LOG_W'(LOG_N_MAX)) begin
              if (latency > latency_512) latency_512 = latency;
              if (latency < latency_min) latency_min = latency;
            end
          end else if (cycle - start_cycle[entry] > build_limit[entry]) begin
            $error("line %0d: entry %0d not valid %0d cycles after its start",
                   in_flight[entry].line, entry, build_limit[entry]);
            $fatal(1);
          end
        end
      end

      // Aborted entries must be gone
      if (cycle == abort_check_at) begin
        for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
          if (abort_dropped[entry] && tables_valid[entry]) begin
            $error("entry %0d still valid after an abort of its slot context", entry);
            errors++;
          end
        end
        abort_dropped = '0;
      end

      // Soft reset twice, a third and two thirds of the way through
      if ((clears == 0 && passed > total / 3) || (clears == 1 && passed > 2 * total / 3)) begin
        if (occupied != '0) begin
          clear <= 1'b1;
          clears++;
          for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
            if (occupied[entry] && !checked[entry]) queue.push_back(in_flight[entry]);
          end
          occupied = '0;
          checked = '0;
          abort_check_at = -1;
          abort_at = -1;
          abort_dropped = '0;
          next_start = cycle + 2;
          continue;
        end
      end

      // Abort of one slot context
      if (cycle == abort_at) begin
        abort_valid <= 1'b1;
        abort_slot_ctx <= abort_ctx;
        aborts++;
        for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
          if (occupied[entry] && in_flight[entry].slot_ctx == abort_ctx) begin
            if (!checked[entry]) begin
              in_flight[entry].no_abort = 1'b1;
              queue.push_back(in_flight[entry]);
            end
            occupied[entry] = 1'b0;
            checked[entry] = 1'b0;
            abort_dropped[entry] = 1'b1;
          end
        end
        abort_check_at = cycle + 2;
        abort_at = -1;

        // Now and then a start of the aborted slot context in the same cycle, which must be dropped
        if (queue.size() != 0 && $urandom_range(0, 1) == 0) begin
          for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
            if (!occupied[entry] && !abort_dropped[entry]) begin
              start <= 1'b1;
              start_entry <= $clog2(MOTHER_BUFFERS)'(entry);
              start_a <= A_W'(queue[0].a);
              start_e <= E_W'(queue[0].e);
              start_kind <= queue[0].kind;
              start_slot_ctx <= abort_ctx;
              abort_dropped[entry] = 1'b1;
              dropped_starts++;
              break;
            end
          end
        end
        continue;
      end

      // Releases
      for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
        if (occupied[entry] && checked[entry] && cycle >= release_at[entry]) begin
          release_entry[entry] <= 1'b1;
          occupied[entry] = 1'b0;
          checked[entry]  = 1'b0;
          released[entry] = 1'b1;
        end
      end

      // Next start on a free entry
      if (queue.size() != 0 && cycle >= next_start && abort_check_at < cycle) begin
        for (int entry = 0; entry < MOTHER_BUFFERS; entry++) begin
          if (!occupied[entry] && !released[entry] && !abort_dropped[entry]) begin
            build_t build;
            build = queue.pop_front();
            build.slot_ctx = 1'($urandom_range(0, 1));
            in_flight[entry] = build;
            occupied[entry] = 1'b1;
            checked[entry] = 1'b0;
            // Only a start into an idle constructor gives the build time
            timed[entry] = !busy && (cycle - last_start > 1);
            last_start = cycle;
            start_cycle[entry] = cycle;
            build_limit[entry] = BUILD_CYCLES_LIMIT;
            begin
              int ahead;
              ahead = 0;
              for (int other = 0; other < MOTHER_BUFFERS; other++) begin
                if (other != entry && occupied[other] && !checked[other]) ahead++;
              end
              if (ahead > 1) build_limit[entry] += BUILD_CYCLES_STEP * (ahead - 1);
              if (ahead > queued_max) queued_max = ahead;
            end
            start <= 1'b1;
            start_entry <= $clog2(MOTHER_BUFFERS)'(entry);
            start_a <= A_W'(build.a);
            start_e <= E_W'(build.e);
            start_kind <= build.kind;
            start_slot_ctx <= build.slot_ctx;
            next_start = cycle + (($urandom_range(0, 1) == 0) ? 1 : $urandom_range(1, 40));
            if (!build.no_abort && abort_at < 0 && $urandom_range(0, 99) < ABORT_PERCENT) begin
              abort_ctx = build.slot_ctx;
              abort_at  = cycle + $urandom_range(1, 90);
            end
            break;
          end
        end
      end
    end

    @(posedge clk);
    start <= 1'b0;
    abort_valid <= 1'b0;
    release_entry <= '0;
    clear <= 1'b0;
    repeat (4) @(posedge clk);
    if (latency_512 == 0) begin
      $error("no N = 512 build was timed");
      errors++;
    end
    $display(
        "tb_construct: %0d cases, %0d aborts with %0d starts in the same cycle, %0d soft resets",
        total, aborts, dropped_starts, clears);
    $display("tb_construct: N = 512 build takes %0d to %0d cycles", latency_min, latency_512);
    $display("tb_construct: up to %0d builds ahead of a start", queued_max);
    if (queued_max < MOTHER_BUFFERS - 1) begin
      $error("no start found every other entry in construction");
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL tb_construct: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_construct");
    $finish;
  end

endmodule
