// selector groups, hash operands and SEQ_SEL

function automatic bit [47:0] sel_imm(int pointer, int counter, int k, int source);
  bit [47:0] m = imm_of(pointer, 0, 0, counter);
  m[EXT_SEL_K_LO+:EXT_SEL_K_W] = k[3:0];
  m[EXT_SEL_SRC_LO+:EXT_SEL_SRC_W] = source[1:0];
  return m;
endfunction

// word of a group's bucket, independent of the model
function automatic int sel_row(int pointer, int k, bit [7:0] bucket);
  int mask = (1 << ((k > 8) ? 8 : k)) - 1;
  return (pointer & 511 & ~mask) | (bucket & mask);
endfunction

function automatic bit [15:0] sel_tag(int s, int unit, int row);
  return 16'((s << 12) | (unit << 9) | row);
endfunction

// SEQ_SEL of both passes, and hash_op in the action controls

bit [31:0] sr_sel[2][8];
bit [31:0] sr_def[2][8];
bit [31:0] sr_act[8][4];

task automatic sel_regs_read(bit view, string what);
  int unsigned b;
  int v;
  for (int pass = 0; pass < 2; pass++) begin
    drv.set_pass(pass);
    for (int s = 0; s < STAGES; s++) begin
      b = drv.active.stage_base(s) + (view ? VIEW_ACTIVE : 0);
      drv.rd(b + SEQ_SEL, v);
      check(v == (sr_sel[pass][s] & 32'h7F), $sformatf(
            "%s: pass %0d stage %0d SEQ_SEL %08h, written %08h", what, pass, s, v, sr_sel[pass][s]
            ));
      drv.rd(b + SEQ_DEF_CTL, v);
      check(
          v == (sr_def[pass][s] & 32'h3F_FFFF), $sformatf(
          "%s: pass %0d stage %0d SEQ_DEF_CTL %08h, written %08h", what, pass, s, v, sr_def[pass][s]
          ));
      for (int j = 0; j < 4; j++) begin
        drv.rd(b + ACT_CTL + 4 * (8 * j + 7), v);
        check(v == (sr_act[s][j] & 32'h3F_FFFF), $sformatf(
              "%s: pass %0d stage %0d ACT_CTL[%0d] %08h, written %08h",
              what,
              pass,
              s,
              8 * j + 7,
              v,
              sr_act[s][j]
              ));
      end
    end
  end
  drv.set_pass(0);
endtask

task automatic t_sel_regs();
  int unsigned b;
  start();
  for (int s = 0; s < 8; s++) begin
    for (int pass = 0; pass < 2; pass++) begin
      sr_sel[pass][s] = 0;
      sr_def[pass][s] = 0;
    end
    for (int j = 0; j < 4; j++) sr_act[s][j] = 0;
  end
  sel_regs_read(0, "after reset");
  sel_regs_read(1, "active view after reset");

  for (int round = 0; round < 3; round++) begin
    for (int pass = 0; pass < 2; pass++) begin
      drv.set_pass(pass);
      for (int s = 0; s < STAGES; s++) begin
        b = drv.active.stage_base(s);
        sr_sel[pass][s] = $urandom();
        if (round == 2) sr_sel[pass][s][6:0] = 7'(96 + 2 * s + pass);
        sr_def[pass][s] = $urandom();
        sr_def[pass][s][CTL_HASH_OP] = (round + pass + s) % 2;
        drv.wr(b + SEQ_SEL, sr_sel[pass][s], RESP_OKAY);
        drv.wr(b + SEQ_DEF_CTL, sr_def[pass][s], RESP_OKAY);

        // ACT_CTL has one copy, written under either PASS
        if (pass == round % 2)
          for (int j = 0; j < 4; j++) begin
            sr_act[s][j] = $urandom();
            sr_act[s][j][CTL_HASH_OP] = (j + round) % 2;
            drv.wr(b + ACT_CTL + 4 * (8 * j + 7), sr_act[s][j], RESP_OKAY);
          end
      end
    end
    sel_regs_read(0, $sformatf("round %0d shadow", round));
    drv.commit();
    sel_regs_read(1, $sformatf("round %0d active after the commit", round));
    sel_regs_read(0, $sformatf("round %0d shadow after the commit copy", round));
  end

  // a shadow write leaves the active copy of either pass alone
  drv.set_pass(1);
  drv.wr(drv.active.stage_base(0) + SEQ_SEL, 32'h55, RESP_OKAY);
  drv.wr(drv.active.stage_base(0) + VIEW_ACTIVE + SEQ_SEL, 32'h66, RESP_SLVERR);
  drv.set_pass(0);
  sel_regs_read(1, "active after an egress shadow write");
  sr_sel[1][0] = 32'h55;
  sel_regs_read(0, "shadow after an egress shadow write");
  drv.shadow = drv.active;
endtask

// kind 2 operands under hash_op in random instructions of hit and default actions

function automatic bit [23:0] hashop_slot();
  int dst;
  int kind = ($urandom_range(3) != 0) ? KIND_CONST : $urandom_range(3);
  int opc = ($urandom_range(2) == 0) ? $urandom_range(15) : OPC_SET;
  int b = (kind == KIND_AD) ? $urandom_range(17) : $urandom_range(31);
  case ($urandom_range(
      2
  ))
    0: dst = cont_b($urandom_range(15));
    1: dst = cont_h($urandom_range(15, 1));
    default: dst = cont_w($urandom_range(15, 1));
  endcase
  return op(dst, opc, $urandom_range(15), kind, b);
endfunction

function automatic bit [511:0] hashop_instr();
  bit [511:0] w = '0;
  for (int k = 0; k < N_OPSLOT; k++) w[24*k+:24] = hashop_slot();
  w[INS_CONST0_LO+:32] = $urandom();
  w[INS_CONST1_LO+:32] = $urandom();
  return w;
endfunction

// Round 0 never sets hash_op, round 1 always, round 2 at random, and round 3 runs stage 0 without
// tables. Rounds 4 and 5 set it at random in the hit actions and never in the default action, one
// round in each bank, so that a hit action alone must load the hashes. The hashes stay the same in
// every round, so that an entry is rewritten in place.
function automatic kmap_prog hashop_prog(int round);
  kmap_prog p = ft_prog();
  for (int s = 0; s < STAGES; s++) begin
    ft_key_lanes(p, s);
    p.em_ctrl[s] = 6;
    p.seq_ctrl[s] = 1 << SEQC_XEN;
    p.gw_mode[s] = 1 << 2;
    p.roles[s] = FT_ROLES;
    for (int n = 0; n < 2; n++) begin
      p.hash_sel[s][n] = (3 * s + n + 1) % 4;
      p.seed[s][n] = 32'h9E37_79B9 * (2 * s + n + 1);
    end
    p.def_instr[s] = hashop_instr();
    p.def_ad[s] = {$urandom(), $urandom(), $urandom(), $urandom()};
    p.def_ctl[s][CTL_HASH_OP] = (round == 1) || ((round == 2 || round == 3) && $urandom_range(1));
    for (int i = 0; i < N_INSTR; i++) begin
      p.instr[s][i] = hashop_instr();
      p.act_ctl[s][i] = ctl_of(0, (i % 4) != 3);
      p.act_ctl[s][i][CTL_HASH_OP] = (round == 1) || (round >= 2 && $urandom_range(1));
    end
  end
  if (round == 3) p.seq_ctrl[0] = 0;
  return p;
endfunction

function automatic bit [127:0] hashop_key(kmap_prog p, int s, bit [31:0] w0, bit [15:0] h0);
  kmap_frame f = new();
  repeat (FT_FRAME) f.data.push_back(0);
  ft_set(f, cont_w(0), w0);
  ft_set(f, cont_h(0), h0);
  return ft_xkey(p, s, f);
endfunction

task automatic t_alu_hashop();
  kmap_prog p;
  kmap_frame f;
  bit [31:0] key_w0[64];
  bit [15:0] key_h0[64];
  bit [191:0] raw;
  int st;
  int k;
  start();
  for (int round = 0; round < 6; round++) begin
    p = hashop_prog(round);
    drv.install_program(p);
    for (int s = 0; s < STAGES; s++) begin
      if (round == 0)
        for (int row = 0; row < 64; row++)
        drv.mem_write(s, FT_XAD, row, {55'h0, $urandom(), $urandom(), $urandom(), $urandom()});
      for (int e = 0; e < 64; e++) begin
        if (s == 0 && round == 0) begin
          key_w0[e] = $urandom();
          key_h0[e] = $urandom();
        end
        add_entry(s, hashop_key(p, s, key_w0[e], key_h0[e]), $urandom_range(N_INSTR - 1),
                  ($urandom_range(7) == 0) ? 512 + e : e);
      end
    end

    // action data words of stage 0 with a double-bit error in rounds 2 and 3
    if (round == 3 || round == 2)
      for (int row = 0; row < 8; row++) begin
        drv.mem_read(0, FT_XAD, row, 1, raw, st);
        raw[row] ^= 1'b1;
        raw[100+row] ^= 1'b1;
        drv.mem_write_raw(0, FT_XAD, row, raw);
      end

    for (int i = 0; i < 300; i++) begin
      f = ft_frame();
      if ($urandom_range(4) != 0) begin
        k = $urandom_range(63);
        ft_set(f, cont_w(0), key_w0[k]);
        ft_set(f, cont_h(0), key_h0[k]);
      end
      send_tracked(f);
    end
    drain();
    drv.sync_check();
    if (round == 2 || round == 3)
      for (int row = 0; row < 8; row++)
      drv.mem_write(0, FT_XAD, row, {55'h0, $urandom(), $urandom(), $urandom(), $urandom()});
  end
  ft_quiet_checks();
endtask

// A ternary group on the stage's own hash without the exact table, and an exact group on a
// container into which the earlier stage wrote its flow hash.

localparam int SB_GROUPS = 8;
localparam int SB_ORDINARY = 8;
localparam int SB_NO_AD = 9;
localparam bit [31:0] SB_DEF_W3 = 32'h0000_00C3;
localparam bit [7:0] SB_DEF_B2 = 8'h1F;
localparam int SB_TAD[2] = '{0, 1};
localparam int SB_T_COUNT = 2;
localparam int SB_XAD[2] = '{4, 5};
localparam int SB_X_COUNT = 6;

int sb_tptr[10];
int sb_tk[10];
int sb_tsrc[10];
int sb_tcnt[10];
int sb_xptr[9];
int sb_xk[9];
int sb_xcnt[9];
bit sb_bad[2][8][512];
bit sb_def_hash;
int sb_tally[2][512];

function automatic kmap_prog sel_basic_prog(int sel_cont, bit def_hash);
  kmap_prog p = ft_prog();
  bit [511:0] w;

  // stage 0, ternary only, flow fields W1, W2 and H1 in the exact key lanes for the hashes
  p.seq_ctrl[0] = 1 << SEQC_TEN;
  p.gw_mode[0]  = 2 << 2;
  for (int i = 0; i < 4; i++) begin
    p.xlane[0][i]   = phv_byte(cont_w(1), i);
    p.xlane[0][4+i] = phv_byte(cont_w(2), i);
  end
  for (int i = 0; i < 2; i++) p.xlane[0][8+i] = phv_byte(cont_h(1), i);
  p.hash_sel[0][0] = 1;
  p.seed[0][0] = 32'h5EED_0001;
  p.hash_sel[0][1] = 3;
  p.seed[0][1] = 32'h5EED_0002;
  for (int j = 0; j < 10; j++) p.tlane[0][j] = LANE_ZERO;
  p.tlane[0][0] = phv_byte(cont_b(1), 0);
  p.roles[0] = (ROLE_TAD << 4 * SB_TAD[0]) | (ROLE_TAD << 4 * SB_TAD[1]) | (ROLE_COUNT << 4 * SB_T_COUNT);
  w = '0;
  w[0+:24] = op(cont_h(2), OPC_SET, 0, KIND_AD, 0);
  w[24+:24] = op(cont_w(4), OPC_SET, 0, KIND_AD, 2);
  w[48+:24] = op(cont_w(3), OPC_SET, 0, KIND_CONST, 3);
  w[72+:24] = op(cont_b(2), OPC_SET, 0, KIND_CONST, 2);
  p.instr[0][1] = w;
  p.act_ctl[0][1] = ctl_of(0, 1) | ctl_cnt(SRC_IMM);
  p.act_ctl[0][1][CTL_HASH_OP] = 1;
  p.instr[0][2] = w;
  p.act_ctl[0][2] = ctl_cnt(SRC_IMM);
  p.act_ctl[0][2][CTL_HASH_OP] = 1;
  w = '0;
  w[0+:24] = op(cont_w(3), OPC_SET, 0, KIND_CONST, 3);
  w[24+:24] = op(cont_b(2), OPC_SET, 0, KIND_IMM, SB_DEF_B2);
  w[48+:24] = op(cont_h(2), OPC_SET, 0, KIND_IMM, 0);
  w[INS_CONST1_LO+:32] = SB_DEF_W3;
  p.def_instr[0] = w;
  p.def_ctl[0] = ctl_cnt(SRC_IMM);
  p.def_ctl[0][CTL_HASH_OP] = def_hash;

  // stage 1, exact on B3, the bucket number from SEQ_SEL
  p.seq_ctrl[1] = 1 << SEQC_XEN;
  p.gw_mode[1] = 1 << 2;
  for (int j = 0; j < 16; j++) p.xlane[1][j] = LANE_ZERO;
  p.xlane[1][0] = phv_byte(cont_b(3), 0);
  p.em_ctrl[1] = 1;
  p.seq_sel[1] = sel_cont;
  p.roles[1] = 32'h0000_4321 | (ROLE_XAD << 4 * SB_XAD[0]) | (ROLE_XAD << 4 * SB_XAD[1]) |
      (ROLE_COUNT << 4 * SB_X_COUNT);
  w = '0;
  w[0+:24] = op(cont_h(5), OPC_SET, 0, KIND_AD, 0);
  w[24+:24] = op(cont_w(6), OPC_SET, 0, KIND_AD, 4);
  p.instr[1][1] = w;
  p.act_ctl[1][1] = ctl_of(0, 1) | ctl_cnt(SRC_IMM);
  p.def_instr[1] = '0;
  p.def_instr[1][0+:24] = op(cont_b(5), OPC_SET, 0, KIND_IMM, 5'h15);
  p.def_ctl[1] = ctl_cnt(SRC_IMM);
  return p;
endfunction

function automatic int sb_tad_unit(int pointer);
  return (pointer >> 9 < 2) ? SB_TAD[pointer>>9] : -1;
endfunction

function automatic int sb_xad_unit(int pointer);
  return (pointer >> 9 < 2) ? SB_XAD[pointer>>9] : -1;
endfunction

// an exact entry with immediates, rewritten in place or placed in a free way
task automatic sel_exact_entry(int s, bit [127:0] key, int instr, bit [47:0] imm);
  int idx[4];
  int way;
  int unit;
  int index;
  bit [182:0] word = entry_word_imm(key, drv.active.key_bytes(s), imm, instr);
  if (drv.find(s, key, way, unit, index)) begin
    drv.place(s, way, unit, index, key, word, 0);
    return;
  end
  drv.entry_slots(s, key, idx);
  for (int w = 0; w < 4; w++)
    if (drv.active.way_unit(s, w) >= 0 && !drv.tocc[s][w][idx[w]]) begin
      drv.place(s, w, drv.active.way_unit(s, w), idx[w], key, word, 0);
      return;
    end
  kmap_log::error($sformatf("no free way for a group entry in stage %0d", s));
endtask

// Phases 0 and 1 give every k code to both tables. Phase 1 moves the ternary entries to block 1
// with block 0 left empty, so that the bucket of a hash group also loads from the second block.
task automatic sel_groups(int phase);
  int base = (phase == 1) ? TC_DEPTH : 0;
  for (int e = 0; e < 10; e++)
    drv.tern_write(0, (phase == 1) ? e : TC_DEPTH + e, tern_data('0, '0, '0, '0, 0, 0, '0));
  for (int e = 0; e < 10; e++) begin
    sb_tk[e]   = (phase < 2) ? (8 * phase + e) % 16 : $urandom_range(15);
    sb_tsrc[e] = (e % 2) ? SELS_HASH1 : SELS_HASH0;
    sb_tptr[e] = $urandom_range(1023);
    if (e % 3 == 0) sb_tptr[e] &= ~((1 << ((sb_tk[e] > 8) ? 8 : sb_tk[e])) - 1);
    if (phase == 3 && e == 4) sb_tptr[e] = 1024 + $urandom_range(511);
    sb_tcnt[e] = $urandom_range(511);
    kmap_log::note($sformatf(
                   "phase %0d ternary entry %0d: pointer %03h, sel_k %0d, source %0d",
                   phase,
                   e,
                   sb_tptr[e],
                   sb_tk[e],
                   (e == SB_ORDINARY) ? SELS_NONE : sb_tsrc[e]
                   ));
    drv.tern_write(0, base + e, tern_data(
                   {
                     72'h0, 8'(e)
                   },
                   80'hFF,
                   '0,
                   '0,
                   1,
                   (e == SB_NO_AD) ? 2 : 1,
                   sel_imm(
                       sb_tptr[e],
                       sb_tcnt[e],
                       sb_tk[e],
                       (e == SB_ORDINARY) ? SELS_NONE : sb_tsrc[e])
                   ));
  end
  for (int g = 0; g < 9; g++) begin
    sb_xk[g]   = (phase < 2) ? (8 * phase + g + 3) % 16 : $urandom_range(15);
    sb_xptr[g] = $urandom_range(1023);
    if (g % 3 == 1) sb_xptr[g] &= ~((1 << ((sb_xk[g] > 8) ? 8 : sb_xk[g])) - 1);
    if (phase == 2 && g == 5) sb_xptr[g] = 1024 + $urandom_range(511);
    sb_xcnt[g] = $urandom_range(511);
    kmap_log::note(
        $sformatf(
        "phase %0d exact entry %0d: pointer %03h, sel_k %0d", phase, g, sb_xptr[g], sb_xk[g]));
    sel_exact_entry(1, {120'h0, 8'(g)}, 1, sel_imm(
                    sb_xptr[g], sb_xcnt[g], sb_xk[g], (g == SB_ORDINARY) ? SELS_NONE : SELS_CONT));
  end
endtask

// every bucket word tagged with its stage, unit and row in bytes 0 and 1
task automatic sel_fill(int s, int unit);
  int unsigned t0;
  for (int row = 0; row < 512; row++) begin
    t0 = axil_if.cycle;
    drv.cmd_fast(
        TGT_MEM, OP_WRITE, s, unit, row, {
        585'h0, 55'h0, $urandom(), $urandom(), $urandom(), 16'($urandom()), sel_tag(s, unit, row)},
        6);
    while (axil_if.cycle < t0 + 16) @(negedge clk);
  end
  wait_cycles(16);
endtask

task automatic sel_corrupt(int s, int unit, int row);
  bit [191:0] raw;
  int st;
  drv.mem_read(s, unit, row, 1, raw, st);
  raw[3] ^= 1'b1;
  raw[150] ^= 1'b1;
  drv.mem_write_raw(s, unit, row, raw);
  kmap_log::note($sformatf("stage %0d unit %0d bucket word %0d corrupted", s, unit, row));
  sb_bad[s][unit][row] = 1;
endtask

task automatic sel_repair(int s, int unit, int row);
  drv.mem_write(s, unit, row, {
                55'h0, $urandom(), $urandom(), $urandom(), 16'($urandom()), sel_tag(s, unit, row)});
  sb_bad[s][unit][row] = 0;
endtask

// buckets and counters that a frame should reach, computed in the testbench, unit -1 for no read
function automatic void sel_predict(kmap_prog p, kmap_frame f, bit tally, output int unit[2],
                                    output int row[2]);
  bit [127:0] key = ft_xkey(p, 0, f);
  bit [31:0] h0 = crc128(key, poly_of(p.hash_sel[0][0]), p.seed[0][0]);
  bit [31:0] h1 = crc128(key, poly_of(p.hash_sel[0][1]), p.seed[0][1]);
  int e = ft_cont(f, cont_b(1));
  int g = ft_cont(f, cont_b(3));
  bit [31:0] w3 = sb_def_hash ? h1 : SB_DEF_W3;
  bit [7:0] b2 = SB_DEF_B2;
  bit [7:0] bucket;
  int mask;
  unit = '{-1, -1};
  row  = '{0, 0};

  // stage 0
  if (e < 10) begin
    bucket = (sb_tsrc[e] == SELS_HASH0) ? h0[7:0] : h1[7:0];
    mask   = (e == SB_ORDINARY) ? 0 : (1 << ((sb_tk[e] > 8) ? 8 : sb_tk[e])) - 1;
    if (e != SB_NO_AD) unit[0] = sb_tad_unit(sb_tptr[e]);
    row[0] = (sb_tptr[e] & 511 & ~mask) | (bucket & mask);
    if (unit[0] < 0 || !sb_bad[0][unit[0]][row[0]]) begin
      if (tally) sb_tally[0][(sb_tcnt[e]&~mask)|(bucket&mask)]++;
      w3 = h1;
      b2 = h0[7:0];
    end
  end else if (tally) sb_tally[0][0]++;

  // stage 1
  if (g < 9) begin
    case (p.seq_sel[1])
      cont_w(3): bucket = w3[7:0];
      cont_b(2): bucket = b2;
      default:   bucket = 0;
    endcase
    mask = (g == SB_ORDINARY) ? 0 : (1 << ((sb_xk[g] > 8) ? 8 : sb_xk[g])) - 1;
    unit[1] = sb_xad_unit(sb_xptr[g]);
    row[1] = (sb_xptr[g] & 511 & ~mask) | (bucket & mask);
    if (tally && (unit[1] < 0 || !sb_bad[1][unit[1]][row[1]]))
      sb_tally[1][(sb_xcnt[g]&~mask)|(bucket&mask)]++;
  end else if (tally) sb_tally[1][0]++;
endfunction

// read and clear every counter that the phase reached, and a few it did not
task automatic sel_counters(string what);
  bit [63:0] packets;
  bit [63:0] bytes;
  int st;
  int unit;
  for (int s = 0; s < 2; s++)
    for (int i = 0; i < 512; i++)
      if (sb_tally[s][i] != 0 || $urandom_range(31) == 0) begin
        drv.count_read(s, i, 1, packets, bytes, st);
        check(packets == sb_tally[s][i], $sformatf(
              "%s: stage %0d counter %0d holds %0d packets, the testbench counted %0d",
              what,
              s,
              i,
              packets,
              sb_tally[s][i]
              ));
        sb_tally[s][i] = 0;
      end
endtask

function automatic kmap_frame sel_copy(kmap_frame f);
  kmap_frame c = new();
  c.data = f.data;
  c.port = f.port;
  ts_now += $urandom_range(400, 100);
  c.ts = ts_now;
  return c;
endfunction

function automatic kmap_frame sel_frame();
  kmap_frame f = ft_frame();
  ft_set(f, cont_b(1), $urandom_range(11));
  ft_set(f, cont_b(3), $urandom_range(9));
  return f;
endfunction

// random frames, and the targets of a phase with corrupted buckets among them
task automatic sel_traffic(kmap_prog p, int n, kmap_frame target[$]);
  kmap_frame f;
  int unit[2];
  int row[2];
  for (int i = 0; i < n; i++) begin
    if (target.size() != 0 && $urandom_range(3) == 0)
      f = sel_copy(target[$urandom_range(target.size()-1)]);
    else f = sel_frame();
    sel_predict(p, f, 1, unit, row);
    send_tracked(f);
  end
  drain();
endtask

task automatic t_sel_basic();
  kmap_prog p;
  kmap_frame none[$];
  int v;
  start();
  sb_def_hash = 0;
  p = sel_basic_prog(cont_w(3), sb_def_hash);
  drv.install_program(p);
  foreach (sb_tally[s, i]) sb_tally[s][i] = 0;
  foreach (sb_bad[s, u, i]) sb_bad[s][u][i] = 0;
  sel_fill(0, SB_TAD[0]);
  sel_fill(0, SB_TAD[1]);
  sel_fill(1, SB_XAD[0]);
  sel_fill(1, SB_XAD[1]);

  // every k code in both tables, unaligned pointers
  for (int phase = 0; phase < 2; phase++) begin
    sel_groups(phase);
    sel_traffic(p, 200, none);
    sel_counters($sformatf("phase %0d", phase));
  end

  // double-bit errors in buckets of the exact groups, then of the ternary groups
  for (int phase = 2; phase < 4; phase++) begin
    int s = 3 - phase;
    kmap_frame target[$];
    kmap_frame f;
    int unit[2];
    int row[2];
    drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
    if (phase == 3) begin
      sb_def_hash = 1;
      p = sel_basic_prog(cont_w(3), sb_def_hash);
      drv.install_program(p);
    end
    sel_groups(phase);
    for (int g = 0; g < 8; g++) begin
      f = sel_frame();
      ft_set(f, cont_b(s ? 3 : 1), g);
      if (s) ft_set(f, cont_b(1), 10);
      sel_predict(p, f, 0, unit, row);
      if (unit[s] >= 0 && g != SB_ORDINARY) begin
        if (!sb_bad[s][unit[s]][row[s]]) sel_corrupt(s, unit[s], row[s]);
        target.push_back(f);
      end
    end
    sel_traffic(p, 200, target);
    drv.rd(REG_ERR_DBE, v, 1);
    drv.rd(REG_ERR_LOG, v, 1);

    // one header alone in the pipeline on a corrupted bucket
    if (target.size() != 0) begin
      drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
      f = sel_copy(target[0]);
      sel_predict(p, f, 1, unit, row);
      send_tracked(f);
      drain();
      drv.rd(REG_ERR_LOG, v, 1);
    end

    // and one alone on the corrupted word of the entry without a bucket source
    unit[s] = s ? sb_xad_unit(sb_xptr[SB_ORDINARY]) : sb_tad_unit(sb_tptr[SB_ORDINARY]);
    row[s]  = (s ? sb_xptr[SB_ORDINARY] : sb_tptr[SB_ORDINARY]) & 511;
    if (unit[s] >= 0) begin
      if (!sb_bad[s][unit[s]][row[s]]) sel_corrupt(s, unit[s], row[s]);
      drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
      f = sel_frame();
      ft_set(f, cont_b(s ? 3 : 1), SB_ORDINARY);
      sel_predict(p, f, 1, unit, row);
      send_tracked(f);
      drain();
      drv.rd(REG_ERR_LOG, v, 1);
    end
    sel_counters($sformatf("phase %0d", phase));
    for (int u = 0; u < 8; u++)
    for (int i = 0; i < 512; i++) if (sb_bad[s][u][i]) sel_repair(s, u, i);
  end

  // bucket numbers from a container above 95 and from an 8-bit container
  p = sel_basic_prog(100, sb_def_hash);
  drv.install_program(p);
  sel_groups(4);
  sel_traffic(p, 120, none);
  sel_counters("container 100");
  p = sel_basic_prog(cont_b(2), sb_def_hash);
  drv.install_program(p);
  sel_groups(5);
  sel_traffic(p, 120, none);
  sel_counters("container B2");
  ft_quiet_checks();
endtask

task automatic sel_test(input string name, output bit found);
  found = 1;
  case (name)
    "sel_regs": t_sel_regs();
    "alu_hashop": t_alu_hashop();
    "sel_basic": t_sel_basic();
    default: found = 0;
  endcase
endtask
