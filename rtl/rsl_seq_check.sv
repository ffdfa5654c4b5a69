// Checks of the head descriptor for admission
//
// In the check cycle we decide what the descriptor turns into (open, close,
// decode, error record or UCI job) and build the candidate for the table.
// The verdict, the candidate and whether a record counts in a slot_done are
// registered here and held until the next check.
module rsl_seq_check
  import rsl_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_check,
    input logic [rsl_pkg::DESC_W-1:0] i_desc,
    input logic i_current_valid,
    input logic i_current,
    input logic [rsl_pkg::SLOT_CONTEXTS-1:0][rsl_pkg::REGIONS-1:0] i_regions,
    input logic [rsl_pkg::REGIONS-1:0][rsl_pkg::UNIT_W-1:0] i_region_count,
    output action_e o_action,
    output logic o_record_counted,
    output candidate_t o_candidate
);

  import rsl_pkg::*;

  localparam int UNITS_PER_CCE = UNIT_LLRS;
  localparam int A_CRC = 24;

  action_e         action_r;
  action_e         action_nxt;
  logic            record_counted_r;
  logic            record_counted_nxt;
  candidate_t      candidate_r;
  candidate_t      candidate_nxt;

  // Descriptor views, each kind reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  slot_open_desc_t open_desc;
  dci_desc_t       dci_desc;
  pbch_desc_t      pbch_desc;
  uci_desc_t       uci_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign open_desc = slot_open_desc_t'(i_desc);
  assign dci_desc  = dci_desc_t'(i_desc);
  assign pbch_desc = pbch_desc_t'(i_desc);
  assign uci_desc  = uci_desc_t'(i_desc);

  // Coded bits of a CCE aggregation, 0 for an invalid level
  function automatic logic [E_W-1:0] level_bits(input logic [AL_W-1:0] al);
    case (al)
      5'd1: return E_W'(UNITS_PER_CCE);
      5'd2: return E_W'(2 * UNITS_PER_CCE);
      5'd4: return E_W'(4 * UNITS_PER_CCE);
      5'd8: return E_W'(8 * UNITS_PER_CCE);
      5'd16: return E_W'(16 * UNITS_PER_CCE);
      default: return '0;
    endcase
  endfunction

  function automatic logic units_fit(input logic [REGION_UNIT_W-1:0] first_unit,
                                     input logic [AL_W-1:0] level, input logic [UNIT_W-1:0] count);
    return ({1'b0, UNIT_W'(first_unit)} + (UNIT_W + 1)'(level)) <= {1'b0, count};
  endfunction

  function automatic logic size_fits(input logic [A_W-1:0] a, input logic [E_W-1:0] e);
    return ((E_W + 1)'(a) + (E_W + 1)'(A_CRC)) <= (E_W + 1)'(e);
  endfunction

  // Two UCI code blocks of TS 38.212 section 6.3.1.2.1
  function automatic logic uci_two_segments(input logic [UCI_A_W-1:0] a,
                                            input logic [UCI_JOB_E_W-1:0] e);
    return (a >= UCI_A_W'(UCI_SEGMENT_A_ALWAYS)) ||
        ((a >= UCI_A_W'(UCI_SEGMENT_A)) && (e >= UCI_JOB_E_W'(UCI_SEGMENT_E)));
  endfunction

  // Verdict and candidate
  always_comb begin
    logic [E_W-1:0] level_e;
    logic [E_W-1:0] effective_e;
    logic bad;
    logic [UCI_JOB_E_W-1:0] uci_needed;
    logic uci_one_bad;
    logic uci_two_bad;
    logic [UCI_K_W-1:0] segment_k;
    logic [UCI_E_W-1:0] segment_e;
    action_nxt = action_r;
    record_counted_nxt = record_counted_r;
    candidate_nxt = candidate_r;
    level_e = '0;
    effective_e = '0;
    bad = 1'b0;
    uci_needed = '0;
    uci_one_bad = 1'b0;
    uci_two_bad = 1'b0;
    segment_k = '0;
    segment_e = '0;

    if (i_check) begin
      record_counted_nxt = i_current_valid;
      candidate_nxt = '0;
      candidate_nxt.slot_ctx = i_current;
      candidate_nxt.rnti_count = 3'd1;

      case (open_desc.kind)
        DESC_SLOT_OPEN:  action_nxt = ACTION_OPEN;
        DESC_SLOT_CLOSE: action_nxt = ACTION_CLOSE;

        DESC_DCI: begin
          level_e = level_bits(dci_desc.al);
          effective_e = (dci_desc.e == '0) ? level_e : dci_desc.e;
          bad = (level_e == '0) || !i_regions[i_current][dci_desc.region];
          bad = bad ||
              !units_fit(dci_desc.first_unit, dci_desc.al, i_region_count[dci_desc.region]);
          bad = bad || (dci_desc.rnti_count == 3'd0) || (dci_desc.rnti_count > 3'(RNTI_SLOTS));
          bad = bad || (dci_desc.a0 == '0) || (dci_desc.a0 > A_W'(A_MAX)) || (dci_desc.a1 > A_W'(A_MAX));
          bad = bad || !size_fits(dci_desc.a0, effective_e) || (effective_e > level_e);
          bad = bad || ((dci_desc.a1 != '0) && !size_fits(dci_desc.a1, effective_e));
          if (dci_desc.link_en) begin
            bad = bad || !i_regions[i_current][dci_desc.link_region] ||
                !units_fit(dci_desc.link_unit, dci_desc.al, i_region_count[dci_desc.link_region]);
          end
          candidate_nxt.geometry.kind = DEC_DCI;
          candidate_nxt.geometry.region = dci_desc.region;
          candidate_nxt.geometry.first_unit = dci_desc.first_unit;
          candidate_nxt.geometry.level = dci_desc.al;
          candidate_nxt.geometry.e = effective_e;
          candidate_nxt.geometry.link_en = dci_desc.link_en;
          candidate_nxt.geometry.link_region = dci_desc.link_en ? dci_desc.link_region : '0;
          candidate_nxt.geometry.link_unit = dci_desc.link_en ? dci_desc.link_unit : '0;
          candidate_nxt.a[0] = dci_desc.a0;
          candidate_nxt.a[1] = dci_desc.a1;
          candidate_nxt.two_sizes = (dci_desc.a1 != '0) && (dci_desc.a1 != dci_desc.a0);
          candidate_nxt.rnti_count = dci_desc.rnti_count;
          candidate_nxt.rnti = {dci_desc.rnti3, dci_desc.rnti2, dci_desc.rnti1, dci_desc.rnti0};
          if (!i_current_valid || bad) begin
            action_nxt = ACTION_RECORD;
          end else begin
            action_nxt = ACTION_DECODE;
          end
        end

        DESC_PBCH: begin
          bad = !i_regions[i_current][pbch_desc.region] ||
              !units_fit(pbch_desc.first_unit, AL_W'(PBCH_UNITS), i_region_count[pbch_desc.region]);
          bad = bad || (pbch_desc.keep && pbch_desc.combine_mask[pbch_desc.keep_entry]);
          candidate_nxt.history = pbch_desc.keep || (pbch_desc.combine_mask != '0);
          candidate_nxt.solo = candidate_nxt.history || pbch_desc.sfn_check;
          candidate_nxt.geometry.kind = DEC_PBCH;
          candidate_nxt.geometry.region = pbch_desc.region;
          candidate_nxt.geometry.first_unit = pbch_desc.first_unit;
          candidate_nxt.geometry.level = AL_W'(PBCH_UNITS);
          candidate_nxt.geometry.e = E_W'(PBCH_E);
          candidate_nxt.a[0] = A_W'(PBCH_A);
          candidate_nxt.rnti_count = 3'd1;
          if (!i_current_valid || bad) begin
            action_nxt = ACTION_RECORD;
          end else begin
            action_nxt = ACTION_DECODE;
          end
        end

        DESC_UCI: begin
          // One code block
          uci_needed = UCI_JOB_E_W'(uci_desc.a) +
              UCI_JOB_E_W'((uci_desc.a >= UCI_A_W'(CRC_LONG_A_MIN)) ? CRC_LONG_W : CRC_SHORT_W + UCI_PC_W);
          uci_one_bad = (uci_desc.e > UCI_JOB_E_W'(UCI_E_MAX)) || (uci_desc.e < uci_needed);

          // Two code blocks of ceil(A/2) bits and CRC11 each, over floor(E/2) bits each.
          // K_r wraps for A of 2,025 or more, which the A limit refuses anyway.
          segment_k = UCI_K_W'(uci_desc.a[UCI_A_W-1:1]) + UCI_K_W'(uci_desc.a[0]) + UCI_K_W'(CRC_LONG_W);
          segment_e = uci_desc.e[UCI_JOB_E_W-1:1];
          uci_two_bad = (segment_e > UCI_E_W'(UCI_E_MAX)) || (segment_e < UCI_E_W'(segment_k));

          bad = (uci_desc.a < UCI_A_W'(UCI_A_MIN)) || (uci_desc.a > UCI_A_W'(UCI_A_MAX)) ||
              (uci_desc.address[3:0] != '0);
          bad = bad || (uci_two_segments(uci_desc.a, uci_desc.e) ? uci_two_bad : uci_one_bad);
          action_nxt = bad ? ACTION_UCI_ERROR : ACTION_UCI;
        end

        default: begin
          action_nxt = ACTION_RECORD;
          record_counted_nxt = 1'b0;
        end
      endcase

      // a candidate with no current slot counts in no slot_done
      if (((open_desc.kind == DESC_DCI) || (open_desc.kind == DESC_PBCH)) && !i_current_valid) begin
        record_counted_nxt = 1'b0;
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      action_r         <= ACTION_RECORD;
      record_counted_r <= 1'b0;
    end else begin
      action_r         <= action_nxt;
      record_counted_r <= record_counted_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    candidate_r <= candidate_nxt;
  end

  assign o_action = action_r;
  assign o_record_counted = record_counted_r;
  assign o_candidate = candidate_r;

  // Assertions
`ifndef SYNTHESIS
  a_decode_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_check |=> ((action_r == ACTION_DECODE) -> record_counted_r))
  else $error("rsl_seq_check: decode of a candidate that no slot counts");

  a_decode_rnti_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_check |=> ((action_r == ACTION_DECODE) ->
      ((candidate_r.rnti_count != 3'd0) && (candidate_r.rnti_count <= 3'(RNTI_SLOTS)))))
  else $error("rsl_seq_check: decode with an RNTI count out of range");

  a_history_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_check |=> (candidate_r.history -> (candidate_r.solo && !candidate_r.two_sizes)))
  else $error("rsl_seq_check: history candidate that may share or has two sizes");

  a_decode_two_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_check |=> (candidate_r.two_sizes -> (candidate_r.a[1] != candidate_r.a[0])))
  else $error("rsl_seq_check: two sizes of one length");
`endif

endmodule
