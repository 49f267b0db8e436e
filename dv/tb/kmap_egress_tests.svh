// Egress pass tests. Both inputs feed the one scoreboard in acceptance order,
// and the grant checker of the scoreboard runs in every one of them.

localparam int EG_H_ETH = 0;
localparam int EG_H_BODY = 1;
localparam int EG_BODY_LEN = 40;
localparam int EG_ST_ETH = 1;
localparam int EG_ST_BODY = 2;
localparam int EG_I_MARK = 0;
localparam int EG_I_PORT = 1;
localparam int EG_I_DROP = 2;
localparam bit [7:0] EG_DROP_EPORT = 8'd7;

// Shared parse graph and field map. The metadata containers hold every egress
// field, so the egress program can move them into the header and descriptor:
// B0 egress port, B1 queue, H1 queue depth, W13 queue delay, W14 bridged
// metadata, B2 ingress epoch, B3 pass, B4 ingress port.
//
// Stage 0 runs in both passes. Ingress matches the ingress port and marks
// ports 3 and 5 for the egress pass, egress moves its metadata into the header
// and descriptor. Both count per port in stage 0, so every header uses the
// counter unit. Stage 1 is bypassed for ingress and matches the egress port
// for egress, with a drop for port 7.
function automatic kmap_prog eg_prog();
  kmap_prog p = new();
  bit [7:0] lz[16];

  p.prs_start = EG_ST_ETH | (12 << 8);
  p.e_prs_start = EG_ST_ETH | (12 << 8);
  p.hlen[EG_H_ETH] = 14;
  p.hlen[EG_H_BODY] = EG_BODY_LEN;
  p.parser_entry(0, EG_ST_ETH, 32'h0800_0000, 32'hFFFF_0000, parser_result(
                 EG_ST_BODY, EG_H_ETH, 1, 0, 0));
  p.parser_entry(1, EG_ST_ETH, 32'h0, 32'h0, parser_result(0, EG_H_ETH, 1, 1, 0));
  p.parser_entry(2, EG_ST_BODY, 32'h0, 32'h0, parser_result(0, EG_H_BODY, 1, 1, 0));

  // field map
  p.fmap[cont_w(0)] = fmap_entry(EG_H_ETH, 0);
  p.fmap[cont_w(1)] = fmap_entry(EG_H_ETH, 4);
  p.fmap[cont_w(2)] = fmap_entry(EG_H_ETH, 8);
  p.fmap[cont_h(0)] = fmap_entry(EG_H_ETH, 12);
  for (int k = 0; k < EG_BODY_LEN / 4; k++) p.fmap[cont_w(3+k)] = fmap_entry(EG_H_BODY, 4 * k);
  p.fmap[cont_b(0)] = fmap_entry(0, MDB_EPORT, 1);
  p.fmap[cont_b(1)] = fmap_entry(0, MDB_QUEUE, 1);
  p.fmap[cont_h(1)] = fmap_entry(0, MDB_QDEPTH, 1);
  p.fmap[cont_w(13)] = fmap_entry(0, MDB_QDELAY, 1);
  p.fmap[cont_w(14)] = fmap_entry(0, MDB_BRIDGE, 1);
  p.fmap[cont_b(2)] = fmap_entry(0, MDB_IEPOCH, 1);
  p.fmap[cont_b(3)] = fmap_entry(0, MDB_PASS, 1);
  p.fmap[cont_b(4)] = fmap_entry(0, MDB_PORT, 1);

  // deparser
  p.dep_order[0] = 8'h80 | EG_H_ETH;
  p.dep_order[1] = 8'h80 | EG_H_BODY;
  p.dsc[DSC_SEL_PORT] = 32'h80 | 2;
  p.dsc[DSC_SEL_FLAGS] = 32'h80 | 5;
  p.dsc[DSC_SEL_BRIDGE] = 32'h80 | 15;
  p.e_dsc[DSC_SEL_PORT] = 32'h80 | 2;
  p.e_dsc[DSC_SEL_QUEUE] = 32'h80 | 6;
  p.e_dsc[DSC_SEL_FLAGS] = 32'h80 | 5;
  p.e_dsc[DSC_SEL_REASON] = 32'h80 | 7;
  p.e_dsc[DSC_SEL_BRIDGE] = 32'h80 | 15;

  foreach (lz[j]) lz[j] = LANE_ZERO;
  for (int s = 0; s < 2; s++) begin
    p.xlane[s] = lz;
    p.em_ctrl[s] = 1;
    p.roles[s] = 32'h1;
    p.hash_sel[s][0] = 0;
    p.seed[s][0] = 32'h0E60_0000 | s;
    p.hash_sel[s][1] = 1;
    p.seed[s][1] = 32'h0E61_0000 | s;
  end

  // stage 0, ingress
  p.roles[0] = 32'h1 | (ROLE_COUNT << 4);
  p.xlane[0][0] = phv_byte(cont_b(4), 0);
  p.seq_ctrl[0] = 1 << SEQC_XEN;
  p.gw_mode[0] = 1 << 2;
  p.def_instr[0][0+:24] = op(cont_h(2), OPC_SET, 0, KIND_CONST, 0);
  p.def_instr[0][24+:24] = op(cont_b(5), OPC_AND, 4, KIND_IMM, 4);
  p.def_instr[0][48+:24] = op(cont_w(15), OPC_COPY, 3, KIND_IMM, 0);
  p.def_instr[0][INS_CONST0_LO+:32] = 32'h0001;
  p.def_ctl[0] = ctl_cnt(SRC_CONT);
  p.seq_idx[0] = cont_b(4) << IDXC_CNT_LO;
  p.instr[0][EG_I_MARK][0+:24] = op(cont_h(2), OPC_SET, 0, KIND_CONST, 0);
  p.instr[0][EG_I_MARK][24+:24] = op(cont_b(5), OPC_SET, 0, KIND_IMM, 4);
  p.instr[0][EG_I_MARK][48+:24] = op(cont_w(15), OPC_XOR, 3, KIND_CONST, 1);
  p.instr[0][EG_I_MARK][INS_CONST0_LO+:32] = 32'h0100;
  p.instr[0][EG_I_MARK][INS_CONST1_LO+:32] = 32'hB00B_0000;
  p.act_ctl[0][EG_I_MARK] = ctl_cnt(SRC_CONT);

  // stage 0, egress
  p.e_seq_ctrl[0] = 0;
  p.e_def_instr[0][0+:24] = op(cont_h(2), OPC_COPY, 1, KIND_IMM, 0);
  p.e_def_instr[0][24+:24] = op(cont_b(6), OPC_COPY, 1, KIND_IMM, 0);
  p.e_def_instr[0][48+:24] = op(cont_b(5), OPC_SET, 0, KIND_IMM, 2);
  p.e_def_instr[0][72+:24] = op(cont_w(15), OPC_XOR, 14, KIND_CONT, 13);
  p.e_def_instr[0][96+:24] = op(cont_w(0), OPC_COPY, 14, KIND_IMM, 0);
  p.e_def_instr[0][120+:24] = op(cont_w(1), OPC_COPY, 13, KIND_IMM, 0);
  p.e_def_instr[0][144+:24] = op(cont_b(7), OPC_ADD, 2, KIND_CONT, 3);
  p.e_def_ctl[0] = ctl_cnt(SRC_CONT);
  p.e_seq_idx[0] = cont_b(0) << IDXC_CNT_LO;

  // stage 1, egress only
  p.xlane[1][0] = phv_byte(cont_b(0), 0);
  p.e_seq_ctrl[1] = 1 << SEQC_XEN;
  p.e_gw_mode[1] = 1 << 2;
  p.e_def_instr[1][0+:24] = op(cont_b(7), OPC_OR, 7, KIND_IMM, 16);
  p.instr[1][EG_I_PORT][0+:24] = op(cont_h(2), OPC_OR, 2, KIND_CONST, 0);
  p.instr[1][EG_I_PORT][INS_CONST0_LO+:32] = 32'h8000;
  p.instr[1][EG_I_DROP][0+:24] = op(cont_b(5), OPC_SET, 0, KIND_IMM, 1);
  return p;
endfunction

function automatic bit [127:0] eg_key(kmap_prog p, int s, int c, bit [7:0] v);
  bit [7:0] phv[PHV_BYTES];
  phv_clear(phv);
  set_cont(phv, c, v);
  return key_of(p.xlane[s], phv);
endfunction

task automatic eg_install(kmap_prog p);
  drv.install_program(p);
  add_entry(0, eg_key(p, 0, cont_b(4), 3), EG_I_MARK, 0);
  add_entry(0, eg_key(p, 0, cont_b(4), 5), EG_I_MARK, 0);
  if (STAGES < 2) return;
  add_entry(1, eg_key(p, 1, cont_b(0), 1), EG_I_PORT, 0);
  add_entry(1, eg_key(p, 1, cont_b(0), 2), EG_I_PORT, 0);
  add_entry(1, eg_key(p, 1, cont_b(0), EG_DROP_EPORT), EG_I_DROP, 0);
endtask

// a frame of len bytes, IPv4 ethertype on most, so most carry the body header
function automatic kmap_frame eg_frame(int len = -1);
  kmap_frame f = new();
  if (len < 0) len = $urandom_range(160, 60);
  repeat (len) f.data.push_back($urandom_range(255));
  if ($urandom_range(9) != 0) begin
    f.data[12] = 8'h08;
    f.data[13] = 8'h00;
  end
  f.port = $urandom_range(9);
  ts_now += $urandom_range(400, 100);
  f.ts = ts_now;
  f.eport = $urandom_range(7);
  f.queue = $urandom_range(255);
  f.qdepth = $urandom_range(16'hFFFF);
  f.qdelay = $urandom();
  f.iepoch = $urandom_range(1);
  f.bridge = $urandom();
  return f;
endfunction

task automatic eg_start();
  start();
  sb.arb_check = 1;
endtask

task automatic eg_wait_inputs_idle();
  while (src.q.size() != 0 || src.busy || esrc.q.size() != 0 || esrc.busy || !sb.inputs_idle())
    @(negedge clk);
endtask

task automatic eg_pace(int ingress_pace, int egress_pace);
  kmap_prog p = drv.shadow.clone();
  p.prs_pace   = ingress_pace;
  p.e_prs_pace = egress_pace;
  drv.install_program(p);
endtask

task automatic eg_weights(int ingress, int egress);
  eg_wait_inputs_idle();
  wait_cycles(4);
  drv.wr(REG_ARB, (ingress & 4'hF) | ((egress & 4'hF) << ARB_EGR_LO), RESP_OKAY);
endtask

// register access of both passes

task automatic eg_rd_both(int addr);
  int v;
  drv.rd(addr, v);
  drv.rd(addr | 16'h0800, v);
endtask

task automatic t_egr_regs();
  int v;
  int b = RGN_STAGE0 + RGN_STAGE_STRIDE * (STAGES - 1);
  eg_start();

  // global registers
  drv.rd(REG_VERSION, v);
  check(v == KMAP_VERSION, $sformatf("VERSION %08h", v));
  drv.rd(REG_PASS, v);
  drv.rd(REG_ARB, v);
  check(v == 32'h107, $sformatf("REG_ARB resets to %08h", v));
  drv.wr(REG_PASS, 32'hFFFF_FFFF, RESP_OKAY);
  drv.rd(REG_PASS, v);
  drv.wr(REG_PASS, 0, RESP_OKAY);
  drv.wr(REG_ARB, 32'hFFFF_FFFF, RESP_OKAY);
  drv.rd(REG_ARB, v);
  drv.wr(REG_ARB, 0, RESP_OKAY);
  drv.rd(REG_ARB, v);
  drv.wr(REG_ARB, 32'h0000_0F03, RESP_OKAY);
  drv.rd(REG_ARB, v);
  drv.wr(REG_ARB, 32'h107, RESP_OKAY);
  drv.rd(REG_PKT_EGR, v, 1);
  drv.wr(REG_PKT_EGR, 1, RESP_SLVERR);
  drv.wr(REG_VERSION, 1, RESP_SLVERR);

  // each per-pass register with its own value in each pass
  for (int pass = 0; pass < 2; pass++) begin
    bit [31:0] tag = pass ? 32'hE000_0000 : 32'h1000_0000;
    drv.set_pass(pass);
    drv.wr(RGN_PRS + PRS_START, tag | 32'h3_0C01, RESP_OKAY);
    drv.wr(RGN_PRS + PRS_PACE, pass ? 32'h4010 : 32'h2008, RESP_OKAY);
    for (int j = 0; j < N_DEP_DSC; j++)
    drv.wr(RGN_DEP + DEP_DSC_PORT + 4 * j, 32'h80 | (pass ? 16 + j : j), RESP_OKAY);
    for (int k = 0; k < 2; k++) begin
      int s = k ? STAGES - 1 : 0;
      int sb_base = RGN_STAGE0 + RGN_STAGE_STRIDE * s;
      for (int o = SEQ_CTRL; o <= SEQ_IDX; o += 4)
      drv.wr(sb_base + o, tag | (o << 4) | (pass << 2) | s, RESP_OKAY);
      for (int w = 0; w < 16; w++)
      drv.wr(sb_base + SEQ_DEF_INSTR + 4 * w, tag | (w << 8) | (pass << 4) | s, RESP_OKAY);
      for (int w = 0; w < 4; w++)
      drv.wr(sb_base + SEQ_DEF_AD + 4 * w, tag | (w << 12) | s, RESP_OKAY);
    end
  end

  // shared registers written in the egress pass read the same in both
  drv.set_pass(1);
  drv.wr(RGN_PRS + PRS_IPV4, 32'h0000_0006, RESP_OKAY);
  drv.wr(RGN_DEP + DEP_CTRL, 1, RESP_OKAY);
  drv.wr(b + KX_XLANE, 32'h0403_0201, RESP_OKAY);
  drv.wr(b + EM_ROLES, 32'h0000_0021, RESP_OKAY);

  // both views in both passes, before and after a commit
  for (int round = 0; round < 2; round++) begin
    for (int pass = 0; pass < 2; pass++) begin
      drv.set_pass(pass);
      eg_rd_both(RGN_PRS + PRS_START);
      eg_rd_both(RGN_PRS + PRS_PACE);
      eg_rd_both(RGN_PRS + PRS_IPV4);
      eg_rd_both(RGN_DEP + DEP_CTRL);
      for (int j = 0; j < N_DEP_DSC; j++) eg_rd_both(RGN_DEP + DEP_DSC_PORT + 4 * j);
      for (int s = 0; s < STAGES; s++) begin
        int sb_base = RGN_STAGE0 + RGN_STAGE_STRIDE * s;
        for (int o = SEQ_CTRL; o <= SEQ_IDX; o += 4) eg_rd_both(sb_base + o);
        for (int w = 0; w < 16; w++) eg_rd_both(sb_base + SEQ_DEF_INSTR + 4 * w);
        for (int w = 0; w < 4; w++) eg_rd_both(sb_base + SEQ_DEF_AD + 4 * w);
        eg_rd_both(sb_base + KX_XLANE);
        eg_rd_both(sb_base + EM_ROLES);
      end
    end
    if (round == 0) begin
      drv.set_pass(0);
      drv.commit();
    end
  end

  // an active view write is refused in either pass
  drv.set_pass(1);
  drv.wr(RGN_PRS + PRS_START + 16'h0800, 1, RESP_SLVERR);
  drv.set_pass(0);

  // the real program after a reset, then traffic of both passes and the counters
  start();
  eg_install(eg_prog());
  for (int i = 0; i < 60; i++) begin
    send(eg_frame());
    if (i % 2 == 0) send_egr(eg_frame());
  end
  drain();
  drv.rd(REG_PKT_IN, v, 1);
  drv.rd(REG_PKT_EGR, v, 1);
  check(v == 30, $sformatf("PKT_EGR %0d after 30 egress headers", v));
  drv.rd(REG_PKT_OUT, v, 1);
endtask

// E4: one header every two cycles from a single active input

task automatic eg_stream(bit egress, bit late, int n, bit one_beat, output int gaps);
  int first = sb.n_out;
  int unsigned prev = 0;
  kmap_axis_source s = egress ? esrc : src;
  gaps   = 0;
  s.late = late;
  for (int i = 0; i < n; i++) begin
    kmap_frame f = eg_frame(one_beat ? $urandom_range(64, 60) : $urandom_range(128, 60));
    if (egress) send_egr(f);
    else send(f);
  end
  drain();
  s.late = 0;
  for (int i = first; i < sb.outs.size(); i++) begin
    if (i > first && sb.outs[i].acc != prev + 2) gaps++;
    prev = sb.outs[i].acc;
  end
  check(sb.outs.size() - first == n, $sformatf("%0d of %0d headers left", sb.outs.size() - first, n
        ));
endtask

task automatic t_egr_throughput();
  int gaps;
  string name[2] = '{"ingress", "egress"};
  eg_start();
  eg_install(eg_prog());
  sb.keep_records = 1;
  for (int egress = 1; egress >= 0; egress--) begin
    eg_stream(egress, 0, 300, 0, gaps);
    $display("egr_throughput: %s eager source, one and two beats, %0d slots lost", name[egress],
             gaps);
    check(gaps == 0, $sformatf("%s eager source lost %0d slots", name[egress], gaps));
    eg_stream(egress, 1, 300, 1, gaps);
    $display("egr_throughput: %s late source, one beat, %0d slots lost", name[egress], gaps);
    check(gaps == 0, $sformatf("%s late source lost %0d slots", name[egress], gaps));
  end

  // back to egress after ingress took the last header
  eg_stream(1, 1, 100, 1, gaps);
  check(gaps == 0, $sformatf("egress late source after ingress lost %0d slots", gaps));
endtask

// E5: both inputs saturated

task automatic eg_check_shares(int wi, int we, int unsigned end_pc, string what);
  int w[2] = '{wi == 0 ? 1 : wi, we == 0 ? 1 : we};
  int runs[$];
  int run_input[$];
  int start = -1;
  int n_open = 0;
  int n_closed = 0;
  int n_bad = 0;
  int counts[2] = '{0, 0};
  for (int k = 0; k < sb.slot_open.size(); k++) begin
    if (sb.slot_pc[k] >= end_pc) break;
    if (start < 0) begin
      if (sb.slot_taken[k] >= 0) counts[sb.slot_taken[k]]++;
      if (counts[0] > 0 && counts[1] > 0) start = k + 1;
      continue;
    end
    if (!sb.slot_open[k]) begin
      n_closed++;
      if (!sb.slot_why[k]) begin
        n_bad++;
        kmap_log::error($sformatf(
                        "%s: slot in cycle %0d closed for no known reason", what, sb.slot_pc[k]));
      end
      continue;
    end
    n_open++;
    if (sb.slot_taken[k] != sb.slot_grant[k]) begin
      n_bad++;
      kmap_log::error($sformatf(
                      "%s: slot in cycle %0d granted to %0d, taken by %0d",
                      what,
                      sb.slot_pc[k],
                      sb.slot_grant[k],
                      sb.slot_taken[k]
                      ));
      continue;
    end
    if (runs.size() == 0 || run_input[$] != sb.slot_taken[k]) begin
      runs.push_back(1);
      run_input.push_back(sb.slot_taken[k]);
    end else runs[$]++;
  end
  for (int r = 1; r + 1 < runs.size(); r++)
    if (runs[r] != w[run_input[r]]) begin
      n_bad++;
      kmap_log::error($sformatf(
                      "%s: run %0d of %0d grants to input %0d, weight %0d",
                      what,
                      r,
                      runs[r],
                      run_input[r],
                      w[run_input[r]]
                      ));
    end
  $display("egr_saturate: %s, %0d open and %0d closed slots checked, %0d full runs, %0d faults",
           what, n_open, n_closed, runs.size() > 2 ? runs.size() - 2 : 0, n_bad);
  check(runs.size() >= 6, $sformatf("%s: only %0d runs of grants", what, runs.size()));
endtask

int unsigned eg_end_pc;

task automatic t_egr_saturate();
  int wi[4] = '{7, 1, 1, 0};
  int we[4] = '{1, 1, 15, 3};
  bit [63:0] packets;
  bit [63:0] bytes;
  int st;
  eg_start();
  eg_install(eg_prog());

  // a header with a window over 120 bytes on ingress or 112 on egress closes the next slot
  eg_pace(8 | (128 << 8), 16 | (128 << 8));
  for (int k = 0; k < 4; k++) begin
    int unsigned end_pc;
    int n_ingress = 60 * (wi[k] == 0 ? 1 : wi[k]);
    int n_egress = 60 * (we[k] == 0 ? 1 : we[k]);
    eg_weights(wi[k], we[k]);
    sb.slot_grant.delete();
    sb.slot_open.delete();
    sb.slot_taken.delete();
    sb.slot_pc.delete();
    sb.slot_why.delete();
    sb.keep_slots = 1;
    for (int i = 0; i < n_ingress; i++)
    send(eg_frame($urandom_range(5) == 0 ? 128 : $urandom_range(120, 60)));
    for (int i = 0; i < n_egress; i++)
    send_egr(eg_frame($urandom_range(5) == 0 ? 128 : $urandom_range(112, 60)));

    // the shares hold while both inputs have headers queued
    eg_end_pc = 0;
    fork
      begin
        while (src.q.size() != 0 && esrc.q.size() != 0) @(negedge clk);
        eg_end_pc = sb.pc;
      end
    join_none

    // counter reads find every slot in use, so each waits for a withheld slot
    for (int r = 0; r < 3; r++) begin
      wait_cycles($urandom_range(200, 50));
      if (src.q.size() > 20 && esrc.q.size() > 20)
        drv.count_read(0, $urandom_range(9), 0, packets, bytes, st);
    end
    while (eg_end_pc == 0) @(negedge clk);
    end_pc = eg_end_pc;
    drain();
    sb.keep_slots = 0;
    eg_check_shares(wi[k], we[k], end_pc, $sformatf("weights %0d and %0d", wi[k], we[k]));
  end
endtask

// ARB written while both inputs are saturated

task automatic eg_keep_queued();
  while (src.q.size() < 32) send(eg_frame($urandom_range(64, 60)));
  while (esrc.q.size() < 32) send_egr(eg_frame($urandom_range(64, 60)));
endtask

// grants in a row that one input has taken in the latest open slots
function automatic int eg_run_of(int source);
  int n = 0;
  for (int k = sb.slot_taken.size() - 1; k >= 0; k--) begin
    if (!sb.slot_open[k]) continue;
    if (sb.slot_taken[k] != source) break;
    n++;
  end
  return n;
endfunction

task automatic eg_arb_write_at(int source, int run, int arb);
  int prior;
  bit found = 0;
  for (int cycle = 0; cycle < 400 && !found; cycle++) begin
    @(negedge clk);
    eg_keep_queued();
    found = eg_run_of(source) == run;
  end
  check(found, $sformatf("no run of %0d grants to input %0d before ARB %04h", run, source, arb));
  void'(km_axil_read(REG_ARB, prior));
  sb.arb_prior = prior;
  drv.wr(REG_ARB, arb, RESP_OKAY);
endtask

task automatic t_egr_arb_write();
  eg_start();
  eg_install(eg_prog());
  eg_weights(9, 1);
  sb.slot_grant.delete();
  sb.slot_open.delete();
  sb.slot_taken.delete();
  sb.slot_pc.delete();
  sb.slot_why.delete();
  sb.keep_slots = 1;
  eg_keep_queued();

  // ingress weight lowered at each point of its run, then raised again
  for (int k = 1; k <= 8; k++) begin
    eg_arb_write_at(0, k, 32'h0102);
    eg_arb_write_at(0, 1 + k % 2, 32'h0109);
  end

  // egress weight lowered and raised within its own runs
  eg_arb_write_at(1, 1, 32'h0F01);
  for (int k = 1; k <= 13; k += 3) begin
    eg_arb_write_at(1, k, 32'h0301);
    eg_arb_write_at(1, 1 + (k / 3) % 3, 32'h0F01);
  end

  // zero weights, a write of the same value and both weights at once
  eg_arb_write_at(0, 1, 32'h0000);
  eg_arb_write_at(1, 1, 32'h0000);
  eg_arb_write_at(0, 1, 32'h0507);
  eg_arb_write_at(1, 3, 32'h0107);
  sb.keep_slots = 0;
  drain();

  $display("egr_arb_write: %0d decisions with two possible grants, %0d taken under the old weights",
           sb.n_arb_either, sb.n_arb_old);
  check(sb.n_arb_either > 0, "no decision inside a write of ARB could go either way");
endtask

// GAP, over-long headers and late beats on one input while the other streams

task automatic t_egr_gap();
  eg_start();
  eg_install(eg_prog());
  for (int faulty = 0; faulty < 2; faulty++) begin
    src.idle_pct  = faulty ? 0 : 10;
    esrc.idle_pct = faulty ? 10 : 0;
    for (int i = 0; i < 240; i++) begin
      kmap_frame f = eg_frame();
      int pick = $urandom_range(5);
      if (i % 2 == 0) begin
        kmap_frame g = eg_frame();
        if (pick == 0 && g.data.size() > 64) g.beat_gap = $urandom_range(3, 1);
        else if (pick == 1) begin
          repeat (200 - g.data.size()) g.data.push_back($urandom_range(255));
          g.win = $urandom_range(200, 129);
        end else if (pick == 2) g.idle = $urandom_range(3, 1);
        if (faulty) send_egr(g);
        else send(g);
      end
      if (faulty) send(f);
      else send_egr(f);
    end
    drain();
  end
  src.idle_pct  = 0;
  esrc.idle_pct = 0;
  check(sb.n_gap > 0, "no header was dropped for a gap");
endtask

// reset in mid-traffic on both inputs, and a first beat on each in the first cycle after it

task automatic t_egr_reset();
  int v;
  int unsigned first_in;
  eg_start();
  for (int r = 0; r < 3; r++) begin
    eg_install(eg_prog());
    for (int i = 0; i < 200; i++) begin
      send(eg_frame());
      send_egr(eg_frame());
    end
    wait_cycles($urandom_range(500, 120));

    #($urandom_range(9, 1));
    rst_n = 1'b0;
    src.flush();
    esrc.flush();
    sb.flush();
    km_reset();
    km_set_sweep_done(0);
    drv.reset_state();
    for (int c = 0; c < 4; c++) begin
      @(negedge clk);
      check(in_if.tready == 1'b0 && egr_if.tready == 1'b0, "an input is ready in reset");
      check(!in_if.fire_q && !egr_if.fire_q, "a transfer was accepted in reset");
    end

    send(eg_frame());
    send_egr(eg_frame());
    rst_n = 1'b1;
    bus.at_negedge();
    first_in = sb.n_in;
    do begin
      int unsigned asked = axil_if.cycle;
      drv.rd(REG_STATUS, v, 0);
      if (!v[ST_SWEEP_DONE])
        check(sb.n_in == first_in || sb.last_acc > asked, $sformatf(
              "header taken in cycle %0d during the sweep", sb.last_acc));
    end while (!v[ST_SWEEP_DONE]);
    km_set_sweep_done(1);
    sb.sweep_seen();
    wait_cycles(12);
    check(sb.n_in == first_in + 2, $sformatf(
          "%0d of the two waiting headers taken after the sweep", sb.n_in - first_in));
    drain();
    drv.sync_check();
  end
  eg_install(eg_prog());
  for (int i = 0; i < 100; i++) begin
    send(eg_frame());
    send_egr(eg_frame());
  end
endtask

// output hold under mixed traffic, then latency with the output ready

task automatic t_egr_hold();
  eg_start();
  eg_install(eg_prog());
  src.idle_pct   = 20;
  esrc.idle_pct  = 30;
  sink.ready_pct = 50;
  for (int i = 0; i < 400; i++) begin
    send(eg_frame());
    if (i % 2 == 0) send_egr(eg_frame());
  end
  wait_cycles(1500);
  for (int i = 0; i < 4; i++) begin
    sink.low_from = out_if.cycle + 20;
    sink.low_to   = out_if.cycle + 20 + $urandom_range(300, 40);
    wait_cycles(400);
  end
  drain();
  sink.ready_pct = 100;
  wait_cycles(250);
  for (int i = 0; i < 300; i++) begin
    send(eg_frame());
    send_egr(eg_frame());
  end
  drain();
  src.idle_pct  = 0;
  esrc.idle_pct = 0;
  check(sb.n_lat_exact >= 600, $sformatf("%0d headers with an exact latency", sb.n_lat_exact));
endtask

// Sparse and bursty traffic on both inputs. Every header draws its own idle
// gap, and quiet phases let the pipeline drain before single headers and
// pairs. The specification allows no delay of a second beat, so a late one is
// dropped as GAP unless every cycle of its delay was held.
localparam int SP_HEADERS = 4000;
localparam int SP_QUIET_EVERY = 150;
localparam int SP_SWEEP_GAPS = 24;
localparam int SP_READY = 0;
localparam int SP_STRETCH = 1;
localparam int SP_RANDOM = 2;

kmap_frame sp_sent[2][$];
bit sp_stop = 0;
int sp_mode = SP_READY;
bit sp_held[int unsigned];
int sp_n_low = 0;
int sp_n_read = 0;

function automatic int sp_gap();
  int pick = $urandom_range(99);
  if (pick < 35) return 0;
  if (pick < 65) return $urandom_range(3, 1);
  if (pick < 97) return $urandom_range(40, 4);
  return $urandom_range(400, 200);
endfunction

// One beat, two beats, or a window cut at 128 bytes of a longer frame. Late
// second beats are more frequent under backpressure, and most are one cycle
// late, so that some of them fall into held cycles.
function automatic kmap_frame sp_frame(int idle);
  int pick = $urandom_range(99);
  int len = $urandom_range(200, 129);
  int late_one_in = (sp_mode == SP_READY) ? 12 : 3;
  kmap_frame f;
  if (pick < 35) len = $urandom_range(64, 60);
  else if (pick < 80) len = $urandom_range(128, 65);
  f = eg_frame(len);
  if (f.window() > 64 && $urandom_range(late_one_in - 1) == 0)
    f.beat_gap = $urandom_range(1) ? 1 : $urandom_range(4, 2);
  f.idle = idle;
  return f;
endfunction

task automatic sp_send(bit egress, kmap_frame f);
  sp_sent[egress].push_back(f);
  if (egress) send_egr(f);
  else send(f);
endtask

task automatic sp_watch();
  while (!sp_stop) begin
    @(negedge clk);
    if (obs_if.hold_q) sp_held[in_if.cycle] = 1;
  end
endtask

// In stretch phases m_axis_tready is low for 1 to 30 cycles, one stretch in
// eight for 31 to 300, from a random cycle or from one in which a header moves.
// At least 8 ready cycles between stretches empty the output buffer.
task automatic sp_backpressure();
  int len;
  int pick;
  while (!sp_stop) begin
    pick = $urandom_range(2);
    case (pick)
      0: wait_cycles($urandom_range(120, 1));
      1: do @(negedge clk); while (!sp_stop && !in_if.fire_q && !egr_if.fire_q);
      default: do @(negedge clk); while (!sp_stop && !out_if.valid_q);
    endcase
    if (sp_stop) break;
    if (sp_mode != SP_STRETCH) continue;
    len = ($urandom_range(7) == 0) ? $urandom_range(300, 31) : $urandom_range(30, 1);
    sink.low_from = out_if.cycle + 1;
    sink.low_to = out_if.cycle + 1 + len;
    sp_n_low++;
    wait_cycles(len + $urandom_range(60, 8));
  end
endtask

task automatic sp_read_counter();
  bit [63:0] packets;
  bit [63:0] bytes;
  int st;
  drv.count_read(0, $urandom_range(9), 0, packets, bytes, st);
  sp_n_read++;
endtask

task automatic t_sparse();
  kmap_out outs[$];
  kmap_frame f;
  int n_sent = 0;
  int next_quiet = SP_QUIET_EVERY;
  int n_quiet = 0;
  int n_phase[3] = '{0, 0, 0};
  int n_burst = 0;
  int n_late = 0;
  int n_gap_out = 0;
  int n_rescued = 0;
  int n_long = 0;
  int n_one_beat = 0;
  bit expect_gap;
  bit is_gap;

  eg_start();
  eg_install(eg_prog());

  // a window over 120 bytes on ingress or 112 on egress closes the next slot
  eg_pace(8 | (128 << 8), 16 | (128 << 8));
  sb.keep_records = 1;

  // A header can wait in the output buffer through a whole stretch while the
  // pipeline moves, so its memory enables reach the checker up to some 400
  // pipeline cycles after its stage cycles.
  sb.lag = 700;
  fork
    sp_watch();
    sp_backpressure();
  join_none

  // two headers into a drained pipeline, the second after 0 to 24 idle
  // cycles, on the same input or on the other one
  for (int g = 0; g <= SP_SWEEP_GAPS; g++)
    for (int order = 0; order < 4; order++) begin
      drain();
      sp_send(order[0], sp_frame(0));
      sp_send(order[1], sp_frame(g));
    end

  while (n_sent < SP_HEADERS) begin
    bit egress = ($urandom_range(2) == 0);
    int pick = $urandom_range(2);

    // Drained pipeline, then one header, two on one input or one on each.
    // Each phase up to the next drain has the output ready, stretches of
    // tready low, or tready at random, and the headers of the ready phases
    // have their latency checked exactly.
    if (n_sent >= next_quiet) begin
      next_quiet += SP_QUIET_EVERY;
      drain();
      sp_mode = $urandom_range(SP_RANDOM);
      n_phase[sp_mode]++;
      sink.low_to = 0;
      sink.ready_pct = (sp_mode == SP_RANDOM) ? $urandom_range(60, 10) : 100;
      sp_read_counter();
      wait_cycles($urandom_range(400, 200));
      n_quiet++;
      case (pick)
        0: sp_send(egress, sp_frame(0));
        1: begin
          sp_send(egress, sp_frame(0));
          sp_send(egress, sp_frame(0));
          n_sent++;
        end
        default: begin
          sp_send(0, sp_frame(0));
          sp_send(1, sp_frame(0));
          n_sent++;
        end
      endcase
      n_sent++;
      continue;
    end

    // a burst of 8 to 32 back-to-back headers on one input or both
    if ($urandom_range(39) == 0) begin
      int n = $urandom_range(32, 8);
      for (int i = 0; i < n; i++) sp_send(pick == 2 ? i[0] : egress, sp_frame(0));
      n_sent += n;
      n_burst++;
    end else begin
      sp_send(egress, sp_frame(sp_gap()));
      n_sent++;
    end
    if ($urandom_range(24) == 0) sp_read_counter();
    while (src.q.size() > 3 || esrc.q.size() > 3) @(negedge clk);
  end
  drain();
  sp_stop = 1;
  sink.low_to = 0;
  sink.ready_pct = 100;

  // outputs of each pass against the frames of that input, in order
  for (int p = 0; p < 2; p++) begin
    fl_split(p, outs);
    check(outs.size() == sp_sent[p].size(), $sformatf(
          "%s: %0d headers sent, %0d left", p ? "egress" : "ingress", sp_sent[p].size(), outs.size()
          ));
    for (int i = 0; i < outs.size() && i < sp_sent[p].size(); i++) begin
      f = sp_sent[p][i];
      if (f.window() <= 64) n_one_beat++;
      if (f.window() == 128) n_long++;
      is_gap = outs[i].desc[DSC_DROP] && outs[i].desc[DSC_REASON_LO+:8] == RSN_GAP;
      expect_gap = 0;
      if (f.window() > 64 && f.beat_gap > 0) begin
        n_late++;
        for (int k = 1; k <= f.beat_gap; k++) if (!sp_held.exists(outs[i].acc + k)) expect_gap = 1;
        if (!expect_gap) n_rescued++;
      end
      if (is_gap) n_gap_out++;
      check(is_gap == expect_gap, $sformatf(
            "%s header %0d (beat gap %0d, accepted in cycle %0d) left with %032h, GAP %0sexpected",
            p ? "egress" : "ingress",
            i,
            f.beat_gap,
            outs[i].acc,
            outs[i].desc,
            expect_gap ? "" : "not "
            ));
    end
  end
  $display(
      "sparse: %0d ingress and %0d egress headers, %0d one-beat, %0d of 128 bytes, %0d late second beats (%0d inside held cycles), %0d bursts",
      sp_sent[0].size(), sp_sent[1].size(), n_one_beat, n_long, n_late, n_rescued, n_burst);
  $display(
      "sparse: %0d quiet phases (%0d ready, %0d with %0d tready stretches, %0d random), %0d held cycles, %0d counter reads",
      n_quiet, n_phase[SP_READY], n_phase[SP_STRETCH], sp_n_low, n_phase[SP_RANDOM],
      sp_held.size(), sp_n_read);
  check(sb.n_in == sp_sent[0].size() + sp_sent[1].size(), $sformatf(
        "%0d headers accepted, %0d sent", sb.n_in, sp_sent[0].size() + sp_sent[1].size()));
  check(sb.n_gap == n_gap_out, $sformatf(
        "%0d gaps seen at the input, %0d GAP drops at the output", sb.n_gap, n_gap_out));
  check(sb.n_in >= SP_HEADERS, $sformatf("only %0d headers", sb.n_in));
  check(n_rescued > 0 && n_late > n_rescued, $sformatf(
        "%0d late second beats, %0d of them inside held cycles", n_late, n_rescued));
  check(sb.n_lat_exact >= SP_HEADERS / 8, $sformatf(
        "%0d headers with an exact latency", sb.n_lat_exact));
endtask

task automatic egress_test(input string name, output bit found);
  found = 1;
  case (name)
    "egr_regs": t_egr_regs();
    "egr_throughput": t_egr_throughput();
    "egr_saturate": t_egr_saturate();
    "egr_arb_write": t_egr_arb_write();
    "egr_gap": t_egr_gap();
    "egr_reset": t_egr_reset();
    "egr_hold": t_egr_hold();
    "sparse": t_sparse();
    default: egress_flow_test(name, found);
  endcase
endtask

`include "kmap_egress_flow_tests.svh"
