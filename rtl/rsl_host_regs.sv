// APB4 register file of the host interface
module rsl_host_regs
  import rsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // Control
    output logic o_enable,
    output logic o_early_term,
    output logic o_fast_nodes,
    output logic o_adaptive_list,
    output logic o_soft_reset_start,
    input  logic i_soft_reset_busy,
    input  logic i_soft_reset_done,

    // Rings
    output logic [  AXI_ADDR_W-1:0] o_job_base,
    output logic [RING_INDEX_W-1:0] o_job_size,
    output logic [RING_INDEX_W-1:0] o_job_prod,
    input  logic [RING_INDEX_W-1:0] i_job_cons,
    output logic [  AXI_ADDR_W-1:0] o_res_base,
    output logic [RING_INDEX_W-1:0] o_res_size,
    input  logic [RING_INDEX_W-1:0] i_res_prod,
    output logic [RING_INDEX_W-1:0] o_res_cons,

    // Regions
    output logic [REGIONS-1:0][UNIT_W-1:0] o_region_base,
    output logic [REGIONS-1:0][UNIT_W-1:0] o_region_count,

    // Status
    input logic                    i_busy,
    input logic                    i_job_halted,
    input logic                    i_res_halted,
    input logic [       ENTRY_W:0] i_table_used,
    input logic [             1:0] i_open_slots,
    input logic [HIST_ENTRIES-1:0] i_hist_valid,

    // Events
    input logic [IRQ_BITS-1:0] i_irq_set,
    input logic [ERR_BITS-1:0] i_err_set,
    input logic                i_cnt_decode,
    input logic                i_cnt_shared,
    input logic                i_cnt_late,
    input logic                i_cnt_second,
    input logic [         1:0] i_cnt_dropped,

    output logic o_irq
);

  localparam int BASE_LO_SHIFT = 5;

  // Bytes with a low strobe keep their old value
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [3:0] strobe);
    logic [APB_DATA_W-1:0] result;
    for (int i = 0; i < 4; i++) begin
      result[8*i+:8] = strobe[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    end
    return result;
  endfunction

  logic                                              active_r;
  logic                                              access;
  logic                                              write;
  logic [            APB_ADDR_W-1:0]                 addr;
  logic                                              mapped;
  logic [            APB_DATA_W-1:0]                 read_value;
  logic [              ERR_BITS-1:0]                 clear_mask;
  logic                                              busy_r;
  logic                                              config_open;

  logic                                              enable_r;
  logic                                              enable_nxt;
  logic                                              early_term_r;
  logic                                              early_term_nxt;
  logic                                              fast_nodes_r;
  logic                                              fast_nodes_nxt;
  logic                                              adaptive_list_r;
  logic                                              adaptive_list_nxt;
  logic                                              soft_reset_start;
  logic [              IRQ_BITS-1:0]                 irq_status_r;
  logic [              IRQ_BITS-1:0]                 irq_status_nxt;
  logic [              IRQ_BITS-1:0]                 irq_enable_r;
  logic [              IRQ_BITS-1:0]                 irq_enable_nxt;
  logic [              ERR_BITS-1:0]                 err_cause_r;
  logic [              ERR_BITS-1:0]                 err_cause_nxt;
  logic [AXI_ADDR_W-1:BASE_LO_SHIFT]                 job_base_r;
  logic [AXI_ADDR_W-1:BASE_LO_SHIFT]                 job_base_nxt;
  logic [          RING_INDEX_W-1:0]                 job_size_r;
  logic [          RING_INDEX_W-1:0]                 job_size_nxt;
  logic [          RING_INDEX_W-1:0]                 job_prod_r;
  logic [          RING_INDEX_W-1:0]                 job_prod_nxt;
  logic [AXI_ADDR_W-1:BASE_LO_SHIFT]                 res_base_r;
  logic [AXI_ADDR_W-1:BASE_LO_SHIFT]                 res_base_nxt;
  logic [          RING_INDEX_W-1:0]                 res_size_r;
  logic [          RING_INDEX_W-1:0]                 res_size_nxt;
  logic [          RING_INDEX_W-1:0]                 res_cons_r;
  logic [          RING_INDEX_W-1:0]                 res_cons_nxt;
  logic [               REGIONS-1:0][    UNIT_W-1:0] region_base_r;
  logic [               REGIONS-1:0][    UNIT_W-1:0] region_base_nxt;
  logic [               REGIONS-1:0][    UNIT_W-1:0] region_count_r;
  logic [               REGIONS-1:0][    UNIT_W-1:0] region_count_nxt;
  logic [            APB_DATA_W-1:0]                 cnt_decodes_r;
  logic [            APB_DATA_W-1:0]                 cnt_shared_r;
  logic [            APB_DATA_W-1:0]                 cnt_late_r;
  logic [            APB_DATA_W-1:0]                 cnt_dropped_r;
  logic [            APB_DATA_W-1:0]                 cnt_second_r;
  logic [          HIST_ENTRIES-1:0]                 hist_valid_r;
  logic                                              decode_event_r;
  logic                                              shared_event_r;
  logic                                              second_event_r;
  logic [            APB_DATA_W-1:0]                 ctrl_value;
  logic [            APB_DATA_W-1:0]                 status_value;

  // Register words, for the read mux and each register's own write merge
  logic [            APB_DATA_W-1:0]                 irq_enable_value;
  logic [            APB_DATA_W-1:0]                 job_base_lo_value;
  logic [            APB_DATA_W-1:0]                 job_base_hi_value;
  logic [            APB_DATA_W-1:0]                 job_size_value;
  logic [            APB_DATA_W-1:0]                 job_prod_value;
  logic [            APB_DATA_W-1:0]                 res_base_lo_value;
  logic [            APB_DATA_W-1:0]                 res_base_hi_value;
  logic [            APB_DATA_W-1:0]                 res_size_value;
  logic [            APB_DATA_W-1:0]                 res_cons_value;
  logic [               REGIONS-1:0][APB_DATA_W-1:0] region_value;

  // Merged words, of which each register keeps its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            APB_DATA_W-1:0]                 ctrl_written;
  logic [            APB_DATA_W-1:0]                 irq_enable_written;
  logic [            APB_DATA_W-1:0]                 job_base_lo_written;
  logic [            APB_DATA_W-1:0]                 job_base_hi_written;
  logic [            APB_DATA_W-1:0]                 job_size_written;
  logic [            APB_DATA_W-1:0]                 job_prod_written;
  logic                                              job_prod_fits;
  logic [            APB_DATA_W-1:0]                 res_base_lo_written;
  logic [            APB_DATA_W-1:0]                 res_base_hi_written;
  logic [            APB_DATA_W-1:0]                 res_size_written;
  logic [            APB_DATA_W-1:0]                 res_cons_written;
  logic                                              res_cons_fits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [               REGIONS-1:0][APB_DATA_W-1:0] region_written;
  logic [               REGIONS-1:0]                 region_fits;

  // Ports accept nothing in the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_apb_pready = active_r;
  assign access = i_apb_psel && i_apb_penable && active_r;
  assign write = access && i_apb_pwrite;
  assign addr = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};

  // Busy goes through a flop to keep it off the write decode. The lag is safe
  // because busy only rises after ENABLE is set, and a write that follows a
  // STATUS read of 0 comes at least two cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= i_busy;
    end
  end

  assign config_open = !enable_r && !busy_r;

  assign ctrl_value = {
    27'd0, adaptive_list_r, fast_nodes_r, i_soft_reset_busy, early_term_r, enable_r
  };
  assign status_value = {
    14'd0,
    i_open_slots,
    1'b0,
    i_table_used,
    4'd0,
    i_res_halted,
    i_job_halted,
    i_soft_reset_busy,
    i_busy
  };

  assign irq_enable_value = 32'(irq_enable_r);
  assign job_base_lo_value = {job_base_r[31:BASE_LO_SHIFT], 5'd0};
  assign job_base_hi_value = 32'(job_base_r[AXI_ADDR_W-1:32]);
  assign job_size_value = 32'(job_size_r);
  assign job_prod_value = 32'(job_prod_r);
  assign res_base_lo_value = {res_base_r[31:BASE_LO_SHIFT], 5'd0};
  assign res_base_hi_value = 32'(res_base_r[AXI_ADDR_W-1:32]);
  assign res_size_value = 32'(res_size_r);
  assign res_cons_value = 32'(res_cons_r);

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      region_value[r] = 32'(region_count_r[r]) << 16 | 32'(region_base_r[r]);
    end
  end

  // Read mux and address decode
  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    unique case (addr)
      REG_ID:          read_value = RSL_ID_VALUE;
      REG_CTRL:        read_value = ctrl_value;
      REG_STATUS:      read_value = status_value;
      REG_IRQ_STATUS:  read_value = 32'(irq_status_r);
      REG_IRQ_ENABLE:  read_value = irq_enable_value;
      REG_ERR_CAUSE:   read_value = 32'(err_cause_r);
      REG_JOB_BASE_LO: read_value = job_base_lo_value;
      REG_JOB_BASE_HI: read_value = job_base_hi_value;
      REG_JOB_SIZE:    read_value = job_size_value;
      REG_JOB_PROD:    read_value = job_prod_value;
      REG_JOB_CONS:    read_value = 32'(i_job_cons);
      REG_RES_BASE_LO: read_value = res_base_lo_value;
      REG_RES_BASE_HI: read_value = res_base_hi_value;
      REG_RES_SIZE:    read_value = res_size_value;
      REG_RES_PROD:    read_value = 32'(i_res_prod);
      REG_RES_CONS:    read_value = res_cons_value;
      REG_CNT_DECODES: read_value = cnt_decodes_r;
      REG_CNT_SHARED:  read_value = cnt_shared_r;
      REG_CNT_LATE:    read_value = cnt_late_r;
      REG_CNT_DROPPED: read_value = cnt_dropped_r;
      REG_CNT_SECOND:  read_value = cnt_second_r;
      REG_HIST_VALID:  read_value = 32'(hist_valid_r);
      default: begin
        if (addr[APB_ADDR_W-1:5] == REG_REGION0[APB_ADDR_W-1:5]) begin
          read_value = region_value[addr[4:2]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign o_apb_prdata = read_value;
  assign o_apb_pslverr = access && !mapped;

  assign clear_mask = i_apb_pwdata[ERR_BITS-1:0] & {ERR_BITS{i_apb_pstrb[0]}};

  // Each register merges the write with its own old value rather than with
  // the read mux. The address then skips the read mux, the merge and the
  // range checks on its way to the write enables, which the input delay needs.
  assign ctrl_written = merge(ctrl_value, i_apb_pwdata, i_apb_pstrb);
  assign irq_enable_written = merge(irq_enable_value, i_apb_pwdata, i_apb_pstrb);
  assign job_base_lo_written = merge(job_base_lo_value, i_apb_pwdata, i_apb_pstrb);
  assign job_base_hi_written = merge(job_base_hi_value, i_apb_pwdata, i_apb_pstrb);
  assign job_size_written = merge(job_size_value, i_apb_pwdata, i_apb_pstrb);
  assign job_prod_written = merge(job_prod_value, i_apb_pwdata, i_apb_pstrb);
  assign res_base_lo_written = merge(res_base_lo_value, i_apb_pwdata, i_apb_pstrb);
  assign res_base_hi_written = merge(res_base_hi_value, i_apb_pwdata, i_apb_pstrb);
  assign res_size_written = merge(res_size_value, i_apb_pwdata, i_apb_pstrb);
  assign res_cons_written = merge(res_cons_value, i_apb_pwdata, i_apb_pstrb);

  assign job_prod_fits = job_prod_written[31:RING_INDEX_W] == '0 &&
      job_prod_written[RING_INDEX_W-1:0] < job_size_r;
  assign res_cons_fits = res_cons_written[31:RING_INDEX_W] == '0 &&
      res_cons_written[RING_INDEX_W-1:0] < res_size_r;

  // Regions
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      region_written[r] = merge(region_value[r], i_apb_pwdata, i_apb_pstrb);
      region_fits[r] = {1'b0, region_written[r][UNIT_W-1:0]} +
          {1'b0, region_written[r][16+:UNIT_W]} <= (UNIT_W + 1)'(LLR_UNITS);
    end
  end

  // Register writes
  always_comb begin
    enable_nxt        = enable_r;
    early_term_nxt    = early_term_r;
    fast_nodes_nxt    = fast_nodes_r;
    adaptive_list_nxt = adaptive_list_r;
    soft_reset_start  = 1'b0;
    irq_enable_nxt    = irq_enable_r;
    job_base_nxt      = job_base_r;
    job_size_nxt      = job_size_r;
    job_prod_nxt      = job_prod_r;
    res_base_nxt      = res_base_r;
    res_size_nxt      = res_size_r;
    res_cons_nxt      = res_cons_r;
    region_base_nxt   = region_base_r;
    region_count_nxt  = region_count_r;

    if (write) begin
      unique case (addr)
        REG_CTRL: begin
          enable_nxt        = ctrl_written[CTRL_ENABLE];
          early_term_nxt    = ctrl_written[CTRL_EARLY_TERM];
          fast_nodes_nxt    = ctrl_written[CTRL_FAST_NODES];
          adaptive_list_nxt = ctrl_written[CTRL_ADAPTIVE_LIST];
          soft_reset_start  = ctrl_written[CTRL_SOFT_RESET] && !i_soft_reset_busy;
        end
        REG_IRQ_ENABLE: irq_enable_nxt = irq_enable_written[IRQ_BITS-1:0];
        REG_JOB_BASE_LO: begin
          if (config_open) job_base_nxt[31:BASE_LO_SHIFT] = job_base_lo_written[31:BASE_LO_SHIFT];
        end
        REG_JOB_BASE_HI: begin
          if (config_open) job_base_nxt[AXI_ADDR_W-1:32] = job_base_hi_written[AXI_ADDR_W-33:0];
        end
        REG_JOB_SIZE: begin
          if (config_open) job_size_nxt = job_size_written[RING_INDEX_W-1:0];
        end
        REG_JOB_PROD: begin
          if (job_prod_fits) job_prod_nxt = job_prod_written[RING_INDEX_W-1:0];
        end
        REG_RES_BASE_LO: begin
          if (config_open) res_base_nxt[31:BASE_LO_SHIFT] = res_base_lo_written[31:BASE_LO_SHIFT];
        end
        REG_RES_BASE_HI: begin
          if (config_open) res_base_nxt[AXI_ADDR_W-1:32] = res_base_hi_written[AXI_ADDR_W-33:0];
        end
        REG_RES_SIZE: begin
          if (config_open) res_size_nxt = res_size_written[RING_INDEX_W-1:0];
        end
        REG_RES_CONS: begin
          if (res_cons_fits) res_cons_nxt = res_cons_written[RING_INDEX_W-1:0];
        end
        default: begin
          if (config_open && addr[APB_ADDR_W-1:5] == REG_REGION0[APB_ADDR_W-1:5] &&
              region_fits[addr[4:2]]) begin
            region_base_nxt[addr[4:2]]  = region_written[addr[4:2]][UNIT_W-1:0];
            region_count_nxt[addr[4:2]] = region_written[addr[4:2]][16+:UNIT_W];
          end
        end
      endcase
    end

    if (i_soft_reset_done) begin
      job_prod_nxt = '0;
      res_cons_nxt = '0;
    end
  end

  // Sticky status, hardware set wins over a clear in the same cycle
  always_comb begin
    irq_status_nxt = irq_status_r;
    err_cause_nxt  = err_cause_r;
    if (write && addr == REG_IRQ_STATUS) begin
      irq_status_nxt = irq_status_nxt & ~clear_mask[IRQ_BITS-1:0];
    end
    if (write && addr == REG_ERR_CAUSE) begin
      err_cause_nxt = err_cause_nxt & ~clear_mask;
    end
    irq_status_nxt = irq_status_nxt | i_irq_set;
    irq_status_nxt[IRQ_ERROR] = irq_status_nxt[IRQ_ERROR] | (|i_err_set);
    err_cause_nxt = err_cause_nxt | i_err_set;
    if (i_soft_reset_done) begin
      irq_status_nxt = '0;
      err_cause_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r        <= 1'b0;
      early_term_r    <= 1'b0;
      fast_nodes_r    <= 1'b1;
      adaptive_list_r <= 1'b0;
      irq_status_r    <= '0;
      irq_enable_r    <= '0;
      err_cause_r     <= '0;
      job_base_r      <= '0;
      job_size_r      <= '0;
      job_prod_r      <= '0;
      res_base_r      <= '0;
      res_size_r      <= '0;
      res_cons_r      <= '0;
      region_base_r   <= '0;
      region_count_r  <= '0;
    end else begin
      enable_r        <= enable_nxt;
      early_term_r    <= early_term_nxt;
      fast_nodes_r    <= fast_nodes_nxt;
      adaptive_list_r <= adaptive_list_nxt;
      irq_status_r    <= irq_status_nxt;
      irq_enable_r    <= irq_enable_nxt;
      err_cause_r     <= err_cause_nxt;
      job_base_r      <= job_base_nxt;
      job_size_r      <= job_size_nxt;
      job_prod_r      <= job_prod_nxt;
      res_base_r      <= res_base_nxt;
      res_size_r      <= res_size_nxt;
      res_cons_r      <= res_cons_nxt;
      region_base_r   <= region_base_nxt;
      region_count_r  <= region_count_nxt;
    end
  end

  // Counters. The events of the sequencer and the decoder core come late in
  // the cycle, so they are counted one cycle after they happen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset_done) begin
      decode_event_r <= 1'b0;
      shared_event_r <= 1'b0;
      second_event_r <= 1'b0;
      cnt_decodes_r  <= '0;
      cnt_shared_r   <= '0;
      cnt_late_r     <= '0;
      cnt_dropped_r  <= '0;
      cnt_second_r   <= '0;
    end else begin
      decode_event_r <= i_cnt_decode;
      shared_event_r <= i_cnt_shared;
      second_event_r <= i_cnt_second;
      cnt_decodes_r  <= cnt_decodes_r + 32'(decode_event_r);
      cnt_shared_r   <= cnt_shared_r + 32'(shared_event_r);
      cnt_late_r     <= cnt_late_r + 32'(i_cnt_late);
      cnt_dropped_r  <= cnt_dropped_r + 32'(i_cnt_dropped[0]) + 32'(i_cnt_dropped[1]);
      cnt_second_r   <= cnt_second_r + 32'(second_event_r);
    end
  end

  // History valid bits, registered near the APB read mux. Rate recovery
  // clears them itself on a soft reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else begin
      hist_valid_r <= i_hist_valid;
    end
  end

  assign o_enable           = enable_r;
  assign o_early_term       = early_term_r;
  assign o_fast_nodes       = fast_nodes_r;
  assign o_adaptive_list    = adaptive_list_r;
  assign o_soft_reset_start = soft_reset_start;
  assign o_job_base         = {job_base_r, 5'd0};
  assign o_job_size         = job_size_r;
  assign o_job_prod         = job_prod_r;
  assign o_res_base         = {res_base_r, 5'd0};
  assign o_res_size         = res_size_r;
  assign o_res_cons         = res_cons_r;
  assign o_region_base      = region_base_r;
  assign o_region_count     = region_count_r;
  assign o_irq              = |(irq_status_r & irq_enable_r);

  // Assertions
`ifndef SYNTHESIS
  a_pready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready)
  else $error("rsl_host_regs: PREADY high in the cycle after reset");

  a_pslverr_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pslverr |-> i_apb_psel && i_apb_penable)
  else $error("rsl_host_regs: PSLVERR outside an access phase");

  for (genvar r = 0; r < REGIONS; r++) begin : g_region_checks
    a_region_in_buffer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, region_base_r[r]} + {1'b0, region_count_r[r]} <= (UNIT_W + 1)'(LLR_UNITS))
    else $error("rsl_host_regs: region %0d reaches beyond the LLR buffer", r);
  end

  // The sampled reset in the antecedent keeps a reset of one edge, which
  // the disable sees released already, from starting a check
  a_config_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !config_open |=> $stable(
      {job_base_r, job_size_r, res_base_r, res_size_r, region_base_r, region_count_r}
  ))
  else $error("rsl_host_regs: configuration changed while locked");

  a_known_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel |-> !$isunknown(
      {i_apb_penable, i_apb_pwrite, i_apb_paddr}
  ))
  else $error("rsl_host_regs: unknown APB control");

  // PREADY is low only in the cycle after reset, so an access waits at most one
  // cycle. An access held through the last reset edge is not counted, as there
  // the disable sees the reset released and PREADY is still low.
  a_access_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_apb_psel && i_apb_penable && !o_apb_pready |=> o_apb_pready)
  else $error("rsl_host_regs: access held for more than one cycle");

  a_known_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && o_apb_pready && !i_apb_pwrite |-> !$isunknown(
      {o_apb_prdata, o_apb_pslverr}
  ))
  else $error("rsl_host_regs: unknown read data");
`endif

endmodule
