// The tests are class methods because Verilator inlines module tasks into the
// initial block that calls them, and that one function took most of the build.
// The class is included inside tb_top, so it reaches clk and rst_n by name.
class kmap_bench;
  virtual kmap_axis_if in_if;
  virtual kmap_axis_if egr_if;
  virtual kmap_axis_if out_if;
  virtual kmap_axil_if axil_if;
  virtual kmap_obs_if obs_if;

  kmap_axis_source src;
  kmap_axis_source esrc;
  kmap_axis_sink sink;
  kmap_axil_master bus;
  kmap_scoreboard sb;
  kmap_driver drv;

  function new(virtual kmap_axis_if in_if, virtual kmap_axis_if out_if,
               virtual kmap_axil_if axil_if, virtual kmap_obs_if obs_if);
    this.in_if = in_if;
    this.out_if = out_if;
    this.axil_if = axil_if;
    this.obs_if = obs_if;
    src = new(in_if);
    sink = new(out_if);
    bus = new(axil_if);
    sb = new(in_if, out_if, obs_if);
    sb.av = axil_if;
    drv = new(bus, sb);
  endfunction

  // the egress input, its source and the grant checker
  function void attach_egress(virtual kmap_axis_if egr_if);
    this.egr_if = egr_if;
    esrc = new(egr_if);
    esrc.egress = 1;
    sb.attach_egress(egr_if);
  endfunction

  // zonal program
  typedef bit [7:0] tlane_t[10];

  localparam int ST_ETH = 1;
  localparam int ST_VLAN1 = 2;
  localparam int ST_VLAN2 = 3;
  localparam int ST_IP = 4;
  localparam int ST_L4 = 5;
  localparam int H_ETH = 0;
  localparam int H_VLAN1 = 1;
  localparam int H_VLAN2 = 2;
  localparam int H_IPV4 = 3;
  localparam int H_TCP = 4;
  localparam int H_UDP = 5;
  localparam int ZN_AD_FLOW = 64;
  localparam bit [7:0] ACL_REASON = 8'h20;
  localparam int ZN_STAGES = 5;
  localparam int ZN_VLAN = 0;
  localparam int ZN_L2 = 1;
  localparam int ZN_L3 = 2;
  localparam int ZN_FW = 3;
  localparam int ZN_POLICE = 4;
  localparam int ZN_METER_UNIT = 3;
  localparam int ZN_REG_UNIT = 4;
  localparam int ZN_FW_COUNT_UNIT = 5;
  localparam int ZN_PORT_COUNT_UNIT = 2;
  localparam int ZN_POLICE_I_RED = 0;
  localparam int ZN_POLICE_I_STATE = 1;
  localparam int ZN_SFU_OPEN = 0;
  localparam int ZN_SFU_CHECK = 1;

  // Container assignment of the zonal program. Every header byte is covered,
  // because the deparser writes zero into a byte that no container covers.
  //   ETH    W0 dst[0:3], H0 dst[4:5], W1 src[0:3], H1 src[4:5], H2 ethertype
  //   VLAN   H3 TCI and H4 ethertype (outer), H5 and H6 (inner)
  //   IPv4   W2, W3, B0 ttl, B1 protocol, H7 checksum, W4 src, W5 dst
  //   TCP    H8 sport, H9 dport, W6 to W9 (TCP flags in byte 1 of W8)
  //   UDP    H10 sport, H11 dport, W10
  //   meta   B2 ingress port
  //   work   H12 portmap, B3 queue, B4 flags, B5 reason, B7 meter color,
  //          B9 firewall verdict, H13 received VID, H15 and H16 the L4
  //          ports of either protocol, W11 and W12 the lower and higher
  //          address, H17 and H18 the lower and higher port
  //
  // A VID cannot be cut out of the TCI by the byte crossbar, so the VLAN
  // stage runs first and every one of its actions prepares H13, H15 and H16
  // from the PHV as received. The L2 stage after it matches the received VID
  // and orders the flow's addresses and ports, so that both directions of a
  // connection share one exact key, one hash and one stateful cell. Stage 4
  // turns the meter color and the firewall verdict into drops, because a
  // color or stateful result is merged after the VLIW results of its own
  // stage. Stages 5 to 7 are bypassed.
  function automatic bit [511:0] zn_prep(bit [511:0] w, int slot);
    w[24*slot+:24] = op(cont_h(13), OPC_AND, 3, KIND_CONST, 0);
    w[24*(slot+1)+:24] = op(cont_h(15), OPC_OR, 8, KIND_CONT, 10);
    w[24*(slot+2)+:24] = op(cont_h(16), OPC_OR, 9, KIND_CONT, 11);
    w[INS_CONST0_LO+:32] = 32'h0FFF;
    return w;
  endfunction

  function automatic bit [511:0] zn_order(bit [511:0] w, int slot);
    w[24*slot+:24] = op(cont_w(11), OPC_MIN, 4, KIND_CONT, 5);
    w[24*(slot+1)+:24] = op(cont_w(12), OPC_MAX, 4, KIND_CONT, 5);
    w[24*(slot+2)+:24] = op(cont_h(17), OPC_MIN, 15, KIND_CONT, 16);
    w[24*(slot+3)+:24] = op(cont_h(18), OPC_MAX, 15, KIND_CONT, 16);
    return w;
  endfunction

  function automatic bit [511:0] zn_drop(bit [7:0] reason);
    bit [511:0] w = '0;
    w[0+:24] = op(cont_b(4), OPC_SET, 0, KIND_IMM, 1);
    w[24+:24] = op(cont_b(5), OPC_SET, 0, KIND_CONST, 0);
    w[INS_CONST0_LO+:32] = reason;
    return w;
  endfunction

  function automatic kmap_prog zonal_prog();
    kmap_prog p = new();
    bit [7:0] lz[16];
    bit [31:0] meter_ctl = ctl_mtr(SRC_CONT);
    bit [31:0] fw_count = ctl_cnt(SRC_IMM);
    bit [31:0] port_count = ctl_cnt(SRC_CONT);

    p.prs_start = ST_ETH | (12 << 8);
    p.prs_pace = 4 | (62 << 8);
    p.prs_ipv4 = 1 << H_IPV4;
    p.hlen[H_ETH] = 14;
    p.hlen[H_VLAN1] = 4;
    p.hlen[H_VLAN2] = 4;
    p.hlen[H_IPV4] = 20;
    p.hlen[H_TCP] = 20;
    p.hlen[H_UDP] = 8;

    // parse graph
    p.parser_entry(0, ST_ETH, 32'h8100_0000, 32'hFFFF_0000, parser_result(ST_VLAN1, H_ETH, 1, 0, 2
                   ));
    p.parser_entry(1, ST_ETH, 32'h0800_0000, 32'hFFFF_0000, parser_result(ST_IP, H_ETH, 1, 0, 0));
    p.parser_entry(2, ST_ETH, 32'h0, 32'h0, parser_result(0, H_ETH, 1, 1, 0));
    p.parser_entry(3, ST_VLAN1, 32'h8100_0000, 32'hFFFF_0000, parser_result(
                   ST_VLAN2, H_VLAN1, 1, 0, 2));
    p.parser_entry(4, ST_VLAN1, 32'h0800_0000, 32'hFFFF_0000, parser_result(ST_IP, H_VLAN1, 1, 0, 0
                   ));
    p.parser_entry(5, ST_VLAN1, 32'h0, 32'h0, parser_result(0, H_VLAN1, 1, 1, 0));
    p.parser_entry(6, ST_VLAN2, 32'h0800_0000, 32'hFFFF_0000, parser_result(ST_IP, H_VLAN2, 1, 0, 0
                   ));
    p.parser_entry(7, ST_VLAN2, 32'h0, 32'h0, parser_result(0, H_VLAN2, 1, 1, 0));
    p.parser_entry(8, ST_IP, 32'h4500_0000, 32'hFF00_0000, parser_result(ST_L4, H_IPV4, 1, 0, -11));
    p.parser_entry(9, ST_IP, 32'h0, 32'h0, parser_result(0, H_IPV4, 1, 1, 0));
    p.parser_entry(10, ST_L4, 32'h0600_0000, 32'hFF00_0000, parser_result(0, H_TCP, 1, 1, 0));
    p.parser_entry(11, ST_L4, 32'h1100_0000, 32'hFF00_0000, parser_result(0, H_UDP, 1, 1, 0));
    p.parser_entry(12, ST_L4, 32'h0, 32'h0, parser_result(0, 0, 0, 1, 0));

    // field map
    p.fmap[cont_w(0)] = fmap_entry(H_ETH, 0);
    p.fmap[cont_h(0)] = fmap_entry(H_ETH, 4);
    p.fmap[cont_w(1)] = fmap_entry(H_ETH, 6);
    p.fmap[cont_h(1)] = fmap_entry(H_ETH, 10);
    p.fmap[cont_h(2)] = fmap_entry(H_ETH, 12);
    p.fmap[cont_h(3)] = fmap_entry(H_VLAN1, 0);
    p.fmap[cont_h(4)] = fmap_entry(H_VLAN1, 2);
    p.fmap[cont_h(5)] = fmap_entry(H_VLAN2, 0);
    p.fmap[cont_h(6)] = fmap_entry(H_VLAN2, 2);
    p.fmap[cont_w(2)] = fmap_entry(H_IPV4, 0);
    p.fmap[cont_w(3)] = fmap_entry(H_IPV4, 4);
    p.fmap[cont_b(0)] = fmap_entry(H_IPV4, 8);
    p.fmap[cont_b(1)] = fmap_entry(H_IPV4, 9);
    p.fmap[cont_h(7)] = fmap_entry(H_IPV4, 10);
    p.fmap[cont_w(4)] = fmap_entry(H_IPV4, 12);
    p.fmap[cont_w(5)] = fmap_entry(H_IPV4, 16);
    p.fmap[cont_h(8)] = fmap_entry(H_TCP, 0);
    p.fmap[cont_h(9)] = fmap_entry(H_TCP, 2);
    p.fmap[cont_w(6)] = fmap_entry(H_TCP, 4);
    p.fmap[cont_w(7)] = fmap_entry(H_TCP, 8);
    p.fmap[cont_w(8)] = fmap_entry(H_TCP, 12);
    p.fmap[cont_w(9)] = fmap_entry(H_TCP, 16);
    p.fmap[cont_h(10)] = fmap_entry(H_UDP, 0);
    p.fmap[cont_h(11)] = fmap_entry(H_UDP, 2);
    p.fmap[cont_w(10)] = fmap_entry(H_UDP, 4);
    p.fmap[cont_b(2)] = fmap_entry(0, MDB_PORT, 1);

    // deparser
    p.dep_ctrl = 1;
    for (int j = 0; j <= H_UDP; j++) p.dep_order[j] = 8'h80 | j[7:0];
    p.dsc[0] = 32'h80 | 12;
    p.dsc[2] = 32'h80 | 3;
    p.dsc[3] = 32'h80 | 4;
    p.dsc[4] = 32'h80 | 5;

    for (int j = 0; j < 16; j++) lz[j] = LANE_ZERO;
    for (int s = 0; s < 5; s++) begin
      p.seq_ctrl[s] = 0;
      p.hash_sel[s][0] = 0;
      p.seed[s][0] = 32'h1234_0000 | s;
      p.hash_sel[s][1] = 1;
      p.seed[s][1] = 32'h5678_0000 | (s << 4);
      p.xlane[s] = lz;
    end

    // stage 0, push on untagged headers by ingress port (exact), pop on tagged ones (ternary), policing
    p.seq_ctrl[ZN_VLAN] = (1 << SEQC_XEN) | (1 << SEQC_TEN);
    p.gw_mode[ZN_VLAN] = GWM_C0 | (2 << 2) | (1 << 4);
    p.gw_sel[ZN_VLAN][0] = cont_h(4) | (GW_NE << 8);
    p.gw_mask[ZN_VLAN][0] = 32'hFFFF;
    p.gw_const[ZN_VLAN][0] = 0;
    p.xlane[ZN_VLAN][0] = phv_byte(cont_b(2), 0);
    p.em_ctrl[ZN_VLAN] = 1;
    p.roles[ZN_VLAN] = 32'h0000_0521 | (ROLE_METER << (4 * ZN_METER_UNIT));
    p.instr[ZN_VLAN][0][0+:24] = op(cont_h(3), OPC_SET, 0, KIND_AD, 0);
    p.instr[ZN_VLAN][0][24+:24] = op(cont_h(4), OPC_COPY, 2, KIND_IMM, 0);
    p.instr[ZN_VLAN][0][48+:24] = op(cont_h(2), OPC_SET, 0, KIND_CONST, 1);
    p.instr[ZN_VLAN][0][INS_CONST1_LO+:32] = 32'h8100;
    p.instr[ZN_VLAN][0][INS_HVSET_LO+:32] = 1 << H_VLAN1;
    p.instr[ZN_VLAN][0] = zn_prep(p.instr[ZN_VLAN][0], 3);
    p.act_ctl[ZN_VLAN][0] = (1 << CTL_AD_EN) | meter_ctl;
    p.instr[ZN_VLAN][1][0+:24] = op(cont_h(2), OPC_COPY, 4, KIND_IMM, 0);
    p.instr[ZN_VLAN][1][INS_HVCLR_LO+:32] = 1 << H_VLAN1;
    p.instr[ZN_VLAN][1] = zn_prep(p.instr[ZN_VLAN][1], 1);
    p.act_ctl[ZN_VLAN][1] = meter_ctl;
    p.def_instr[ZN_VLAN] = zn_prep('0, 0);
    p.def_ctl[ZN_VLAN] = meter_ctl;
    p.tlane[ZN_VLAN] = zn_vlan_lanes();
    p.seq_idx[ZN_VLAN] = cont_b(2) << IDXC_MTR_LO;
    p.mtr_ctl[ZN_VLAN] = (cont_b(7) << MTRC_DST_LO) | (8'h7F << MTRC_PRE_LO);
    p.meter_profile(ZN_VLAN, 0, ZN_MTR_CIR_M, ZN_MTR_PIR_M, ZN_MTR_X, ZN_MTR_CBS, ZN_MTR_PBS, 1, 0);

    // stage 1, L2 on destination MAC and the received VID
    p.seq_ctrl[ZN_L2] = 1 << SEQC_XEN;
    p.gw_mode[ZN_L2]  = 1 << 2;
    for (int i = 0; i < 4; i++) p.xlane[ZN_L2][i] = phv_byte(cont_w(0), i);
    for (int i = 0; i < 2; i++) p.xlane[ZN_L2][4+i] = phv_byte(cont_h(0), i);
    for (int i = 0; i < 2; i++) p.xlane[ZN_L2][6+i] = phv_byte(cont_h(13), i);
    p.em_ctrl[ZN_L2] = 8;
    p.roles[ZN_L2] = 32'h0005_4321;
    p.instr[ZN_L2][0][0+:24] = op(cont_h(12), OPC_SET, 0, KIND_AD, 0);
    p.instr[ZN_L2][0][24+:24] = op(cont_b(3), OPC_SET, 0, KIND_AD, 2);
    p.instr[ZN_L2][0] = zn_order(p.instr[ZN_L2][0], 2);
    p.act_ctl[ZN_L2][0] = 1 << CTL_AD_EN;
    p.def_instr[ZN_L2][0+:24] = op(cont_h(12), OPC_SET, 0, KIND_CONST, 0);
    p.def_instr[ZN_L2][INS_CONST0_LO+:32] = 32'h03FF;
    p.def_instr[ZN_L2] = zn_order(p.def_instr[ZN_L2], 1);

    // stage 2, L3 gateway on IPv4
    p.seq_ctrl[ZN_L3] = 1 << SEQC_XEN;
    p.gw_mode[ZN_L3] = GWM_C0 | (1 << 2) | (1 << 6);
    p.gw_sel[ZN_L3][0] = cont_w(2) | (GW_EQ << 8);
    p.gw_mask[ZN_L3][0] = 32'hF000_0000;
    p.gw_const[ZN_L3][0] = 32'h4000_0000;
    for (int i = 0; i < 4; i++) p.xlane[ZN_L3][i] = phv_byte(cont_w(5), i);
    p.em_ctrl[ZN_L3] = 4;
    p.roles[ZN_L3] = 32'h0005_4321;
    p.instr[ZN_L3][0][0+:24] = op(cont_w(0), OPC_SET, 0, KIND_AD, 0);
    p.instr[ZN_L3][0][24+:24] = op(cont_h(0), OPC_SET, 0, KIND_AD, 4);
    p.instr[ZN_L3][0][48+:24] = op(cont_w(1), OPC_SET, 0, KIND_AD, 6);
    p.instr[ZN_L3][0][72+:24] = op(cont_h(1), OPC_SET, 0, KIND_AD, 10);
    p.instr[ZN_L3][0][96+:24] = op(cont_h(12), OPC_SET, 0, KIND_AD, 12);
    p.instr[ZN_L3][0][120+:24] = op(cont_b(0), OPC_SUB, 0, KIND_IMM, 1);
    p.act_ctl[ZN_L3][0] = 1 << CTL_AD_EN;

    // stage 3, firewall on TCP and UDP: exact 5-tuples in either direction first, then ternary rules
    p.seq_ctrl[ZN_FW] = (1 << SEQC_XEN) | (1 << SEQC_TEN);
    p.gw_mode[ZN_FW] = GWM_OR | (3 << 2);
    p.gw_sel[ZN_FW][0] = cont_b(1) | (GW_EQ << 8);
    p.gw_mask[ZN_FW][0] = 32'hFF;
    p.gw_const[ZN_FW][0] = 6;
    p.gw_sel[ZN_FW][1] = cont_b(1) | (GW_EQ << 8);
    p.gw_mask[ZN_FW][1] = 32'hFF;
    p.gw_const[ZN_FW][1] = 17;
    p.hash_sel[ZN_FW][0] = ZN_FW_HASH_SEL;
    p.seed[ZN_FW][0] = ZN_FW_SEED;
    for (int i = 0; i < 4; i++) p.xlane[ZN_FW][i] = phv_byte(cont_w(11), i);
    for (int i = 0; i < 4; i++) p.xlane[ZN_FW][4+i] = phv_byte(cont_w(12), i);
    p.xlane[ZN_FW][8] = phv_byte(cont_b(1), 0);
    for (int i = 0; i < 2; i++) p.xlane[ZN_FW][9+i] = phv_byte(cont_h(17), i);
    for (int i = 0; i < 2; i++) p.xlane[ZN_FW][11+i] = phv_byte(cont_h(18), i);
    p.em_ctrl[ZN_FW] = 13;
    p.roles[ZN_FW] = 32'h0000_4321 | (ROLE_REG0 << (4 * ZN_REG_UNIT)) | (ROLE_COUNT << (4 * ZN_FW_COUNT_UNIT));
    p.instr[ZN_FW][ZN_FW_I_ACL] = zn_drop(ZN_RSN_ACL);
    p.instr[ZN_FW][ZN_FW_I_DENY] = zn_drop(ZN_RSN_DENY);
    p.act_ctl[ZN_FW][ZN_FW_I_ACL] = fw_count;
    p.act_ctl[ZN_FW][ZN_FW_I_DENY] = fw_count;
    p.act_ctl[ZN_FW][ZN_FW_I_OPEN] = fw_count | ctl_sfu(0, SRC_HASH, ZN_SFU_OPEN);
    p.act_ctl[ZN_FW][ZN_FW_I_CHECK] = fw_count | ctl_sfu(0, SRC_HASH, ZN_SFU_CHECK);
    p.def_ctl[ZN_FW] = ctl_cnt(SRC_ZERO);
    p.tlane[ZN_FW] = zn_fw_lanes();

    // open counts SYNs in the flow's cell, check returns cell == 0 into B9
    p.sfu_program(ZN_FW, 0, ZN_SFU_OPEN, sfu_pctl_of(
                  0, SBK_CONST, 0, 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NONE, 7'h7F),
                  sfu_pexp_of(SOP_KEEP, 0, SOP_SADD, 1), 1);
    p.sfu_program(ZN_FW, 0, ZN_SFU_CHECK, sfu_pctl_of(
                  0, SBK_CONST, 0, 0, SPR_EQ, 0, 1, SPR_FALSE, 0, 0, SRS_PRED, cont_b(9)),
                  sfu_pexp_of(SOP_KEEP, 0, SOP_KEEP, 0), 0);

    // stage 4, red and closed-flow drops, counters per ingress port
    p.seq_ctrl[ZN_POLICE] = 1 << SEQC_XEN;
    p.gw_mode[ZN_POLICE] = 1 << 2;
    p.xlane[ZN_POLICE][0] = phv_byte(cont_b(4), 0);
    p.xlane[ZN_POLICE][1] = phv_byte(cont_b(7), 0);
    p.xlane[ZN_POLICE][2] = phv_byte(cont_b(9), 0);
    p.em_ctrl[ZN_POLICE] = 3;
    p.roles[ZN_POLICE] = 32'h0000_0021 | (ROLE_COUNT << (4 * ZN_PORT_COUNT_UNIT));
    p.instr[ZN_POLICE][ZN_POLICE_I_RED] = zn_drop(ZN_RSN_POLICE);
    p.instr[ZN_POLICE][ZN_POLICE_I_STATE] = zn_drop(ZN_RSN_STATE);
    p.act_ctl[ZN_POLICE][ZN_POLICE_I_RED] = port_count;
    p.act_ctl[ZN_POLICE][ZN_POLICE_I_STATE] = port_count;
    p.def_ctl[ZN_POLICE] = port_count;
    p.seq_idx[ZN_POLICE] = cont_b(2) << IDXC_CNT_LO;
    return p;
  endfunction

  function automatic tlane_t zn_vlan_lanes();
    tlane_t lane;
    foreach (lane[j]) lane[j] = LANE_ZERO;
    lane[0] = phv_byte(cont_b(2), 0);
    return lane;
  endfunction

  // ternary key of the firewall: port, protocol, TCP flags, source address, destination port
  function automatic tlane_t zn_fw_lanes();
    tlane_t lane;
    foreach (lane[j]) lane[j] = LANE_ZERO;
    lane[0] = phv_byte(cont_b(2), 0);
    lane[1] = phv_byte(cont_b(1), 0);
    lane[2] = phv_byte(cont_w(8), 1);
    for (int i = 0; i < 4; i++) lane[3+i] = phv_byte(cont_w(4), i);
    for (int i = 0; i < 2; i++) lane[7+i] = phv_byte(cont_h(16), i);
    return lane;
  endfunction

  function automatic bit [79:0] tern_key(tlane_t lane, bit [7:0] phv[PHV_BYTES]);
    bit [79:0] k = '0;
    for (int j = 0; j < 10; j++) if (lane[j] < PHV_BYTES) k[8*j+:8] = phv[lane[j]];
    return k;
  endfunction

  // keys as the crossbars of the zonal program build them
  function automatic bit [127:0] zn_key(kmap_prog p, int s, bit [7:0] phv[PHV_BYTES]);
    return key_of(p.xlane[s], phv);
  endfunction

  function automatic void phv_clear(ref bit [7:0] phv[PHV_BYTES]);
    foreach (phv[i]) phv[i] = 0;
  endfunction

  function automatic bit [127:0] l2_key(kmap_prog p, bit [47:0] mac, bit [11:0] vid);
    bit [7:0] phv[PHV_BYTES];
    phv_clear(phv);
    set_cont(phv, cont_w(0), mac[47:16]);
    set_cont(phv, cont_h(0), mac[15:0]);
    set_cont(phv, cont_h(13), {4'h0, vid});
    return zn_key(p, ZN_L2, phv);
  endfunction

  function automatic bit [127:0] vlan_key(kmap_prog p, bit [7:0] port);
    bit [7:0] phv[PHV_BYTES];
    phv_clear(phv);
    set_cont(phv, cont_b(2), port);
    return zn_key(p, ZN_VLAN, phv);
  endfunction

  function automatic bit [127:0] l3_key(kmap_prog p, bit [31:0] dip);
    bit [7:0] phv[PHV_BYTES];
    phv_clear(phv);
    set_cont(phv, cont_w(5), dip);
    return zn_key(p, ZN_L3, phv);
  endfunction

  // either direction of a flow gives the same key
  function automatic bit [127:0] acl_key(kmap_prog p, bit [31:0] sip, bit [31:0] dip,
                                         bit [7:0] proto, bit [15:0] sport, bit [15:0] dport);
    bit [7:0] phv[PHV_BYTES];
    phv_clear(phv);
    set_cont(phv, cont_w(11), (sip < dip) ? sip : dip);
    set_cont(phv, cont_w(12), (sip < dip) ? dip : sip);
    set_cont(phv, cont_b(1), proto);
    set_cont(phv, cont_h(17), (sport < dport) ? sport : dport);
    set_cont(phv, cont_h(18), (sport < dport) ? dport : sport);
    return zn_key(p, ZN_FW, phv);
  endfunction

  function automatic bit [127:0] police_key(kmap_prog p, bit [7:0] drop, bit [7:0] color,
                                            bit [7:0] verdict);
    bit [7:0] phv[PHV_BYTES];
    phv_clear(phv);
    set_cont(phv, cont_b(4), drop);
    set_cont(phv, cont_b(7), color);
    set_cont(phv, cont_b(9), verdict);
    return zn_key(p, ZN_POLICE, phv);
  endfunction

  function automatic bit [79:0] fw_tern(int r, bit mask);
    bit [7:0] phv[PHV_BYTES];
    phv_clear(phv);
    set_cont(phv, cont_b(2), mask ? ZN_FW_PORT_MASK[r] : ZN_FW_PORT[r]);
    set_cont(phv, cont_b(1), mask ? ZN_FW_PROTO_MASK[r] : ZN_FW_PROTO[r]);
    set_cont(phv, cont_w(8), {8'h0, mask ? ZN_FW_FLAGS_MASK[r] : ZN_FW_FLAGS[r], 16'h0});
    set_cont(phv, cont_w(4), mask ? ZN_FW_SIP_MASK[r] : ZN_FW_SIP[r]);
    set_cont(phv, cont_h(16), mask ? ZN_FW_DPORT_MASK[r] : ZN_FW_DPORT[r]);
    return tern_key(zn_fw_lanes(), phv);
  endfunction

  function automatic bit [79:0] pop_tern(bit [7:0] port);
    bit [7:0] phv[PHV_BYTES];
    phv_clear(phv);
    set_cont(phv, cont_b(2), port);
    return tern_key(zn_vlan_lanes(), phv);
  endfunction

  task automatic add_entry(int s, bit [127:0] key, int instr, int ad_ptr);
    bit ok;
    drv.insert(s, key, instr, ad_ptr, ok);
    if (!ok) kmap_log::error($sformatf("no room for an entry in stage %0d", s));
  endtask

  // an entry with a counter index in its immediates, in the first free way
  task automatic add_entry_counted(int s, bit [127:0] key, int instr, int count_index);
    int idx[4];
    bit [182:0] word = entry_word_imm(
        key, drv.active.key_bytes(s), imm_of(0, 0, 0, count_index), instr
    );
    drv.entry_slots(s, key, idx);
    for (int w = 0; w < 4; w++)
      if (drv.active.way_unit(s, w) >= 0 && !drv.tocc[s][w][idx[w]]) begin
        drv.place(s, w, drv.active.way_unit(s, w), idx[w], key, word, 0);
        return;
      end
    kmap_log::error($sformatf("no free way for a counted entry in stage %0d", s));
  endtask

  task automatic zonal_install();
    kmap_prog p = drv.active;

    // VLAN
    for (int i = 0; i < ZN_PUSH_N; i++) begin
      drv.mem_write(ZN_VLAN, p.ad_unit(ZN_VLAN, 0), i, {167'h0, 4'h0, ZN_PUSH_VID[i]});
      add_entry(ZN_VLAN, vlan_key(p, ZN_PUSH_PORT[i]), 0, i);
    end
    for (int i = 0; i < ZN_POP_N; i++)
      drv.tern_write(ZN_VLAN, i, tern_data(pop_tern(ZN_POP_PORT[i]), 80'hFF, 0, 0, 1, 1, 0));

    // L2 and L3
    for (int i = 0; i < ZN_L2_N; i++) begin
      drv.mem_write(ZN_L2, p.ad_unit(ZN_L2, 0), i, {159'h0, 4'h0, ZN_L2_QUEUE[i], ZN_L2_PORTMAP[i]
                    });
      add_entry(ZN_L2, l2_key(p, ZN_L2_MAC[i], ZN_L2_VID[i]), 0, i);
    end
    if (STAGES < ZN_STAGES) return;
    for (int i = 0; i < ZN_L3_N; i++) begin
      drv.mem_write(ZN_L3, p.ad_unit(ZN_L3, 0), i, {
                    71'h0,
                    ZN_L3_PORTMAP[i],
                    ZN_L3_SMAC[i][15:0],
                    ZN_L3_SMAC[i][47:16],
                    ZN_L3_DMAC[i][15:0],
                    ZN_L3_DMAC[i][47:16]
                    });
      add_entry(ZN_L3, l3_key(p, ZN_L3_DIP[i]), 0, i);
    end

    // firewall, each rule with its own counter
    for (int i = 0; i < ZN_ACL_N; i++)
      add_entry_counted(
          ZN_FW, acl_key(
          p, ZN_ACL_SIP[i], ZN_ACL_DIP[i], ZN_ACL_PROTO[i], ZN_ACL_SPORT[i], ZN_ACL_DPORT[i]),
          ZN_FW_I_ACL, ZN_ACL_COUNT_BASE + i);
    for (int r = 0; r < ZN_FW_N; r++)
      drv.tern_write(ZN_FW, r, tern_data(
                     fw_tern(r, 0), fw_tern(r, 1), 0, 0, 1, ZN_FW_INSTR[r], imm_of(0, 0, 0, r + 1)
                     ));

    // red headers, and closed flows whatever their color
    add_entry(ZN_POLICE, police_key(p, 0, COLOR_RED, 0), ZN_POLICE_I_RED, 0);
    for (int c = COLOR_GREEN; c <= COLOR_RED; c++)
      add_entry(ZN_POLICE, police_key(p, 0, c, 1), ZN_POLICE_I_STATE, 0);
  endtask

  task automatic zonal_setup();
    drv.install_program(zonal_prog());
    zonal_install();
  endtask

  // frame construction
  function automatic void put8(ref byte unsigned q[$], input bit [7:0] v);
    q.push_back(v);
  endfunction

  function automatic void put16(ref byte unsigned q[$], input bit [15:0] v);
    q.push_back(v[15:8]);
    q.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref byte unsigned q[$], input bit [31:0] v);
    put16(q, v[31:16]);
    put16(q, v[15:0]);
  endfunction

  function automatic void put48(ref byte unsigned q[$], input bit [47:0] v);
    put16(q, v[47:32]);
    put32(q, v[31:0]);
  endfunction

  // ethertype 0x0800 builds IPv4 with ihl words, protocol 6 and 17 add TCP and UDP
  function automatic kmap_frame make_frame(
      bit [47:0] dmac, bit [47:0] smac, int n_tag, bit [15:0] tci0, bit [15:0] tci1,
      bit [15:0] etype, bit [7:0] proto, bit [31:0] sip, bit [31:0] dip, bit [15:0] sport,
      bit [15:0] dport, int ihl, int pay_len, bit [7:0] ttl = 64);
    kmap_frame f = new();
    int ip_at;
    int l4_len;
    int sum;
    put48(f.data, dmac);
    put48(f.data, smac);
    if (n_tag > 0) begin
      put16(f.data, 16'h8100);
      put16(f.data, tci0);
    end
    if (n_tag > 1) begin
      put16(f.data, 16'h8100);
      put16(f.data, tci1);
    end
    put16(f.data, etype);
    if (etype == 16'h0800) begin
      ip_at  = f.data.size();
      l4_len = (proto == 6) ? 20 : (proto == 17) ? 8 : 0;
      put8(f.data, 8'h40 | ihl[7:0]);
      put8(f.data, 8'h00);
      put16(f.data, 4 * ihl + l4_len + pay_len);
      put16(f.data, $urandom_range(16'hFFFF));
      put16(f.data, 16'h4000);
      put8(f.data, ttl);
      put8(f.data, proto);
      put16(f.data, 16'h0);
      put32(f.data, sip);
      put32(f.data, dip);
      for (int i = 5; i < ihl; i++) put32(f.data, 32'h0101_0100);
      sum = 0;
      for (int i = 0; i < 4 * ihl; i += 2) sum += {f.data[ip_at+i], f.data[ip_at+i+1]};
      while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
      f.data[ip_at+10] = ~sum[15:8];
      f.data[ip_at+11] = ~sum[7:0];
      if (proto == 6) begin
        put16(f.data, sport);
        put16(f.data, dport);
        put32(f.data, $urandom());
        put32(f.data, $urandom());
        put16(f.data, 16'h5018);
        put16(f.data, 16'hFFFF);
        put32(f.data, 32'h0);
      end else if (proto == 17) begin
        put16(f.data, sport);
        put16(f.data, dport);
        put16(f.data, 8 + pay_len);
        put16(f.data, 16'h0);
      end
    end
    for (int i = 0; i < pay_len; i++) put8(f.data, $urandom_range(255));
    while (f.data.size() < 60) put8(f.data, 8'h00);
    return f;
  endfunction

  longint ts_now = 64'd1_000_000_000;

  function automatic kmap_frame zonal_random(int max_pay = 90);
    kmap_frame f;
    int pick = $urandom_range(99);
    int k;
    bit [47:0] dmac = {8'h02, 8'h00, $urandom()};
    bit [11:0] vid = 0;
    int n_tag = 0;
    bit [15:0] etype = 16'h0800;
    bit [7:0] proto;
    bit [31:0] sip = {8'd10, 8'd9, 8'd0, 8'($urandom_range(1, 9))};
    bit [31:0] dip = {8'd10, 24'($urandom_range(24'hFFFFFF))};
    bit [15:0] sport = $urandom_range(16'hFFFF);
    bit [15:0] dport = $urandom_range(16'hFFFF);
    int ihl = ($urandom_range(19) == 0) ? 6 : 5;

    if (pick < 60) begin
      k = $urandom_range(ZN_L2_N - 1);
      dmac = ZN_L2_MAC[k];
      vid = ZN_L2_VID[k];
      n_tag = (vid != 0);
    end else if (pick < 70) n_tag = $urandom_range(2);
    if (n_tag == 0 && $urandom_range(9) == 0) n_tag = 2;
    if (n_tag > 0 && vid == 0 && pick >= 60) vid = $urandom_range(12'hFFF);
    pick  = $urandom_range(99);
    proto = (pick < 45) ? 8'd6 : (pick < 90) ? 8'd17 : 8'd1;
    if ($urandom_range(1)) dip = ZN_L3_DIP[$urandom_range(ZN_L3_N-1)];
    if ($urandom_range(5) == 0) begin
      k = $urandom_range(ZN_ACL_N - 1);
      sip = ZN_ACL_SIP[k];
      dip = ZN_ACL_DIP[k];
      proto = ZN_ACL_PROTO[k];
      sport = ZN_ACL_SPORT[k];
      dport = ZN_ACL_DPORT[k];
      ihl = 5;
    end
    if ($urandom_range(9) == 0) etype = ($urandom_range(1)) ? 16'h0806 : 16'h86DD;
    f = make_frame(
        dmac,
        48'h02000000_ee00 | $urandom_range(
            255
        ),
        n_tag,
        {
          $urandom_range(7) == 0 ? 3'd5 : 3'd0, 1'b0, vid
        },
        16'h0_00A,
        etype,
        proto,
        sip,
        dip,
        sport,
        dport,
        ihl,
        $urandom_range(
            max_pay)
    );
    f.port = $urandom_range(9);
    ts_now += $urandom_range(20000, 600);
    f.ts = ts_now;
    return f;
  endfunction

  // harness steps
  task automatic hw_reset(int n = 8);
    @(negedge clk);
    rst_n = 1'b0;
    src.flush();
    if (esrc != null) esrc.flush();
    sb.flush();
    km_reset();
    km_set_sweep_done(0);
    drv.reset_state();
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
    bus.at_negedge();
  endtask

  task automatic start();
    hw_reset();
    drv.wait_sweep();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    do
      @(negedge clk);
    while (src.q.size() != 0 || src.busy || sb.pend.size() != 0 || !sb.inputs_idle() ||
           (esrc != null && (esrc.q.size() != 0 || esrc.busy)));
    for (int i = 0; i < 4000 && sb.ord_busy(); i++) @(negedge clk);
    wait_cycles(20);
  endtask

  task automatic send(kmap_frame f);
    src.q.push_back(f);
  endtask

  task automatic send_egr(kmap_frame f);
    esrc.q.push_back(f);
  endtask

  function automatic void check(bit cond, string msg);
    if (!cond) kmap_log::error(msg);
  endfunction

  task automatic finish_test();
    drain();
    sb.final_check();
    drv.sync_check();
    check(sb.n_in == sb.n_out + sb.n_lost, $sformatf(
          "%0d headers accepted, %0d emitted, %0d lost in a reset", sb.n_in, sb.n_out, sb.n_lost));
    test_done = 1;
    $display(
        "stats: %0d in, %0d out, %0d gaps, %0d exact latencies, max latency %0d, %0d enable checks, %0d moves",
        sb.n_in, sb.n_out, sb.n_gap, sb.n_lat_exact, sb.lat_max, sb.n_memchk, drv.n_moves);
    if (sb.n_egr != 0 || sb.arb_check)
      $display(
          "egress: %0d headers on the egress input, %0d grant checks, %0d grant errors",
          sb.n_egr,
          sb.n_grant_checks,
          sb.n_arb_err
      );
    if (kmap_log::n_err == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL with %0d errors", test_name, kmap_log::n_err);
    $finish;
  endtask

  `include "kmap_tests.svh"
  `include "kmap_target_tests.svh"
  `include "kmap_egress_tests.svh"
  `include "kmap_sel_tests.svh"
  `include "kmap_sel_traffic_tests.svh"
  `include "kmap_lag_tests.svh"
endclass
