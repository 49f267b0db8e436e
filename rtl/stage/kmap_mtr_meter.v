module kmap_mtr_meter (
    clk,
    slot_phase,
    slot_hold,
    rmw_op_c9,
    rmw_cell_c9,
    seq_md_c8,
    mtr_cmant_c9,
    mtr_cexp_c9,
    mtr_pmant_c9,
    mtr_pexp_c9,
    mtr_bytes_c9,
    mtr_aware_c9,
    mtr_cbs_c9,
    mtr_pbs_c9,
    mtr_pre_c9,
    meter_cell_c10,
    meter_color_c10
);

  // the shared figures are included whole, each module uses a few
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PROD_W = MTR_ELAPSED_W + MTRR_MANT_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer TIME_W = MTR_LEVEL_W;
  localparam integer HIGH_LO = MTRW_PROF_LO;
  localparam integer HIGH_W = MU_PAY_W - HIGH_LO;
  localparam integer TAKE_W = MD_FLEN_W + MTR_FRAC_W;
  localparam integer TAKE_PACKET = 1 << MTR_FRAC_W;

  input wire clk;
  input wire slot_phase;
  input wire slot_hold;
  input wire rmw_op_c9;
  input wire [MU_PAY_W-1:0] rmw_cell_c9;
  // verilator lint_off UNUSEDSIGNAL
  // the meter uses the frame length and the low timestamp word
  input wire [MD_W-1:0] seq_md_c8;
  // verilator lint_on UNUSEDSIGNAL
  input wire [N_MTR_PROF*MTRR_MANT_W-1:0] mtr_cmant_c9;
  input wire [N_MTR_PROF*MTRR_EXP_W-1:0] mtr_cexp_c9;
  input wire [N_MTR_PROF*MTRR_MANT_W-1:0] mtr_pmant_c9;
  input wire [N_MTR_PROF*MTRR_EXP_W-1:0] mtr_pexp_c9;
  input wire [N_MTR_PROF-1:0] mtr_bytes_c9;
  input wire [N_MTR_PROF-1:0] mtr_aware_c9;
  input wire [N_MTR_PROF*MTR_BURST_W-1:0] mtr_cbs_c9;
  input wire [N_MTR_PROF*MTR_BURST_W-1:0] mtr_pbs_c9;
  input wire [1:0] mtr_pre_c9;
  output wire [MU_PAY_W-1:0] meter_cell_c10;
  output wire [1:0] meter_color_c10;

  // cycle 9: profile, elapsed time and token products
  wire [MTRW_PROF_W-1:0] meter_prof_c9;
  wire [MTRR_MANT_W-1:0] meter_cmant_c9;
  wire [MTRR_MANT_W-1:0] meter_pmant_c9;
  wire [TIME_W-1:0] meter_ts_c9;
  wire [TIME_W-1:0] meter_elapsed_c9;
  wire meter_full_c9;
  wire [PROD_W-1:0] meter_cprod_c9;
  wire [PROD_W-1:0] meter_pprod_c9;
  wire [1:0] meter_pre_c9;
  wire meter_load_c9;

  assign meter_prof_c9 = rmw_cell_c9[MTRW_PROF_LO+:MTRW_PROF_W];
  assign meter_cmant_c9 = mtr_cmant_c9[MTRR_MANT_W*meter_prof_c9+:MTRR_MANT_W];
  assign meter_pmant_c9 = mtr_pmant_c9[MTRR_MANT_W*meter_prof_c9+:MTRR_MANT_W];
  assign meter_ts_c9 = seq_md_c8[MD_TS_LO+:TIME_W];

  // an elapsed time of 2^24 ns or more fills both buckets
  assign meter_elapsed_c9 = meter_ts_c9 - rmw_cell_c9[MTRW_TIME_LO+:TIME_W];
  assign meter_full_c9 = |meter_elapsed_c9[TIME_W-1:MTR_ELAPSED_W];

  assign meter_cprod_c9 = {{MTRR_MANT_W{1'b0}}, meter_elapsed_c9[MTR_ELAPSED_W-1:0]} *
      {{MTR_ELAPSED_W{1'b0}}, meter_cmant_c9};
  assign meter_pprod_c9 = {{MTRR_MANT_W{1'b0}}, meter_elapsed_c9[MTR_ELAPSED_W-1:0]} *
      {{MTR_ELAPSED_W{1'b0}}, meter_pmant_c9};

  assign meter_pre_c9 = mtr_aware_c9[meter_prof_c9] ? mtr_pre_c9 : COLOR_GREEN;
  assign meter_load_c9 = rmw_op_c9 & slot_phase & ~slot_hold;

  reg meter_full_c10;
  reg [MTR_LEVEL_W-1:0] meter_tc_c10;
  reg [MTR_LEVEL_W-1:0] meter_tp_c10;
  reg [PROD_W-1:0] meter_cprod_c10;
  reg [PROD_W-1:0] meter_pprod_c10;
  reg [MTRR_EXP_W-1:0] meter_cexp_c10;
  reg [MTRR_EXP_W-1:0] meter_pexp_c10;
  reg [MTR_BURST_W-1:0] meter_cbs_c10;
  reg [MTR_BURST_W-1:0] meter_pbs_c10;
  reg meter_bytes_c10;
  reg [MD_FLEN_W-1:0] meter_flen_c10;
  reg [1:0] meter_pre_c10;
  reg [TIME_W-1:0] meter_ts_c10;
  reg [HIGH_W-1:0] meter_high_c10;

  always @(posedge clk) begin
    if (meter_load_c9) begin
      meter_full_c10  <= meter_full_c9;
      meter_tc_c10    <= rmw_cell_c9[MTRW_TC_LO+:MTR_LEVEL_W];
      meter_tp_c10    <= rmw_cell_c9[MTRW_TP_LO+:MTR_LEVEL_W];
      meter_cprod_c10 <= meter_cprod_c9;
      meter_pprod_c10 <= meter_pprod_c9;
      meter_cexp_c10  <= mtr_cexp_c9[MTRR_EXP_W*meter_prof_c9+:MTRR_EXP_W];
      meter_pexp_c10  <= mtr_pexp_c9[MTRR_EXP_W*meter_prof_c9+:MTRR_EXP_W];
      meter_cbs_c10   <= mtr_cbs_c9[MTR_BURST_W*meter_prof_c9+:MTR_BURST_W];
      meter_pbs_c10   <= mtr_pbs_c9[MTR_BURST_W*meter_prof_c9+:MTR_BURST_W];
      meter_bytes_c10 <= mtr_bytes_c9[meter_prof_c9];
      meter_flen_c10  <= seq_md_c8[MD_FLEN_LO+:MD_FLEN_W];
      meter_pre_c10   <= meter_pre_c9;
      meter_ts_c10    <= meter_ts_c9;
      meter_high_c10  <= rmw_cell_c9[HIGH_LO+:HIGH_W];
    end
  end

  // cycle 10: fill, saturate, take
  // The level after the take is formed from the registered operands beside
  // the fill sum rather than from it, so one carry chain follows the shift.
  wire [MTR_LEVEL_W-1:0] meter_ccap_c10;
  wire [MTR_LEVEL_W-1:0] meter_pcap_c10;
  wire [PROD_W-1:0] meter_cadd_c10;
  wire [PROD_W-1:0] meter_padd_c10;
  wire [MTR_LEVEL_W-1:0] meter_take_c10;
  wire [SUM_W-1:0] meter_csum_c10;
  wire [SUM_W-1:0] meter_psum_c10;
  wire [MTR_LEVEL_W-1:0] meter_cleft_c10;
  wire [MTR_LEVEL_W-1:0] meter_pleft_c10;
  wire meter_csat_c10;
  wire meter_psat_c10;
  wire meter_cbelow_c10;
  wire meter_pbelow_c10;
  wire [MTR_LEVEL_W-1:0] meter_clevel_c10;
  wire [MTR_LEVEL_W-1:0] meter_plevel_c10;
  wire [MTR_LEVEL_W-1:0] meter_cdrop_c10;
  wire [MTR_LEVEL_W-1:0] meter_pdrop_c10;
  wire meter_red_c10;
  wire meter_yellow_c10;
  wire [MTR_LEVEL_W-1:0] meter_tc_new_c10;
  wire [MTR_LEVEL_W-1:0] meter_tp_new_c10;

  assign meter_ccap_c10 = {meter_cbs_c10, {MTR_FRAC_W{1'b0}}};
  assign meter_pcap_c10 = {meter_pbs_c10, {MTR_FRAC_W{1'b0}}};
  assign meter_cadd_c10 = meter_cprod_c10 >> meter_cexp_c10;
  assign meter_padd_c10 = meter_pprod_c10 >> meter_pexp_c10;
  assign meter_take_c10 = meter_bytes_c10 ?
      {{(MTR_LEVEL_W - TAKE_W) {1'b0}}, meter_flen_c10, {MTR_FRAC_W{1'b0}}} :
      TAKE_PACKET[MTR_LEVEL_W-1:0];

  assign meter_csum_c10 = {{(SUM_W - MTR_LEVEL_W) {1'b0}}, meter_tc_c10} + {1'b0, meter_cadd_c10};
  assign meter_psum_c10 = {{(SUM_W - MTR_LEVEL_W) {1'b0}}, meter_tp_c10} + {1'b0, meter_padd_c10};
  assign meter_csat_c10 = meter_full_c10 |
      (meter_csum_c10 >= {{(SUM_W - MTR_LEVEL_W) {1'b0}}, meter_ccap_c10});
  assign meter_psat_c10 = meter_full_c10 |
      (meter_psum_c10 >= {{(SUM_W - MTR_LEVEL_W) {1'b0}}, meter_pcap_c10});

  // below the cap the sum fits the level width
  assign meter_cleft_c10 = meter_tc_c10 + meter_cadd_c10[MTR_LEVEL_W-1:0] - meter_take_c10;
  assign meter_pleft_c10 = meter_tp_c10 + meter_padd_c10[MTR_LEVEL_W-1:0] - meter_take_c10;

  assign meter_clevel_c10 = meter_csat_c10 ? meter_ccap_c10 : meter_csum_c10[MTR_LEVEL_W-1:0];
  assign meter_plevel_c10 = meter_psat_c10 ? meter_pcap_c10 : meter_psum_c10[MTR_LEVEL_W-1:0];
  assign meter_cbelow_c10 = meter_csat_c10 ? (meter_ccap_c10 < meter_take_c10) :
      (meter_csum_c10 < {{(SUM_W - MTR_LEVEL_W) {1'b0}}, meter_take_c10});
  assign meter_pbelow_c10 = meter_psat_c10 ? (meter_pcap_c10 < meter_take_c10) :
      (meter_psum_c10 < {{(SUM_W - MTR_LEVEL_W) {1'b0}}, meter_take_c10});
  assign meter_cdrop_c10 = meter_csat_c10 ? meter_ccap_c10 - meter_take_c10 : meter_cleft_c10;
  assign meter_pdrop_c10 = meter_psat_c10 ? meter_pcap_c10 - meter_take_c10 : meter_pleft_c10;

  // color, pre-color first
  assign meter_red_c10 = meter_pre_c10[1] | meter_pbelow_c10;
  assign meter_yellow_c10 = ~meter_red_c10 & ((meter_pre_c10 == COLOR_YELLOW) | meter_cbelow_c10);
  assign meter_tp_new_c10 = meter_red_c10 ? meter_plevel_c10 : meter_pdrop_c10;
  assign meter_tc_new_c10 = (meter_red_c10 | meter_yellow_c10) ? meter_clevel_c10 : meter_cdrop_c10;

  assign meter_color_c10 = meter_red_c10 ? COLOR_RED : meter_yellow_c10 ? COLOR_YELLOW :
      COLOR_GREEN;
  assign meter_cell_c10 = {meter_high_c10, meter_ts_c10, meter_tp_new_c10, meter_tc_new_c10};

endmodule
