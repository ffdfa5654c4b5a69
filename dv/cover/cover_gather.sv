// Cover points of the LLR buffer: saturated LLRs, slot tags and region reuse
module cover_gather
  import rsl_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic        [            1:0]                   beat_take,
    input logic        [            1:0][DEMOD_DATA_W-1:0] beat_data,
    input logic                                            llr_take,
    input logic signed [GATHER_LLRS-1:0][   SUM_LLR_W-1:0] llr,
    input logic                                            claim_valid,
    input logic        [    REGIONS-1:0]                   claim_regions,
    input logic        [ SLOT_TAG_W-1:0]                   claim_tag,
    input logic        [    REGIONS-1:0]                   held,
    input logic        [    REGIONS-1:0][  SLOT_TAG_W-1:0] held_tag,
    input logic        [            1:0]                   store_start,
    input logic        [            1:0][    REGION_W-1:0] store_region,
    input logic        [            1:0]                   check,
    input logic        [            1:0]                   check_ok,
    input logic        [            1:0][    REGION_W-1:0] check_region,
    input logic        [            1:0][  SLOT_TAG_W-1:0] check_tag,
    input logic        [            1:0]                   unit_valid,
    input logic        [            1:0][  SLOT_TAG_W-1:0] unit_tag
);

  localparam logic [IN_LLR_W-1:0] IN_HIGH = IN_LLR_W'((1 << (IN_LLR_W - 1)) - 1);
  localparam int SUM_HIGH = 2 * IN_HIGH;

  // An input LLR at the rails, and a linked sum of two such LLRs
  logic input_saturated;
  logic sum_saturated;

  always_comb begin
    input_saturated = 1'b0;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < BEAT_LLRS; i++) begin
        if (beat_take[s] && (beat_data[s][i*IN_LLR_W+:IN_LLR_W] == IN_HIGH ||
                             beat_data[s][i*IN_LLR_W+:IN_LLR_W] == -IN_HIGH ||
                             beat_data[s][i*IN_LLR_W+:IN_LLR_W] == -IN_HIGH - 1'b1)) begin
          input_saturated = 1'b1;
        end
      end
    end
    sum_saturated = 1'b0;
    for (int i = 0; i < GATHER_LLRS; i++) begin
      if (llr_take && (int'(llr[i]) >= SUM_HIGH || int'(llr[i]) <= -SUM_HIGH)) sum_saturated = 1'b1;
    end
  end

  // Tag of the last slot that held each region
  logic [REGIONS-1:0] claimed_r;
  logic [REGIONS-1:0][SLOT_TAG_W-1:0] claimed_tag_r;
  logic reuse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claimed_r <= '0;
    end else if (claim_valid) begin
      claimed_r <= claimed_r | claim_regions;
      for (int r = 0; r < REGIONS; r++) begin
        if (claim_regions[r]) claimed_tag_r[r] <= claim_tag;
      end
    end
  end

  always_comb begin
    reuse = 1'b0;
    for (int r = 0; r < REGIONS; r++) begin
      if (claim_valid && claim_regions[r] && claimed_r[r] && claimed_tag_r[r] != claim_tag) begin
        reuse = 1'b1;
      end
    end
  end

  // Packets ahead of their slot, and packets of a slot older than the data they meet
  logic early;
  logic late;

  always_comb begin
    logic [SLOT_TAG_W-1:0] age;
    early = 1'b0;
    late  = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (store_start[s] && !held[store_region[s]]) early = 1'b1;
      age = held[check_region[s]] ? held_tag[check_region[s]] - check_tag[s] :
          unit_valid[s] ? unit_tag[s] - check_tag[s] : '0;
      if (check[s] && !check_ok[s] && age != '0 && !age[SLOT_TAG_W-1]) late = 1'b1;
    end
  end

  llr_saturated_input :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) input_saturated);
  llr_saturated_link_sum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sum_saturated);
  region_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reuse);
  early_packet_kept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) early);
  late_packet_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) late);

endmodule

bind rsl_llr_gather cover_gather u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .beat_take(i_stream_tvalid & o_stream_tready),
    .beat_data(i_stream_tdata),
    .llr_take(o_llr_valid && i_llr_ready && !u_read.drop),
    .llr(o_llr),
    .claim_valid(i_claim_valid && !clear_r),
    .claim_regions(i_claim_regions),
    .claim_tag(i_claim_tag),
    .held(held_r),
    .held_tag(held_tag_r),
    .store_start(store_start),
    .store_region(region),
    .check({
      g_streams[1].u_stream.a_move && g_streams[1].u_stream.a_first_r,
      g_streams[0].u_stream.a_move && g_streams[0].u_stream.a_first_r
    }),
    .check_ok(check_ok),
    .check_region(check_region),
    .check_tag(check_tag),
    .unit_valid({valid_padded[check_unit[1]], valid_padded[check_unit[0]]}),
    .unit_tag({tag_padded[check_unit[1]], tag_padded[check_unit[0]]})
);
