// zonal egress program, mixed load, shared state and commit tests of the egress pass

// first beats accepted on each input, and their order while fl_logging is set
int fl_in_first = 0;
int fl_eg_first = 0;
bit fl_in_mid = 0;
bit fl_eg_mid = 0;
bit fl_log[$];
bit fl_logging = 0;
kmap_frame fl_sent[$];

task automatic fl_send(kmap_frame f);
  fl_sent.push_back(f);
  send_egr(f);
endtask

function automatic int fl_queued();
  return esrc.q.size() + (esrc.busy ? 1 : 0);
endfunction

task automatic fl_watch();
  forever begin
    @(negedge clk);
    if (!rst_n) begin
      fl_in_mid = 0;
      fl_eg_mid = 0;
      continue;
    end
    if (in_if.fire_q) begin
      if (!fl_in_mid) begin
        fl_in_first++;
        if (fl_logging) fl_log.push_back(0);
      end
      fl_in_mid = !in_if.last_q;
    end
    if (egr_if.fire_q) begin
      if (!fl_eg_mid) begin
        fl_eg_first++;
        if (fl_logging) fl_log.push_back(1);
      end
      fl_eg_mid = !egr_if.last_q;
    end
  end
endtask

function automatic bit [31:0] fl_sel(int index);
  return 32'h80 | index;
endfunction

// the frame the traffic manager returns: the edited header, then the payload from the parse end
function automatic kmap_frame fl_returned(kmap_out r, kmap_frame f);
  kmap_frame g = new();
  for (int k = 0; k < r.len; k++) g.data.push_back(r.bytes[k]);
  for (int k = r.desc[DSC_PEND_LO+:8]; k < f.data.size(); k++) g.data.push_back(f.data[k]);
  g.port = r.desc[DSC_INPORT_LO+:8];
  g.ts = f.ts + $urandom_range(200000, 500);
  g.iepoch = r.desc[DSC_EPOCH];
  g.bridge = r.desc[DSC_BRIDGE_LO+:32];
  g.eport = fl_lowest_port(r.desc[DSC_PORTMAP_LO+:16]);
  g.queue = {4'($urandom_range(15)), r.desc[DSC_QUEUE_LO+:4]};
  g.qdepth = $urandom_range(16'hFFFF);
  g.qdelay = $urandom_range(100000);
  return g;
endfunction

function automatic int fl_lowest_port(bit [15:0] portmap);
  for (int k = 0; k < 16; k++) if (portmap[k]) return k;
  return 0;
endfunction

// queue fields of an egress frame built here, the frame's port being its ingress port
function automatic void fl_egress_fields(kmap_frame f, bit iepoch, bit [31:0] bridge);
  f.eport  = $urandom_range(9);
  f.queue  = $urandom_range(255);
  f.qdepth = $urandom_range(16'hFFFF);
  f.qdelay = $urandom();
  f.iepoch = iepoch;
  f.bridge = bridge;
endfunction

// outputs of one pass, in their order
function automatic void fl_split(int pass, ref kmap_out outs[$]);
  outs.delete();
  foreach (sb.outs[i]) if (sb.outs[i].desc[DSC_PASS] == pass) outs.push_back(sb.outs[i]);
endfunction

// metadata of the egress pass in spare containers of the flat test header
function automatic void fl_ft_meta(kmap_prog p);
  p.fmap[cont_b(17)] = fmap_entry(0, MDB_EPORT, 1);
  p.fmap[cont_b(18)] = fmap_entry(0, MDB_QUEUE, 1);
  p.fmap[cont_h(17)] = fmap_entry(0, MDB_QDEPTH, 1);
  p.fmap[cont_w(17)] = fmap_entry(0, MDB_QDELAY, 1);
  p.fmap[cont_w(18)] = fmap_entry(0, MDB_BRIDGE, 1);
  p.fmap[cont_b(19)] = fmap_entry(0, MDB_IEPOCH, 1);
  p.fmap[cont_b(20)] = fmap_entry(0, MDB_PASS, 1);
endfunction

// Descriptor containers of the flat tests, the same in both passes: portmap
// H15, queue B14, flags B15, bridge W15. The egress pass parses as the
// ingress pass does and bypasses every stage until a test enables one.
localparam int FL_BRIDGE_W = 15;

function automatic kmap_prog fl_ft_prog();
  kmap_prog p = ft_prog();
  fl_ft_meta(p);
  p.dsc[DSC_SEL_PORT] = fl_sel(15);
  p.dsc[DSC_SEL_QUEUE] = fl_sel(14);
  p.dsc[DSC_SEL_FLAGS] = fl_sel(15);
  p.dsc[DSC_SEL_BRIDGE] = fl_sel(FL_BRIDGE_W);
  p.e_prs_start = p.prs_start;
  p.e_prs_pace = p.prs_pace;
  p.e_dsc = p.dsc;
  return p;
endfunction

function automatic kmap_frame fl_ft_frame();
  kmap_frame f = ft_frame();
  ft_set(f, cont_b(15), 0);
  return f;
endfunction

// Mixed load of the egress pass targets. Stage 0 of the ingress pass marks
// a header whose B0 has its low three bits clear, with W1 as the bridge, and
// stage 1 of the egress pass rewrites W2 by egress port and counts each port.
localparam int FL_MIX_HEADERS = 20000;
localparam int FL_MIX_JITTER = 8;
localparam int FL_MIX_SPREAD = 128;
localparam real FL_MIX_RATE = 41.7 / 48.0;

// every egress action clears the egr flag and shows the bridge in W3
function automatic bit [511:0] fl_mix_egress_instr();
  bit [511:0] w = '0;
  w[0+:24] = op(cont_b(15), OPC_AND, 15, KIND_CONST, 0);
  w[24+:24] = op(cont_w(3), OPC_COPY, 18, KIND_CONT, 0);
  w[INS_CONST0_LO+:32] = ~(32'h1 << DFLAG_EGR);
  return w;
endfunction

function automatic kmap_prog fl_mix_prog();
  kmap_prog p = fl_ft_prog();
  p.seq_ctrl[0] = 0;
  p.gw_mode[0] = GWM_C0 | (1 << 6) | (2 << 8);
  p.gw_sel[0][0] = cont_b(0) | (GW_EQ << 8);
  p.gw_mask[0][0] = 32'h7;
  p.gw_const[0][0] = 0;
  p.def_instr[0][0+:24] = op(cont_b(15), OPC_OR, 15, KIND_CONST, 0);
  p.def_instr[0][24+:24] = op(cont_w(FL_BRIDGE_W), OPC_COPY, 1, KIND_CONT, 0);
  p.def_instr[0][INS_CONST0_LO+:32] = 1 << DFLAG_EGR;
  if (STAGES < 2) return p;

  // An unmarked ingress header skips stage 1 by its next table, and every
  // egress header starts at table 1, past an egress stage 0 that is not bypassed.
  p.seq_ctrl[1]   = 0;
  p.e_prs_start   = p.prs_start | (1 << 16);
  p.e_seq_ctrl[0] = 0;

  for (int j = 0; j < 10; j++) p.tlane[1][j] = LANE_ZERO;
  p.tlane[1][0] = phv_byte(cont_b(17), 0);
  p.roles[1] = ROLE_COUNT;
  for (int k = 0; k < 4; k++) begin
    p.instr[1][k] = fl_mix_egress_instr();
    p.instr[1][k][48+:24] = op(cont_w(2), OPC_SET, 0, KIND_CONST, 1);
    p.instr[1][k][INS_CONST1_LO+:32] = 32'hE000_0000 | k;
    p.act_ctl[1][k] = ctl_cnt(SRC_CONT);
  end
  p.e_seq_ctrl[1] = 1 << SEQC_TEN;
  p.e_gw_mode[1] = GWM_C0 | (2 << 2);
  p.e_gw_sel[1][0] = cont_b(17) | (GW_LT << 8);
  p.e_gw_mask[1][0] = 32'hFF;
  p.e_gw_const[1][0] = 4;
  p.e_def_instr[1] = fl_mix_egress_instr();
  p.e_def_ctl[1] = ctl_cnt(SRC_CONT);
  p.e_seq_idx[1] = cont_b(17) << IDXC_CNT_LO;
  return p;
endfunction

task automatic fl_mix_install();
  drv.install_program(fl_mix_prog());
  if (STAGES > 1)
    for (int k = 0; k < 4; k++)
      drv.tern_write(1, k, tern_data({72'h0, k[7:0]}, 80'hFF, 0, 0, 1, k, 0));
endtask

// one header of eight consecutive ingress headers is marked, at a random place
function automatic kmap_frame fl_mix_frame(bit mark);
  kmap_frame f = fl_ft_frame();
  bit [7:0] b0 = $urandom_range(255);
  b0[2:0] = mark ? 3'd0 : 3'($urandom_range(7, 1));
  ft_set(f, cont_b(0), b0);
  ft_set(f, cont_h(15), 16'(1 << $urandom_range(9)));
  return f;
endfunction

task automatic t_egr_mixed();
  kmap_frame pool[$];
  kmap_frame f;
  kmap_frame back[$];
  int unsigned back_at[$];
  int offer_at[$];
  kmap_out r;
  kmap_out outs[$];
  int n_ing_out = 0;
  int n_seen = 0;
  int n_marked = 0;
  int n_returned = 0;
  int offered = 0;
  int unsigned t0;
  int slot;
  int ing_backlog;
  int egr_backlog;
  int ing_max = 0;
  int egr_max = 0;
  int ing_bound;
  int egr_bound;
  int mark_at = 0;

  eg_start();
  fl_mix_install();
  sb.keep_records = 1;
  fork
    fl_watch();
  join_none

  // offer slots: header k in slot floor(k x 48/41.7) plus jitter, in order
  for (int k = 0; k < FL_MIX_HEADERS; k++) begin
    if (k % 8 == 0) mark_at = $urandom_range(7);
    slot = int'($floor(k / FL_MIX_RATE)) + $urandom_range(FL_MIX_JITTER);
    if (k > 0 && slot < offer_at[k-1]) slot = offer_at[k-1];
    offer_at.push_back(slot);
    pool.push_back(fl_mix_frame(k % 8 == mark_at));
  end
  ing_bound = int'($ceil(FL_MIX_JITTER * FL_MIX_RATE)) + 5;
  egr_bound = int'($ceil((FL_MIX_RATE * FL_MIX_SPREAD / 2 + 19.0) / 8.0)) + 5;

  t0 = in_if.cycle;
  while (offered < FL_MIX_HEADERS || n_ing_out < FL_MIX_HEADERS || back.size() > 0 || fl_queued() > 0) begin
    @(negedge clk);
    while (offered < FL_MIX_HEADERS && in_if.cycle - t0 >= 2 * offer_at[offered]) begin
      send_tracked(pool[offered]);
      offered++;
    end

    // marked outputs return after a random delay
    while (n_seen < sb.outs.size()) begin
      r = sb.outs[n_seen++];
      if (r.desc[DSC_PASS]) continue;
      f = sent[n_ing_out++];
      if (!r.desc[DSC_EGR]) continue;
      n_marked++;
      back.push_back(fl_returned(r, f));
      back_at.push_back(in_if.cycle + $urandom_range(FL_MIX_SPREAD));
    end
    while (back_at.size() > 0 && in_if.cycle >= back_at[0]) begin
      void'(back_at.pop_front());
      fl_send(back.pop_front());
      n_returned++;
    end

    ing_backlog = offered - fl_in_first;
    egr_backlog = n_returned - fl_eg_first;
    if (ing_backlog > ing_max) ing_max = ing_backlog;
    if (egr_backlog > egr_max) egr_max = egr_backlog;
    if (in_if.cycle - t0 > 4 * FL_MIX_HEADERS + 100000) begin
      check(0, "mixed load did not finish");
      break;
    end
  end
  drain();

  $display(
      "egr_mixed: %0d ingress headers in %0d cycles, %0d marked and returned, backlog at most %0d ingress (bound %0d), %0d egress (bound %0d)",
      FL_MIX_HEADERS, in_if.cycle - t0, n_marked, ing_max, ing_bound, egr_max, egr_bound);
  check(n_marked == FL_MIX_HEADERS / 8, $sformatf(
        "%0d ingress headers marked, expected %0d", n_marked, FL_MIX_HEADERS / 8));
  check(n_returned == n_marked, $sformatf("%0d of %0d marked headers returned", n_returned, n_marked
        ));
  fl_split(PASS_EGRESS, outs);
  check(outs.size() == n_returned, $sformatf(
        "%0d egress headers left, %0d returned", outs.size(), n_returned));
  check(ing_max <= ing_bound, $sformatf("ingress backlog reached %0d, bound %0d", ing_max, ing_bound
        ));
  check(egr_max <= egr_bound, $sformatf("egress backlog reached %0d, bound %0d", egr_max, egr_bound
        ));

  // weights at their edges with both inputs saturated
  fl_weights_check(15, 0);
  fl_weights_check(0, 15);
  fl_weights_check(7, 1);
  drv.sync_check();
endtask

// both inputs saturated: runs of accepted first beats match the weights
task automatic fl_weights_check(int w_ing, int w_egr);
  kmap_frame f;
  int runs[2][$];
  int run = 0;
  int last = -1;
  int want[2];
  int n_bad = 0;
  want[0] = (w_ing == 0) ? 1 : w_ing;
  want[1] = (w_egr == 0) ? 1 : w_egr;
  eg_weights(w_ing, w_egr);
  fl_log.delete();
  for (int i = 0; i < 24 * (want[0] + want[1]); i++) begin
    f = fl_mix_frame(0);
    if (i % 2 == 0) send_tracked(f);
    else begin
      fl_egress_fields(f, 0, 0);
      fl_send(f);
    end
  end
  fl_logging = 1;
  while (src.q.size() > 2 && esrc.q.size() > 2) wait_cycles(1);
  fl_logging = 0;
  drain();

  // the first and the last run may be cut
  foreach (fl_log[i]) begin
    if (fl_log[i] != last && last >= 0) begin
      runs[last].push_back(run);
      run = 0;
    end
    last = fl_log[i];
    run++;
  end
  for (int k = 0; k < 2; k++) begin
    for (int i = 1; i < runs[k].size(); i++) if (runs[k][i] != want[k]) n_bad++;
    check(runs[k].size() >= 3, $sformatf(
          "weights %0d and %0d: %0d runs of input %0d seen", w_ing, w_egr, runs[k].size(), k));
  end
  check(n_bad == 0, $sformatf(
        "weights %0d and %0d: %0d runs of accepted headers differ from the weights",
        w_ing,
        w_egr,
        n_bad
        ));
  $display("egr_mixed: weights %0d and %0d, %0d ingress and %0d egress runs", w_ing, w_egr,
           runs[0].size(), runs[1].size());
endtask

// One register cell and one counter of stage 0 serve the default action of
// both passes: the ingress pass adds one to the cell, the egress pass XORs a
// constant into it, and each header shows the old value in W2.
localparam bit [31:0] FL_SHARED_XOR = 32'h0F0F_00FF;

task automatic t_egr_shared();
  kmap_prog p = fl_ft_prog();
  kmap_frame f;
  bit [31:0] v;
  bit [31:0] cell_value;
  bit [63:0] packets;
  bit [63:0] octets;
  bit [63:0] want_packets = 0;
  bit [63:0] want_octets = 0;
  int unsigned peek[4];
  int st;
  int n_read = 0;

  eg_start();
  p.seq_ctrl[0] = 0;
  p.roles[0] = ROLE_REG0 | (ROLE_COUNT << 4);
  p.def_ctl[0] = ctl_sfu(0, SRC_ZERO, 0) | ctl_cnt(SRC_ZERO);
  p.sfu_program(0, 0, 0, sfu_pctl_of(
                0, SBK_CONST, 0, 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_OLD, cont_w(2)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 1), 32'h1);
  p.sfu_program(0, 0, 1, sfu_pctl_of(
                0, SBK_CONST, 0, 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_OLD, cont_w(2)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_XOR, 1), FL_SHARED_XOR);
  p.e_seq_ctrl[0] = 0;
  p.e_def_ctl[0] = ctl_sfu(0, SRC_ZERO, 1) | ctl_cnt(SRC_ZERO);

  // the gateway of egress stage 1 skips a header with B0 odd
  p.e_seq_ctrl[1] = 0;
  p.e_gw_mode[1] = GWM_C0 | (1 << 6);
  p.e_gw_sel[1][0] = cont_b(0) | (GW_EQ << 8);
  p.e_gw_mask[1][0] = 32'h1;
  drv.install_program(p);
  drv.reg_write(0, 0, 0, 32'h1234_0000);
  cell_value = 32'h1234_0000;
  sb.keep_records = 1;
  fork
    fl_watch();
  join_none
  wait_cycles(4);
  fl_log.delete();
  fl_logging = 1;

  // bursts of both passes, back to back and with gaps, reads between them
  for (int burst = 0; burst < 12; burst++) begin
    src.idle_pct  = (burst % 3 == 0) ? 0 : 40;
    esrc.idle_pct = (burst % 3 == 2) ? 0 : 40;
    fork
      for (int i = 0; i < 30; i++) begin
        f = fl_ft_frame();
        send_tracked(f);
        f = fl_ft_frame();
        fl_egress_fields(f, 0, 0);
        fl_send(f);
      end
      for (int i = 0; i < 6; i++) begin
        wait_cycles($urandom_range(20));
        drv.reg_read(0, 0, 0, v, st);
        n_read++;
        drv.count_read(0, 0, 0, packets, octets, st);
        n_read++;
      end
    join
    if (burst % 4 == 3) drain();
  end
  drain();
  fl_logging = 0;
  src.idle_pct = 0;
  esrc.idle_pct = 0;

  // the testbench's own sums in acceptance order
  foreach (fl_log[i]) cell_value = fl_log[i] ? cell_value ^ FL_SHARED_XOR : cell_value + 1;
  foreach (sent[i]) begin
    want_packets++;
    want_octets += sent[i].frame_len();
  end
  foreach (fl_sent[i]) begin
    want_packets++;
    want_octets += fl_sent[i].frame_len();
  end
  drv.reg_read(0, 0, 0, v, st);
  check(v == km_reg_peek(0, 0, 0), $sformatf(
        "shared cell reads %08h, model %08h", v, km_reg_peek(0, 0, 0)));
  check(v == cell_value, $sformatf(
        "shared cell reads %08h, %0d headers in acceptance order give %08h",
        v,
        fl_log.size(),
        cell_value
        ));
  drv.count_read(0, 0, 0, packets, octets, st);
  km_count_peek(0, 0, peek);
  check({octets, packets} == {peek[3], peek[2], peek[1], peek[0]}, $sformatf(
        "shared counter reads %0d packets %0d bytes, model %0d %0d",
        packets,
        octets,
        {
          peek[1], peek[0]
        },
        {
          peek[3], peek[2]
        }
        ));
  check(packets == want_packets && octets == want_octets, $sformatf(
        "shared counter reads %0d packets %0d bytes, sent %0d and %0d",
        packets,
        octets,
        want_packets,
        want_octets
        ));
  check(fl_log.size() == sent.size() + fl_sent.size(), $sformatf(
        "%0d first beats logged for %0d headers", fl_log.size(), sent.size() + fl_sent.size()));
  $display("egr_shared: %0d ingress and %0d egress headers, %0d control reads between them",
           sent.size(), fl_sent.size(), n_read);
  ft_quiet_checks();
endtask

// Commits under mixed traffic. The first moves the exact table of stage 1
// from the ingress pass to the egress pass, the second moves the bridge from
// bits 11 to 0 to bits 27 to 16 while egress headers of the old epoch wait.
localparam int FL_COMMIT_KEYS = 8;

function automatic kmap_prog fl_move_prog(bit egress_table);
  kmap_prog p = fl_ft_prog();
  if (STAGES < 2) return p;
  for (int i = 0; i < 4; i++) p.xlane[1][i] = phv_byte(cont_w(0), i);
  p.hash_sel[1][1] = 1;
  p.seed[1][0] = 32'h0E61_0001;
  p.seed[1][1] = 32'h0E61_0010;
  p.em_ctrl[1] = 4;
  p.roles[1] = 32'h0000_0521;
  p.instr[1][0][0+:24] = op(cont_w(4), OPC_SET, 0, KIND_AD, 0);
  p.act_ctl[1][0] = 1 << CTL_AD_EN;
  p.seq_ctrl[1] = egress_table ? 0 : (1 << SEQC_XEN);
  p.gw_mode[1] = 1 << 2;
  p.def_instr[1] = ft_set_const(cont_w(5), egress_table ? 32'h3333_0000 : 32'h1111_0000);
  p.e_seq_ctrl[1] = egress_table ? (1 << SEQC_XEN) : 0;
  p.e_gw_mode[1] = 1 << 2;
  p.e_def_instr[1] = ft_set_const(cont_w(5), egress_table ? 32'h4444_0000 : 32'h2222_0000);
  return p;
endfunction

function automatic bit [31:0] fl_move_key(int k);
  return 32'hCAFE_0000 | k;
endfunction

// three of four frames carry a key, and W4 shows action data only after a hit
function automatic kmap_frame fl_move_frame();
  kmap_frame f = fl_ft_frame();
  ft_set(f, cont_w(4), 0);
  if ($urandom_range(3) != 0) ft_set(f, cont_w(0), fl_move_key($urandom_range(FL_COMMIT_KEYS - 1)));
  return f;
endfunction

function automatic bit [511:0] fl_clear_egr();
  bit [511:0] w = '0;
  w[0+:24] = op(cont_b(15), OPC_AND, 15, KIND_CONST, 0);
  w[INS_CONST0_LO+:32] = ~(32'h1 << DFLAG_EGR);
  return w;
endfunction

// Bridge layouts: the old one in W15 bits 11 to 0, the new one in bits 27 to
// 16. An egress header decodes the value into W13, by the layout of its
// ingress epoch under the new program (ternary table on B19).
function automatic kmap_prog fl_layout_prog(bit new_layout);
  kmap_prog p = fl_ft_prog();
  p.seq_ctrl[0] = 0;
  p.def_instr[0][0+:24] = op(cont_b(15), OPC_OR, 15, KIND_CONST, 0);
  p.def_instr[0][INS_CONST0_LO+:32] = 1 << DFLAG_EGR;
  p.def_instr[0][INS_CONST1_LO+:32] = 32'hFFF;
  if (!new_layout) p.def_instr[0][24+:24] = op(cont_w(FL_BRIDGE_W), OPC_AND, 1, KIND_CONST, 1);
  else begin
    p.def_instr[0][24+:24] = op(cont_w(14), OPC_AND, 1, KIND_CONST, 1);
    if (STAGES > 1) begin
      p.seq_ctrl[1] = 0;
      p.def_instr[1][0+:24] = op(cont_w(FL_BRIDGE_W), OPC_SHL, 14, KIND_IMM, 16);
    end
  end

  for (int j = 0; j < 10; j++) p.tlane[0][j] = LANE_ZERO;
  p.tlane[0][0] = phv_byte(cont_b(19), 0);
  p.instr[0][0] = fl_clear_egr();
  p.instr[0][0][24+:24] = op(cont_w(13), OPC_AND, 18, KIND_CONST, 1);
  p.instr[0][0][INS_CONST1_LO+:32] = 32'hFFF;
  p.instr[0][1] = fl_clear_egr();
  p.instr[0][1][24+:24] = op(cont_w(13), OPC_SHR, 18, KIND_IMM, 16);
  p.e_seq_ctrl[0] = new_layout ? (1 << SEQC_TEN) : 0;
  p.e_gw_mode[0] = 2 << 2;
  p.e_def_instr[0] = p.instr[0][0];
  return p;
endfunction

task automatic t_egr_commit();
  kmap_prog p;
  kmap_frame f;
  kmap_out r;
  kmap_out egr[$];
  kmap_frame held[$];
  bit stop = 0;
  bit old_epoch;
  bit hold_old = 0;
  int n_seen = 0;
  int n_ing = 0;
  int n_epoch[2][2];
  int n_hit[2][2];
  int n_late_old = 0;
  int n_layout = 0;
  bit [31:0] ad_value;
  bit [31:0] want;

  eg_start();
  sb.keep_records = 1;
  foreach (n_epoch[i, j]) begin
    n_epoch[i][j] = 0;
    n_hit[i][j]   = 0;
  end

  // table moves from the ingress pass to the egress pass
  p = fl_move_prog(0);
  drv.install_program(p);
  if (STAGES > 1)
    for (int i = 0; i < FL_COMMIT_KEYS; i++) begin
      bit [7:0] phv[PHV_BYTES];
      phv_clear(phv);
      set_cont(phv, cont_w(0), fl_move_key(i));
      drv.mem_write(1, p.ad_unit(1, 0), i, {151'h0, 32'hAD00_0000 | i});
      add_entry(1, key_of(p.xlane[1], phv), 0, i);
    end
  old_epoch = km_status_epoch();
  src.idle_pct = 30;
  esrc.idle_pct = 30;
  fork
    while (!stop) begin
      if (src.q.size() < 4) send_tracked(fl_move_frame());
      if (fl_queued() < 4) begin
        f = fl_move_frame();
        fl_egress_fields(f, old_epoch, $urandom());
        fl_send(f);
      end
      wait_cycles(1);
    end
    begin
      wait_cycles(1500);
      drv.install_program(fl_move_prog(1));
      wait_cycles(1500);
      stop = 1;
    end
  join
  drain();

  // a key hit shows its action data in W4 only where the pass applied the table
  foreach (sb.outs[i]) begin
    r = sb.outs[i];
    n_epoch[r.desc[DSC_PASS]][r.desc[DSC_EPOCH]!=old_epoch]++;
    ad_value = ft_out(r, cont_w(4));
    if (ad_value[31:16] == 16'hAD00) n_hit[r.desc[DSC_PASS]][r.desc[DSC_EPOCH]!=old_epoch]++;
  end
  $display(
      "egr_commit: table move, headers ingress %0d old %0d new, egress %0d old %0d new, hits %0d %0d %0d %0d",
      n_epoch[0][0], n_epoch[0][1], n_epoch[1][0], n_epoch[1][1], n_hit[0][0], n_hit[0][1],
      n_hit[1][0], n_hit[1][1]);
  check(n_epoch[0][0] > 0 && n_epoch[0][1] > 0 && n_epoch[1][0] > 0 && n_epoch[1][1] > 0,
        "the table move did not see headers of both passes in both epochs");
  if (STAGES > 1)
    check(n_hit[0][0] > 0 && n_hit[0][1] == 0 && n_hit[1][0] == 0 && n_hit[1][1] > 0,
          "the exact table hit in a pass that did not apply it, or never in the one that did");

  // bridge layout change with old-epoch egress headers after the flip
  drv.install_program(fl_layout_prog(0));
  old_epoch = km_status_epoch();
  drv.tern_write(0, 0, tern_data({79'h0, old_epoch}, 80'h1, 0, 0, 1, 0, 0));
  drv.tern_write(0, 1, tern_data({79'h0, !old_epoch}, 80'h1, 0, 0, 1, 1, 0));
  sb.outs.delete();
  sent.delete();
  fl_sent.delete();
  stop = 0;
  hold_old = 1;
  fork
    while (!stop) begin
      if (src.q.size() < 4) send_tracked(fl_ft_frame());

      // ingress outputs return at once, except that half the old-epoch ones wait for the flip
      while (n_seen < sb.outs.size()) begin
        r = sb.outs[n_seen++];
        if (r.desc[DSC_PASS]) continue;
        f = fl_returned(r, sent[n_ing++]);
        if (!r.desc[DSC_EGR]) continue;
        if (hold_old && r.desc[DSC_EPOCH] == old_epoch && $urandom_range(1)) held.push_back(f);
        else fl_send(f);
      end
      wait_cycles(1);
    end
    begin
      wait_cycles(2000);
      drv.install_program(fl_layout_prog(1));
      hold_old = 0;
      while (held.size() > 0) fl_send(held.pop_front());
      wait_cycles(2000);
      stop = 1;
    end
  join
  drain();

  // every egress header decodes the bridge value of its ingress pass
  fl_split(PASS_EGRESS, egr);
  check(egr.size() == fl_sent.size(), $sformatf(
        "%0d egress outputs for %0d headers", egr.size(), fl_sent.size()));
  foreach (egr[i]) begin
    if (i >= fl_sent.size()) break;
    f = fl_sent[i];
    want = ft_cont(f, cont_w(1)) & 32'hFFF;
    n_layout++;
    if (f.iepoch == old_epoch && egr[i].desc[DSC_EPOCH] != old_epoch) n_late_old++;
    check(ft_out(egr[i], cont_w(13)) == want, $sformatf(
          "egress header %0d (ingress epoch %0d, epoch %0d) decodes bridge %08h, ingress W1 gives %03h",
          i,
          f.iepoch,
          egr[i].desc[DSC_EPOCH],
          ft_out(
              egr[i], cont_w(13)
          ),
          want
          ));
  end
  $display(
      "egr_commit: bridge layout, %0d egress headers decoded, %0d of the old epoch after the flip",
      n_layout, n_late_old);
  check(n_late_old > 0, "no egress header of the old epoch arrived after the flip");
  src.idle_pct  = 0;
  esrc.idle_pct = 0;
  ft_quiet_checks();
endtask

// zonal program with its egress part
function automatic kmap_prog zonal_egr_prog();
  kmap_prog p = zonal_prog();
  bit [7:0] lz[16];
  for (int j = 0; j < 16; j++) lz[j] = LANE_ZERO;

  // egress metadata through the shared field map
  p.fmap[cont_b(10)] = fmap_entry(0, MDB_EPORT, 1);
  p.fmap[cont_b(13)] = fmap_entry(0, MDB_QUEUE, 1);
  p.fmap[cont_h(19)] = fmap_entry(0, MDB_QDEPTH, 1);
  p.fmap[cont_w(14)] = fmap_entry(0, MDB_QDELAY, 1);
  p.fmap[cont_w(13)] = fmap_entry(0, MDB_BRIDGE, 1);

  // egress descriptor: mcast H19 (queue depth), queue B13, flags B4, reason B5, bridge W13
  p.dsc[DSC_SEL_BRIDGE] = fl_sel(13);
  p.e_prs_start = p.prs_start;
  p.e_prs_pace = p.prs_pace;
  p.e_dsc[DSC_SEL_MCAST] = fl_sel(19);
  p.e_dsc[DSC_SEL_QUEUE] = fl_sel(13);
  p.e_dsc[DSC_SEL_FLAGS] = fl_sel(4);
  p.e_dsc[DSC_SEL_REASON] = fl_sel(5);
  p.e_dsc[DSC_SEL_BRIDGE] = fl_sel(13);
  if (STAGES <= ZE_COUNT) return p;

  // stage 5 of the ingress pass marks headers bound for a marked port
  p.seq_ctrl[ZE_VLAN] = 0;
  p.gw_mode[ZE_VLAN] = GWM_C0 | (1 << 6);
  p.gw_sel[ZE_VLAN][0] = cont_h(12) | (GW_NE << 8);
  p.gw_mask[ZE_VLAN][0] = ZE_MARK_PORTS;
  p.gw_const[ZE_VLAN][0] = 0;
  p.def_instr[ZE_VLAN][0+:24] = op(cont_b(4), OPC_OR, 4, KIND_CONST, 0);
  p.def_instr[ZE_VLAN][24+:24] = op(cont_w(13), OPC_COPY, 4, KIND_CONT, 0);
  p.def_instr[ZE_VLAN][INS_CONST0_LO+:32] = 1 << DFLAG_EGR;

  for (int s = ZE_VLAN; s <= ZE_COUNT; s++) begin
    p.hash_sel[s][0] = 0;
    p.seed[s][0] = 32'h1234_0000 | s;
    p.hash_sel[s][1] = 1;
    p.seed[s][1] = 32'h5678_0000 | (s << 4);
    p.xlane[s] = lz;
    for (int j = 0; j < 10; j++) p.tlane[s][j] = LANE_ZERO;
  end

  // stage 5: push by exact match, rewrite and pop by ternary match on the egress port
  p.xlane[ZE_VLAN][0] = phv_byte(cont_b(10), 0);
  p.tlane[ZE_VLAN][0] = phv_byte(cont_b(10), 0);
  p.em_ctrl[ZE_VLAN] = 1;
  p.roles[ZE_VLAN] = 32'h0000_0521;
  p.instr[ZE_VLAN][0][0+:24] = op(cont_h(3), OPC_SET, 0, KIND_AD, 0);
  p.instr[ZE_VLAN][0][24+:24] = op(cont_h(4), OPC_COPY, 2, KIND_IMM, 0);
  p.instr[ZE_VLAN][0][48+:24] = op(cont_h(2), OPC_SET, 0, KIND_CONST, 1);
  p.instr[ZE_VLAN][0][INS_CONST1_LO+:32] = 32'h8100;
  p.instr[ZE_VLAN][0][INS_HVSET_LO+:32] = 1 << H_VLAN1;
  p.act_ctl[ZE_VLAN][0] = 1 << CTL_AD_EN;
  p.instr[ZE_VLAN][1][0+:24] = op(cont_h(2), OPC_COPY, 4, KIND_IMM, 0);
  p.instr[ZE_VLAN][1][INS_HVCLR_LO+:32] = 1 << H_VLAN1;
  for (int k = 0; k < ZE_REWRITE_N; k++)
  p.instr[ZE_VLAN][2+k] = ft_set_const(cont_h(3), ZE_REWRITE_TCI[k]);

  // stage 6: hairpin and zone rules, every other header falls to a rule that does nothing
  p.tlane[ZE_FILTER] = ze_filter_lanes();
  p.instr[ZE_FILTER][0] = zn_drop(ZE_RSN_HAIRPIN);
  p.instr[ZE_FILTER][1] = zn_drop(ZE_RSN_ISOLATE);

  // stage 7: counters of forwarded headers by egress port
  p.roles[ZE_COUNT] = ROLE_COUNT;

  // egress pass: stage 5 tags, 6 filters, 7 counts
  p.e_seq_ctrl[ZE_VLAN] = (1 << SEQC_XEN) | (1 << SEQC_TEN);
  p.e_gw_mode[ZE_VLAN] = GWM_C0 | (2 << 2) | (1 << 4);
  p.e_gw_sel[ZE_VLAN][0] = cont_h(4) | (GW_NE << 8);
  p.e_gw_mask[ZE_VLAN][0] = 32'hFFFF;
  p.e_seq_ctrl[ZE_FILTER] = 1 << SEQC_TEN;
  p.e_gw_mode[ZE_FILTER] = GWM_C0 | (2 << 4);
  p.e_gw_sel[ZE_FILTER][0] = cont_w(14) | (GW_GE << 8);
  p.e_gw_mask[ZE_FILTER][0] = 32'hFFFF_FFFF;
  p.e_gw_const[ZE_FILTER][0] = ZE_STALE_NS;
  p.e_def_instr[ZE_FILTER] = zn_drop(ZE_RSN_STALE);
  p.e_seq_ctrl[ZE_COUNT] = 0;
  p.e_gw_mode[ZE_COUNT] = GWM_C0 | (1 << 6);
  p.e_gw_sel[ZE_COUNT][0] = cont_b(4) | (GW_EQ << 8);
  p.e_gw_mask[ZE_COUNT][0] = 32'h1;
  p.e_def_ctl[ZE_COUNT] = ctl_cnt(SRC_CONT);
  p.e_seq_idx[ZE_COUNT] = cont_b(10) << IDXC_CNT_LO;
  return p;
endfunction

localparam int N_ZONAL_PORTS = 10;

function automatic tlane_t ze_filter_lanes();
  tlane_t lane;
  foreach (lane[j]) lane[j] = LANE_ZERO;
  lane[0] = phv_byte(cont_b(10), 0);
  lane[1] = phv_byte(cont_b(2), 0);
  lane[2] = phv_byte(cont_w(13), 0);
  lane[3] = phv_byte(cont_w(13), 1);
  return lane;
endfunction

function automatic bit [79:0] ze_filter_key(bit [7:0] eport, bit [7:0] iport, bit [15:0] net);
  bit [7:0] phv[PHV_BYTES];
  phv_clear(phv);
  set_cont(phv, cont_b(10), eport);
  set_cont(phv, cont_b(2), iport);
  set_cont(phv, cont_w(13), {net, 16'h0});
  return tern_key(ze_filter_lanes(), phv);
endfunction

function automatic bit [79:0] ze_port_key(bit [7:0] eport);
  bit [7:0] phv[PHV_BYTES];
  phv_clear(phv);
  set_cont(phv, cont_b(10), eport);
  return tern_key(zonal_egr_prog_lanes(), phv);
endfunction

function automatic tlane_t zonal_egr_prog_lanes();
  tlane_t lane;
  foreach (lane[j]) lane[j] = LANE_ZERO;
  lane[0] = phv_byte(cont_b(10), 0);
  return lane;
endfunction


task automatic zonal_egr_setup();
  kmap_prog p = zonal_egr_prog();
  bit [7:0] phv[PHV_BYTES];
  int entry = 0;
  drv.install_program(p);
  zonal_install();
  if (STAGES <= ZE_COUNT) return;

  for (int i = 0; i < ZE_PUSH_N; i++) begin
    phv_clear(phv);
    set_cont(phv, cont_b(10), ZE_PUSH_PORT[i]);
    drv.mem_write(ZE_VLAN, p.ad_unit(ZE_VLAN, 0), i, {167'h0, ZE_PUSH_TCI[i]});
    add_entry(ZE_VLAN, key_of(p.xlane[ZE_VLAN], phv), 0, i);
  end
  for (int i = 0; i < ZE_REWRITE_N; i++)
    drv.tern_write(ZE_VLAN, i, tern_data(ze_port_key(ZE_REWRITE_PORT[i]), 80'hFF, 0, 0, 1, 2 + i, 0
                   ));
  for (int i = 0; i < ZE_POP_N; i++)
    drv.tern_write(ZE_VLAN, ZE_REWRITE_N + i, tern_data(
                   ze_port_key(ZE_POP_PORT[i]), 80'hFF, 0, 0, 1, 1, 0));

  for (int port = 0; port < N_ZONAL_PORTS; port++)
    drv.tern_write(ZE_FILTER, entry++, tern_data(
                   ze_filter_key(port, port, 0), ze_filter_key(8'hFF, 8'hFF, 0), 0, 0, 1, 0, 0));
  drv.tern_write(ZE_FILTER, entry++, tern_data(
                 ze_filter_key(
                     ZN_OUTSIDE_PORT, 0, ZE_ISOLATE_NET
                 ),
                 ze_filter_key(
                     8'hFF, 0, 16'hFFFF
                 ),
                 0,
                 0,
                 1,
                 1,
                 0
                 ));
  drv.tern_write(ZE_FILTER, entry++, tern_data(80'h0, 80'h0, 0, 0, 1, 2, 0));
endtask


// egress frames and their tuser from the generator's pcap and sidecar
task automatic zonal_egr_read(string path);
  string side = {path.substr(0, path.len() - 6), ".txt"};
  byte unsigned frame_buf[KP_MAX_FRAME];
  int h = kp_open_read(path);
  int fd = $fopen(side, "r");
  int len;
  longint ts;
  longint v[9];
  string line;
  kmap_frame f;
  check(h >= 0, {"cannot read ", path});
  check(fd != 0, {"no sidecar ", side});
  if (h < 0 || fd == 0) return;
  while (kp_read(
      h, frame_buf, KP_MAX_FRAME, len, ts
  ) == 1) begin
    f = new();
    for (int i = 0; i < len && i < KP_MAX_FRAME; i++) f.data.push_back(frame_buf[i]);
    if (!$fgets(
            line, fd
        ) || $sscanf(
            line, "%d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8]
        ) != 9) begin
      check(0, {"sidecar line missing or short in ", side});
      break;
    end
    f.eport = v[0];
    f.flen = v[1];
    f.ts = v[2];
    f.port = v[3];
    f.queue = v[4];
    f.qdepth = v[5];
    f.qdelay = v[6];
    f.iepoch = v[7];
    f.bridge = v[8];
    fl_send(f);
  end
  kp_close(h);
  $fclose(fd);
endtask

// the frame a header leaves as: edited header, then the payload from the parse end
function automatic int fl_rebuild(kmap_out r, kmap_frame f,
                                  ref byte unsigned frame_buf[KP_MAX_FRAME]);
  int n = 0;
  for (int k = 0; k < r.len; k++) frame_buf[n++] = r.bytes[k];
  for (int k = r.desc[DSC_PEND_LO+:8]; k < f.data.size() && n < KP_MAX_FRAME; k++)
  frame_buf[n++] = f.data[k];
  return n;
endfunction

// forwarded frames of one pass against the generator's pcap, and written for tshark
task automatic fl_frames_compare(string label, kmap_out outs[$], kmap_frame frames[$],
                                 string want_path, string out_path);
  byte unsigned frame_buf[KP_MAX_FRAME];
  byte unsigned want[KP_MAX_FRAME];
  int h_out = kp_open_write(out_path);
  int h_want = kp_open_read(want_path);
  int n;
  int len;
  longint ts;
  int n_fwd = 0;
  int n_cmp = 0;
  check(h_out >= 0, {"cannot write ", out_path});
  check(h_want >= 0, {"cannot read ", want_path});
  foreach (outs[i]) begin
    if (outs[i].desc[DSC_DROP]) continue;
    n = fl_rebuild(outs[i], frames[i], frame_buf);
    if (h_out >= 0) kp_write(h_out, frame_buf, n, frames[i].ts);
    n_fwd++;
    if (h_want < 0) continue;
    if (kp_read(h_want, want, KP_MAX_FRAME, len, ts) != 1) begin
      check(0, $sformatf("%s: expected pcap ends before forwarded frame %0d", label, n_fwd));
      continue;
    end
    n_cmp++;
    begin
      bit same = (len == n);
      for (int k = 0; k < n && same; k++) if (want[k] != frame_buf[k]) same = 0;
      check(same, $sformatf("%s: output %0d differs from the generator's expected frame", label, i
            ));
    end
  end
  if (h_out >= 0) kp_close(h_out);
  if (h_want >= 0) begin
    check(kp_read(h_want, want, KP_MAX_FRAME, len, ts) == 0, $sformatf(
          "%s: expected pcap holds more frames than were forwarded", label));
    kp_close(h_want);
  end
  check(n_cmp == n_fwd, $sformatf("%s: %0d of %0d forwarded frames compared", label, n_cmp, n_fwd));
  $display("zonal_egr: %s, %0d forwarded frames compared with the generator", label, n_cmp);
endtask

task automatic t_zonal_egr();
  string in_pcap;
  string egr_pcap;
  string path;
  string out_dir;
  int h;
  int hs;
  int len;
  longint ts;
  longint v0;
  longint v1;
  longint v2;
  longint v3;
  byte unsigned frame_buf[KP_MAX_FRAME];
  kmap_frame f;
  kmap_out ing[$];
  kmap_out egr[$];
  string line;
  int fd;
  longint w[5];
  int n_mark = 0;
  int n_egr_drop = 0;
  int n_tagged = 0;

  eg_start();
  zonal_egr_setup();
  sb.keep_records = 1;
  if (!$value$plusargs("pcap=%s", in_pcap)) in_pcap = "dv/tests/cases/zonal_in.pcap";
  if (!$value$plusargs("egr_pcap=%s", egr_pcap)) egr_pcap = "dv/tests/cases/zonal_egr_in.pcap";
  if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "build/test";

  // both streams at once
  h  = kp_open_read(in_pcap);
  hs = kp_side_open({in_pcap.substr(0, in_pcap.len() - 6), ".txt"});
  check(h >= 0 && hs >= 0, {"cannot read ", in_pcap, " or its sidecar"});
  if (h >= 0 && hs >= 0) begin
    while (kp_read(
        h, frame_buf, KP_MAX_FRAME, len, ts
    ) == 1) begin
      f = new();
      for (int i = 0; i < len && i < KP_MAX_FRAME; i++) f.data.push_back(frame_buf[i]);
      void'(kp_side_read(hs, v0, v1, v2, v3));
      f.port = v0;
      f.ts   = v1;
      send_tracked(f);
    end
    kp_close(h);
    kp_close(hs);
  end
  zonal_egr_read(egr_pcap);
  $display("zonal_egr: %0d ingress and %0d egress frames", sent.size(), fl_sent.size());
  drain();

  fl_split(PASS_INGRESS, ing);
  fl_split(PASS_EGRESS, egr);
  check(ing.size() == sent.size() && egr.size() == fl_sent.size(), $sformatf(
        "%0d ingress and %0d egress outputs for %0d and %0d frames",
        ing.size(),
        egr.size(),
        sent.size(),
        fl_sent.size()
        ));
  if (STAGES <= ZE_COUNT) begin
    $display("zonal_egr: %0d stages, generator expectations not compared", STAGES);
    return;
  end

  // ingress descriptors, marks and bridges
  hs = kp_side_open("dv/tests/cases/zonal_expected.txt");
  fd = $fopen("dv/tests/cases/zonal_egr_mark.txt", "r");
  check(hs >= 0 && fd != 0, "cannot read the ingress expectations");
  foreach (ing[i]) begin
    if (hs < 0 || fd == 0) break;
    if (kp_side_read(
            hs, v0, v1, v2, v3
        ) < 4 || !$fgets(
            line, fd
        ) || $sscanf(
            line, "%d %h", w[0], w[1]
        ) != 2) begin
      check(0, $sformatf("ingress expectations end before output %0d", i));
      break;
    end
    n_mark += w[0];
    check(
        ing[i].desc[DSC_DROP] == v0[0] && ing[i].desc[DSC_REASON_LO+:8] == v1[7:0] &&
            ing[i].desc[DSC_PORTMAP_LO+:16] == v2[15:0] && ing[i].desc[DSC_QUEUE_LO+:4] == v3[3:0] &&
            ing[i].desc[DSC_EGR] == w[0][0] && ing[i].desc[DSC_BRIDGE_LO+:32] == w[1][31:0],
        $sformatf(
        "ingress output %0d descriptor %032h, generator drop %0d reason %02h portmap %04h queue %0d egr %0d bridge %08h",
        i,
        ing[i].desc,
        v0,
        v1,
        v2,
        v3,
        w[0],
        w[1]
        ));
  end
  if (hs >= 0) kp_close(hs);
  if (fd != 0) $fclose(fd);

  // egress descriptors
  fd = $fopen("dv/tests/cases/zonal_egr_expected.txt", "r");
  check(fd != 0, "cannot read the egress expectations");
  foreach (egr[i]) begin
    if (fd == 0) break;
    if (!$fgets(
            line, fd
        ) || $sscanf(
            line, "%d %h %d %d %h", w[0], w[1], w[2], w[3], w[4]
        ) != 5) begin
      check(0, $sformatf("egress expectations end before output %0d", i));
      break;
    end
    f = fl_sent[i];
    n_egr_drop += w[0];
    check(
        egr[i].desc[DSC_DROP] == w[0][0] && egr[i].desc[DSC_REASON_LO+:8] == w[1][7:0] &&
            egr[i].desc[DSC_QUEUE_LO+:4] == w[2][3:0] && egr[i].desc[DSC_MCAST_LO+:16] == w[3][15:0] &&
            egr[i].desc[DSC_BRIDGE_LO+:32] == w[4][31:0] && !egr[i].desc[DSC_EGR] &&
            egr[i].desc[DSC_PORTMAP_LO+:16] == 0 && egr[i].desc[DSC_INPORT_LO+:8] == f.port[7:0],
        $sformatf(
        "egress output %0d descriptor %032h, generator drop %0d reason %02h queue %0d qdepth %0d bridge %08h",
        i,
        egr[i].desc,
        w[0],
        w[1],
        w[2],
        w[3],
        w[4]
        ));
  end
  if (fd != 0) $fclose(fd);

  fl_frames_compare("ingress", ing, sent, "dv/tests/cases/zonal_expected.pcap", {
                    out_dir, "/zonal_egr_in_out.pcap"});
  fl_frames_compare("egress", egr, fl_sent, "dv/tests/cases/zonal_egr_expected.pcap", {
                    out_dir, "/zonal_egr_out.pcap"});
  $display("zonal_egr: %0d ingress outputs marked, %0d egress headers dropped by the filter",
           n_mark, n_egr_drop);
  check(n_mark > 0 && n_egr_drop > 0,
        "the zonal egress traffic did not reach the mark and the filter");

  zonal_state_check("dv/tests/cases/zonal_state.txt");
  fl_count_check("dv/tests/cases/zonal_egr_state.txt");
endtask

// egress port counters against the model and the generator
task automatic fl_count_check(string path);
  int fd = $fopen(path, "r");
  string line;
  string kind;
  int stage;
  int index;
  longint v0;
  longint v1;
  bit [63:0] packets;
  bit [63:0] octets;
  int unsigned peek[4];
  int st;
  int n = 0;
  check(fd != 0, {"cannot read ", path});
  if (fd == 0) return;
  while ($fgets(
      line, fd
  )) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "%s %d %d %d %d", kind, stage, index, v0, v1) != 5 || kind != "count") begin
      check(0, {"unreadable line in ", path, ": ", line});
      continue;
    end
    drv.count_read(stage, index, 0, packets, octets, st);
    km_count_peek(stage, index, peek);
    check({octets, packets} == {peek[3], peek[2], peek[1], peek[0]}, $sformatf(
          "stage %0d counter %0d reads %0d packets %0d bytes, model %0d packets %0d bytes",
          stage,
          index,
          packets,
          octets,
          {
            peek[1], peek[0]
          },
          {
            peek[3], peek[2]
          }
          ));
    check(packets == v0 && octets == v1, $sformatf(
          "stage %0d counter %0d reads %0d packets %0d bytes, generator %0d %0d",
          stage,
          index,
          packets,
          octets,
          v0,
          v1
          ));
    n++;
  end
  $fclose(fd);
  check(n > 0, {"no counter listed in ", path});
  $display("zonal_egr: %0d egress port counters read back", n);
endtask

task automatic egress_flow_test(input string name, output bit found);
  found = 1;
  case (name)
    "egr_mixed": t_egr_mixed();
    "egr_shared": t_egr_shared();
    "egr_commit": t_egr_commit();
    "zonal_egr": t_zonal_egr();
    "zonal_lag": t_zonal_lag();
    default: found = 0;
  endcase
endtask
