module kmap_em_ad (
    gclk_act,
    rst_n,
    slot_phase,
    slot_hold,
    em_ad_unit_c6,
    em_ad_addr_c6,
    em_cmd_unit,
    em_word_q,
    em_ad_unit_c7,
    em_ad_unit_c8,
    em_ad_addr_c8,
    em_word_sel,
    em_word,
    em_word_fixed,
    em_word_sbe,
    em_word_dbe,
    em_word_ad,
    em_ad_vld_c9,
    em_ad_c9,
    em_ad_dbe_c9
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  `include "kmap_em_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire gclk_act;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire [N_UNIT-1:0] em_ad_unit_c6;
  input wire [MU_AW-1:0] em_ad_addr_c6;
  input wire [N_UNIT-1:0] em_cmd_unit;
  input wire [N_UNIT*MU_W-1:0] em_word_q;
  output reg [N_UNIT-1:0] em_ad_unit_c7;
  output reg [N_UNIT-1:0] em_ad_unit_c8;
  output reg [MU_AW-1:0] em_ad_addr_c8;
  output wire [N_UNIT-1:0] em_word_sel;
  output reg [MU_W-1:0] em_word;
  output wire [MU_DATA_W-1:0] em_word_fixed;
  output wire em_word_sbe;
  output wire em_word_dbe;
  output wire em_word_ad;
  output reg em_ad_vld_c9;
  output reg [MU_PAY_W-1:0] em_ad_c9;
  output reg em_ad_dbe_c9;

  // action data pipeline, cycles 6 to 8
  always @(posedge gclk_act or negedge rst_n) begin
    if (!rst_n) begin
      em_ad_unit_c7 <= {N_UNIT{1'b0}};
      em_ad_unit_c8 <= {N_UNIT{1'b0}};
    end else if (!slot_hold) begin
      if (!slot_phase) begin
        em_ad_unit_c7 <= em_ad_unit_c6;
      end else begin
        em_ad_unit_c8 <= em_ad_unit_c7;
      end
    end
  end

  always @(posedge gclk_act) begin
    if ((|em_ad_unit_c7) && slot_phase && !slot_hold) begin
      em_ad_addr_c8 <= em_ad_addr_c6;
    end
  end

  // one decoder serves action data in even cycles and commands in odd ones
  integer unit_pick;

  assign em_word_sel = slot_phase ? em_cmd_unit : em_ad_unit_c8;

  always @* begin
    em_word = {MU_W{1'b0}};
    for (unit_pick = 0; unit_pick < N_UNIT; unit_pick = unit_pick + 1) begin
      em_word = em_word | ({MU_W{em_word_sel[unit_pick]}} & em_word_q[MU_W*unit_pick+:MU_W]);
    end
  end

  kmap_secded_dec #(
      .DATA_W(MU_DATA_W),
      .CHK_W (MU_CHK_W)
  ) u_word_dec (
      .secded_data (em_word[MU_DATA_W-1:0]),
      .secded_chk  (em_word[MU_W-1:MU_DATA_W]),
      .secded_fixed(em_word_fixed),
      .secded_sbe  (em_word_sbe),
      .secded_dbe  (em_word_dbe)
  );

  assign em_word_ad = ~slot_phase & (|em_ad_unit_c8);

  // The word returns to zero in the slot after one that read it, so an
  // action without action data still sees zeros. em_ad_vld_c9 marks a word.
  always @(posedge gclk_act or negedge rst_n) begin
    if (!rst_n) begin
      em_ad_vld_c9 <= 1'b0;
      em_ad_c9     <= {MU_PAY_W{1'b0}};
      em_ad_dbe_c9 <= 1'b0;
    end else if (!slot_phase && !slot_hold && (em_word_ad || em_ad_vld_c9)) begin
      em_ad_vld_c9 <= em_word_ad;
      em_ad_c9     <= em_word_ad ? em_word_fixed[MU_PAY_W-1:0] : {MU_PAY_W{1'b0}};
      em_ad_dbe_c9 <= em_word_ad & em_word_dbe;
    end
  end

endmodule
