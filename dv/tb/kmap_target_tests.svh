function automatic int unsigned pwr_offset(int k);
  return (k < 5) ? PWR_SLOTS + 4 * k : PWR_OPEN + 4 * (k - 5);
endfunction

// every counter of every stage, each cleared by its own shadow-view write
task automatic pwr_clear();
  for (int s = 0; s < STAGES; s++)
    for (int k = 0; k < 5 + N_PWR_BANK; k++)
      drv.wr(RGN_STAGE0 + RGN_STAGE_STRIDE * s + pwr_offset(k), 0, RESP_OKAY);
endtask

task automatic pwr_read(int s, int k, output int unsigned value);
  int v;
  int unsigned addr = RGN_STAGE0 + RGN_STAGE_STRIDE * s + pwr_offset(k);
  if (k < 5 && km_pwr_exact(s, pwr_offset(k)) == 0)
    kmap_log::error($sformatf(
                    "stage %0d activity counter %03h has no exact model count", s, pwr_offset(k)));
  drv.rd(addr, v, 1);
  value = v;
endtask

// a plain table for the power estimate, and the bypassed stages' gating
task automatic pwr_report(string name, int unsigned run_cycles, bit check_bypass,
                          int unsigned gate_start[8][14]);
  int unsigned r[STAGES][5 + N_PWR_BANK];
  int unsigned gate[STAGES][14];
  string row;
  bit [N_PWR_BANK-1:0] idle_banks = (1 << BANK_MATCH) | (1 << BANK_TKEY) | (1 << BANK_ACT) | (1 << BANK_RMW) |
                                     (1 << BANK_IMEM);
  int v;
  for (int s = 0; s < STAGES; s++)
    for (int g = 0; g < 14; g++) gate[s][g] = sb.gate_open[s][g] - gate_start[s][g];
  for (int s = 0; s < STAGES; s++) for (int k = 0; k < 5 + N_PWR_BANK; k++) pwr_read(s, k, r[s][k]);
  $display("%s: activity over %0d cycles", name, run_cycles);
  $display(
      "%s: stage bypass      slots      xlook      tlook        rmw      memen   open0    open1    open2    open3    open4    open5    open6    open7",
      name);
  for (int s = 0; s < STAGES; s++) begin
    drv.rd(RGN_STAGE0 + RGN_STAGE_STRIDE * s + VIEW_ACTIVE + SEQ_CTRL, v);
    row = $sformatf("%s: %5d %6d", name, s, v[SEQC_BYPASS]);
    for (int k = 0; k < 5; k++) row = {row, $sformatf(" %10d", r[s][k])};
    for (int b = 0; b < N_PWR_BANK; b++) row = {row, $sformatf(" %8d", r[s][5+b])};
    $display("%s", row);

    // a bypassed stage opens banks 1 to 4 and 6 in no cycle between the clear and the read
    if (check_bypass && v[SEQC_BYPASS])
      for (int b = 0; b < N_PWR_BANK; b++) begin
        if (idle_banks[b])
          check(r[s][5+b] == 0, $sformatf(
                "%s: bypassed stage %0d bank %0d open in %0d cycles", name, s, b, r[s][5+b]));
      end
  end

`ifndef KMAP_GL
  // Each counter gate opens once per change. A counter that steps by one
  // opened its gate in as many cycles as it counted, before the reads below
  // opened bank 5 and with it PWR_OPEN[5] and [7].
  $display("%s: open cycles of the counter gates over %0d cycles", name, run_cycles);
  $display(
      "%s: stage      slots      xlook      tlook        rmw      memen   open0    open1    open2    open3    open4    open5    open6    open7   events",
      name);
  for (int s = 0; s < STAGES; s++) begin
    row = $sformatf("%s: %5d", name, s);
    for (int k = 0; k < 5; k++) row = {row, $sformatf(" %10d", gate[s][k])};
    for (int b = 0; b < N_PWR_BANK; b++) row = {row, $sformatf(" %8d", gate[s][5+b])};
    row = {row, $sformatf(" %8d", gate[s][13])};
    $display("%s", row);
    for (int k = 0; k < 5 + N_PWR_BANK; k++) begin
      if (k == 5 + BANK_CFG || k == 5 + BANK_CNT) continue;
      if (k == 3 || k == 4)
        check(gate[s][k] <= r[s][k], $sformatf(
              "%s: stage %0d counter %03h gate open in %0d cycles, counted %0d",
              name,
              s,
              pwr_offset(
                  k
              ),
              gate[s][k],
              r[s][k]
              ));
      else
        check(gate[s][k] == r[s][k], $sformatf(
              "%s: stage %0d counter %03h gate open in %0d cycles, counted %0d",
              name,
              s,
              pwr_offset(
                  k
              ),
              gate[s][k],
              r[s][k]
              ));
    end
  end
`endif
endtask

// idle after reset: with no header and no access a stage keeps every count
// at zero, apart from the instruction bank that the sweep opens and the
// configuration and counter banks that the reads open
task automatic t_pwr_idle();
  int unsigned value;
  start();
  wait_cycles(400);
  for (int s = 0; s < STAGES; s++)
    for (int k = 0; k < 5 + N_PWR_BANK; k++) begin
      if (k == 5 + BANK_CFG || k == 5 + BANK_IMEM || k == 5 + BANK_CNT) continue;
      pwr_read(s, k, value);
      check(value == 0, $sformatf(
            "stage %0d counter %03h is %0d after an idle reset", s, pwr_offset(k), value));
    end
endtask

// The activity file covers the counted window alone, so it is opened and
// closed from the testbench rather than by $dumpvars, which would start it at
// time zero.
task automatic saif_open(string path);
`ifdef KMAP_SAIF
  check(kmap_saif_open(path) == 0, {"cannot open ", path});
`ifdef KMAP_SAIF_RTL
  // The model's dump file is only written where the source has a $dumpvars,
  // which finds the file that kmap_saif_open has opened.
  $dumpvars;
`endif
`else
  kmap_log::error({"no activity file in a build without KMAP_SAIF: ", path});
`endif
endtask

task automatic saif_close();
`ifdef KMAP_SAIF
  check(kmap_saif_close() == 0, "activity file not written");
`endif
endtask

// zonal program at one header in `spacing` slots, the same headers for every load
task automatic t_zonal_load(string name, int spacing);
  string in_pcap;
  int h;
  int hs;
  int len;
  longint ts;
  longint v0;
  longint v1;
  longint v2;
  longint v3;
  byte unsigned frame_buf[KP_MAX_FRAME];
  kmap_frame pool[$];
  kmap_frame f;
  int n_hdr = -1;
  int unsigned t0;
  int n_bypass = 0;
  int unsigned gate_start[8][14];
  longint ts0 = 64'd5_000_000_000;
  string saif;
  string record;
  int window;
  start();
  zonal_setup();
  void'($value$plusargs("zonal_headers=%d", n_hdr));
  if (!$value$plusargs("saif=%s", saif)) saif = "";
  if (!$value$plusargs("record=%s", record)) record = "";

  if (!$value$plusargs("pcap=%s", in_pcap)) in_pcap = "";
  h = (in_pcap != "") ? kp_open_read(in_pcap) : -1;
  check(in_pcap == "" || h >= 0, {"cannot read ", in_pcap});
  if (h >= 0) begin
    hs = kp_side_open({in_pcap.substr(0, in_pcap.len() - 6), ".txt"});
    while (kp_read(
        h, frame_buf, KP_MAX_FRAME, len, ts
    ) == 1) begin
      f = new();
      for (int i = 0; i < len && i < KP_MAX_FRAME; i++) f.data.push_back(frame_buf[i]);
      if (hs >= 0 && kp_side_read(hs, v0, v1, v2, v3) >= 2) f.port = v0;
      pool.push_back(f);
    end
    kp_close(h);
    if (hs >= 0) kp_close(hs);
  end else for (int i = 0; i < 300; i++) pool.push_back(zonal_random());

  // one pass of the pool unless +zonal_headers sets the count
  if (n_hdr < 0) n_hdr = pool.size();

  for (int s = 0; s < STAGES; s++) n_bypass += drv.active.seq_ctrl[s][SEQC_BYPASS];
  // the stages past the zonal program's five are bypassed, none of them in a two-stage build
  check(n_bypass == ((STAGES > ZN_STAGES) ? STAGES - ZN_STAGES : 0), $sformatf(
        "zonal program bypasses %0d stages", n_bypass));
  wait_cycles(50);
  pwr_clear();

  // the gates of the last clears open after their write responses
  wait_cycles(8);
  gate_start = sb.gate_open;
  t0 = axil_if.cycle;
  if (saif != "") saif_open(saif);

  // timestamps follow the offered rate, two cycles of 1/96 us per slot
  for (int i = 0; i < n_hdr; i++) begin
    f = new();
    f.data = pool[i%pool.size()].data;
    f.port = pool[i%pool.size()].port;
    f.ts = ts0 + (longint'(i) * spacing * 2000) / 96;
    f.idle = (spacing > 1) ? 2 * spacing - 2 : 0;
    send(f);
  end
  drain();
  check(sb.n_in == n_hdr && sb.n_out == n_hdr, $sformatf(
        "%0d headers in, %0d out of %0d", sb.n_in, sb.n_out, n_hdr));
  check(sb.last_acc - sb.first_acc == 2 * spacing * (n_hdr - 1), $sformatf(
        "%0d headers accepted over %0d cycles, offered one in %0d slots",
        sb.n_in,
        sb.last_acc - sb.first_acc + 2,
        spacing
        ));
  if (saif != "") begin
    saif_close();
    $display("%s: activity file %s over %0d cycles", name, saif, axil_if.cycle - t0);
  end

  // the unit recordings take the same window by its cycle numbers
  if (record != "") begin
    window = $fopen({record, "/window.txt"}, "w");
    check(window != 0, {"cannot write ", record, "/window.txt"});
    if (window != 0) begin
      $fdisplay(window, "%0d %0d", t0, axil_if.cycle);
      $fclose(window);
    end
    $display("%s: unit recordings in %s, window from cycle %0d to %0d", name, record, t0, axil_if.cycle);
  end
  pwr_report(name, axil_if.cycle - t0, 1, gate_start);
endtask

// every stage applies an exact, a ternary and a stateful table
function automatic kmap_prog throughput_all_prog();
  kmap_prog p = throughput_prog();
  bit [31:0] state = ctl_sfu(0, SRC_HASH, 0);
  for (int s = 0; s < N_STAGE; s++) begin
    p.seq_ctrl[s] = (1 << SEQC_XEN) | (1 << SEQC_TEN);
    p.gw_mode[s] = 3 << 2;
    p.roles[s] = 32'h0765_4321;
    p.act_ctl[s][0] |= state;
    p.instr[s][1][0+:24] = op(cont_h(12), OPC_XOR, 12, KIND_AD, 0);
    p.instr[s][1][24+:24] = op(cont_b(3), OPC_ADD, 3, KIND_AD, 2);
    p.act_ctl[s][1] = (1 << CTL_AD_EN) | state;
    p.def_ctl[s] = state;
    p.tlane[s] = throughput_all_lanes();

    // a sum of W1 per destination hash, whose result replaces W1, so that every stage's state reaches the
    // emitted source MAC
    p.sfu_program(s, 0, 0, sfu_pctl_of(
                  0, SBK_CONT, cont_w(1), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NEW, cont_w(1)),
                  sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 0);
  end
  return p;
endfunction

// ternary key on the source MAC's low half
function automatic tlane_t throughput_all_lanes();
  tlane_t lane;
  foreach (lane[j]) lane[j] = LANE_ZERO;
  for (int i = 0; i < 2; i++) lane[i] = phv_byte(cont_h(1), i);
  return lane;
endfunction

function automatic bit [79:0] throughput_all_tern(bit [15:0] low_half);
  bit [7:0] phv[PHV_BYTES];
  phv_clear(phv);
  set_cont(phv, cont_h(1), low_half);
  return tern_key(throughput_all_lanes(), phv);
endfunction

task automatic t_throughput_all();
  kmap_prog p;
  bit [47:0] mac[64];
  kmap_frame f;
  int n_frame = 20000;
  int n_entry = 0;
  int n_slow = 0;
  bit ok;
  int unsigned t0;
  int st_last;
  int unsigned r;
  bit [127:0] key;
  int written_stage[$];
  bit [127:0] written_key[$];
  start();
  p = throughput_all_prog();
  drv.install_program(p);
  for (int k = 0; k < 64; k++) mac[k] = {16'h0a00, $urandom()};
  for (int s = 0; s < N_STAGE; s++) begin
    for (int k = 0; k < 64; k++) begin
      drv.mem_write(s, 4, k, {55'h0, 96'h0, 8'h0, 8'($urandom()), 16'($urandom())});
      add_entry(s, mac_key(p, s, mac[k]), 0, k);
    end

    // six of eight ranges of the source MAC's last byte, each with its own action data
    for (int k = 0; k < 6; k++) begin
      drv.mem_write(s, 5, k, {55'h0, 96'h0, 8'h0, 8'($urandom()), 16'($urandom())});
      drv.tern_write(s, k, tern_data(
                     throughput_all_tern(
                         16'hEE00 | 16'(k * 32)
                     ),
                     throughput_all_tern(
                         16'hFFE0
                     ),
                     0,
                     0,
                     1,
                     1,
                     imm_of(
                         k, 0, 0, 0)
                     ));
    end
  end
  wait_cycles(50);
  pwr_clear();

  // 64-byte frames, one beat each
  for (int i = 0; i < n_frame; i++) begin
    f = make_frame(
        ($urandom_range(
            9
        ) == 0) ? {16'h0b00, $urandom()} : mac[$urandom_range(
            63
        )],
        {
          40'h02_0000_00ee, 8'($urandom())
        },
        0,
        0,
        0,
        16'h88B5,
        0,
        0,
        0,
        0,
        0,
        5,
        50
    );
    f.port = i % 10;
    f.ts = i;
    send(f);
  end
  while (sb.n_in == 0) @(negedge clk);

  // one exact entry every 16 cycles in a rotating stage
  while (sb.n_in < n_frame) begin
    t0  = axil_if.cycle;
    key = mac_key(p, n_entry % 8, {16'h0c00, $urandom()});
    drv.insert(n_entry % 8, key, 0, 100, ok, 1);
    if (ok) begin
      written_stage.push_back(n_entry % 8);
      written_key.push_back(key);
    end
    n_entry++;
    if (axil_if.cycle > t0 + 16) n_slow++;
    while (axil_if.cycle < t0 + 16) @(negedge clk);
  end
  drain();
  drv.rd(REG_STATUS, st_last, 1);
  check(!st_last[ST_CMD_REFUSED], "an entry write was refused");
  $display("throughput_all: %0d headers accepted in %0d cycles, %0d checked, %0d entries written",
           sb.n_in, sb.last_acc - sb.first_acc + 2, sb.n_out, n_entry);
  check(sb.n_in == n_frame && sb.last_acc - sb.first_acc == 2 * (n_frame - 1), $sformatf(
        "%0d headers took %0d cycles", sb.n_in, sb.last_acc - sb.first_acc + 2));
  check(sb.n_out == n_frame, $sformatf("%0d of %0d headers checked", sb.n_out, n_frame));
  check(sb.n_lat_exact == n_frame, $sformatf("%0d of %0d latencies exact", sb.n_lat_exact, n_frame
        ));
  check(n_slow == 0, $sformatf("%0d of %0d entry writes took more than 16 cycles", n_slow, n_entry
        ));

  // every header applied all three tables in every stage
  for (int s = 0; s < N_STAGE; s++)
    for (int k = 1; k <= 3; k++) begin
      pwr_read(s, k, r);
      check(r == n_frame, $sformatf(
            "stage %0d activity counter %03h is %0d after %0d headers", s, pwr_offset(k), r, n_frame
            ));
    end
  entry_readback("throughput_all", written_stage, written_key);
endtask
