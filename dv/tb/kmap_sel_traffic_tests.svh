// Selector tests on one 64-byte header whose every byte is a container. Even
// stages hold a ternary group on their own hash h0 and apply no exact table,
// odd stages an exact group on container W10, into which the stage before
// writes its h1. Stage s shows the bucket word it read in W(2+s), as a tag
// {member, version, stage, unit, word}, and its member's port in H12.
localparam int SG_HLEN = 64;
localparam bit [47:0] SG_AGG_MAC = 48'h0200_0000_a001;
localparam bit [31:0] SG_ROLES = 32'h000A_6521;
localparam int SG_XAD = 2;
localparam int SG_TAD = 3;
localparam int SG_I_GROUP = 1;

// current group of each stage, and what each bucket word holds
int sg_ptr[8];
int sg_k[8];
bit [7:0] sg_member[8][512];
bit [7:0] sg_version[8][512];
bit sg_written[bit [31:0]];

// flows by source MAC, all sent to the group's destination
bit [47:0] sg_src[$];

// ends the background traffic of sg_resize
bit sg_stop;

function automatic bit sg_ternary_stage(int s);
  return s % 2 == 0;
endfunction

function automatic int sg_unit(int s);
  return sg_ternary_stage(s) ? SG_TAD : SG_XAD;
endfunction

function automatic int sg_tag_at(int s);
  return 16 + 4 * s;
endfunction

function automatic bit [31:0] sg_tag(int s, int index, bit [7:0] member, bit [7:0] version);
  return {member, version, 1'b0, 3'(s), 3'(sg_unit(s)), 9'(index)};
endfunction

function automatic bit [182:0] sg_word(bit [31:0] tag);
  bit [182:0] w = '0;
  w[31:0]  = tag;
  w[47:32] = 16'h1 << tag[27:24];
  return w;
endfunction

function automatic bit [47:0] sg_imm(int ptr, int k, int src, int cnt_base);
  bit [47:0] m = imm_of(ptr, 0, 0, cnt_base);
  m[EXT_SEL_K_LO+:EXT_SEL_K_W] = k[3:0];
  m[EXT_SEL_SRC_LO+:EXT_SEL_SRC_W] = src[1:0];
  return m;
endfunction

function automatic int sg_mask(int k);
  return (1 << ((k > 8) ? 8 : k)) - 1;
endfunction

function automatic int sg_group_lo(int ptr, int k);
  return ptr & 9'h1FF & ~sg_mask(k);
endfunction

function automatic kmap_prog sg_prog();
  kmap_prog p = new();
  p.prs_start = 1;
  p.hlen[0]   = SG_HLEN;
  p.parser_entry(0, 1, 0, 0, parser_result(0, 0, 1, 1, 0));
  p.fmap[cont_w(0)] = fmap_entry(0, 0);
  p.fmap[cont_h(0)] = fmap_entry(0, 4);
  p.fmap[cont_w(1)] = fmap_entry(0, 6);
  p.fmap[cont_h(1)] = fmap_entry(0, 10);
  p.fmap[cont_h(2)] = fmap_entry(0, 12);
  p.fmap[cont_h(3)] = fmap_entry(0, 14);
  for (int k = 0; k < 8; k++) p.fmap[cont_w(2+k)] = fmap_entry(0, 16 + 4 * k);
  p.fmap[cont_h(12)] = fmap_entry(0, 48);
  p.fmap[cont_h(13)] = fmap_entry(0, 50);
  p.fmap[cont_w(10)] = fmap_entry(0, 52);
  p.fmap[cont_w(11)] = fmap_entry(0, 56);
  p.fmap[cont_w(12)] = fmap_entry(0, 60);
  p.dep_order[0] = 8'h80;
  p.dsc[0] = 32'h80 | 12;

  for (int s = 0; s < STAGES; s++) begin
    for (int j = 0; j < 16; j++) p.xlane[s][j] = LANE_ZERO;
    for (int j = 0; j < 10; j++) p.tlane[s][j] = LANE_ZERO;
    p.roles[s] = SG_ROLES;
    p.hash_sel[s][0] = s % 4;
    p.hash_sel[s][1] = (s + 1) % 4;
    p.seed[s][0] = 32'h5E1E_C700 ^ (32'h0103_0507 * s);
    p.seed[s][1] = 32'hC0FF_EE00 ^ (32'h0907_0503 * s);
    p.instr[s][SG_I_GROUP][0+:24] = op(cont_w(2 + s), OPC_SET, 0, KIND_AD, 0);
    p.instr[s][SG_I_GROUP][24+:24] = op(cont_h(12), OPC_SET, 0, KIND_AD, 4);
    p.act_ctl[s][SG_I_GROUP] = (1 << CTL_AD_EN) | ctl_cnt(SRC_IMM);
    if (sg_ternary_stage(s)) begin
      // flow hash over both addresses, ternary key on the destination
      p.seq_ctrl[s] = 1 << SEQC_TEN;
      p.gw_mode[s]  = 2 << 2;
      for (int i = 0; i < 4; i++) p.xlane[s][i] = phv_byte(cont_w(1), i);
      for (int i = 0; i < 2; i++) p.xlane[s][4+i] = phv_byte(cont_h(1), i);
      for (int i = 0; i < 4; i++) p.xlane[s][6+i] = phv_byte(cont_w(0), i);
      for (int i = 0; i < 2; i++) p.xlane[s][10+i] = phv_byte(cont_h(0), i);
      for (int i = 0; i < 4; i++) p.tlane[s][i] = phv_byte(cont_w(0), i);
      for (int i = 0; i < 2; i++) p.tlane[s][4+i] = phv_byte(cont_h(0), i);
      p.instr[s][SG_I_GROUP][48+:24] = op(cont_w(10), OPC_SET, 0, KIND_CONST, 3);
      p.act_ctl[s][SG_I_GROUP] |= 1 << CTL_HASH_OP;
    end else begin
      p.seq_ctrl[s] = 1 << SEQC_XEN;
      p.gw_mode[s]  = 1 << 2;
      for (int i = 0; i < 4; i++) p.xlane[s][i] = phv_byte(cont_w(0), i);
      for (int i = 0; i < 2; i++) p.xlane[s][4+i] = phv_byte(cont_h(0), i);
      p.em_ctrl[s] = 6;
      p.seq_sel[s] = cont_w(10);
    end
  end
  return p;
endfunction

function automatic void sg_phv(ref bit [7:0] phv[PHV_BYTES], input bit [47:0] src,
                               input bit [47:0] dst);
  phv_clear(phv);
  set_cont(phv, cont_w(0), dst[47:16]);
  set_cont(phv, cont_h(0), dst[15:0]);
  set_cont(phv, cont_w(1), src[47:16]);
  set_cont(phv, cont_h(1), src[15:0]);
endfunction

// bucket number of stage s: its own h0, or the h1 that the ternary stage before it wrote
function automatic bit [7:0] sg_bucket_number(kmap_prog p, int s, bit [47:0] src);
  bit [7:0] phv[PHV_BYTES];
  int t = sg_ternary_stage(s) ? s : s - 1;
  int n = sg_ternary_stage(s) ? 0 : 1;
  bit [31:0] h;
  sg_phv(phv, src, SG_AGG_MAC);
  h = crc128(key_of(p.xlane[t], phv), poly_of(p.hash_sel[t][n]), p.seed[t][n]);
  return h[7:0];
endfunction

function automatic int sg_bucket(kmap_prog p, int s, bit [47:0] src, int ptr, int k);
  return sg_group_lo(ptr, k) | (sg_bucket_number(p, s, src) & sg_mask(k));
endfunction

function automatic bit [79:0] sg_tern_key(kmap_prog p, int s, bit [47:0] dst);
  bit [7:0] phv[PHV_BYTES];
  bit [79:0] k = '0;
  sg_phv(phv, 0, dst);
  for (int j = 0; j < 10; j++) if (p.tlane[s][j] < PHV_BYTES) k[8*j+:8] = phv[p.tlane[s][j]];
  return k;
endfunction

function automatic bit [127:0] sg_exact_key(kmap_prog p, int s, bit [47:0] dst);
  bit [7:0] phv[PHV_BYTES];
  sg_phv(phv, 0, dst);
  return key_of(p.xlane[s], phv);
endfunction

function automatic kmap_frame sg_frame(int flow, bit [47:0] dst = SG_AGG_MAC);
  kmap_frame f = new();
  put48(f.data, dst);
  put48(f.data, sg_src[flow]);
  put16(f.data, 16'h88B5);
  put16(f.data, 16'(flow));
  while (f.data.size() < SG_HLEN) put8(f.data, 8'h00);
  f.port = flow % 8;
  f.tag  = flow + 1;
  ts_now += 700;
  f.ts = ts_now;
  return f;
endfunction

function automatic bit [31:0] sg_out_tag(kmap_out r, int s);
  int at = sg_tag_at(s);
  return {r.bytes[at], r.bytes[at+1], r.bytes[at+2], r.bytes[at+3]};
endfunction

function automatic void sg_flows(int n);
  bit [47:0] mac;
  bit known[bit [47:0]];
  sg_src.delete();
  while (sg_src.size() < n) begin
    mac = {16'h0200, $urandom()};
    if (known.exists(mac)) continue;
    known[mac] = 1;
    sg_src.push_back(mac);
  end
endfunction

// bucket words through the driver, while no header reads them
task automatic sg_fill(int s, int ptr, int k, int n_member, bit random_members);
  int lo = sg_group_lo(ptr, k);
  bit [7:0] member;
  bit [31:0] tag;
  for (int j = 0; j <= sg_mask(k); j++) begin
    member = random_members ? 8'($urandom_range(n_member, 1)) : 8'(1 + j % n_member);
    sg_version[s][lo+j] += 1;
    sg_member[s][lo+j] = member;
    tag = sg_tag(s, lo + j, member, sg_version[s][lo+j]);
    sg_written[tag] = 1;
    drv.mem_write(s, sg_unit(s), lo + j, sg_word(tag));
  end
endtask

// the group entry of stage s, the ternary one as entry 0, with per-bucket counters from cnt_base
task automatic sg_entry(int s, int ptr, int k, int cnt_base);
  kmap_prog p = drv.active;
  int way;
  int unit;
  int index;
  int idx[4];
  bit [127:0] key;
  bit [182:0] word;
  bit [47:0] imm;
  imm = sg_imm(ptr, k, sg_ternary_stage(s) ? SELS_HASH0 : SELS_CONT, cnt_base);
  sg_ptr[s] = ptr;
  sg_k[s] = k;
  if (sg_ternary_stage(s)) begin
    drv.tern_write(
        s, 0, tern_data(
        sg_tern_key(p, s, SG_AGG_MAC), {32'h0, 48'hFFFF_FFFF_FFFF}, '0, '0, 1, SG_I_GROUP, imm));
    return;
  end
  key  = sg_exact_key(p, s, SG_AGG_MAC);
  word = entry_word_imm(key, p.key_bytes(s), imm, SG_I_GROUP);
  if (drv.find(s, key, way, unit, index)) begin
    drv.place(s, way, unit, index, key, word, 0);
    return;
  end
  drv.entry_slots(s, key, idx);
  for (int w = 0; w < 4; w++)
    if (p.way_unit(s, w) >= 0 && !drv.tocc[s][w][idx[w]]) begin
      drv.place(s, w, p.way_unit(s, w), idx[w], key, word, 0);
      return;
    end
  kmap_log::error($sformatf("no free way for the group entry of stage %0d", s));
endtask

// a bucket rewrite under traffic, which a header may see old or new
task automatic sg_rewrite(kmap_word_watch watch, int s, int index, bit [7:0] member);
  bit [31:0] old_tag = sg_tag(s, index, sg_member[s][index], sg_version[s][index]);
  bit [31:0] new_tag;
  sg_version[s][index] += 1;
  sg_member[s][index] = member;
  new_tag = sg_tag(s, index, member, sg_version[s][index]);
  sg_written[new_tag] = 1;
  watch.write(s, sg_unit(s), index, sg_word(new_tag), 6, sg_tag_at(s), 32'hFFFF_FFFF, new_tag,
              new_tag, old_tag, old_tag);
endtask

// Every stage of a hit must show its predicted bucket with a word written
// there. A frame to another destination misses everywhere and keeps zero tags.
function automatic int sg_check_out(kmap_out r, int n_stage);
  kmap_frame f = sent[r.index];
  int flow = f.tag - 1;
  bit hit = ({f.data[0], f.data[1], f.data[2], f.data[3], f.data[4], f.data[5]} == SG_AGG_MAC);
  bit [31:0] tag;
  int want;
  int n_bad = 0;
  for (int s = 0; s < n_stage; s++) begin
    tag = sg_out_tag(r, s);
    if (!hit) begin
      if (tag != 0) n_bad++;
      continue;
    end
    want = sg_bucket(drv.active, s, sg_src[flow], sg_ptr[s], sg_k[s]);
    if (tag[11:0] != {3'(sg_unit(s)), 9'(want)} || tag[15:12] != s || !sg_written.exists(tag)) begin
      n_bad++;
      if (n_bad == 1)
        kmap_log::error($sformatf(
                        "header %0d flow %0d stage %0d shows tag %08h, predicted bucket %0d",
                        r.index,
                        flow,
                        s,
                        tag,
                        want
                        ));
    end
  end
  return n_bad;
endfunction

// members of every flow in stages 0 and 1 from the outputs since index from
function automatic void sg_observe(int from, ref int seen[2][$]);
  int flow;
  for (int s = 0; s < 2; s++) begin
    seen[s].delete();
    foreach (sg_src[i]) seen[s].push_back(-1);
  end
  foreach (sb.outs[i]) begin
    if (sb.outs[i].index < from) continue;
    flow = sent[sb.outs[i].index].tag - 1;
    if (flow < 0) continue;
    for (int s = 0; s < 2; s++) seen[s][flow] = sg_out_tag(sb.outs[i], s) >> 24;
  end
endfunction

// every flow once, in random order
task automatic sg_sweep(output int from);
  int order[$];
  foreach (sg_src[i]) order.push_back(i);
  order.shuffle();
  from = sent.size();
  foreach (order[i]) send_tracked(sg_frame(order[i]));
  drain();
endtask

// Exactly the flows whose bucket got another member show another member,
// and each shows the member its bucket now holds.
task automatic sg_compare_flows(string what, int prior[2][$], int later[2][$],
                                bit [7:0] old_member[2][512], output int n_moved);
  int b;
  bit moved;
  n_moved = 0;
  for (int s = 0; s < 2; s++)
    foreach (sg_src[f]) begin
      b = sg_bucket(drv.active, s, sg_src[f], sg_ptr[s], sg_k[s]);
      moved = old_member[s][b] != sg_member[s][b];
      n_moved += moved;
      check(later[s][f] == sg_member[s][b], $sformatf(
            "%s: flow %0d stage %0d shows member %0d, its bucket %0d holds %0d",
            what,
            f,
            s,
            later[s][f],
            b,
            sg_member[s][b]
            ));
      check((later[s][f] != prior[s][f]) == moved, $sformatf(
            "%s: flow %0d stage %0d member %0d before and %0d after, bucket %0d %s",
            what,
            f,
            s,
            prior[s][f],
            later[s][f],
            b,
            moved ? "rewritten with another member" : "not given another member"
            ));
    end
endtask

// Writes of (stage, word, member) every 16 cycles under one header every two
// cycles. Half the headers come from flows of the bucket written about then.
task automatic sg_rewrite_run(kmap_word_watch watch, int ws[$], int wi[$], bit [7:0] wm[$],
                              output int n_slow);
  int n = ws.size();
  int near[$];
  int k;
  int flow;
  int unsigned t0;
  n_slow = 0;
  for (int i = 0; i < 8 * n + 48; i++) begin
    k = (i + 8 + $urandom_range(16)) / 8 - 2;
    flow = $urandom_range(sg_src.size() - 1);
    if (k >= 0 && k < n && $urandom_range(1)) begin
      near.delete();
      foreach (sg_src[f])
      if (sg_bucket(drv.active, ws[k], sg_src[f], sg_ptr[ws[k]], sg_k[ws[k]]) == wi[k])
        near.push_back(f);
      if (near.size() > 0) flow = near[$urandom_range(near.size()-1)];
    end
    send_tracked(sg_frame(flow));
  end
  k = sb.n_in;
  while (sb.n_in == k) @(negedge clk);
  for (int j = 0; j < n; j++) begin
    t0 = axil_if.cycle;
    sg_rewrite(watch, ws[j], wi[j], wm[j]);
    if (axil_if.cycle > t0 + 16) n_slow++;
    while (axil_if.cycle < t0 + 16) @(negedge clk);
  end
  watch.settle();
  drain();
  watch.flush();
endtask

// counters of every bucket of stage s, read and cleared, against the headers sent to each
task automatic sg_read_counters(string what, int s, int sent_to[512], output bit idle[512]);
  bit [63:0] packets;
  bit [63:0] bytes;
  int st;
  int lo = sg_group_lo(sg_ptr[s], sg_k[s]);
  foreach (idle[j]) idle[j] = 0;
  for (int j = lo; j <= lo + sg_mask(sg_k[s]); j++) begin
    drv.count_read(s, j, 1, packets, bytes, st);
    idle[j] = packets == 0;
    check(packets == sent_to[j] && bytes == SG_HLEN * sent_to[j], $sformatf(
          "%s: stage %0d bucket %0d counts %0d packets and %0d bytes, %0d headers sent to it",
          what,
          s,
          j,
          packets,
          bytes,
          sent_to[j]
          ));
  end
endtask

task automatic t_sel_member();
  kmap_prog p;
  kmap_word_watch watch;
  int n_flow = 192;
  int n_active = 24;
  int from;
  int prior[2][$];
  int later[2][$];
  bit [7:0] old_member[2][512];
  int sent_to[2][512];
  bit idle[2][512];
  int ws[$];
  int wi[$];
  bit [7:0] wm[$];
  int n_slow;
  int n_moved;
  int n_bad = 0;
  int b;
  int st;
  start();
  p = sg_prog();
  drv.install_program(p);
  watch = new(sb, drv);
  sb.hook = watch;
  sb.keep_records = 1;
  sg_flows(n_flow);

  // four members over 64 buckets in stage 0 and over 32 in stage 1
  sg_fill(0, 0, 6, 4, 0);
  sg_entry(0, 0, 6, 0);
  sg_fill(1, 64, 5, 4, 0);
  sg_entry(1, 64, 5, 64);

  // every flow once, and the counters taken back to zero
  sg_sweep(from);
  sg_observe(from, prior);
  for (int s = 0; s < 2; s++) begin
    foreach (sent_to[s][j]) sent_to[s][j] = 0;
    foreach (sg_src[f]) sent_to[s][sg_bucket(p, s, sg_src[f], sg_ptr[s], sg_k[s])]++;
    sg_read_counters("sweep", s, sent_to[s], idle[s]);
  end

  // a few active flows, then the counters show which buckets were idle
  for (int s = 0; s < 2; s++) foreach (sent_to[s][j]) sent_to[s][j] = 0;
  for (int i = 0; i < 8 * n_active; i++) begin
    b = $urandom_range(n_active - 1);
    send_tracked(sg_frame(b));
    for (int s = 0; s < 2; s++) sent_to[s][sg_bucket(p, s, sg_src[b], sg_ptr[s], sg_k[s])]++;
  end
  drain();
  for (int s = 0; s < 2; s++) sg_read_counters("active flows", s, sent_to[s], idle[s]);

  // member 9 takes up to 16 idle buckets of stage 0 and 8 of stage 1
  for (int s = 0; s < 2; s++) begin
    int n = 0;
    foreach (idle[s][j])
    if (idle[s][j] && n < 16 / (s + 1)) begin
      ws.push_back(s);
      wi.push_back(j);
      wm.push_back(9);
      n++;
    end
  end
  check(ws.size() == 24, $sformatf("%0d idle buckets found for the new member", ws.size()));
  old_member[0] = sg_member[0];
  old_member[1] = sg_member[1];
  sg_rewrite_run(watch, ws, wi, wm, n_slow);
  check(n_slow == 0, $sformatf("%0d bucket writes of the addition took over 16 cycles", n_slow));
  sg_sweep(from);
  sg_observe(from, later);
  sg_compare_flows("addition", prior, later, old_member, n_moved);
  $display("sel_member: addition rewrote %0d idle buckets, %0d flow stages moved", ws.size(),
           n_moved);
  for (int f = 0; f < n_active; f++)
    for (int s = 0; s < 2; s++)
      check(later[s][f] == prior[s][f], $sformatf(
            "addition: active flow %0d moved in stage %0d", f, s));

  // member 2 leaves, its buckets go to the others in turn, in random order
  prior = later;
  ws.delete();
  wi.delete();
  wm.delete();
  for (int s = 0; s < 2; s++)
    for (int j = 0; j < 512; j++)
      if (sg_member[s][j] == 2) begin
        ws.push_back(s);
        wi.push_back(j);
      end
  for (int i = ws.size() - 1; i > 0; i--) begin
    int r = $urandom_range(i);
    int t = ws[i];
    ws[i] = ws[r];
    ws[r] = t;
    t = wi[i];
    wi[i] = wi[r];
    wi[r] = t;
  end
  foreach (ws[i]) wm.push_back((i % 4 == 0) ? 1 : (i % 4 == 1) ? 3 : (i % 4 == 2) ? 4 : 9);
  old_member[0] = sg_member[0];
  old_member[1] = sg_member[1];
  sg_rewrite_run(watch, ws, wi, wm, n_slow);
  check(n_slow == 0, $sformatf("%0d bucket writes of the removal took over 16 cycles", n_slow));
  sg_sweep(from);
  sg_observe(from, later);
  sg_compare_flows("removal", prior, later, old_member, n_moved);
  $display("sel_member: removal rewrote %0d buckets, %0d flow stages moved", ws.size(), n_moved);
  for (int s = 0; s < 2; s++)
    foreach (later[s][f])
      check(later[s][f] != 2, $sformatf("removal: flow %0d stage %0d still on member 2", f, s));

  foreach (sb.outs[i]) n_bad += sg_check_out(sb.outs[i], 2);
  drv.rd(REG_STATUS, st, 1);
  check(!st[ST_CMD_REFUSED], "a bucket write was refused");
  $display(
      "sel_member: %0d bucket writes, %0d headers met one and read the old word, %0d the new word, %0d words taken at completion, %0d tag errors",
      watch.n_write, watch.n_old, watch.n_new, watch.n_due, n_bad);
  check(watch.n_old > 0 && watch.n_new > 0,
        "no header met a bucket write with both outcomes seen in the run");
  sb.hook = null;
endtask

// group history of one stage for sg_resize: a header may use the group in
// force before a rewrite or after it, within the rewrite's window
int sg_rs_ptr[8][$];
int sg_rs_k[8][$];
int unsigned sg_rs_start[8][$];
int unsigned sg_rs_done[8][$];

function automatic void sg_rs_note(int s, int ptr, int k, int unsigned start, int unsigned done);
  sg_rs_ptr[s].push_back(ptr);
  sg_rs_k[s].push_back(k);
  sg_rs_start[s].push_back(start);
  sg_rs_done[s].push_back(done);
endfunction

// which group the header used in stage s, -1 for none it could have used
function automatic int sg_rs_group(kmap_out r, int s, int flow);
  int unsigned at = r.pacc + LAT_PRS + LAT_STAGE * s + 2;
  bit [31:0] tag = sg_out_tag(r, s);
  int want;
  for (int g = 0; g < sg_rs_ptr[s].size(); g++) begin
    if (g > 0 && sg_rs_start[s][g] > at) continue;
    if (g + 1 < sg_rs_ptr[s].size() && sg_rs_done[s][g+1] + 2 <= at) continue;
    want = sg_bucket(drv.active, s, sg_src[flow], sg_rs_ptr[s][g], sg_rs_k[s][g]);
    if (tag == sg_tag(s, want, sg_member[s][want], sg_version[s][want])) return g;
  end
  return -1;
endfunction

task automatic t_sel_resize();
  kmap_prog p;
  kmap_word_watch watch;
  int n_flow = 256;
  int plan_ptr[2][6] = '{'{0, 64, 32, 128, 197, 256}, '{0, 64, 8, 128, 16, 256}};
  int plan_k[2][6] = '{'{4, 5, 2, 6, 3, 8}, '{3, 5, 2, 7, 0, 12}};
  int way;
  int unit;
  int index;
  int lo;
  int g;
  int flow;
  int n_bad = 0;
  int n_used[2][2] = '{'{0, 0}, '{0, 0}};
  int unsigned t_start;
  int st;
  bit [47:0] imm;
  bit [182:0] word;
  bit [127:0] key;
  start();
  p = sg_prog();
  drv.install_program(p);
  watch = new(sb, drv);
  sb.hook = watch;
  sb.keep_records = 1;
  sg_flows(n_flow);
  for (int s = 0; s < 2; s++) begin
    sg_rs_ptr[s].delete();
    sg_rs_k[s].delete();
    sg_rs_start[s].delete();
    sg_rs_done[s].delete();
    sg_fill(s, plan_ptr[s][0], plan_k[s][0], 8, 1);
    sg_entry(s, plan_ptr[s][0], plan_k[s][0], 0);
    sg_rs_note(s, plan_ptr[s][0], plan_k[s][0], 0, 0);
  end

  // one header every two cycles for the whole run
  sg_stop = 0;
  fork
    while (!sg_stop) begin
      if (src.q.size() < 4) send_tracked(sg_frame($urandom_range(n_flow - 1)));
      @(negedge clk);
    end
  join_none
  wait_cycles(100);

  // each step writes the new buckets elsewhere and then rewrites the one entry
  for (int step = 1; step < 6; step++)
    for (int s = 0; s < 2; s++) begin
      sg_fill(s, plan_ptr[s][step], plan_k[s][step], 8, 1);
      wait_cycles(40);
      t_start = sb.pc;
      imm = sg_imm(plan_ptr[s][step], plan_k[s][step], sg_ternary_stage(s) ? SELS_HASH0 : SELS_CONT,
                   0);
      if (sg_ternary_stage(s)) begin
        drv.tern_write(
            s, 0, tern_data(
            sg_tern_key(p, s, SG_AGG_MAC), {32'h0, 48'hFFFF_FFFF_FFFF}, '0, '0, 1, SG_I_GROUP, imm
            ));
      end else begin
        key = sg_exact_key(p, s, SG_AGG_MAC);
        void'(drv.find(s, key, way, unit, index));
        word = entry_word_imm(key, p.key_bytes(s), imm, SG_I_GROUP);
        lo = sg_group_lo(plan_ptr[s][step], plan_k[s][step]);
        g = sg_group_lo(sg_ptr[s], sg_k[s]);
        watch.write(s, unit, index, word, 2, sg_tag_at(s), 32'h0000_0FFF, {20'h0, 3'(SG_XAD), 9'(lo)
                    }, {20'h0, 3'(SG_XAD), 9'(lo + sg_mask(plan_k[s][step]))}, {
                    20'h0, 3'(SG_XAD), 9'(g)}, {20'h0, 3'(SG_XAD), 9'(g + sg_mask(sg_k[s]))});
        drv.tword[s][way][index] = word;
        watch.settle();
      end
      sg_rs_note(s, plan_ptr[s][step], plan_k[s][step], t_start, sb.pc);
      sg_ptr[s] = plan_ptr[s][step];
      sg_k[s]   = plan_k[s][step];

      // the model has taken the rewrite before the next command goes to it
      for (int i = 0; i < 2000 && watch.late.size() > 0; i++) @(negedge clk);
      check(watch.late.size() == 0, "an exact entry rewrite was never taken by the model");
      wait_cycles(200);
    end
  sg_stop = 1;
  drain();
  watch.flush();

  foreach (sb.outs[i]) begin
    flow = sent[sb.outs[i].index].tag - 1;
    for (int s = 0; s < 2; s++) begin
      g = sg_rs_group(sb.outs[i], s, flow);
      if (g < 0) begin
        n_bad++;
        if (n_bad <= 10)
          kmap_log::error($sformatf(
                          "header %0d flow %0d stage %0d tag %08h fits neither group of its time",
                          sb.outs[i].index,
                          flow,
                          s,
                          sg_out_tag(
                              sb.outs[i], s
                          )
                          ));
        continue;
      end

      // a header inside a rewrite's window counts as old or new
      if (g + 1 < sg_rs_ptr[s].size() && sg_rs_start[s][g+1] <= sb.outs[i].pacc + LAT_PRS + LAT_STAGE * s + 2)
        n_used[s][0]++;
      else if (g > 0 && sg_rs_done[s][g] + 2 > sb.outs[i].pacc + LAT_PRS + LAT_STAGE * s + 2)
        n_used[s][1]++;
    end
  end
  $display(
      "sel_resize: %0d headers, %0d entry rewrites, in the windows ternary %0d old and %0d new, exact %0d old and %0d new",
      sb.outs.size(), 2 * 5, n_used[0][0], n_used[0][1], n_used[1][0], n_used[1][1]);
  check(n_bad == 0, $sformatf("%0d header stages fit neither group", n_bad));
  check(sb.n_in == sb.outs.size(), $sformatf("%0d headers in, %0d out", sb.n_in, sb.outs.size()));
  check(sb.last_acc - sb.first_acc == 2 * (sb.n_in - 1), $sformatf(
        "%0d headers took %0d cycles", sb.n_in, sb.last_acc - sb.first_acc + 2));
  drv.rd(REG_STATUS, st, 1);
  check(!st[ST_CMD_REFUSED], "a command was refused");
  sb.hook = null;
endtask

// every stage hits its group, one header every two cycles, a bucket rewrite every 16 cycles
task automatic t_sel_throughput();
  kmap_prog p;
  kmap_word_watch watch;
  int n_frame = 6000;
  int n_flow = 512;
  int k_of[8] = '{6, 5, 8, 3, 4, 7, 2, 5};
  int n_write = 0;
  int n_slow = 0;
  int n_bad = 0;
  int unsigned t0;
  int s;
  int j;
  int st;
  start();
  p = sg_prog();
  drv.install_program(p);
  watch = new(sb, drv);
  sb.hook = watch;
  sb.keep_records = 1;
  sg_flows(n_flow);
  for (int t = 0; t < STAGES; t++) begin
    sg_fill(t, 64 * (t % 4), k_of[t], 8, 1);
    sg_entry(t, 64 * (t % 4), k_of[t], 64 * (t % 4));
  end
  wait_cycles(50);

  for (int i = 0; i < n_frame; i++) send_tracked(sg_frame($urandom_range(n_flow - 1)));
  while (sb.n_in == 0) @(negedge clk);
  while (sb.n_in < n_frame - 40) begin
    t0 = axil_if.cycle;
    s  = n_write % STAGES;
    j  = sg_group_lo(sg_ptr[s], sg_k[s]) + $urandom_range(sg_mask(sg_k[s]));
    sg_rewrite(watch, s, j, 8'($urandom_range(8, 1)));
    n_write++;
    if (axil_if.cycle > t0 + 16) n_slow++;
    while (axil_if.cycle < t0 + 16) @(negedge clk);
  end
  watch.settle();
  drain();
  watch.flush();

  foreach (sb.outs[i]) n_bad += sg_check_out(sb.outs[i], STAGES);
  drv.rd(REG_STATUS, st, 1);
  check(!st[ST_CMD_REFUSED], "a bucket write was refused");
  $display(
      "sel_throughput: %0d headers accepted in %0d cycles, %0d checked, %0d bucket writes, %0d met with the old word and %0d with the new",
      sb.n_in, sb.last_acc - sb.first_acc + 2, sb.n_out, watch.n_write, watch.n_old, watch.n_new);
  check(sb.n_in == n_frame && sb.last_acc - sb.first_acc == 2 * (n_frame - 1), $sformatf(
        "%0d headers took %0d cycles", sb.n_in, sb.last_acc - sb.first_acc + 2));
  check(sb.n_out == n_frame, $sformatf("%0d of %0d headers checked", sb.n_out, n_frame));
  check(sb.n_lat_exact == n_frame, $sformatf("%0d of %0d latencies exact", sb.n_lat_exact, n_frame
        ));
  check(n_slow == 0, $sformatf("%0d of %0d bucket writes took over 16 cycles", n_slow, n_write));
  check(n_bad == 0, $sformatf("%0d header stages showed a bucket other than predicted", n_bad));
  sb.hook = null;
endtask

task automatic sel_traffic_test(input string name, output bit found);
  found = 1;
  case (name)
    "sel_member": t_sel_member();
    "sel_resize": t_sel_resize();
    "sel_throughput": t_sel_throughput();
    default: found = 0;
  endcase
endtask
