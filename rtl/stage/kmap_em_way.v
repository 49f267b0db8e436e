module kmap_em_way (
    gclk_match,
    rst_n,
    slot_phase,
    slot_hold,
    kx_hash0_c1,
    kx_hash1_c1,
    seq_xapply_c1,
    seq_epoch_c1,
    kx_xkey_c2,
    kx_hash0_c2,
    kx_hash1_c2,
    seq_xapply_c2,
    seq_epoch_c2,
    em_ways_b0,
    em_ways_b1,
    em_kmask_b0,
    em_kmask_b1,
    em_word_q,
    em_ways_c2,
    em_way_addr_c2,
    em_ways_next,
    em_way_addr_next,
    em_look_c3,
    em_look_c4,
    em_ways_c4,
    em_way_addr_c4,
    em_way_sbe_c4,
    em_way_dbe_c4,
    em_xhit_c5,
    em_xdbe_c5,
    em_xinstr_c5,
    em_xext_c5
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  `include "kmap_em_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire gclk_match;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire [XKEY_W-1:0] kx_xkey_c2;
  // verilator lint_off UNUSEDSIGNAL
  // way indexes use bits 8:0 and 24:16 of each hash
  input wire [CRC_W-1:0] kx_hash0_c1;
  input wire [CRC_W-1:0] kx_hash1_c1;
  input wire [CRC_W-1:0] kx_hash0_c2;
  input wire [CRC_W-1:0] kx_hash1_c2;
  // verilator lint_on UNUSEDSIGNAL
  input wire seq_xapply_c1;
  input wire seq_epoch_c1;
  input wire seq_xapply_c2;
  input wire seq_epoch_c2;
  input wire [N_WAY*N_UNIT-1:0] em_ways_b0;
  input wire [N_WAY*N_UNIT-1:0] em_ways_b1;
  input wire [XKEY_W-1:0] em_kmask_b0;
  input wire [XKEY_W-1:0] em_kmask_b1;
  input wire [N_UNIT*MU_W-1:0] em_word_q;
  output wire [N_WAY*N_UNIT-1:0] em_ways_c2;
  output wire [N_WAY*MU_AW-1:0] em_way_addr_c2;
  output wire [N_WAY*N_UNIT-1:0] em_ways_next;
  output wire [N_WAY*MU_AW-1:0] em_way_addr_next;
  output reg em_look_c3;
  output reg em_look_c4;
  output reg [N_WAY*N_UNIT-1:0] em_ways_c4;
  output reg [N_WAY*MU_AW-1:0] em_way_addr_c4;
  output wire [N_WAY-1:0] em_way_sbe_c4;
  output wire [N_WAY-1:0] em_way_dbe_c4;
  output reg em_xhit_c5;
  output reg em_xdbe_c5;
  output reg [INSTR_W-1:0] em_xinstr_c5;
  output reg [MU_EXT_W-1:0] em_xext_c5;

  // cycle 2: way units and indexes
  assign em_ways_c2 = seq_epoch_c2 ? em_ways_b1 : em_ways_b0;
  assign em_way_addr_c2 = {
    kx_hash1_c2[WAY_HI_LO+:MU_AW],
    kx_hash0_c2[WAY_HI_LO+:MU_AW],
    kx_hash1_c2[0+:MU_AW],
    kx_hash0_c2[0+:MU_AW]
  };

  // Way reads of the next cycle, for the port registers of the units. The
  // exact key and hashes load at the end of every slot that looks up.
  wire em_slot_end;
  wire [N_WAY*MU_AW-1:0] em_way_addr_c1;

  assign em_slot_end = slot_phase & ~slot_hold;
  assign em_way_addr_c1 = {
    kx_hash1_c1[WAY_HI_LO+:MU_AW],
    kx_hash0_c1[WAY_HI_LO+:MU_AW],
    kx_hash1_c1[0+:MU_AW],
    kx_hash0_c1[0+:MU_AW]
  };
  assign em_ways_next = em_slot_end ?
      (seq_epoch_c1 ? em_ways_b1 : em_ways_b0) & {(N_WAY * N_UNIT) {seq_xapply_c1}} :
      em_ways_c2 & {(N_WAY * N_UNIT) {seq_xapply_c2}};
  assign em_way_addr_next = em_slot_end ? em_way_addr_c1 : em_way_addr_c2;

  // way pipeline, cycles 2 to 4
  reg em_epoch_c3;
  reg [XKEY_W-1:0] em_key_c4;
  reg [XKEY_W-1:0] em_kmask_c4;

  always @(posedge gclk_match or negedge rst_n) begin
    if (!rst_n) begin
      em_look_c3  <= 1'b0;
      em_epoch_c3 <= 1'b0;
      em_look_c4  <= 1'b0;
    end else if (!slot_hold) begin
      if (!slot_phase) begin
        em_look_c3  <= seq_xapply_c2;
        em_epoch_c3 <= seq_epoch_c2;
      end else begin
        em_look_c4 <= em_look_c3;
      end
    end
  end

  // key and hashes are still held by kx in cycle 3
  always @(posedge gclk_match) begin
    if (em_look_c3 && slot_phase && !slot_hold) begin
      em_key_c4      <= kx_xkey_c2;
      em_kmask_c4    <= em_epoch_c3 ? em_kmask_b1 : em_kmask_b0;
      em_ways_c4     <= em_epoch_c3 ? em_ways_b1 : em_ways_b0;
      em_way_addr_c4 <= em_way_addr_c2;
    end
  end

  // cycle 4: correct and compare
  wire [N_WAY-1:0] em_way_on_c4;
  wire [N_WAY-1:0] em_way_hit_c4;
  wire [N_WAY*MU_DATA_W-1:0] em_way_fixed_c4;

  genvar way;
  generate
    for (way = 0; way < N_WAY; way = way + 1) begin : g_way
      reg [MU_W-1:0] word;
      wire [MU_DATA_W-1:0] fixed;
      wire sbe;
      wire dbe;
      integer source;

      always @* begin
        word = {MU_W{1'b0}};
        for (source = 0; source < N_UNIT; source = source + 1) begin
          word = word | ({MU_W{em_ways_c4[N_UNIT*way+source]}} & em_word_q[MU_W*source+:MU_W]);
        end
      end

      kmap_secded_dec #(
          .DATA_W(MU_DATA_W),
          .CHK_W (MU_CHK_W)
      ) u_dec (
          .secded_data (word[MU_DATA_W-1:0]),
          .secded_chk  (word[MU_W-1:MU_DATA_W]),
          .secded_fixed(fixed),
          .secded_sbe  (sbe),
          .secded_dbe  (dbe)
      );

      assign em_way_on_c4[way] = em_look_c4 & ~slot_phase & (|em_ways_c4[N_UNIT*way+:N_UNIT]);
      assign em_way_sbe_c4[way] = em_way_on_c4[way] & sbe;
      assign em_way_dbe_c4[way] = em_way_on_c4[way] & dbe;
      assign em_way_hit_c4[way] = em_way_on_c4[way] & fixed[MU_VALID] &
          ~|((fixed[XKEY_W-1:0] ^ em_key_c4) & em_kmask_c4);
      assign em_way_fixed_c4[MU_DATA_W*way+:MU_DATA_W] = fixed;
    end
  endgenerate

  // lowest hitting way
  reg [INSTR_W-1:0] em_win_instr_c4;
  reg [MU_EXT_W-1:0] em_win_ext_c4;
  integer way_rank;

  always @* begin
    em_win_instr_c4 = {INSTR_W{1'b0}};
    em_win_ext_c4   = {MU_EXT_W{1'b0}};
    for (way_rank = N_WAY - 1; way_rank >= 0; way_rank = way_rank - 1) begin
      if (em_way_hit_c4[way_rank]) begin
        em_win_instr_c4 = em_way_fixed_c4[MU_DATA_W*way_rank+MU_INSTR_LO+:INSTR_W];
        em_win_ext_c4   = em_way_fixed_c4[MU_DATA_W*way_rank+MU_EXT_LO+:MU_EXT_W];
      end
    end
  end

  always @(posedge gclk_match or negedge rst_n) begin
    if (!rst_n) begin
      em_xhit_c5 <= 1'b0;
      em_xdbe_c5 <= 1'b0;
    end else if (!slot_phase && !slot_hold) begin
      em_xhit_c5 <= (|em_way_hit_c4) & ~(|em_way_dbe_c4);
      em_xdbe_c5 <= |em_way_dbe_c4;
    end
  end

  always @(posedge gclk_match) begin
    if (em_look_c4 && !slot_phase && !slot_hold) begin
      em_xinstr_c5 <= em_win_instr_c4;
      em_xext_c5   <= em_win_ext_c4;
    end
  end

endmodule
