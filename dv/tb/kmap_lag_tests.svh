// zonal program with the two 10 Gb/s ports aggregated

`include "zonal_lag_tables.svh"

localparam int ZL_STAGES = ZL_STAGE + 1;
localparam int ZL_HASH_CONT = 19;
localparam int ZL_REST_CONT = 20;
localparam int ZL_I_MEMBER = 0;
localparam int ZL_AD_UNIT = 0;
localparam int ZL_COUNT_UNIT = 1;

// Every action of the firewall stage writes hash h1 of the flow key into H19,
// stage 4 keeps the portmap without the aggregated ports in H20, and a
// ternary group entry of stage 5 ORs the member of its bucket into it.
function automatic bit [23:0] zl_hash_slot();
  return op(cont_h(ZL_HASH_CONT), OPC_SET, 0, KIND_CONST, (1 << OPB_HASH_SEL) | 1);
endfunction

function automatic kmap_prog zonal_lag_prog();
  kmap_prog p = zonal_prog();
  bit [7:0] lz[16];
  int fw_instr[4] = '{ZN_FW_I_ACL, ZN_FW_I_DENY, ZN_FW_I_OPEN, ZN_FW_I_CHECK};
  int slot;

  // flow hash in the firewall stage
  p.hash_sel[ZN_FW][1] = ZL_HASH_SEL;
  p.seed[ZN_FW][1] = ZL_HASH_SEED;
  foreach (fw_instr[i]) begin
    slot = 0;
    while (p.instr[ZN_FW][fw_instr[i]][24*slot+OPF_EN]) slot++;
    p.instr[ZN_FW][fw_instr[i]][24*slot+:24]   = zl_hash_slot();
    p.act_ctl[ZN_FW][fw_instr[i]][CTL_HASH_OP] = 1'b1;
  end
  p.def_instr[ZN_FW][0+:24] = zl_hash_slot();
  p.def_ctl[ZN_FW][CTL_HASH_OP] = 1'b1;

  // forwarded headers keep the portmap without the aggregated ports
  p.def_instr[ZN_POLICE][0+:24] = op(cont_h(ZL_REST_CONT), OPC_AND, 12, KIND_CONST, 0);
  p.def_instr[ZN_POLICE][INS_CONST0_LO+:32] = ~32'(ZL_PORTS);

  // member selection for headers not dropped
  for (int j = 0; j < 16; j++) lz[j] = LANE_ZERO;
  p.xlane[ZL_STAGE] = lz;
  p.seq_ctrl[ZL_STAGE] = 1 << SEQC_TEN;
  p.gw_mode[ZL_STAGE] = GWM_C0 | (2 << 2) | (1 << 6);
  p.gw_sel[ZL_STAGE][0] = cont_b(4) | (GW_EQ << 8);
  p.gw_mask[ZL_STAGE][0] = 32'h1;
  p.gw_const[ZL_STAGE][0] = 0;
  p.tlane[ZL_STAGE] = zl_lanes();
  p.seq_sel[ZL_STAGE] = cont_h(ZL_HASH_CONT);
  p.roles[ZL_STAGE] = (ROLE_TAD << (4 * ZL_AD_UNIT)) | (ROLE_COUNT << (4 * ZL_COUNT_UNIT));
  p.instr[ZL_STAGE][ZL_I_MEMBER][0+:24] = op(cont_h(12), OPC_OR, ZL_REST_CONT, KIND_AD, 0);
  p.act_ctl[ZL_STAGE][ZL_I_MEMBER] = (1 << CTL_AD_EN) | ctl_cnt(SRC_IMM);
  return p;
endfunction

function automatic tlane_t zl_lanes();
  tlane_t lane;
  foreach (lane[j]) lane[j] = LANE_ZERO;
  for (int i = 0; i < 2; i++) lane[i] = phv_byte(cont_h(12), i);
  return lane;
endfunction

function automatic bit [79:0] zl_tern(bit [15:0] portmap);
  bit [7:0] phv[PHV_BYTES];
  phv_clear(phv);
  set_cont(phv, cont_h(12), portmap);
  return tern_key(zl_lanes(), phv);
endfunction

task automatic zonal_lag_setup();
  bit [47:0] imm = imm_of(ZL_BASE, 0, 0, ZL_COUNT_BASE);

  drv.install_program(zonal_lag_prog());
  zonal_install();
  if (STAGES < ZL_STAGES) return;

  // buckets, then the group entry on any portmap that names both ports
  for (int b = 0; b < ZL_BUCKETS; b++)
    drv.mem_write(ZL_STAGE, ZL_AD_UNIT, ZL_BASE + b, {167'h0, ZL_BUCKET_PORT[b]});
  imm[EXT_SEL_K_LO+:EXT_SEL_K_W] = ZL_K;
  imm[EXT_SEL_SRC_LO+:EXT_SEL_SRC_W] = SELS_CONT;
  drv.tern_write(ZL_STAGE, 0, tern_data(
                 zl_tern(ZL_PORTS), zl_tern(ZL_PORTS), 0, 0, 1, ZL_I_MEMBER, imm));
endtask

task automatic t_zonal_lag();
  string in_pcap;
  string out_dir;
  string path;
  string line;
  int h;
  int hs;
  int fd;
  int len;
  int n;
  longint ts;
  longint v0;
  longint v1;
  longint v2;
  longint v3;
  longint w[6];
  byte unsigned frame_buf[KP_MAX_FRAME];
  byte unsigned want[KP_MAX_FRAME];
  kmap_frame f;
  kmap_out r;
  bit [15:0] member;
  bit [15:0] flow_member[int];
  int member_flows[bit [15:0]];
  int member_frames[bit [15:0]];
  longint member_counted[bit [15:0]];
  bit [63:0] packets;
  bit [63:0] octets;
  int st;
  int n_desc = 0;
  int n_frame = 0;
  int n_forwarded = 0;
  int n_selected = 0;

  start();
  zonal_lag_setup();
  sb.keep_records = 1;
  if (!$value$plusargs("pcap=%s", in_pcap)) in_pcap = "dv/tests/cases/zonal_lag_in.pcap";
  if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "build/test";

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
  end
  if (h >= 0) kp_close(h);
  if (hs >= 0) kp_close(hs);
  $display("zonal_lag: %0d frames from %s", sent.size(), in_pcap);
  drain();
  check(sb.outs.size() == sent.size(), $sformatf(
        "%0d outputs for %0d frames", sb.outs.size(), sent.size()));

  // the generator's files describe the stages of this program only
  if (STAGES < ZL_STAGES) begin
    $display("zonal_lag: %0d stages, generator expectations and state not compared", STAGES);
    return;
  end

  // descriptors, and one member for every flow
  path = "dv/tests/cases/zonal_lag_expected.txt";
  fd   = $fopen(path, "r");
  check(fd != 0, {"cannot read ", path});
  foreach (ZL_BUCKET_PORT[b]) begin
    member_flows[ZL_BUCKET_PORT[b]]   = 0;
    member_frames[ZL_BUCKET_PORT[b]]  = 0;
    member_counted[ZL_BUCKET_PORT[b]] = 0;
  end
  foreach (sb.outs[i]) begin
    if (fd == 0) break;
    do if (!$fgets(line, fd)) line = ""; while (line.len() > 0 && line[0] == "#");
    if ($sscanf(line, "%d %h %h %d %d %d", w[0], w[1], w[2], w[3], w[4], w[5]) != 6) begin
      check(0, $sformatf("%s ends or is short before output %0d", path, i));
      break;
    end
    r = sb.outs[i];
    n_desc++;
    check(
        r.desc[DSC_DROP] == w[0][0] && r.desc[DSC_REASON_LO+:8] == w[1][7:0] &&
            r.desc[DSC_PORTMAP_LO+:16] == w[2][15:0] && r.desc[DSC_QUEUE_LO+:4] == w[3][3:0],
        $sformatf(
        "output %0d descriptor %032h, generator drop %0d reason %02h portmap %04h queue %0d bucket %0d",
        i,
        r.desc,
        w[0],
        w[1],
        w[2],
        w[3],
        w[4]
        ));
    if (w[4] < 0) continue;

    member = r.desc[DSC_PORTMAP_LO+:16] & ZL_PORTS;
    n_selected++;
    check($countones(member) == 1, $sformatf(
          "output %0d of flow %0d leaves with portmap %04h, not one member",
          i,
          w[5],
          r.desc[DSC_PORTMAP_LO+:16]
          ));
    check(member_flows.exists(member) && member == ZL_BUCKET_PORT[w[4]], $sformatf(
          "output %0d of flow %0d takes member %04h, bucket %0d holds %04h",
          i,
          w[5],
          member,
          w[4],
          ZL_BUCKET_PORT[w[4]]
          ));
    if (!flow_member.exists(w[5])) begin
      flow_member[w[5]] = member;
      member_flows[member]++;
    end else
      check(flow_member[w[5]] == member, $sformatf(
            "flow %0d moved from member %04h to %04h at output %0d",
            w[5],
            flow_member[w[5]],
            member,
            i
            ));
    member_frames[member]++;
  end
  if (fd != 0) begin
    do if (!$fgets(line, fd)) line = ""; while (line.len() > 0 && line[0] == "#");
    check(line.len() == 0, {path, " holds more frames than the outputs"});
    $fclose(fd);
  end
  check(n_desc == sb.outs.size(), $sformatf(
        "%0d of %0d descriptors compared with the generator", n_desc, sb.outs.size()));

  // forwarded frames against the generator, written for tshark
  h  = kp_open_write({out_dir, "/zonal_lag_out.pcap"});
  hs = kp_open_read("dv/tests/cases/zonal_lag_expected.pcap");
  check(h >= 0 && hs >= 0, "cannot write the output pcap or read the expected one");
  foreach (sb.outs[i]) begin
    r = sb.outs[i];
    if (r.desc[DSC_DROP]) continue;
    f = sent[r.index];
    n = 0;
    for (int k = 0; k < r.len; k++) frame_buf[n++] = r.bytes[k];
    for (int k = r.desc[DSC_PEND_LO+:8]; k < f.data.size() && n < KP_MAX_FRAME; k++)
    frame_buf[n++] = f.data[k];
    if (h >= 0) kp_write(h, frame_buf, n, f.ts);
    n_forwarded++;
    if (hs < 0) continue;
    if (kp_read(hs, want, KP_MAX_FRAME, len, ts) != 1) begin
      check(0, $sformatf("expected pcap ends before output %0d", i));
      continue;
    end
    n_frame++;
    begin
      bit same = (len == n);
      for (int k = 0; k < n && same; k++) if (want[k] != frame_buf[k]) same = 0;
      check(same, $sformatf("output %0d differs from the generator's expected frame", i));
    end
  end
  if (h >= 0) kp_close(h);
  if (hs >= 0) begin
    check(kp_read(hs, want, KP_MAX_FRAME, len, ts) == 0,
          "expected pcap holds more frames than were forwarded");
    kp_close(hs);
  end
  check(n_frame == n_forwarded, $sformatf(
        "%0d of %0d forwarded frames compared with the generator", n_frame, n_forwarded));

  // counters, cells, meters and buckets against the model and the generator
  zonal_state_check("dv/tests/cases/zonal_lag_state.txt");

  // the bucket counters of each member add up to its frames
  for (int b = 0; b < ZL_BUCKETS; b++) begin
    drv.count_read(ZL_STAGE, ZL_COUNT_BASE + b, 0, packets, octets, st);
    member_counted[ZL_BUCKET_PORT[b]] += packets;
  end
  foreach (member_counted[m])
    check(member_counted[m] == member_frames[m], $sformatf(
          "bucket counters of member %04h hold %0d packets, %0d frames left on it",
          m,
          member_counted[m],
          member_frames[m]
          ));

  // the members share the flows
  $display(
      "zonal_lag: %0d descriptors and %0d frames compared, %0d frames of %0d flows selected a member",
      n_desc, n_frame, n_selected, flow_member.num());
  foreach (member_flows[m]) begin
    $display("zonal_lag: member %04h, %0d flows, %0d frames", m, member_flows[m], member_frames[m]);
    check(3 * member_flows[m] >= flow_member.num(), $sformatf(
          "member %04h has %0d of %0d flows, under a third", m, member_flows[m], flow_member.num()
          ));
  end
  check(member_flows.num() == 2, "the buckets do not hold exactly two members");
endtask
