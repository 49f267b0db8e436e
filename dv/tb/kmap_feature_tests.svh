// ternary, stateful, meter and counter tests on one 112-byte header whose containers are all emitted
localparam int FT_HLEN = 112;
localparam int FT_FRAME = 120;

// roles: ways on units 0 and 1, exact and ternary action data, both register arrays, meter, counters
localparam bit [31:0] FT_ROLES = 32'hA987_6521;
localparam int FT_XAD = 2;
localparam int FT_TAD = 3;

function automatic int ft_offset(int c);
  if (c < CONT_H_BASE) return 96 + c;
  if (c < CONT_W_BASE) return 64 + 2 * (c - CONT_H_BASE);
  return 4 * (c - CONT_W_BASE);
endfunction

function automatic kmap_prog ft_prog();
  kmap_prog p = new();
  p.prs_start = 1;
  p.prs_pace  = FT_HLEN << 8;
  p.hlen[0]   = FT_HLEN;
  p.parser_entry(0, 1, 0, 0, parser_result(0, 0, 1, 1, 0));
  for (int k = 0; k < 16; k++) begin
    p.fmap[cont_w(k)] = fmap_entry(0, ft_offset(cont_w(k)));
    p.fmap[cont_h(k)] = fmap_entry(0, ft_offset(cont_h(k)));
    p.fmap[cont_b(k)] = fmap_entry(0, ft_offset(cont_b(k)));
  end
  p.fmap[cont_b(16)] = fmap_entry(0, MDB_PORT, 1);
  p.fmap[cont_h(16)] = fmap_entry(0, MDB_FLEN, 1);
  p.fmap[cont_w(16)] = fmap_entry(0, MDB_TS + 4, 1);
  p.dep_order[0] = 8'h80;
  for (int s = 0; s < STAGES; s++) for (int j = 0; j < 16; j++) p.xlane[s][j] = LANE_ZERO;
  return p;
endfunction

function automatic kmap_frame ft_frame(int flen = -1);
  kmap_frame f = new();
  repeat (FT_FRAME) f.data.push_back($urandom_range(255));
  f.port = $urandom_range(7);
  f.flen = flen;
  ts_now += $urandom_range(400, 100);
  f.ts = ts_now;
  return f;
endfunction

function automatic void ft_set(kmap_frame f, int c, bit [31:0] v);
  int n = cont_bytes(c);
  int off = ft_offset(c);
  for (int i = 0; i < n; i++) f.data[off+i] = v[8*(n-1-i)+:8];
endfunction

function automatic bit [31:0] ft_cont(kmap_frame f, int c);
  int n = cont_bytes(c);
  int off = ft_offset(c);
  bit [31:0] v = 0;
  for (int i = 0; i < n; i++) v = (v << 8) | f.data[off+i];
  return v;
endfunction

function automatic bit [31:0] ft_out(kmap_out r, int c);
  int n = cont_bytes(c);
  int off = ft_offset(c);
  bit [31:0] v = 0;
  for (int i = 0; i < n; i++) v = (v << 8) | r.bytes[off+i];
  return v;
endfunction

// ternary key of stage s for a frame, lanes taken from the PHV as the parser fills it
function automatic bit [79:0] ft_tkey(kmap_prog p, int s, kmap_frame f);
  bit [7:0] phv[PHV_BYTES];
  bit [79:0] k = '0;
  foreach (phv[i]) phv[i] = 0;
  for (int c = 0; c < N_CONT; c++) begin
    if (p.fmap[c][FM_EN] && !p.fmap[c][FM_META]) set_cont(phv, c, ft_cont(f, c));
  end
  for (int j = 0; j < 10; j++) if (p.tlane[s][j] < PHV_BYTES) k[8*j+:8] = phv[p.tlane[s][j]];
  return k;
endfunction

function automatic bit [127:0] ft_xkey(kmap_prog p, int s, kmap_frame f);
  bit [7:0] phv[PHV_BYTES];
  foreach (phv[i]) phv[i] = 0;
  for (int c = 0; c < N_CONT; c++) begin
    if (p.fmap[c][FM_EN] && !p.fmap[c][FM_META]) set_cont(phv, c, ft_cont(f, c));
  end
  return key_of(p.xlane[s], phv);
endfunction

// key lanes over W0 then H0, most significant byte first
function automatic void ft_key_lanes(kmap_prog p, int s);
  for (int i = 0; i < 4; i++) p.tlane[s][i] = phv_byte(cont_w(0), i);
  for (int i = 0; i < 2; i++) p.tlane[s][4+i] = phv_byte(cont_h(0), i);
  for (int i = 0; i < 4; i++) p.xlane[s][i] = phv_byte(cont_w(0), i);
  for (int i = 0; i < 2; i++) p.xlane[s][4+i] = phv_byte(cont_h(0), i);
endfunction

function automatic bit [79:0] ft_w0_key(kmap_prog p, int s, bit [31:0] w0, bit [15:0] h0);
  kmap_frame f = new();
  repeat (FT_FRAME) f.data.push_back(0);
  ft_set(f, cont_w(0), w0);
  ft_set(f, cont_h(0), h0);
  return ft_tkey(p, s, f);
endfunction

// an instruction that sets container c to a constant
function automatic bit [79:0] ft_w4_key(kmap_prog p, int s, bit [31:0] w4);
  kmap_frame f = new();
  bit [127:0] k;
  repeat (FT_FRAME) f.data.push_back(0);
  ft_set(f, cont_w(4), w4);
  k = ft_xkey(p, s, f);
  return k[79:0];
endfunction

function automatic bit [511:0] ft_set_const(int c, bit [31:0] v);
  bit [511:0] w = '0;
  w[0+:24] = op(c, OPC_SET, 0, KIND_CONST, 0);
  w[INS_CONST0_LO+:32] = v;
  return w;
endfunction

task automatic ft_send_n(int n, int cell_cont, int cell_lo, int cell_hi);
  kmap_frame f;
  for (int i = 0; i < n; i++) begin
    f = ft_frame();
    if (cell_cont >= 0) ft_set(f, cell_cont, $urandom_range(cell_hi, cell_lo));
    send_tracked(f);
  end
endtask

task automatic ft_quiet_checks();
  drain();
  for (int s = 0; s < 2 && s < STAGES; s++) drv.pwr_check(s);
  drv.sync_check();
endtask

// ternary: entries rewritten every 16 cycles while back-to-back headers hit them
localparam int TORN_WORDS[4] = '{0, 1, 10, 11};

task automatic t_tern_torn();
  kmap_prog p = ft_prog();
  bit [31:0] key_a = 32'hA0A0_0005;
  bit [31:0] key_b = 32'hB0B0_0005;
  bit [31:0] key_c = 32'hC0C0_0002;
  bit [767:0] ent[2][2];
  kmap_frame f;
  int n_res[4] = '{0, 0, 0, 0};
  int n_write = 0;
  int pick;
  start();
  ft_key_lanes(p, 0);
  p.seq_ctrl[0] = 1 << SEQC_TEN;
  p.gw_mode[0] = 2 << 2;
  p.roles[0] = FT_ROLES;
  p.instr[0][1] = ft_set_const(cont_w(1), 32'hA1A1_A1A1);
  p.instr[0][2] = ft_set_const(cont_w(1), 32'hB2B2_B2B2);
  p.instr[0][3] = ft_set_const(cont_w(1), 32'hC3C3_C3C3);
  p.instr[0][3][24+:24] = op(cont_w(2), OPC_SET, 0, KIND_AD, 0);
  p.act_ctl[0][3] = ctl_of(0, 1);
  p.def_instr[0] = ft_set_const(cont_w(1), 32'hD4D4_D4D4);
  drv.install_program(p);
  for (int k = 0; k < 4; k++) drv.mem_write(0, FT_TAD, k, {55'h0, 32'h7700_0000 | k, 96'h0});

  // entry 5 swaps key and result, entry 2 turns valid and invalid, entry 40 catches the rest, and the
  // staging words left by the last write are the ones the posted writes keep
  ent[0][0] = tern_data({48'h0, ft_w0_key(p, 0, key_a, 0)}, 80'hFFFF_FFFF, '0, '0, 1, 1,
                        imm_of(1, 0, 0, 0));
  ent[0][1] = tern_data({48'h0, ft_w0_key(p, 0, key_b, 0)}, 80'hFFFF_FFFF, '0, '0, 1, 2,
                        imm_of(2, 0, 0, 0));
  ent[1][0] = tern_data({48'h0, ft_w0_key(p, 0, key_c, 0)}, 80'hFFFF_FFFF, '0, '0, 1, 3,
                        imm_of(3, 0, 0, 0));
  ent[1][1] = tern_data({48'h0, ft_w0_key(p, 0, key_c, 0)}, 80'hFFFF_FFFF, '0, '0, 0, 3,
                        imm_of(3, 0, 0, 0));
  drv.tern_write(0, 40, tern_data('0, '0, '0, '0, 1, 3, imm_of(0, 0, 0, 0)));
  drv.tern_write(0, 5, ent[0][0]);
  drv.tern_write(0, 2, ent[1][0]);
  sb.keep_records = 1;

  fork
    for (int i = 0; i < 900; i++) begin
      f = ft_frame();
      pick = $urandom_range(9);
      ft_set(f, cont_w(0),
             (pick < 4) ? key_a : (pick < 8) ? key_b : (pick < 9) ? key_c : $urandom());
      ft_set(f, cont_h(0), 0);
      send_tracked(f);
    end
    begin
      while (sb.n_in < 10) @(negedge clk);
      while (sb.n_in < 860) begin
        int unsigned t0 = axil_if.cycle;
        int e = n_write % 2;
        int v = (n_write / 2) % 2;
        // only the key and result words differ between the entries
        foreach (TORN_WORDS[j]) begin
          drv.wr_post(REG_STAGING + 4 * TORN_WORDS[j], ent[e][v][32*TORN_WORDS[j]+:32]);
        end
        drv.ocmd_post(TGT_TERN, OP_WRITE, 0, 0, 0, e ? 2 : 5, ent[e][v], 12);
        n_write++;
        while (axil_if.cycle < t0 + 16 + (n_write % 4)) @(negedge clk);
      end
    end
  join
  drain();
  foreach (sb.outs[i]) begin
    bit [31:0] w1 = ft_out(sb.outs[i], cont_w(1));
    case (w1)
      32'hA1A1_A1A1: n_res[0]++;
      32'hB2B2_B2B2: n_res[1]++;
      32'hC3C3_C3C3: n_res[2]++;
      default: n_res[3]++;
    endcase
  end
  $display("tern_torn: %0d entry writes, %0d placed, results %0d %0d %0d %0d", n_write,
           sb.n_placed, n_res[0], n_res[1], n_res[2], n_res[3]);
  check(n_res[0] > 0 && n_res[1] > 0 && n_res[2] > 0,
        "the entry writes did not change the results seen");
  check(sb.n_placed >= n_write, $sformatf("%0d of %0d entry writes placed", sb.n_placed, n_write));
  ft_quiet_checks();
endtask

// ternary: chained 160-bit entries, then the same entries read in 128-entry mode
localparam int TERN_CHAINED_SEEN[5] = '{1, 3, 4, 5, 6};

task automatic t_tern_modes();
  kmap_prog p = ft_prog();
  bit [767:0] r;
  kmap_frame f;
  bit [31:0] w0[4] = '{32'h1111_0001, 32'h2222_0002, 32'h3333_0003, 32'h4444_0004};
  bit [31:0] w4[3] = '{32'h0000_AAAA, 32'h0000_BBBB, 32'h0000_CCCC};
  int n_instr[2][8];
  int n_chained;
  start();
  sb.keep_records = 1;
  ft_key_lanes(p, 0);
  for (int i = 0; i < 4; i++) p.xlane[0][i] = phv_byte(cont_w(4), i);
  for (int i = 4; i < 6; i++) p.xlane[0][i] = LANE_ZERO;
  p.seq_ctrl[0] = 1 << SEQC_TEN;
  p.gw_mode[0] = 2 << 2;
  p.roles[0] = FT_ROLES;
  p.tc_ctrl[0] = 1 << TCC_CHAIN;
  for (int i = 1; i < 8; i++) p.instr[0][i] = ft_set_const(cont_w(1), 32'h5100_0000 | i);
  drv.install_program(p);

  // chained: overlapping halves at several priorities
  drv.tern_write(0, 3, tern_data(
                 {48'h0, ft_w0_key(p, 0, w0[0], 0)}, 80'hFFFF_FFFF, '0, '0, 1, 1, imm_of(0, 1, 0, 0)
                 ));
  drv.tern_write(0, 10, tern_data(
                 {
                   48'h0, ft_w0_key(p, 0, w0[0], 0)
                 },
                 80'hFFFF_FFFF,
                 ft_w4_key(
                     p, 0, w4[0]
                 ),
                 80'hFFFF_FFFF,
                 1,
                 2,
                 imm_of(
                     0, 2, 0, 0)
                 ));
  drv.tern_write(0, 1, tern_data(
                 '0, '0, ft_w4_key(p, 0, w4[1]), 80'hFFFF_FFFF, 1, 3, imm_of(0, 3, 0, 0)));
  drv.tern_write(0, 20, tern_data(
                 {
                   48'h0, ft_w0_key(p, 0, w0[1], 0)
                 },
                 80'h0000_FFFF,
                 ft_w4_key(
                     p, 0, w4[2]
                 ),
                 80'h0000_FF00,
                 1,
                 4,
                 imm_of(
                     0, 4, 0, 0)
                 ));
  drv.tern_write(0, 63, tern_data('0, '0, '0, '0, 1, 5, imm_of(0, 5, 0, 0)));
  drv.tern_write(0, 64 + 7, tern_data(
                 {48'h0, ft_w0_key(p, 0, w0[2], 0)}, 80'hFFFF_FFFF, '0, '0, 1, 6, '0));
  for (int e = 0; e < 12; e++) drv.tern_read(0, e * 7 % 64, r);
  drv.tern_read(0, 64 + 3, r);
  for (int i = 0; i < 200; i++) begin
    f = ft_frame();
    ft_set(f, cont_w(0), w0[$urandom_range(3)]);
    ft_set(f, cont_h(0), 0);
    ft_set(f, cont_w(4), ($urandom_range(3) == 0) ? $urandom() : w4[$urandom_range(2)]);
    send_tracked(f);
  end
  drain();
  n_chained = sb.outs.size();

  // 128 entries: the high halves become entries 64 to 127
  p = p.clone();
  p.tc_ctrl[0] = 0;
  drv.install_program(p);
  for (int e = 0; e < 12; e++) drv.tern_read(0, e * 11 % 128, r);
  drv.tern_write(0, 64 + 5, tern_data(
                 {48'h0, ft_w0_key(p, 0, w0[3], 0)}, 80'hFFFF_FFFF, '0, '0, 1, 7, '0));
  drv.tern_write(0, 4, tern_data({48'h0, ft_w0_key(p, 0, w0[3], 0)}, 80'h0000_FFFF, '0, '0, 1, 6, '0
                 ));
  drv.tern_read(0, 64 + 5, r);
  for (int i = 0; i < 200; i++) begin
    f = ft_frame();
    ft_set(f, cont_w(0), ($urandom_range(4) == 0) ? $urandom() : w0[$urandom_range(3)]);
    ft_set(f, cont_h(0), 0);
    ft_set(f, cont_w(4), w4[$urandom_range(2)]);
    send_tracked(f);
  end
  drain();

  // results seen in each mode
  foreach (n_instr[m, i]) n_instr[m][i] = 0;
  foreach (sb.outs[i]) begin
    bit [31:0] w1 = ft_out(sb.outs[i], cont_w(1));
    if (w1[31:8] == 24'h5100_00 && w1[7:0] <= 7) n_instr[i>=n_chained][w1[7:0]]++;
  end
  for (int m = 0; m < 2; m++)
    $display(
        "tern_modes: %s, instructions 0 to 7 seen %0d %0d %0d %0d %0d %0d %0d %0d times",
        m ? "128 entries" : "chained",
        n_instr[m][0],
        n_instr[m][1],
        n_instr[m][2],
        n_instr[m][3],
        n_instr[m][4],
        n_instr[m][5],
        n_instr[m][6],
        n_instr[m][7]
    );

  // Entry 3 covers entry 10 (instruction 2) and entry 4 covers entry 69
  // (instruction 7), so neither is expected. In 128-entry mode the empty low
  // half of entry 1 matches every key.
  foreach (TERN_CHAINED_SEEN[k])
    check(n_instr[0][TERN_CHAINED_SEEN[k]] > 0, $sformatf(
          "no chained header ran ternary instruction %0d", TERN_CHAINED_SEEN[k]));
  check(n_instr[1][3] > 0, "no 128-entry header ran ternary instruction 3");
  ft_quiet_checks();
endtask

// table priority with both tables applied
task automatic t_tern_prio();
  kmap_prog p = ft_prog();
  bit [31:0] both = 32'h0B07_0001;
  bit [31:0] xonly = 32'h0A00_0002;
  bit [31:0] tonly = 32'h0C00_0003;
  bit [31:0] keys[4];
  kmap_frame f;
  int way;
  int unit;
  int index;
  bit [191:0] raw;
  int st;
  start();
  ft_key_lanes(p, 0);
  p.em_ctrl[0] = 6;
  p.seq_ctrl[0] = (1 << SEQC_XEN) | (1 << SEQC_TEN);
  p.gw_mode[0] = 3 << 2;
  p.roles[0] = FT_ROLES;
  p.instr[0][1] = ft_set_const(cont_w(1), 32'hE0E0_0001);
  p.instr[0][2] = ft_set_const(cont_w(1), 32'h7070_0002);
  p.def_instr[0] = ft_set_const(cont_w(1), 32'hDEF0_0000);
  p.instr[0][1][24+:24] = op(cont_w(3), OPC_SET, 0, KIND_IMM, 11);
  keys = '{both, xonly, tonly, 32'h0D00_0004};
  for (int round = 0; round < 2; round++) begin
    p = p.clone();
    p.seq_ctrl[0][SEQC_TFIRST] = round[0];
    drv.install_program(p);
    if (round == 0) begin
      add_entry(0, ft_xkey(p, 0, frame_with_w0(both)), 1, 0);
      add_entry(0, ft_xkey(p, 0, frame_with_w0(xonly)), 1, 0);
      drv.tern_write(0, 8, tern_data(
                     {48'h0, ft_w0_key(p, 0, both, 0)}, 80'hFFFF_FFFF, '0, '0, 1, 2, '0));
      drv.tern_write(0, 9, tern_data(
                     {48'h0, ft_w0_key(p, 0, tonly, 0)}, 80'hFFFF_FFFF, '0, '0, 1, 2, '0));
    end
    for (int i = 0; i < 120; i++) begin
      f = frame_with_w0(keys[i%4]);
      send_tracked(f);
    end
    drain();
  end

  // a double-bit error in the exact way defers to the ternary table
  void'(drv.find(0, ft_xkey(p, 0, frame_with_w0(both)), way, unit, index));
  drv.mem_read(0, unit, index, 1, raw, st);
  raw[2] ^= 1'b1;
  raw[77] ^= 1'b1;
  drv.mem_write_raw(0, unit, index, raw);
  for (int round = 0; round < 2; round++) begin
    p = p.clone();
    p.seq_ctrl[0][SEQC_TFIRST] = round[0];
    drv.install_program(p);
    for (int i = 0; i < 8; i++) send_tracked(frame_with_w0(both));
    drain();
    drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  end
  ft_quiet_checks();
endtask

function automatic kmap_frame frame_with_w0(bit [31:0] w0);
  kmap_frame f = ft_frame();
  ft_set(f, cont_w(0), w0);
  ft_set(f, cont_h(0), 0);
  return f;
endfunction

// exact entries whose key fills all 128 bits and whose immediates pick their own action data
task automatic t_xkey128();
  kmap_prog p = ft_prog();
  bit [31:0] w[4];
  kmap_frame frames[16];
  bit [127:0] key;
  bit ok;
  int n_same = 0;
  int n_changed = 0;
  start();
  for (int k = 0; k < 4; k++)
    for (int i = 0; i < 4; i++) p.xlane[0][4*k+i] = phv_byte(cont_w(k), i);
  p.em_ctrl[0] = 0;
  p.seq_ctrl[0] = 1 << SEQC_XEN;
  p.gw_mode[0] = 1 << 2;
  p.roles[0] = 32'h0055_4321;
  p.instr[0][4][0+:24] = op(cont_w(8), OPC_SET, 0, KIND_AD, 0);
  p.instr[0][4][24+:24] = op(cont_w(9), OPC_SET, 0, KIND_AD, 12);
  p.act_ctl[0][4] = ctl_of(0, 1);
  p.def_instr[0] = ft_set_const(cont_w(8), 32'hDEAD_0000);
  drv.install_program(p);
  for (int k = 0; k < 16; k++) begin
    frames[k] = ft_frame();
    key = ft_xkey(p, 0, frames[k]);
    drv.mem_write(0, 4 + k % 2, k, {55'h0, 32'h0AD0_0000 | k, 64'h0, 32'hC0DE_0000 | k});
    drv.insert(0, {key[127:1], ~key[0]}, 4, (k % 2) * 512 + 100 + k, ok);
    check(ok, "no room for a 128-bit entry");
    drv.insert(0, key, 4, (k % 2) * 512 + k, ok);
    check(ok, "no room for a 128-bit entry");
  end
  sb.keep_records = 1;
  for (int i = 0; i < 160; i++) begin
    kmap_frame f = ft_frame();
    int k = $urandom_range(15);
    int flip = $urandom_range(15);
    f.data = frames[k].data;
    if ($urandom_range(7) == 0) f.data[flip] ^= 8'h40;
    f.tag = k + 1;
    send_tracked(f);
  end
  drain();
  foreach (sb.outs[i]) begin
    kmap_frame f = sent[sb.outs[i].index];
    bit same = 1;
    for (int b = 0; b < 16; b++) if (f.data[b] != frames[f.tag-1].data[b]) same = 0;
    if (same) n_same++;
    else n_changed++;
    if (same)
      check(ft_out(sb.outs[i], cont_w(8)) == (32'hC0DE_0000 | (f.tag - 1)) && ft_out(
            sb.outs[i], cont_w(9)) == (32'h0AD0_0000 | (f.tag - 1)), $sformatf(
            "header %0d with key %0d left with action data %08h %08h",
            sb.outs[i].index,
            f.tag - 1,
            ft_out(
                sb.outs[i], cont_w(8)
            ),
            ft_out(
                sb.outs[i], cont_w(9)
            )
            ));
    else
      check(ft_out(sb.outs[i], cont_w(8)) == 32'hDEAD_0000, $sformatf(
            "header %0d with a changed key hit", sb.outs[i].index));
  end
  $display("xkey128: %0d headers with an installed key, %0d with a changed one", n_same, n_changed);
  check(n_same >= 100 && n_changed >= 10, $sformatf(
        "%0d installed-key and %0d changed-key headers, 100 and 10 needed", n_same, n_changed));
  ft_quiet_checks();
endtask

// stateful program: cell plus container W1, new cell to W2, and a saturating add of K with the old cell to W3
function automatic kmap_prog sfu_prog(int s, int alu, int cell_cont, bit pair);
  kmap_prog p = ft_prog();
  p.seq_ctrl[s] = 0;
  p.roles[s] = FT_ROLES;
  p.seq_idx[s] = cell_cont << (alu ? IDXC_SFU1_LO : IDXC_SFU0_LO);
  p.gw_mode[s] = GWM_C0 | (1 << 6);
  p.gw_sel[s][0] = cont_b(1) | (GW_LT << 8);
  p.gw_mask[s][0] = 32'hFF;
  p.gw_const[s][0] = 8'hC0;
  p.def_ctl[s] = ctl_sfu(alu, SRC_CONT, 0);
  if (!pair) begin
    p.sfu_program(s, alu, 0, sfu_pctl_of(
                  0, SBK_CONT, cont_w(1), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NEW, cont_w(2)),
                  sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 32'h10);
  end else begin
    // low half: add B while below B, else subtract K; high half: saturating add K unless B equals K
    p.sfu_program(s, alu, 0, sfu_pctl_of(
                  1, SBK_CONT, cont_w(1), 0, SPR_LTU, 0, 0, SPR_NE, 1, 1, SRS_NEW, cont_w(2)),
                  sfu_pexp_of(SOP_ADD, 0, SOP_SUB, 1, SOP_KEEP, 0, SOP_SADD, 1), 32'h0003_0007);
  end
  return p;
endfunction

// one cell hit by back-to-back headers while the control plane reads and writes it
task automatic t_sfu_same_cell();
  kmap_prog p;
  bit [31:0] v;
  int st;
  start();
  p = sfu_prog(0, 0, cont_b(0), 0);
  p.sfu_program(0, 0, 1, sfu_pctl_of(
                0, SBK_CONST, 0, 0, SPR_GEU, 0, 1, SPR_FALSE, 0, 0, SRS_OLD, cont_w(3)),
                sfu_pexp_of(SOP_SADD, 1, SOP_SET, 0), 32'hFFFF_FF00);
  drv.install_program(p);
  fork
    ft_send_n(700, cont_b(0), 5, 5);
    for (int i = 0; i < 40; i++) begin
      if (i % 3 == 0) drv.reg_write(0, 0, 5, $urandom());
      else drv.reg_read(0, 0, 5, v, st);
      wait_cycles($urandom_range(12));
    end
  join
  drain();

  // the other program on the same cell
  p = p.clone();
  p.def_ctl[0] = ctl_sfu(0, SRC_CONT, 1);
  drv.install_program(p);
  fork
    ft_send_n(300, cont_b(0), 5, 5);
    for (int i = 0; i < 20; i++) begin
      if (i % 2 == 0) drv.reg_write(0, 0, 5, 32'hFFFF_FE00 + $urandom_range(512));
      else drv.reg_read(0, 0, 5, v, st);
    end
  join
  ft_quiet_checks();
endtask

// neighbouring cells of one word in back-to-back slots, 32-bit cells in stage 0 and paired 16-bit cells in stage 1
task automatic t_sfu_neighbour();
  kmap_prog p;
  kmap_prog p1;
  bit [31:0] v;
  int st;
  start();
  p = sfu_prog(0, 0, cont_b(0), 0);
  p1 = sfu_prog(1, 1, cont_b(0), 1);
  p.seq_ctrl[1] = p1.seq_ctrl[1];
  p.roles[1] = p1.roles[1];
  p.seq_idx[1] = p1.seq_idx[1];
  p.gw_mode[1] = p1.gw_mode[1];
  p.gw_sel[1] = p1.gw_sel[1];
  p.gw_mask[1] = p1.gw_mask[1];
  p.gw_const[1] = p1.gw_const[1];
  p.def_ctl[1] = p1.def_ctl[1];
  p.sfu_pctl[1] = p1.sfu_pctl[1];
  p.sfu_pexp[1] = p1.sfu_pexp[1];
  p.sfu_pk[1] = p1.sfu_pk[1];
  drv.install_program(p);
  for (int c = 8; c < 12; c++) begin
    drv.reg_write(0, 0, c, 32'h100 * c);
    drv.reg_write(1, 1, c, 32'h0010_0010 * c);
  end
  fork
    ft_send_n(900, cont_b(0), 8, 11);
    for (int i = 0; i < 60; i++) begin
      int c = $urandom_range(11, 8);
      case ($urandom_range(
          3
      ))
        0: drv.reg_write(0, 0, c, $urandom());
        1: drv.reg_write(1, 1, c, $urandom());
        2: drv.reg_read(0, 0, c, v, st);
        default: drv.reg_read(1, 1, c, v, st);
      endcase
      wait_cycles($urandom_range(8));
    end
  join
  drain();
  for (int c = 8; c < 12; c++) begin
    drv.reg_read(0, 0, c, v, st);
    check(v == km_reg_peek(0, 0, c), $sformatf("stage 0 cell %0d is %08h", c, v));
    drv.reg_read(1, 1, c, v, st);
  end
  ft_quiet_checks();
endtask

// a double-bit error in a register word: a header, then the control plane, then every cell of the word
task automatic t_sfu_dbe();
  kmap_prog p;
  bit [191:0] raw;
  bit [191:0] dummy;
  bit [31:0] v;
  int st;
  kmap_frame f;
  start();
  p = sfu_prog(0, 0, cont_b(0), 0);
  drv.install_program(p);
  drv.wr(REG_IRQ_ENABLE, 1 << IRQ_DBE, RESP_OKAY);
  for (int c = 8; c < 16; c++) drv.reg_write(0, 0, c, 32'h1111_0000 * (c - 7) + c);

  // header first: word 2 holds cells 8 to 11
  drv.reg_raw(0, 0, 9, 0, '0, raw);
  raw[5] ^= 1'b1;
  raw[70] ^= 1'b1;
  drv.reg_raw(0, 0, 9, 1, raw, dummy);
  f = ft_frame();
  ft_set(f, cont_b(0), 10);
  ft_set(f, cont_b(1), 0);
  send_tracked(f);
  drain();
  for (int c = 8; c < 12; c++) begin
    drv.reg_read(0, 0, c, v, st);
    check(!st[ST_CMD_DBE], $sformatf(
          "cell %0d still uncorrectable after the header wrote its word back", c));
    check(c == 10 || v == 0, $sformatf("cell %0d of the corrupted word reads %08h, not zero", c, v
          ));
    check(c != 10 || v == ft_cont(f, cont_w(1)), $sformatf(
          "cell 10 reads %08h after adding %08h to zero", v, ft_cont(f, cont_w(1))));
  end
  drv.rd(REG_ERR_LOG, st, 1);
  drv.rd(REG_IRQ_STATUS, st, 1);
  check(st[IRQ_DBE], "no interrupt status for the register error");
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);

  // control plane first: zero data, no write back, then a header repairs the word
  drv.reg_raw(0, 0, 13, 0, '0, raw);
  raw[40] ^= 1'b1;
  raw[120] ^= 1'b1;
  drv.reg_raw(0, 0, 13, 1, raw, dummy);
  drv.reg_read(0, 0, 14, v, st);
  check(st[ST_CMD_DBE] && v == 0, $sformatf(
        "read of a corrupted word gave %08h with status %08h", v, st));
  drv.reg_raw(0, 0, 12, 0, '0, dummy);
  check(dummy == raw, "a control-plane read wrote back a corrupted word");
  f = ft_frame();
  ft_set(f, cont_b(0), 15);
  ft_set(f, cont_b(1), 0);
  send_tracked(f);
  drain();
  for (int c = 12; c < 16; c++) begin
    drv.reg_read(0, 0, c, v, st);
    check(c == 15 || v == 0, $sformatf("cell %0d of the second corrupted word reads %08h", c, v));
  end
  drv.rd(REG_ERR_DBE, st, 1);
  drv.rd(REG_ERR_LOG, st, 1);
  ft_quiet_checks();
endtask

// every slot holds a header that uses the register array, so each command needs a withheld slot
task automatic t_sfu_starve();
  kmap_prog p;
  bit [31:0] v;
  int st;
  int n_cmd = 0;
  int unsigned first_in;
  int s_used = 1;
  start();
  p = sfu_prog(s_used, 0, cont_b(0), 0);
  p.gw_mode[s_used] = 0;
  drv.install_program(p);
  for (int i = 0; i < 2000; i++) begin
    kmap_frame f = ft_frame();
    ft_set(f, cont_b(0), $urandom_range(3));
    send_tracked(f);
  end
  while (sb.n_in < 50) @(negedge clk);
  first_in = sb.withheld.size();
  for (int i = 0; i < 8; i++) begin
    if (i % 2 == 0) drv.reg_write(s_used, 0, i % 4, 32'h5000 + i);
    else drv.reg_read(s_used, 0, i % 4, v, st);
    n_cmd++;
  end
  drain();
  $display("sfu_starve: %0d commands, %0d withheld slots, placements %p", n_cmd,
           sb.withheld.size() - first_in, sb.places);
  check(sb.withheld.size() - first_in == n_cmd, $sformatf(
        "%0d withheld slots for %0d commands", sb.withheld.size() - first_in, n_cmd));
  foreach (sb.places[i]) begin
    bit found = 0;
    foreach (sb.withheld[j]) begin
      if (sb.withheld[j] + LAT_PRS + LAT_STAGE * s_used + 6 == sb.places[i]) found = 1;
    end
    check(found, $sformatf("command placed in cycle %0d, not in a withheld slot", sb.places[i]));
  end
  check(sb.n_in == 2000, $sformatf("%0d of 2000 headers accepted", sb.n_in));
  check(sb.last_acc - sb.first_acc == 2 * (2000 - 1 + n_cmd), $sformatf(
        "2000 headers and %0d commands took %0d cycles", n_cmd, sb.last_acc - sb.first_acc));
  ft_quiet_checks();
endtask

// meters: byte and packet mode, blind and aware, across the wrap of the 56-bit time
function automatic kmap_prog mtr_prog();
  kmap_prog p = ft_prog();
  p.seq_ctrl[0] = 0;
  p.roles[0] = FT_ROLES;
  p.seq_idx[0] = (cont_b(0) << IDXC_MTR_LO) | (cont_b(0) << IDXC_CNT_LO);
  p.def_ctl[0] = ctl_mtr(SRC_CONT) | ctl_cnt(SRC_CONT);
  p.mtr_ctl[0] = (cont_b(2) << MTRC_DST_LO) | (cont_b(3) << MTRC_PRE_LO);
  p.meter_profile(0, 0, 12'h800, 12'hC00, 12, 300, 900, 1, 0);
  p.meter_profile(0, 1, 12'h001, 12'h003, 4, 2, 5, 0, 0);
  p.meter_profile(0, 2, 12'h800, 12'hC00, 12, 300, 900, 1, 1);
  p.meter_profile(0, 3, 12'h001, 12'h003, 4, 2, 5, 0, 1);
  p.meter_profile(0, 4, 12'hFFF, 12'hFFF, 0, 24'hFFFFFF, 24'hFFFFFF, 1, 0);
  return p;
endfunction

task automatic t_mtr_wrap();
  kmap_prog p = mtr_prog();
  bit [127:0] m;
  int st;
  kmap_frame f;
  longint base = 64'h00FF_FFFF_FFFB_0000;
  start();
  drv.install_program(p);
  for (int k = 0; k < 5; k++) begin
    m = '0;
    m[MTRW_TIME_LO+:MTR_TIME_W] = base[55:0] - 56'h100 * k;
    m[MTRW_PROF_LO+:MTRW_PROF_W] = k;
    m[MTRW_TC_LO+:32] = 32'd256 * (k + 1);
    m[MTRW_TP_LO+:32] = 32'd512 * (k + 1);
    drv.meter_write(0, k, m);
  end

  // dense arrivals that drain the buckets, idle meters that fill them, timestamps older than the
  // meter's time, idle times past 4.29 s, and the wrap of the low 56 bits
  ts_now = base;
  for (int i = 0; i < 600; i++) begin
    f = ft_frame($urandom_range(1500, FT_FRAME));
    case ($urandom_range(
        19
    ))
      0: if (i > 300) ts_now += 64'd4_294_967_296 + $urandom_range(100_000);
      1, 2: ts_now += $urandom_range(4_000_000, 100_000);
      3: ts_now -= $urandom_range(5000, 1);
      4, 5, 6, 7: ts_now += $urandom_range(20);
      default: ts_now += $urandom_range(3000, 100);
    endcase
    f.ts = ts_now;
    ft_set(f, cont_b(0), $urandom_range(4));
    ft_set(f, cont_b(1), 0);
    ft_set(f, cont_b(3), $urandom_range(3));
    send_tracked(f);
    if (i % 50 == 49) begin
      drain();
      drv.meter_read(0, $urandom_range(4), m, st);
    end
  end
  drain();
  for (int k = 0; k < 5; k++) drv.meter_read(0, k, m, st);
  ft_quiet_checks();
endtask

// one meter and one counter hit in every slot
task automatic t_mtr_b2b();
  kmap_prog p = mtr_prog();
  bit [127:0] m;
  bit [63:0] packets;
  bit [63:0] bytes;
  longint sum = 0;
  int st;
  kmap_frame f;
  start();
  p.def_ctl[0] = ctl_mtr(SRC_ZERO) | ctl_cnt(SRC_IMM);
  drv.install_program(p);
  m = '0;
  m[MTRW_PROF_LO+:MTRW_PROF_W] = 0;
  drv.meter_write(0, 0, m);
  for (int i = 0; i < 500; i++) begin
    f = ft_frame($urandom_range(1500, 120));
    if (i % 100 < 50) ts_now -= $urandom_range(90);
    f.ts = ts_now;
    ft_set(f, cont_b(3), $urandom_range(3));
    sum += f.frame_len();
    send_tracked(f);
  end
  drain();
  drv.meter_read(0, 0, m, st);
  drv.count_read(0, 0, 0, packets, bytes, st);
  check(packets == 500 && bytes == sum, $sformatf(
        "counter 0 holds %0d packets and %0d bytes, sent 500 and %0d", packets, bytes, sum));
  ft_quiet_checks();
endtask

// read-and-clear of the counter that the headers are updating
task automatic t_cnt_clear();
  kmap_prog p = mtr_prog();
  bit [63:0] packets;
  bit [63:0] bytes;
  longint sum_packets = 0;
  longint sum_bytes = 0;
  longint sent_packets = 0;
  longint sent_bytes = 0;
  int st;
  start();
  p.def_ctl[0] = ctl_cnt(SRC_CONT);
  drv.install_program(p);
  drv.count_write(0, 7, 64'hFFFF_FFFF_FFFF_FFF0, 64'h0000_0001_FFFF_FF00);
  drv.count_read(0, 7, 1, packets, bytes, st);
  check(packets == 64'hFFFF_FFFF_FFFF_FFF0 && bytes == 64'h0000_0001_FFFF_FF00,
        "counter write did not read back");
  fork
    for (int i = 0; i < 1200; i++) begin
      kmap_frame f = ft_frame($urandom_range(9000, FT_FRAME));
      ft_set(f, cont_b(0), ($urandom_range(3) == 0) ? 8 : 7);
      if (ft_cont(f, cont_b(0)) == 7) begin
        sent_packets++;
        sent_bytes += f.frame_len();
      end
      send_tracked(f);
    end
    for (int i = 0; i < 40; i++) begin
      drv.count_read(0, 7, 1, packets, bytes, st);
      sum_packets += packets;
      sum_bytes += bytes;
      wait_cycles($urandom_range(40));
    end
  join
  drain();
  drv.count_read(0, 7, 0, packets, bytes, st);
  sum_packets += packets;
  sum_bytes += bytes;
  $display(
      "cnt_clear: %0d packets and %0d bytes sent, cleared reads and the last read add to %0d and %0d",
      sent_packets, sent_bytes, sum_packets, sum_bytes);
  check(sum_packets == sent_packets && sum_bytes == sent_bytes,
        "cleared counts do not add up to the traffic");
  ft_quiet_checks();
endtask

// double-bit errors in meter and counter words, and in action data whose action has every side effect
task automatic t_rmw_dbe();
  kmap_prog p = mtr_prog();
  bit [191:0] raw;
  bit [191:0] dummy;
  bit [127:0] m;
  bit [63:0] packets;
  bit [63:0] bytes;
  bit [63:0] packets0;
  bit [31:0] v;
  bit [31:0] v0;
  int st;
  int dbe0;
  int dbe;
  int log;
  kmap_frame f;
  bit ok;
  start();
  ft_key_lanes(p, 0);
  p.em_ctrl[0] = 6;
  p.seq_ctrl[0] = 1 << SEQC_XEN;
  p.gw_mode[0] = 1 << 2;
  p.instr[0][6][0+:24] = op(cont_w(5), OPC_SET, 0, KIND_AD, 0);
  p.act_ctl[0][6] = ctl_of(0, 1) | ctl_sfu(0, SRC_IMM, 0) | ctl_mtr(SRC_IMM) | ctl_cnt(SRC_IMM);
  p.sfu_program(0, 0, 0, sfu_pctl_of(
                0, SBK_CONT, cont_w(1), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NEW, cont_w(2)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 0);
  p.def_instr[0] = ft_set_const(cont_w(5), 32'hDEF5_DEF5);
  drv.install_program(p);
  drv.wr(REG_IRQ_ENABLE, 1 << IRQ_DBE, RESP_OKAY);

  // meter word 2 and counter word 3 corrupted, then hit
  m = '0;
  m[MTRW_PROF_LO+:MTRW_PROF_W] = 1;
  drv.meter_write(0, 2, m);
  drv.rmw_raw(TGT_METER, 0, 2, 0, '0, raw);
  raw[1] ^= 1'b1;
  raw[99] ^= 1'b1;
  drv.rmw_raw(TGT_METER, 0, 2, 1, raw, dummy);
  drv.count_write(0, 3, 100, 10000);
  drv.rmw_raw(TGT_COUNT, 0, 3, 0, '0, raw);
  raw[64] ^= 1'b1;
  raw[190] ^= 1'b1;
  drv.rmw_raw(TGT_COUNT, 0, 3, 1, raw, dummy);
  for (int k = 0; k < 2; k++) begin
    f = frame_with_w0(32'h7777_0000 | k);
    ft_set(f, cont_b(0), k ? 3 : 2);
    send_tracked(f);
    drain();
    drv.rd(REG_ERR_LOG, st, 1);
    drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  end
  drv.meter_read(0, 2, m, st);
  check(!st[ST_CMD_DBE], "meter word still uncorrectable after a header wrote it back");
  drv.count_read(0, 3, 0, packets, bytes, st);
  check(!st[ST_CMD_DBE] && packets == 1 && bytes == f.frame_len(), $sformatf(
        "counter rebuilt from zero holds %0d packets and %0d bytes", packets, bytes));
  drv.rd(REG_IRQ_STATUS, st, 1);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);

  // action data error: the default action runs and every side effect writes its word back unchanged
  f = frame_with_w0(32'h0A0A_0A0A);
  drv.mem_write(0, FT_XAD, 9, {55'h0, 96'h0, 32'hADAD_ADAD});
  drv.insert(0, ft_xkey(p, 0, f), 6, 0, ok);
  check(ok, "no room for the action data entry");
  begin
    int way;
    int unit;
    int index;
    bit [182:0] word;
    void'(drv.find(0, ft_xkey(p, 0, f), way, unit, index));
    word = entry_word_imm(ft_xkey(p, 0, f), p.key_bytes(0), imm_of(9, 33, 4, 5), 6);
    drv.mem_write(0, unit, index, word);
  end
  drv.reg_write(0, 0, 33, 32'h1234);
  drv.count_write(0, 5, 7, 700);
  send_tracked(f);
  drain();
  drv.reg_read(0, 0, 33, v0, st);
  drv.count_read(0, 5, 0, packets0, bytes, st);
  drv.mem_read(0, FT_XAD, 9, 1, raw, st);
  raw[10] ^= 1'b1;
  raw[140] ^= 1'b1;
  drv.mem_write_raw(0, FT_XAD, 9, raw);
  for (int i = 0; i < 4; i++) send_tracked(f);
  drain();
  drv.reg_read(0, 0, 33, v, st);
  check(v == v0, $sformatf("cancelled stateful operation changed cell 33 from %08h to %08h", v0, v
        ));
  drv.count_read(0, 5, 0, packets, bytes, st);
  check(packets == packets0, $sformatf(
        "cancelled counter update changed counter 5 from %0d to %0d", packets0, packets));
  drv.rd(REG_ERR_DBE, st, 1);
  drv.rd(REG_ERR_LOG, st, 1);

  // action data, register and counter words uncorrectable for one hit, from a cleared log
  drv.reg_raw(0, 0, 33, 0, '0, raw);
  raw[4] ^= 1'b1;
  raw[120] ^= 1'b1;
  drv.reg_raw(0, 0, 33, 1, raw, dummy);
  drv.rmw_raw(TGT_COUNT, 0, 5, 0, '0, raw);
  raw[30] ^= 1'b1;
  raw[170] ^= 1'b1;
  drv.rmw_raw(TGT_COUNT, 0, 5, 1, raw, dummy);
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.rd(REG_ERR_DBE, dbe0, 1);
  send_tracked(f);
  drain();
  drv.rd(REG_ERR_DBE, dbe, 1);
  check(dbe == dbe0 + 3, $sformatf(
        "ERR_DBE rose by %0d for one header with three bad lookups", dbe - dbe0));
  drv.rd(REG_ERR_LOG, log, 1);
  check(log == (1 | (1 << LOG_OVERFLOW) | (FT_XAD << LOG_MEM_LO) | (9 << LOG_ADDR_LO)), $sformatf(
        "ERR_LOG %08h after three bad lookups of one header", log));
  ft_quiet_checks();
endtask

// random programs mixing actions with and without side effects, traffic and the output held at random
function automatic kmap_prog sidefx_prog();
  kmap_prog p = ft_prog();
  for (int s = 0; s < 2; s++) begin
    ft_key_lanes(p, s);
    p.em_ctrl[s] = 4;
    p.seq_ctrl[s] = (1 << SEQC_XEN) | (1 << SEQC_TEN) | ($urandom_range(1) << SEQC_TFIRST);
    p.gw_mode[s] = GWM_C0 | (3 << 2) | ($urandom_range(3) << 4);
    p.gw_sel[s][0] = cont_b(1) | (GW_LT << 8);
    p.gw_mask[s][0] = 32'hFF;
    p.gw_const[s][0] = $urandom_range(255);
    p.roles[s] = FT_ROLES;
    p.hash_sel[s][0] = $urandom_range(3);
    p.hash_sel[s][1] = $urandom_range(3);
    p.seed[s][0] = $urandom();
    p.seed[s][1] = $urandom();
    p.seq_idx[s] = {
      1'b0, 7'(cont_h(3)), 1'b0, 7'(cont_b(4)), 1'b0, 7'(cont_h(5)), 1'b0, 7'(cont_w(6))
    };
    p.mtr_ctl[s] = (cont_b(8) << MTRC_DST_LO) | (cont_b(9) << MTRC_PRE_LO);
    for (int q = 0; q < 8; q++) begin
      p.meter_profile(s, q, $urandom_range(4095), $urandom_range(4095), $urandom_range(31),
                      $urandom_range(5000), $urandom_range(9000), $urandom_range(1), $urandom_range(
                      1));
    end
    for (int a = 0; a < 2; a++) begin
      for (int q = 0; q < 4; q++) begin
        p.sfu_program(s, a, q, sfu_pctl_of(
                      $urandom_range(
                          1
                      ),
                      $urandom_range(
                          3
                      ),
                      cont_w(
                          $urandom_range(7)
                      ),
                      $urandom_range(
                          3
                      ),
                      $urandom_range(
                          7
                      ),
                      $urandom_range(
                          1
                      ),
                      $urandom_range(
                          1
                      ),
                      $urandom_range(
                          7
                      ),
                      $urandom_range(
                          1
                      ),
                      $urandom_range(
                          1
                      ),
                      $urandom_range(
                          3
                      ),
                      ($urandom_range(
                          4
                      ) == 0) ? 100 : cont_w(
                          8 + $urandom_range(7))
                      ), $urandom(), $urandom());
      end
    end
    for (int i = 0; i < N_INSTR; i++) begin
      p.instr[s][i][0+:24] = op(cont_w(10 + i % 6), OPC_ADD, 10 + i % 6, KIND_IMM, i);
      p.instr[s][i][24+:24] = op(cont_h(10), OPC_SET, 0, KIND_AD, 2);
      p.act_ctl[s][i] = sidefx_ctl((i % 4) == 0);
    end
    p.def_ctl[s] = sidefx_ctl(0);
    p.def_ad[s]  = {$urandom(), $urandom(), $urandom(), $urandom()};
  end
  return p;
endfunction

function automatic bit [31:0] sidefx_ctl(bit plain);
  bit [31:0] c = ctl_of(0, $urandom_range(1));
  if (plain) return c;
  if ($urandom_range(1)) c |= ctl_sfu(0, $urandom_range(3), $urandom_range(3));
  if ($urandom_range(1)) c |= ctl_sfu(1, $urandom_range(3), $urandom_range(3));
  if ($urandom_range(1)) c |= ctl_mtr($urandom_range(3));
  if ($urandom_range(1)) c |= ctl_cnt($urandom_range(3));
  return c;
endfunction

task automatic t_sidefx_random();
  kmap_prog p;
  kmap_frame keyed[40];
  bit [767:0] r;
  int st;
  bit ok;
  start();
  for (int round = 0; round < 2; round++) begin
    p = sidefx_prog();
    drv.install_program(p);
    for (int k = 0; k < 40; k++) begin
      keyed[k] = ft_frame();
      if (k < 24)
        drv.insert(k % 2, ft_xkey(p, k % 2, keyed[k]), $urandom_range(31), $urandom_range(1023),
                   ok);
      else
        drv.tern_write(k % 2, k, tern_data(
                       {
                         48'h0, ft_tkey(p, k % 2, keyed[k])
                       },
                       {
                         48'h0, 32'hFFFF_0000
                       },
                       '0,
                       '0,
                       1,
                       $urandom_range(
                           31
                       ),
                       {
                         $urandom(), 16'($urandom())
                       }
                       ));
    end
    for (int k = 0; k < 16; k++) begin
      drv.mem_write(0, FT_XAD, $urandom_range(511), {
                    55'h0, $urandom(), $urandom(), $urandom(), $urandom()});
      drv.mem_write(1, FT_TAD, $urandom_range(511), {
                    55'h0, $urandom(), $urandom(), $urandom(), $urandom()});
    end
    src.idle_pct   = 30;
    sink.ready_pct = 70;
    fork
      for (int i = 0; i < 900; i++) begin
        kmap_frame f = ft_frame($urandom_range(1500, 120));
        if ($urandom_range(2) != 0) begin
          int k = $urandom_range(39);
          for (int b = 0; b < 6; b++) f.data[b] = keyed[k].data[b];
          for (int b = 64; b < 66; b++) f.data[b] = keyed[k].data[b];
        end
        send_tracked(f);
      end
      for (int i = 0; i < 30; i++) begin
        int s = $urandom_range(1);
        case ($urandom_range(
            4
        ))
          0:
          drv.ocmd(TGT_REG, $urandom_range(1), 0, s, $urandom_range(1), $urandom_range(2047), {
                   $urandom()}, r, st);
          1: drv.ocmd(TGT_METER, OP_READ, 0, s, 0, $urandom_range(511), '0, r, st);
          2: drv.ocmd(TGT_COUNT, OP_READ, $urandom_range(1), s, 0, $urandom_range(511), '0, r, st);
          3:
          drv.ocmd(TGT_COUNT, OP_WRITE, 0, s, 0, $urandom_range(511), {$urandom(), $urandom()}, r,
                   st);
          default: drv.tern_read(s, $urandom_range(127), r);
        endcase
        wait_cycles($urandom_range(60));
      end
    join
    src.idle_pct   = 0;
    sink.ready_pct = 100;
    drain();
  end
  ft_quiet_checks();
endtask

localparam int PARSER_READ = TGT_PARSER | (OP_READ << CMD_OP_LO);
localparam int RST_CMD_LEAD = 3;

// a command write whose address handshake falls in cycle target, its response checked when it comes
task automatic timed_cmd(input int unsigned target, input bit sweep_done, input int want);
  int model;
  while (axil_if.cycle + 1 < target) @(negedge clk);
  km_set_sweep_done(sweep_done);
  model = km_axil_write(REG_CMD, PARSER_READ);
  bus.at_negedge();
  bus.write_post(REG_CMD, PARSER_READ, model, want);
  check(bus.last_aw_cycle == target, $sformatf(
        "command write meant for cycle %0d taken in cycle %0d", target, bus.last_aw_cycle));
endtask

// acceptance cycle of the first header after a reset, n0 headers having been counted before it
task automatic wait_first_header(input int n0, output int unsigned acc);
  while (sb.n_in == n0) @(negedge clk);
  acc = 0;
  foreach (sb.pend[j]) if (sb.pend[j].index == n0) acc = sb.pend[j].acc;
endtask

// a header and a control access in the first cycle after each reset ends and after each sweep ends
task automatic t_reset_first();
  int unsigned released;
  int unsigned first_ar;
  int unsigned first_aw;
  int unsigned first_w;
  bit got_r;
  bit got_b;
  int unsigned sweep_len = 0;
  int unsigned first_hdr;
  int n0;
  int resp;
  int v;
  kmap_frame f;
  start();
  drv.install_program(ft_prog());
  for (int r = 0; r < 3; r++) begin
    for (int i = 0; i < 200; i++) send(ft_frame());
    wait_cycles($urandom_range(300, 60));

    // reset in mid-traffic, released at a falling edge
    #($urandom_range(9, 1));
    rst_n = 1'b0;
    src.flush();
    sb.flush();
    km_reset();
    km_set_sweep_done(0);
    drv.reset_state();
    n0 = sb.n_in;
    wait_cycles(3);

    // a read, a write and two headers wait on the ports while the reset ends
    axil_if.arvalid = 1'b1;
    axil_if.araddr = REG_ID;
    axil_if.awvalid = 1'b1;
    axil_if.awaddr = REG_STAGING;
    axil_if.wvalid = 1'b1;
    axil_if.wdata = 32'h5EED_0000 | r;
    f = ft_frame();
    send(f);
    send(ft_frame());
    @(negedge clk);
    rst_n = 1'b1;
    released = axil_if.cycle;
    first_ar = 0;
    first_aw = 0;
    first_w = 0;
    while (first_ar == 0 || first_aw == 0 || first_w == 0) begin
      @(negedge clk);
      if (axil_if.ar_fire_q && first_ar == 0) begin
        first_ar = axil_if.cycle;
        axil_if.arvalid = 1'b0;
      end
      if (axil_if.aw_fire_q && first_aw == 0) begin
        first_aw = axil_if.cycle;
        axil_if.awvalid = 1'b0;
      end
      if (axil_if.w_fire_q && first_w == 0) begin
        first_w = axil_if.cycle;
        axil_if.wvalid = 1'b0;
      end
    end
    check(first_ar == released + 3, $sformatf(
          "read taken %0d cycles after the release, the first cycle after reset is 3",
          first_ar - released
          ));
    check(first_aw >= released + 3 && first_w >= released + 3, $sformatf(
          "write address taken %0d and data %0d cycles after the release, the first cycle after reset is 3",
          first_aw - released,
          first_w - released
          ));
    void'(km_axil_write(REG_STAGING, 32'h5EED_0000 | r));
    got_r = 0;
    got_b = 0;
    while (!got_r || !got_b) begin
      @(negedge clk);
      if (axil_if.r_fire_q && !got_r) begin
        got_r = 1;
        check(axil_if.rdata_q == KMAP_ID && axil_if.rresp_q == RESP_OKAY, $sformatf(
              "first read after reset returned %08h", axil_if.rdata_q));
      end
      if (axil_if.b_fire_q && !got_b) begin
        got_b = 1;
        check(axil_if.bresp_q == RESP_OKAY, $sformatf(
              "first write after reset answered %0d", axil_if.bresp_q));
      end
    end
    bus.at_negedge();
    drv.rd(REG_STAGING, v);
    check(v == (32'h5EED_0000 | r), $sformatf(
          "STAGING0 holds %08h after the first write after reset", v));

    // The command path opens in the cycle in which the sweep ends, and the input
    // three cycles later. The first reset measures the sweep from the first header
    // taken and checks every probe against it. The second puts a command in the
    // cycle before the sweep ends, which must be refused, and the third one in
    // that cycle, which must be taken.
    if (sweep_len == 0) begin
      int unsigned probe_aw[$];
      int probe_resp[$];
      do begin
        int model;
        bus.write_bus(REG_CMD, PARSER_READ, resp);
        probe_aw.push_back(bus.last_aw_cycle);
        probe_resp.push_back(resp);
        km_set_sweep_done(resp == RESP_OKAY);
        model = km_axil_write(REG_CMD, PARSER_READ);
        check(model == resp, $sformatf("command answered %0d, model %0d", resp, model));
      end while (resp != RESP_OKAY);
      wait_first_header(n0, first_hdr);
      sweep_len = first_hdr - released;
      foreach (probe_aw[i]) begin
        check(
            probe_resp[i] == ((probe_aw[i] + RST_CMD_LEAD >= first_hdr) ? RESP_OKAY : RESP_SLVERR),
            $sformatf(
            "command in cycle %0d answered %0d, the first header was taken in cycle %0d",
            probe_aw[i],
            probe_resp[i],
            first_hdr
            ));
      end
      km_set_sweep_done(1);
      sb.sweep_seen();
    end else begin
      if (r == 1) timed_cmd(released + sweep_len - RST_CMD_LEAD - 1, 0, RESP_SLVERR);
      else timed_cmd(released + sweep_len - RST_CMD_LEAD, 1, RESP_OKAY);
      bus.drain_posted();
      km_set_sweep_done(1);
      sb.sweep_seen();
      wait_first_header(n0, first_hdr);
      check(first_hdr == released + sweep_len, $sformatf(
            "first header taken %0d cycles after the release, %0d before",
            first_hdr - released,
            sweep_len
            ));
    end
    wait_cycles(4);
    check(sb.n_in == n0 + 2 && sb.last_acc == first_hdr + 2, $sformatf(
          "%0d headers taken, the second in cycle %0d", sb.n_in - n0, sb.last_acc));
    $display("reset_first: reset %0d, read %0d cycles and header %0d cycles after the release", r,
             first_ar - released, first_hdr - released);
    drv.wait_cmd(v);
    drv.wr(REG_STATUS, 32'h3F0, RESP_OKAY);
    drain();
    drv.install_program(ft_prog());
  end
  for (int i = 0; i < 100; i++) send(ft_frame());
endtask

// next-table jumps past active stages, and program drops without a reason container
function automatic kmap_frame jump_frame(int kind, bit [7:0] flags);
  kmap_frame f = ft_frame();
  ft_set(f, cont_b(0), kind);
  ft_set(f, cont_b(1), flags);
  return f;
endfunction

function automatic kmap_prog jump_prog();
  kmap_prog p = ft_prog();
  p.dsc[3] = 32'h80 | 1;

  // stage 0, exact on B0 below 5, else skip to stage 2
  p.seq_ctrl[0] = 1 << SEQC_XEN;
  p.gw_mode[0] = GWM_C0 | (1 << 2) | (1 << 6) | (2 << 8);
  p.gw_sel[0][0] = cont_b(0) | (GW_LT << 8);
  p.gw_mask[0][0] = 32'hFF;
  p.gw_const[0][0] = 5;
  p.xlane[0][0] = phv_byte(cont_b(0), 0);
  p.em_ctrl[0] = 1;
  p.roles[0] = 32'h21;
  for (int i = 0; i < 4; i++) p.instr[0][i] = ft_set_const(cont_w(1), 32'h5E00_0000 | i);
  p.instr[0][3][24+:24] = op(cont_b(1), OPC_SET, 0, KIND_IMM, 1);
  p.act_ctl[0][0] = ctl_of(0);
  p.act_ctl[0][1] = ctl_of(1);
  p.act_ctl[0][2] = ctl_of(2);
  p.act_ctl[0][3] = ctl_of(2);
  p.def_instr[0] = ft_set_const(cont_w(1), 32'h5E00_00FF);
  p.def_ctl[0] = ctl_of(15);

  // stage 1, default action only: marks W2 and ORs B3 into the flags
  p.seq_ctrl[1] = 0;
  p.def_instr[1] = ft_set_const(cont_w(2), 32'h5F00_0001);
  p.def_instr[1][24+:24] = op(cont_b(1), OPC_OR, 1, KIND_CONT, 3);
  return p;
endfunction

task automatic t_seq_jump();
  kmap_prog p = jump_prog();
  kmap_frame f;
  int program_drops = 0;
  start();
  sb.keep_records = 1;
  drv.install_program(p);
  for (int k = 0; k < 4; k++) add_entry(0, ft_xkey(p, 0, jump_frame(k, 0)), k, 0);

  // kinds 0 to 3 hit, 4 misses, 5 fails the gateway
  for (int i = 0; i < 120; i++) send_tracked(jump_frame(i % 6, 0));
  drain();

  // the parser starts headers at stage 1, then past the last stage
  for (int first = 1; first <= 2; first++) begin
    p = p.clone();
    p.prs_start[19:16] = first;
    drv.install_program(p);
    for (int i = 0; i < 60; i++) send_tracked(jump_frame($urandom_range(5), $urandom_range(3)));
    drain();
  end

  foreach (sb.outs[i])
    if (sb.outs[i].desc[DSC_DROP] && sb.outs[i].desc[DSC_REASON_LO+:8] == RSN_PROGRAM)
      program_drops++;
  check(program_drops > 0, "no header left with the program drop reason");
  ft_quiet_checks();
endtask

task automatic feature_test(input string name, output bit found);
  found = 1;
  case (name)
    "tern_torn": t_tern_torn();
    "tern_modes": t_tern_modes();
    "tern_prio": t_tern_prio();
    "xkey128": t_xkey128();
    "sfu_same_cell": t_sfu_same_cell();
    "sfu_neighbour": t_sfu_neighbour();
    "sfu_dbe": t_sfu_dbe();
    "sfu_starve": t_sfu_starve();
    "mtr_wrap": t_mtr_wrap();
    "mtr_b2b": t_mtr_b2b();
    "cnt_clear": t_cnt_clear();
    "rmw_dbe": t_rmw_dbe();
    "sidefx_random": t_sidefx_random();
    "reset_first": t_reset_first();
    "seq_jump": t_seq_jump();
    "axil_both": t_axil_both();
    "axil_owed": t_axil_owed();
    default: rmw_test(name, found);
  endcase
endtask
