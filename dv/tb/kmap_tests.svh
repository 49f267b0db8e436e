kmap_frame sent[$];

task automatic send_tracked(kmap_frame f);
  sent.push_back(f);
  send(f);
endtask

function automatic kmap_frame flow_frame(bit [47:0] mac, int id);
  kmap_frame f = make_frame(mac, 48'h0200_0000_ee01, 0, 0, 0, 16'h0806, 0, 0, 0, 0, 0, 5, 28);
  f.port = 5;
  f.tag  = id + 1;
  // 60 bytes every 6 us stays below the committed rate of the zonal meter
  // (about 100 Mb/s), so the policer of stage 4 drops no flow frame
  ts_now += 6000;
  f.ts = ts_now;
  return f;
endfunction

function automatic bit [127:0] mac_key(kmap_prog p, int s, bit [47:0] mac);
  bit [7:0] phv[PHV_BYTES];
  foreach (phv[i]) phv[i] = 0;
  set_cont(phv, cont_w(0), mac[47:16]);
  set_cont(phv, cont_h(0), mac[15:0]);
  return key_of(p.xlane[s], phv);
endfunction

task automatic t_smoke();
  int v;
  start();
  drv.rd(REG_ID, v);
  check(v == KMAP_ID, $sformatf("ID %08h", v));
  drv.rd(REG_VERSION, v);
  check(v == KMAP_VERSION, $sformatf("VERSION %08h", v));
  drv.rd(REG_STATUS, v, 1);
  check(v[ST_SWEEP_DONE] && !v[ST_COMMIT_BUSY] && !v[ST_CMD_BUSY], $sformatf(
        "STATUS %08h after the sweep", v));
  sb.keep_records = 1;
  for (int i = 0; i < 40; i++) send(zonal_random());
  drain();
  check(sb.outs.size() == 40, $sformatf("%0d of 40 headers out", sb.outs.size()));
  foreach (sb.outs[i])
    check(
        sb.outs[i].desc[DSC_DROP] && sb.outs[i].desc[DSC_REASON_LO+:8] == RSN_NOMATCH && sb.outs[i].len == 0,
        $sformatf("header %0d descriptor %032h under the reset program", i, sb.outs[i].desc));
endtask

task automatic t_regs();
  int unsigned addr[$];
  int unsigned data[$];
  int v;
  int unsigned t0;
  int unsigned b;
  int unmapped[10] = '{
      16'h0014,
      16'h0024,
      16'h00A0,
      16'h0120,
      16'h020C,
      16'h0230,
      16'h3000,
      16'h3804,
      16'hC000,
      16'hF000
  };
  start();

  // one write every two cycles
  for (int c = 0; c < N_CONT; c++) begin
    addr.push_back(RGN_PRS + PRS_FMAP + 4 * c);
    data.push_back($urandom());
  end
  for (int s = 0; s < STAGES; s++) begin
    b = RGN_STAGE0 + RGN_STAGE_STRIDE * s;
    addr.push_back(b + SEQ_GW0_MASK);
    data.push_back($urandom());
    addr.push_back(b + SEQ_GW1_CONST);
    data.push_back($urandom());
    addr.push_back(b + KX_SEED0);
    data.push_back($urandom());
    for (int w = 0; w < 4; w++) begin
      addr.push_back(b + SEQ_DEF_AD + 4 * w);
      data.push_back($urandom());
    end
    for (int i = 0; i < N_INSTR; i += 5) begin
      addr.push_back(b + ACT_CTL + 4 * i);
      data.push_back($urandom());
    end
  end
  for (int w = 0; w < N_STAGING; w++) begin
    addr.push_back(REG_STAGING + 4 * w);
    data.push_back($urandom());
  end
  t0 = axil_if.cycle;
  foreach (addr[i]) drv.wr_post(addr[i], data[i], RESP_OKAY);
  bus.drain_posted();
  check(axil_if.cycle - t0 <= 2 * addr.size() + 8, $sformatf(
        "%0d writes took %0d cycles, the last one accepted %0d cycles and answered %0d cycles after valid",
        addr.size(),
        axil_if.cycle - t0,
        bus.last_aw_cycle - bus.last_start,
        bus.last_b_cycle - bus.last_start
        ));

  // read back both views, the model judges masked fields
  foreach (addr[i]) begin
    drv.rd(addr[i], v);
    if (addr[i] < RGN_PRS || addr[i] >= RGN_STAGE0 && ((addr[i] & 12'hFFF) == SEQ_GW0_MASK || (addr[i] & 12'hFFF) == SEQ_GW1_CONST ||
        (addr[i] & 12'hFFF) == KX_SEED0 || ((addr[i] & 12'hFFF) >= SEQ_DEF_AD && (addr[i] & 12'hFFF) < SEQ_DEF_AD + 16)))
      check(v == data[i], $sformatf("read %04h = %08h, written %08h", addr[i], v, data[i]));
    if (addr[i] >= RGN_PRS) begin
      drv.rd(addr[i] | VIEW_ACTIVE, v);
      check(v == 0, $sformatf("active view %04h = %08h before any commit", addr[i] | VIEW_ACTIVE, v
            ));
    end
  end
  for (int s = 0; s < STAGES; s++) begin
    drv.rd(RGN_STAGE0 + RGN_STAGE_STRIDE * s + VIEW_ACTIVE + SEQ_CTRL, v);
    check(v == 1, $sformatf("stage %0d SEQ_CTRL %08h after reset", s, v));
  end

  // unmapped, read-only and active view addresses
  foreach (unmapped[i]) begin
    int resp;
    int exp_data;
    void'(km_axil_read(unmapped[i], exp_data));
    bus.read_bus(unmapped[i], v, resp);
    check(resp == RESP_SLVERR && v == 0, $sformatf(
          "unmapped read %04h = %08h response %0d", unmapped[i], v, resp));
    drv.wr(unmapped[i], 32'h5A5A_5A5A, RESP_SLVERR);
  end
  drv.wr(REG_ID, 0, RESP_SLVERR);
  drv.wr(REG_VERSION, 0, RESP_SLVERR);
  drv.wr(REG_RDATA, 0, RESP_SLVERR);
  drv.wr(REG_PKT_IN, 0, RESP_SLVERR);
  drv.wr(RGN_PRS + VIEW_ACTIVE + PRS_START, 1, RESP_SLVERR);
  drv.wr(RGN_DEP + VIEW_ACTIVE + DEP_CTRL, 1, RESP_SLVERR);
  drv.wr(RGN_STAGE0 + 3 * RGN_STAGE_STRIDE + VIEW_ACTIVE + SEQ_CTRL, 0, RESP_SLVERR);
  drv.rd(REG_ID, v);
  check(v == KMAP_ID, "ID changed by a write");

  // a ternary lane register reads back what was written
  drv.wr(RGN_STAGE0 + KX_TLANE, 32'hFFFF_FFFF, RESP_OKAY);
  drv.rd(RGN_STAGE0 + KX_TLANE, v);
  drv.wr(RGN_STAGE0 + KX_TLANE, 32'h1234_5678, RESP_OKAY);
  drv.rd(RGN_STAGE0 + KX_TLANE, v);
  check(v == 32'h1234_5678, $sformatf("KX_TLANE reads %08h after writing 12345678", v));
  drv.wr(RGN_STAGE0 + KX_TLANE, 0, RESP_OKAY);

  // refusals while a commit is busy
  drv.wr(REG_IRQ_ENABLE, 32'h1F, RESP_OKAY);
  drv.rd(REG_IRQ_ENABLE, v);
  check(v == 32'h1F, $sformatf("IRQ_ENABLE %08h", v));
  drv.commit_start();
  drv.wr(REG_COMMIT, 1, RESP_SLVERR);
  drv.wr(RGN_PRS + PRS_PACE, 32'h0101, RESP_SLVERR);
  drv.wr(REG_CMD, TGT_MEM | (OP_READ << CMD_OP_LO), RESP_SLVERR);
  drv.rd(REG_STATUS, v, 1);
  check(v[ST_COMMIT_BUSY] && v[ST_COMMIT_REFUSED] && v[ST_WRITE_REFUSED] && v[ST_CMD_REFUSED],
        $sformatf("STATUS %08h after three refusals", v));
  drv.commit_wait();
  drv.shadow = drv.active;
  drv.rd(REG_IRQ_STATUS, v, 1);
  check(v[IRQ_COMMIT] && v[IRQ_REFUSED], $sformatf("IRQ_STATUS %08h after a commit with refusals", v
        ));
  @(negedge clk);
  check(axil_if.irq == 1'b1, "irq low with enabled status bits");
  drv.wr(REG_STATUS, (1 << ST_COMMIT_REFUSED) | (1 << ST_WRITE_REFUSED) | (1 << ST_CMD_REFUSED),
         RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  drv.rd(REG_STATUS, v, 1);
  check(v[9:4] == 0, $sformatf("STATUS %08h after clearing", v));
  drv.rd(REG_IRQ_STATUS, v, 1);
  check(v == 0, $sformatf("IRQ_STATUS %08h after clearing", v));
  @(negedge clk);
  check(axil_if.irq == 1'b0, "irq high with no status bit");

  // the committed values now read through the active view
  foreach (addr[i])
    if (addr[i] >= RGN_PRS) begin
      drv.rd(addr[i] | VIEW_ACTIVE, v);
      drv.rd(addr[i], v);
    end
endtask

// Every program word below the activity counters, written with all ones and
// with a random word, reads back only the bits of its listed fields.
task automatic t_reg_fields();
  int unsigned base[$];
  int v;
  int unsigned pexp = RGN_STAGE0 + SFU_PEXP;
  int unsigned pexp_last = RGN_STAGE0 + SFU_PEXP + SFU_ALU_STRIDE + 3 * SFU_PROG_STRIDE;
  start();
  base.push_back(RGN_PRS);
  base.push_back(RGN_DEP);
  for (int s = 0; s < STAGES; s++) base.push_back(RGN_STAGE0 + RGN_STAGE_STRIDE * s);

  // shadow view, ingress copy of the per-pass registers
  for (int pattern = 0; pattern < 2; pattern++)
    foreach (base[r])
      for (int off = 0; off < PWR_BASE; off += 4) begin
        drv.wr(base[r] + off, pattern ? $urandom() : 32'hFFFF_FFFF);
        drv.rd(base[r] + off, v);
      end

  // the stateful update expressions keep op and X of each byte
  drv.wr(pexp, 32'hFFFF_FFFF, RESP_OKAY);
  drv.rd(pexp, v);
  check(v == 32'h1F1F_1F1F, $sformatf("SFU_PEXP %04h reads %08h after all ones", pexp, v));
  drv.wr(pexp_last, 32'hB296_240C, RESP_OKAY);
  drv.rd(pexp_last, v);
  check(v == 32'h1216_040C, $sformatf("SFU_PEXP %04h reads %08h after B296240C", pexp_last, v));

  // egress copies
  drv.set_pass(1);
  foreach (base[r])
    for (int off = 0; off < PWR_BASE; off += 4)
      if (base[r] == RGN_PRS && off <= PRS_PACE || base[r] == RGN_DEP && off >= DEP_DSC_PORT &&
          off <= DEP_DSC_BRIDGE || base[r] >= RGN_STAGE0 && off >= SEQ_CTRL && off < EM_ROLES) begin
        drv.wr(base[r] + off, 32'hFFFF_FFFF);
        drv.rd(base[r] + off, v);
      end

  // the commit copies the stored bits into the active view
  drv.set_pass(0);
  drv.commit();
  for (int pass = 0; pass < 2; pass++) begin
    drv.set_pass(pass);
    foreach (base[r])
    for (int off = 0; off < PWR_BASE; off += 4) drv.rd(base[r] + VIEW_ACTIVE + off, v);
  end
  drv.set_pass(0);
  drv.rd(pexp | VIEW_ACTIVE, v);
  check(v == 32'h1F1F_1F1F, $sformatf("active SFU_PEXP %04h reads %08h", pexp | VIEW_ACTIVE, v));

  // writable global registers
  drv.wr(REG_PASS, 32'hFFFF_FFFF, RESP_OKAY);
  drv.rd(REG_PASS, v);
  check(v == 1, $sformatf("PASS reads %08h after all ones", v));
  drv.set_pass(0);
  drv.wr(REG_ARB, 32'hFFFF_FFFF, RESP_OKAY);
  drv.rd(REG_ARB, v);
  check(v == 32'h0F0F, $sformatf("ARB reads %08h after all ones", v));
  drv.wr(REG_ARB, 32'h0107, RESP_OKAY);
  drv.wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF, RESP_OKAY);
  drv.rd(REG_IRQ_ENABLE, v);
  check(v == 32'h1F, $sformatf("IRQ_ENABLE reads %08h after all ones", v));
  drv.wr(REG_IRQ_ENABLE, 0, RESP_OKAY);
endtask

// Control accesses driven cycle by cycle, so that the response channels can be held and an access
// placed in the exact cycle of a response handshake. Every write and read is listed in issue order,
// and the bus monitor gives each the rank of its service.
typedef struct {
  int addr;
  int data;
  int resp;
} axo_access_t;

axo_access_t axo_writes[$];
axo_access_t axo_reads[$];
int axo_aw_sent;
int axo_w_sent;
int axo_ar_sent;
int axo_w_allowed;
int axo_r_allowed;
int axo_bresp[$];
int axo_rdata[$];
int axo_rresp[$];
int unsigned axo_aw_cycle[$];
int unsigned axo_w_cycle[$];
int unsigned axo_ar_cycle[$];
int unsigned axo_resp_cycle;

task automatic axo_step();
  int unsigned c;
  @(negedge clk);
  c = axil_if.cycle - 1;
  if (axil_if.aw_fire_q) begin
    axil_if.awvalid = 1'b0;
    axo_aw_cycle.push_back(c);
    axo_aw_sent++;
  end
  if (axil_if.w_fire_q) begin
    axil_if.wvalid = 1'b0;
    axo_w_cycle.push_back(c);
    axo_w_sent++;
  end
  if (axil_if.ar_fire_q) begin
    axil_if.arvalid = 1'b0;
    axo_ar_cycle.push_back(c);
    axo_ar_sent++;
  end
  if (axil_if.b_fire_q) begin
    axo_bresp.push_back(axil_if.bresp_q);
    axo_resp_cycle = c;
  end
  if (axil_if.r_fire_q) begin
    axo_rdata.push_back(axil_if.rdata_q);
    axo_rresp.push_back(axil_if.rresp_q);
    axo_resp_cycle = c;
  end
  axo_present();
endtask

// the next access of each idle channel, presented from this falling edge
function automatic void axo_present();
  if (!axil_if.awvalid && axo_aw_sent < axo_w_allowed) begin
    axil_if.awvalid = 1'b1;
    axil_if.awaddr  = axo_writes[axo_aw_sent].addr[15:0];
  end
  if (!axil_if.wvalid && axo_w_sent < axo_w_allowed) begin
    axil_if.wvalid = 1'b1;
    axil_if.wdata  = axo_writes[axo_w_sent].data;
    axil_if.wstrb  = 4'hF;
  end
  if (!axil_if.arvalid && axo_ar_sent < axo_r_allowed) begin
    axil_if.arvalid = 1'b1;
    axil_if.araddr  = axo_reads[axo_ar_sent].addr[15:0];
  end
  bus.at_negedge();
endfunction

// a write or read queued behind those already issued, presented at the next step
function automatic void axo_write(int addr, int data);
  axo_access_t a;
  a.addr = addr;
  a.data = data;
  a.resp = sb.model_write(addr, data, -1);
  axo_writes.push_back(a);
  axo_w_allowed++;
  axo_present();
endfunction

function automatic void axo_read(int addr);
  axo_access_t a;
  a.addr = addr;
  a.data = 0;
  a.resp = 0;
  axo_reads.push_back(a);
  axo_r_allowed++;
  axo_present();
endfunction

task automatic axo_steps(int n);
  repeat (n) axo_step();
endtask

// steps until every presented access has been taken, at most n
task automatic axo_until_taken(int n);
  for (
      int i = 0;
      i < n && (axo_aw_sent < axo_w_allowed || axo_w_sent < axo_w_allowed || axo_ar_sent < axo_r_allowed);
      i++
  )
    axo_step();
endtask

// one response of a held channel taken, the ready high for exactly one handshake
task automatic axo_take_one(bit write);
  if (write) axil_if.bready = 1'b1;
  else axil_if.rready = 1'b1;
  axo_present();
  for (int i = 0; i < 20; i++) begin
    axo_step();
    if (write ? axil_if.b_fire_q : axil_if.r_fire_q) break;
    if (i == 19) kmap_log::error($sformatf("no %s response to take", write ? "write" : "read"));
  end
  if (write) axil_if.bready = 1'b0;
  else axil_if.rready = 1'b0;
endtask

// The value a read returns follows from the order of service, and the responses come in issue order.
// known[] holds the register values before the first listed write.
task automatic axo_check(int w_base, int r_base, int known_addr[$], int known_data[$], string when);
  int n_w_served = axil_if.writes_served - w_base;
  int n_r_served = axil_if.reads_served - r_base;
  check(n_w_served == axo_writes.size() && n_r_served == axo_reads.size(), $sformatf(
        "%s: %0d of %0d writes and %0d of %0d reads served",
        when,
        n_w_served,
        axo_writes.size(),
        n_r_served,
        axo_reads.size()
        ));
  check(axo_bresp.size() == axo_writes.size() && axo_rdata.size() == axo_reads.size(), $sformatf(
        "%s: %0d write and %0d read responses for %0d writes and %0d reads",
        when,
        axo_bresp.size(),
        axo_rdata.size(),
        axo_writes.size(),
        axo_reads.size()
        ));
  foreach (axo_bresp[j])
    if (j < axo_writes.size())
      check(axo_bresp[j] == axo_writes[j].resp, $sformatf(
            "%s: write %0d (%04h <= %08h) response %0d, model %0d",
            when,
            j,
            axo_writes[j].addr,
            axo_writes[j].data,
            axo_bresp[j],
            axo_writes[j].resp
            ));
  foreach (axo_rdata[k])
    if (k < axo_reads.size() && k < n_r_served) begin
      int unsigned rank = axil_if.read_rank_of[(r_base+k)%axil_if.RANKS];
      int want = 0;
      int want_resp = RESP_OKAY;
      int found = 0;
      foreach (known_addr[i]) begin
        if (known_addr[i] == axo_reads[k].addr) begin
          want  = known_data[i];
          found = 1;
        end
      end
      if (!found) want_resp = km_axil_read(axo_reads[k].addr, want);
      for (int j = 0; j < n_w_served; j++) begin
        if (axil_if.write_rank_of[(w_base+j)%axil_if.RANKS] < rank && axo_writes[j].addr == axo_reads[k].addr &&
            axo_writes[j].resp == RESP_OKAY)
          want = axo_writes[j].data;
      end
      check(axo_rdata[k] == want && axo_rresp[k] == want_resp, $sformatf(
            "%s: read %0d of %04h (rank %0d) = %08h response %0d, expected %08h response %0d",
            when,
            k,
            axo_reads[k].addr,
            rank,
            axo_rdata[k],
            axo_rresp[k],
            want,
            want_resp
            ));
    end
endtask

// The fifth access of a kind waits while four responses of its kind are owed and is served as soon
// as one is taken. A read or write of the same register, placed from the cycle before that handshake
// to two cycles after it, shows which cycle the waiting access was served in.
task automatic t_axil_owed();
  int reg_a = REG_STAGING;
  int reg_b = REG_STAGING + 4;
  int reg_c = REG_STAGING + 8;
  int known_addr[$];
  int known_data[$];
  int unsigned waits0;
  int unsigned freed0;
  int unsigned free_cycle;
  int probe;
  int aligned[2][4] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
  int n_ro = 0;
  int w_base;
  int r_base;
  int v;
  start();
  for (int round = 0; round < 8; round++) begin
    bit write_kind = round % 2 == 0;
    int offset = (round / 2) % 4 - 1;
    string when = $sformatf(
        "%s round %0d, access %0d cycles after the freeing handshake",
        write_kind ? "writes" : "reads",
        round,
        offset
    );

    // known register values, then a quiet bus
    known_addr = '{reg_a, reg_b, reg_c};
    known_data = '{32'hA000_0000 + round, 32'hB000_0000 + round, 32'hC000_0000 + round};
    foreach (known_addr[i]) drv.wr(known_addr[i], known_data[i], RESP_OKAY);
    drv.rd(reg_a, v, 1);
    axo_writes.delete();
    axo_reads.delete();
    axo_bresp.delete();
    axo_rdata.delete();
    axo_rresp.delete();
    axo_aw_cycle.delete();
    axo_w_cycle.delete();
    axo_ar_cycle.delete();
    axo_aw_sent = 0;
    axo_w_sent = 0;
    axo_ar_sent = 0;
    axo_w_allowed = 0;
    axo_r_allowed = 0;
    w_base = axil_if.writes_served;
    r_base = axil_if.reads_served;
    waits0 = write_kind ? axil_if.owed_write_waits : axil_if.owed_read_waits;
    freed0 = write_kind ? axil_if.freed_write_serves : axil_if.freed_read_serves;
    @(negedge clk);
    if (write_kind) axil_if.bready = 1'b0;
    else axil_if.rready = 1'b0;
    bus.at_negedge();

    if (write_kind) begin
      // four writes owe their responses, one of them refused, then a fifth and a sixth
      axo_write(reg_a, 32'hA100_0000 + round);
      axo_write(REG_ID, 32'h0BAD_0000 + round);
      axo_write(reg_b, 32'hB100_0000 + round);
      axo_write(reg_a, 32'hA200_0000 + round);
      axo_until_taken(40);
      axo_write(reg_a, 32'hA300_0000 + round);
      axo_until_taken(20);
      axo_write(reg_b, 32'hB300_0000 + round);
      axo_steps(6);

      // reads while the fifth waits return the fourth write's value
      axo_read(reg_a);
      axo_until_taken(20);
      axo_read(reg_a);
      axo_steps(4);

      // one response taken, a read of the waiting write's register placed around that handshake
      probe = axo_reads.size();
      if (offset <= 0) axo_read(reg_a);
      if (offset < 0) axo_step();
      axo_take_one(1);
      free_cycle = axo_resp_cycle;
      for (int d = 1; d < 4; d++) begin
        if (d == offset) axo_read(reg_a);
        axo_step();
      end
      axo_read(reg_b);
      axo_steps(6);
    end else begin
      // four reads owe their responses, one of an unmapped address, then a fifth and a sixth
      axo_read(reg_a);
      axo_read(16'h0014);
      axo_read(REG_ID);
      axo_read(reg_b);
      axo_until_taken(40);
      axo_read(reg_c);
      axo_until_taken(20);
      axo_read(reg_a);
      axo_steps(6);

      // a write to the waiting read's register is served at once
      axo_write(reg_c, 32'hC100_0000 + round);
      axo_until_taken(20);
      axo_steps(4);

      // one response taken, another write of that register placed around the handshake
      probe = axo_writes.size();
      if (offset <= 0) axo_write(reg_c, 32'hC200_0000 + round);
      if (offset < 0) axo_step();
      axo_take_one(0);
      free_cycle = axo_resp_cycle;
      for (int d = 1; d < 4; d++) begin
        if (d == offset) axo_write(reg_c, 32'hC200_0000 + round);
        axo_step();
      end
      axo_steps(6);
    end

    // every response, in order
    axil_if.bready = 1'b1;
    axil_if.rready = 1'b1;
    for (
        int i = 0;
        i < 100 && (axo_bresp.size() < axo_writes.size() || axo_rdata.size() < axo_reads.size());
        i++
    ) begin
      axo_step();
    end
    axo_until_taken(40);
    axo_steps(4);
    axo_check(w_base, r_base, known_addr, known_data, when);
    if (write_kind && probe < axo_ar_cycle.size()) begin
      if (axo_ar_cycle[probe] == free_cycle + offset) aligned[0][offset+1]++;
    end else if (!write_kind && probe < axo_aw_cycle.size() && probe < axo_w_cycle.size()) begin
      int unsigned arrival = (axo_aw_cycle[probe] > axo_w_cycle[probe]) ? axo_aw_cycle[probe] : axo_w_cycle[probe];
      if (arrival == free_cycle + offset) aligned[1][offset+1]++;
    end
    check((write_kind ? axil_if.owed_write_waits : axil_if.owed_read_waits) > waits0, $sformatf(
          "%s: no access waited while four responses were owed", when));
    check((write_kind ? axil_if.freed_write_serves : axil_if.freed_read_serves) > freed0, $sformatf(
          "%s: no waiting access was served after a response was taken", when));
    n_ro++;
  end
  for (int k = 0; k < 2; k++)
    for (int d = 0; d < 3; d++)
      check(aligned[k][d] > 0, $sformatf(
            "no %s arrived %0d cycles after the handshake that freed the limit",
            k ? "write" : "read",
            d - 1
            ));
  check(axil_if.max_write_wait <= 1 && axil_if.max_read_wait <= 1, $sformatf(
        "the port held %0d writes and %0d reads waiting at once",
        axil_if.max_write_wait,
        axil_if.max_read_wait
        ));
  bus.idle_bus();
  @(negedge clk);
  bus.at_negedge();
  $display(
      $sformatf(
          {"axil_owed: %0d rounds, %0d write and %0d read waits on owed responses, %0d and %0d ",
           "served when freed, probes placed -1 to 2 cycles from the handshake: reads %0d %0d %0d %0d, ",
           "writes %0d %0d %0d %0d"}, n_ro, axil_if.owed_write_waits, axil_if.owed_read_waits,
            axil_if.freed_write_serves, axil_if.freed_read_serves, aligned[0][0], aligned[0][1],
            aligned[0][2], aligned[0][3], aligned[1][0], aligned[1][1], aligned[1][2],
            aligned[1][3]));
endtask

// Control writes and reads presented in the same cycle. The bus monitor ranks each access by the cycle
// in which it became ready, and a read of the address being written must return the value of that order.
task automatic t_axil_both();
  int unsigned writable[$];
  int unsigned readable[$];
  int unsigned b;
  int unsigned both0;
  int unsigned tie_write0;
  int unsigned tie_read0;
  int n_pair = 600;
  int n_min_order = 20;
  int n_min_same = 10;
  int n_same = 0;
  int n_old = 0;
  int n_new = 0;
  int n_slverr = 0;
  int n_tie_write_first = 0;
  int n_tie_read_first = 0;
  int n_read_early = 0;
  int v;

  // a write and a read of one register as the first access after reset, at once and a few cycles later
  for (int r = 0; r < 2; r++) begin
    int wdata = 32'h1F;
    int bresp;
    int rdata;
    int rresp;
    int unsigned tie0;
    hw_reset();
    if (r == 1) wait_cycles(5);
    tie0 = axil_if.tie_read_first;
    void'(sb.model_write(REG_IRQ_ENABLE, wdata, RESP_OKAY));
    bus.write_read_bus(REG_IRQ_ENABLE, wdata, REG_IRQ_ENABLE, 0, 0, 0, bresp, rdata, rresp);
    check(bresp == RESP_OKAY && rresp == RESP_OKAY, $sformatf(
          "first access after reset: responses %0d and %0d", bresp, rresp));
    check(axil_if.tie_read_first == tie0 + 1,
          "first access after reset: write and read not ready in one cycle");
    check(
        rdata == 0, $sformatf(
        "IRQ_ENABLE read beside its first write after reset = %08h, expected 0 (read first)", rdata
        ));
    drv.wait_sweep();
    drv.rd(REG_IRQ_ENABLE, v, 1);
  end
  start();

  // registers, staging words, write-one-to-clear and clearing registers, shadow and active views,
  // read-only and unmapped addresses
  writable = '{
      REG_IRQ_ENABLE,
      REG_STAGING,
      REG_STAGING + 20,
      REG_STAGING + 92,
      REG_ERR_SBE,
      REG_ERR_DBE,
      REG_ERR_LOG,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_COMMIT,
      REG_ID,
      REG_RDATA + 8,
      REG_PKT_IN,
      16'h0014,
      16'h3000,
      16'hC000,
      RGN_PRS + PRS_PACE,
      RGN_PRS + PRS_FMAP + 28,
      RGN_PRS + VIEW_ACTIVE + PRS_PACE,
      RGN_DEP + DEP_CTRL
  };
  for (int s = 0; s < STAGES; s++) begin
    b = RGN_STAGE0 + RGN_STAGE_STRIDE * s;
    writable.push_back(b + KX_SEED0);
    writable.push_back(b + SEQ_GW0_MASK);
    writable.push_back(b + SEQ_DEF_AD + 4);
    writable.push_back(b + ACT_CTL + 12);
    writable.push_back(b + VIEW_ACTIVE + KX_SEED0);
  end
  if (STAGES < N_STAGE) writable.push_back(RGN_STAGE0 + RGN_STAGE_STRIDE * STAGES + KX_SEED0);
  readable = writable;
  readable.push_back(REG_VERSION);
  readable.push_back(REG_CMD);
  readable.push_back(REG_PKT_OUT);
  readable.push_back(RGN_DEP + VIEW_ACTIVE + DEP_CTRL);
  readable.push_back(RGN_STAGE0 + VIEW_ACTIVE + SEQ_CTRL);

  both0 = axil_if.both_valid_cycles;
  tie_write0 = axil_if.tie_write_first;
  tie_read0 = axil_if.tie_read_first;
  for (int i = 0; i < n_pair; i++) begin
    int waddr = writable[$urandom_range(writable.size()-1)];
    int wdata = $urandom();
    int raddr = ($urandom_range(2) == 0) ? waddr : readable[$urandom_range(readable.size()-1)];
    int old_data;
    int new_data;
    int old_resp;
    int new_resp;
    int want_b;
    int bresp;
    int rdata;
    int rresp;
    int w_delay = $urandom_range(3) ? 0 : $urandom_range(4, 1);
    int lone = $urandom_range(7);
    int unsigned ties;
    bit write_first;
    bit tie;

    // a commit is never started here, so COMMIT is written with bit 0 clear
    if (waddr == REG_COMMIT) wdata[0] = 1'b0;

    // a lone read or write between pairs sets the kind served last
    if (lone < 2) begin
      drv.rd(readable[$urandom_range(readable.size()-1)], v, 1);
    end else if (lone == 2) begin
      int lone_addr = writable[$urandom_range(writable.size()-1)];
      int lone_data = $urandom();
      if (lone_addr == REG_COMMIT) lone_data[0] = 1'b0;
      drv.wr(lone_addr, lone_data);
    end

    ties = axil_if.tie_write_first + axil_if.tie_read_first;
    old_resp = km_axil_read(raddr, old_data);
    want_b = sb.model_write(waddr, wdata, -1);
    new_resp = km_axil_read(raddr, new_data);
    bus.write_read_bus(waddr, wdata, raddr, w_delay, $urandom_range(3) ? $urandom_range(4
                       ) : $urandom_range(12), $urandom_range(3) ? $urandom_range(4
                       ) : $urandom_range(12), bresp, rdata, rresp);
    write_first = axil_if.write_rank < axil_if.read_rank;
    tie = axil_if.tie_write_first + axil_if.tie_read_first != ties;
    if (bresp == RESP_SLVERR) n_slverr++;
    check(bresp == want_b, $sformatf(
          "write %04h <= %08h beside read %04h: response %0d, model %0d",
          waddr,
          wdata,
          raddr,
          bresp,
          want_b
          ));
    check(old_resp == new_resp, $sformatf(
          "model answers read %04h with %0d before and %0d after the write %04h",
          raddr,
          old_resp,
          new_resp,
          waddr
          ));
    check(rresp == new_resp, $sformatf(
          "read %04h beside write %04h: response %0d, model %0d", raddr, waddr, rresp, new_resp));
    if (raddr == waddr && old_data != new_data) begin
      n_same++;
      if (tie && write_first) n_tie_write_first++;
      else if (tie) n_tie_read_first++;
      else if (!write_first) n_read_early++;
      if (rdata == old_data) n_old++;
      else if (rdata == new_data) n_new++;
      check(rdata == (write_first ? new_data : old_data), $sformatf(
            {
              "read %04h beside its own write of %08h = %08h, old %08h, new %08h, expected the %s value ",
              "(%s ready first), handshakes after the valids: AW %0d, W %0d, AR %0d, B %0d, R %0d"
            },
            raddr,
            wdata,
            rdata,
            old_data,
            new_data,
            write_first ? "new" : "old",
            write_first ? "write" : "read",
            bus.last_aw_cycle - bus.last_start,
            bus.last_w_cycle - bus.last_start,
            bus.last_ar_cycle - bus.last_start,
            bus.last_b_cycle - bus.last_start,
            bus.last_r_cycle - bus.last_start
            ));
    end else begin
      check(old_data == new_data, $sformatf(
            "model: write %04h changes the read of %04h", waddr, raddr));
      check(rdata == new_data, $sformatf(
            "read %04h beside write %04h <= %08h = %08h, model %08h",
            raddr,
            waddr,
            wdata,
            rdata,
            new_data
            ));
    end
    wait_cycles($urandom_range(3) ? 0 : $urandom_range(3));
  end
  check(axil_if.both_valid_cycles - both0 >= n_pair, $sformatf(
        "%0d pairs presented together in only %0d cycles", n_pair, axil_if.both_valid_cycles - both0
        ));

  // both orders, of any pair ready together and of reads of the address being written
  check(
      axil_if.tie_write_first - tie_write0 >= n_min_order && axil_if.tie_read_first - tie_read0 >= n_min_order,
      $sformatf(
      "write and read ready together %0d times write first and %0d times read first, %0d each expected",
      axil_if.tie_write_first - tie_write0,
      axil_if.tie_read_first - tie_read0,
      n_min_order
      ));
  check(
      n_tie_write_first >= n_min_same && n_tie_read_first >= n_min_same && n_read_early >= n_min_same,
      $sformatf(
      {
        "reads of the address being written: %0d ready with the write and served after it, %0d ready ",
        "with it and served before, %0d ready before it, %0d each expected"
      },
      n_tie_write_first,
      n_tie_read_first,
      n_read_early,
      n_min_same
      ));

  // every written address holds what the model holds
  foreach (writable[i]) drv.rd(writable[i], v, 1);
  $display(
      $sformatf(
          {"axil_both: %0d pairs, %0d error responses, %0d ready together write first and %0d read ",
           "first, %0d reads of the address being written (%0d tied write first, %0d tied read first, ",
           "%0d read ready first), %0d old and %0d new"}, n_pair, n_slverr,
            axil_if.tie_write_first - tie_write0, axil_if.tie_read_first - tie_read0, n_same,
            n_tie_write_first, n_tie_read_first, n_read_early, n_old, n_new));
endtask

// zonal frames from the generated pcap, or built here without it
task automatic t_zonal();
  string in_pcap;
  string in_side;
  string exp_side;
  string exp_pcap;
  string out_pcap;
  int h;
  int hs;
  int n;
  int len;
  longint ts;
  longint v0;
  longint v1;
  longint v2;
  longint v3;
  byte unsigned frame_buf[KP_MAX_FRAME];
  kmap_frame f;
  kmap_out r;
  string state_file;
  bit from_pcap = 0;
  bit generated;
  int n_desc_compared = 0;
  int n_frame_compared = 0;
  int n_forwarded = 0;
  int n_drop = 0;
  int n_push = 0;
  int n_route = 0;
  int n_acl = 0;
  int n_deny = 0;
  int n_state = 0;
  int n_police = 0;

  start();
  zonal_setup();
  sb.keep_records = 1;

  if (!$value$plusargs("pcap=%s", in_pcap)) in_pcap = "";
  h = (in_pcap != "") ? kp_open_read(in_pcap) : -1;
  check(in_pcap == "" || h >= 0, {"cannot read ", in_pcap});
  if (h >= 0) begin
    from_pcap = 1;
    in_side = {in_pcap.substr(0, in_pcap.len() - 6), ".txt"};
    hs = kp_side_open(in_side);
    check(hs >= 0, {"no sidecar ", in_side});
    while (kp_read(
        h, frame_buf, KP_MAX_FRAME, len, ts
    ) == 1) begin
      f = new();
      for (int i = 0; i < len && i < KP_MAX_FRAME; i++) f.data.push_back(frame_buf[i]);
      if (hs >= 0 && kp_side_read(hs, v0, v1, v2, v3) >= 2) begin
        f.port = v0;
        f.ts   = v1;
      end else f.ts = ts;
      send_tracked(f);
    end
    kp_close(h);
    if (hs >= 0) kp_close(hs);
    $display("zonal: %0d frames from %s", sent.size(), in_pcap);
  end else begin
    for (int i = 0; i < 300; i++) send_tracked(zonal_random());
    $display("zonal: %0d frames built in the testbench", sent.size());
  end
  drain();

  // The generator's expectations and the table coverage need the five stages of
  // the zonal program, so a reduced build compares with the reference model only.
  if (STAGES < ZN_STAGES)
    $display("zonal: %0d stages, generator expectations and state not compared", STAGES);

  // The generator's files describe the frames of its own pcap, so they are
  // required whenever those frames ran on the five stages they were made for.
  generated = from_pcap && STAGES >= ZN_STAGES;
  if (!from_pcap)
    $display("zonal: frames built in the testbench, generator expectations not compared");
  if (generated) begin
    if (!$value$plusargs("expect=%s", exp_side))
      check(0, "no +expect file of generator descriptors given");
    if (!$value$plusargs("expect_pcap=%s", exp_pcap))
      check(0, "no +expect_pcap file of generator frames given");
  end

  // descriptors against the generator's own expectation
  if (generated && exp_side != "") begin
    hs = kp_side_open(exp_side);
    check(hs >= 0, {"cannot read the expectation file ", exp_side});
    if (hs >= 0) begin
      foreach (sb.outs[i]) begin
        if (kp_side_read(hs, v0, v1, v2, v3) < 4) begin
          check(0, $sformatf("expectation file ends or is short before frame %0d", i));
          break;
        end
        r = sb.outs[i];
        n_desc_compared++;
        check(
            r.desc[DSC_DROP] == v0[0] && r.desc[DSC_REASON_LO+:8] == v1[7:0] &&
              r.desc[DSC_PORTMAP_LO+:16] == v2[15:0] && r.desc[DSC_QUEUE_LO+:4] == v3[3:0],
            $sformatf(
            "frame %0d descriptor %032h, generator expects drop %0d reason %02h portmap %04h queue %0d",
            i,
            r.desc,
            v0,
            v1,
            v2,
            v3
            ));
      end
      check(kp_side_read(hs, v0, v1, v2, v3) < 0,
            "expectation file holds more frames than the outputs");
      kp_close(hs);
    end
    check(n_desc_compared == sb.outs.size(), $sformatf(
          "%0d of %0d descriptors compared with the generator", n_desc_compared, sb.outs.size()));
  end

  // rebuilt frames, edited header and the payload from the parse end on
  if (!$value$plusargs("out_pcap=%s", out_pcap)) out_pcap = "build/test/zonal_out.pcap";
  h = kp_open_write(out_pcap);
  check(h >= 0, {"cannot write ", out_pcap});
  hs = -1;
  if (generated && exp_pcap != "") begin
    hs = kp_open_read(exp_pcap);
    check(hs >= 0, {"cannot read the expected pcap ", exp_pcap});
  end
  foreach (sb.outs[i]) begin
    r = sb.outs[i];
    f = sent[r.index];
    if (r.desc[DSC_DROP]) begin
      n_drop++;
      case (r.desc[DSC_REASON_LO+:8])
        ZN_RSN_ACL: n_acl++;
        ZN_RSN_DENY: n_deny++;
        ZN_RSN_STATE: n_state++;
        ZN_RSN_POLICE: n_police++;
        default: ;
      endcase
      continue;
    end
    if (r.desc[DSC_DELTA_LO+:9] == 9'd4) n_push++;
    if (r.desc[DSC_PORTMAP_LO+:16] != 16'h03FF) n_route++;
    n = 0;
    for (int k = 0; k < r.len; k++) frame_buf[n++] = r.bytes[k];
    for (int k = r.desc[DSC_PEND_LO+:8]; k < f.data.size() && n < KP_MAX_FRAME; k++) begin
      frame_buf[n++] = f.data[k];
    end
    if (h >= 0) kp_write(h, frame_buf, n, f.ts);
    n_forwarded++;
    if (hs >= 0) begin
      byte unsigned want[KP_MAX_FRAME];
      if (kp_read(hs, want, KP_MAX_FRAME, len, ts) != 1)
        check(0, $sformatf("expected pcap ends before frame %0d", i));
      else begin
        bit same = (len == n);
        n_frame_compared++;
        for (int k = 0; k < n && same; k++) if (want[k] != frame_buf[k]) same = 0;
        check(same, $sformatf("frame %0d differs from the generator's expected frame", r.index));
      end
    end
  end
  if (h >= 0) kp_close(h);
  if (hs >= 0) begin
    byte unsigned extra[KP_MAX_FRAME];
    check(kp_read(hs, extra, KP_MAX_FRAME, len, ts) == 0,
          "expected pcap holds more frames than were forwarded");
    kp_close(hs);
  end
  if (generated) begin
    check(n_frame_compared == n_forwarded, $sformatf(
          "%0d of %0d forwarded frames compared with the generator", n_frame_compared, n_forwarded
          ));
    $display("zonal: %0d descriptors and %0d frames compared with the generator", n_desc_compared,
             n_frame_compared);
  end
  $display(
      "zonal: %0d dropped (%0d by 5-tuple, %0d by rule, %0d closed flow, %0d red), %0d grew by a tag, %0d with a portmap",
      n_drop, n_acl, n_deny, n_state, n_police, n_push, n_route);
  if (STAGES >= ZN_STAGES)
    check(n_acl > 0 && n_push > 0 && n_route > 0, "zonal traffic did not reach every table");
  if (from_pcap && STAGES >= ZN_STAGES)
    check(n_deny > 0 && n_state > 0 && n_police > 0,
          "zonal frames did not reach every firewall and policing drop");

  // counters, stateful cells and meters against the model and the generator
  if ($value$plusargs("state=%s", state_file)) zonal_state_check(state_file);
endtask

// one line per value: kind, stage, index, then the expected values
task automatic zonal_state_check(string path);
  int fd;
  string line;
  string kind;
  int stage;
  int index;
  longint v0;
  longint v1;
  longint v2;
  int n_field;
  bit [63:0] packets;
  bit [63:0] octets;
  bit [127:0] word;
  bit [31:0] cell_value;
  int st;
  int unsigned peek[4];
  int n_count = 0;
  int n_reg = 0;
  int n_meter = 0;
  fd = $fopen(path, "r");
  check(fd != 0, {"cannot read ", path});
  if (fd == 0) return;
  while ($fgets(
      line, fd
  )) begin
    if (line.len() < 2 || line[0] == "#") continue;
    v0 = 0;
    v1 = 0;
    v2 = 0;
    // $sscanf returns -1 in this simulator when a line ends before the format, so
    // each kind is read with a format of exactly its own field count
    if ($sscanf(line, "%s", kind) != 1) kind = "";
    if (kind == "meter")
      n_field = $sscanf(line, "%s %d %d %d %d %d", kind, stage, index, v0, v1, v2);
    else n_field = $sscanf(line, "%s %d %d %d %d", kind, stage, index, v0, v1);
    // a reduced build reads back the stages it has and compares them with the model only
    if (n_field >= 5 && stage >= STAGES) continue;
    if (kind == "count" && n_field == 5) begin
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
      check(STAGES < ZN_STAGES || packets == v0 && octets == v1, $sformatf(
            "stage %0d counter %0d reads %0d packets %0d bytes, generator %0d %0d",
            stage,
            index,
            packets,
            octets,
            v0,
            v1
            ));
      n_count++;
    end else if (kind == "reg" && n_field == 5) begin
      drv.reg_read(stage, index, int'(v0), cell_value, st);
      check(cell_value == km_reg_peek(stage, index, int'(v0)), $sformatf(
            "stage %0d ALU %0d cell %0d reads %08h, model %08h",
            stage,
            index,
            v0,
            cell_value,
            km_reg_peek(
                stage, index, int'(v0)
            )
            ));
      check(
          STAGES < ZN_STAGES || cell_value == v1, $sformatf(
          "stage %0d ALU %0d cell %0d reads %08h, generator %08h", stage, index, v0, cell_value, v1
          ));
      n_reg++;
    end else if (kind == "meter" && n_field == 6) begin
      drv.meter_read(stage, index, word, st);
      km_meter_peek(stage, index, peek);
      check(word == {peek[3], peek[2], peek[1], peek[0]}, $sformatf(
            "stage %0d meter %0d reads %032h, model %08h%08h%08h%08h",
            stage,
            index,
            word,
            peek[3],
            peek[2],
            peek[1],
            peek[0]
            ));
      check(
          STAGES < ZN_STAGES ||
            word[MTRW_TC_LO+:32] == v0 && word[MTRW_TP_LO+:32] == v1 && word[MTRW_PROF_LO-1:MTRW_TIME_LO] == v2 &&
            word[MTRW_PROF_LO+:MTRW_PROF_W] == 0,
          $sformatf(
          "stage %0d meter %0d reads %032h, generator Tc %0d Tp %0d T %0d",
          stage,
          index,
          word,
          v0,
          v1,
          v2
          ));
      n_meter++;
    end else check(0, {"unreadable line in ", path, ": ", line});
  end
  $fclose(fd);
  $display("zonal: %0d counters, %0d stateful cells and %0d meters read back", n_count, n_reg,
           n_meter);
  if (STAGES >= ZN_STAGES)
    check(n_count > 0 && n_reg > 0 && n_meter > 0, {"no counter, cell or meter listed in ", path});
  else check(n_meter > 0, {"no meter of the built stages listed in ", path});
endtask

// arithmetic program: random slots covering every opcode, width and operand kind
function automatic bit [23:0] alu_slot(int n);
  int opc = n % 16;
  int width = (n / 16) % 3;
  int kind = (n / 48) % 4;
  int dst;
  int b;
  case (width)
    0: dst = cont_b($urandom_range(31));
    1: dst = cont_h($urandom_range(31));
    default: dst = cont_w($urandom_range(20));
  endcase
  b = (kind == KIND_AD) ? $urandom_range(17) : $urandom_range(31);
  if ($urandom_range(19) == 0) return {1'b0, alu_any(opc, dst, kind, b)};
  if ($urandom_range(29) == 0) dst = 96 + $urandom_range(31);
  return op(dst, opc, $urandom_range(31), kind, b);
endfunction

function automatic bit [22:0] alu_any(int opc, int dst, int kind, int b);
  bit [23:0] o = op(dst, opc, $urandom_range(31), kind, b);
  return o[22:0];
endfunction

function automatic bit [511:0] alu_instr(int base);
  bit [511:0] w = '0;
  bit [ 31:0] c;
  for (int k = 0; k < N_OPSLOT; k++) w[24*k+:24] = alu_slot(base + k);
  for (int n = 0; n < 2; n++) begin
    case ($urandom_range(
        3
    ))
      0: c = $urandom_range(40);
      1: c = 32'hFFFF_FFFF - $urandom_range(3);
      default: c = $urandom();
    endcase
    w[INS_CONST0_LO+32*n+:32] = c;
  end
  if ($urandom_range(2) == 0) w[INS_HVSET_LO+:32] = $urandom_range(31) & 32'h1C;
  if ($urandom_range(3) == 0) w[INS_HVCLR_LO+:32] = $urandom_range(31);
  return w;
endfunction

function automatic kmap_prog alu_prog(int round);
  kmap_prog p = new();
  int n = round * 4096;
  p.prs_start = 1;
  p.prs_pace  = 84 | (96 << 8);
  p.hlen[0]   = 64;
  p.hlen[1]   = 32;
  p.hlen[2]   = 16;
  p.hlen[3]   = 60;
  p.hlen[4]   = 8;
  p.parser_entry(0, 1, 0, 0, parser_result(2, 0, 1, 0, 0));
  p.parser_entry(1, 2, 0, 0, parser_result(0, 1, 1, 1, 0));
  for (int k = 0; k < 32; k++) p.fmap[cont_b(k)] = fmap_entry(0, k);
  for (int k = 0; k < 16; k++) p.fmap[cont_h(k)] = fmap_entry(0, 32 + 2 * k);
  for (int k = 16; k < 24; k++) p.fmap[cont_h(k)] = fmap_entry(2, 2 * (k - 16));
  for (int k = 24; k < 32; k++) p.fmap[cont_h(k)] = fmap_entry(3, 2 * (k - 24));
  for (int k = 0; k < 8; k++) p.fmap[cont_w(k)] = fmap_entry(1, 4 * k);
  for (int k = 8; k < 19; k++) p.fmap[cont_w(k)] = fmap_entry(3, 16 + 4 * (k - 8));
  p.fmap[cont_w(19)] = fmap_entry(4, 0);
  p.fmap[cont_w(20)] = fmap_entry(4, 4);
  p.fmap[cont_w(21)] = fmap_entry(0, MDB_TS, 1);
  p.fmap[cont_w(22)] = fmap_entry(0, MDB_TS + 4, 1);
  p.fmap[cont_w(23)] = fmap_entry(0, MDB_PORT, 1);
  p.dep_order[0] = 8'h80;
  p.dep_order[1] = 8'h82;
  p.dep_order[2] = 8'h81;
  p.dep_order[3] = 8'h84;
  p.dep_order[4] = 8'h83;
  p.dsc[0] = 32'h80 | 5;
  p.dsc[1] = 32'h80 | 6;
  p.dsc[2] = 32'h80 | 7;
  p.dsc[3] = 32'h80 | 30;
  p.dsc[4] = 32'h80 | 9;
  for (int s = 0; s < STAGES; s++) begin
    p.seq_ctrl[s] = (s % 2) ? (1 << SEQC_XEN) : 0;
    p.gw_mode[s] = 1 << 2;
    p.hash_sel[s][0] = s % 4;
    p.hash_sel[s][1] = (s + 1) % 4;
    p.seed[s][0] = $urandom();
    p.seed[s][1] = $urandom();
    for (int j = 0; j < 16; j++) p.xlane[s][j] = (j == 0) ? 8'd0 : LANE_ZERO;
    p.em_ctrl[s] = 1;
    p.roles[s] = 32'h0055_4321;
    p.def_instr[s] = alu_instr(n + 16 * s);
    p.def_ad[s] = {$urandom(), $urandom(), $urandom(), $urandom()};
    for (int i = 0; i < N_INSTR; i++) begin
      p.instr[s][i]   = alu_instr(n + 16 * (8 + 32 * s + i));
      p.act_ctl[s][i] = ((i % 4) != 3) ? (1 << CTL_AD_EN) : 0;
      if (i % 8 == 5) p.act_ctl[s][i] |= (s + 2) & 15;
    end
  end

  // gateways that skip or choose a table
  p.gw_mode[3] = GWM_C0 | (1 << 2) | (1 << 6) | (4 << 8);
  p.gw_sel[3][0] = cont_b(1) | (GW_LT << 8);
  p.gw_mask[3][0] = 32'hFF;
  p.gw_const[3][0] = 200;
  p.gw_mode[5] = GWM_AND | (1 << 2) | (0 << 4);
  p.gw_sel[5][0] = cont_h(2) | (GW_NE << 8);
  p.gw_mask[5][0] = 32'h0F;
  p.gw_const[5][0] = 32'h3;
  p.gw_sel[5][1] = cont_w(1) | (GW_GE << 8);
  p.gw_mask[5][1] = 32'hFFFF_FFFF;
  p.gw_const[5][1] = 32'h1000_0000;
  return p;
endfunction

// Conditional operations in stage 0's default action, the later stages bypassed so that every
// result reaches the output. Each program holds one width's cases and a
// conditional operation that a SET in a later slot cannot override. A case's condition operand is a
// container that every header sets to zero or to a value with one nonzero byte, or a fixed action
// data range, constant or immediate. Destinations are containers that the deparser emits.
typedef struct {
  int opc;
  int width;
  int kind;
  int dst;
  int a;
  int b;
  int vary;
} alu_cond_t;

localparam bit [127:0] ALU_COND_AD = 128'h0000_0000_8877_0000_0000_0000_4433_0000;
localparam int ALU_COND_AD_ZERO = 4;

function automatic int alu_cond_class(int width);
  return (width == 8) ? 0 : (width == 16) ? CONT_H_BASE : CONT_W_BASE;
endfunction

// condition sources: B1 to B15, H0 to H7, and W21 and W22 (the timestamp)
function automatic int alu_cond_source(int width, int k);
  return (width == 8) ? 1 + k % 15 : (width == 16) ? CONT_H_BASE + k % 8 : cont_w(21 + k % 2);
endfunction

function automatic int alu_cond_chunk(int width);
  return (width == 8) ? 14 : 7;
endfunction

function automatic int alu_cond_dst(int width, int k);
  return (width == 8) ? 16 + k : (width == 16) ? cont_h(8 + k) : cont_w(k);
endfunction

function automatic void alu_cond_list(int width, ref alu_cond_t cases[$]);
  alu_cond_t c;
  int n = 0;
  for (int opc = OPC_CSET; opc <= 15; opc++) begin
    for (int kind = 0; kind < 4; kind++) begin
      for (int outcome = 0; outcome < 2; outcome++) begin
        bit on_b = (opc == OPC_CCOPY || opc == OPC_CCOPYZ);
        if (outcome == 1 && !(on_b && kind != KIND_CONT)) continue;
        c.opc = opc;
        c.width = width;
        c.kind = kind;
        c.a = alu_cond_source(width, n + 1);
        case (kind)
          KIND_CONT: c.b = alu_cond_source(width, n + 2) - alu_cond_class(width);
          KIND_AD:
          c.b = (on_b && outcome == 0) ? ALU_COND_AD_ZERO : (width == 8) ? 3 : (width == 16) ? 1 : 9;
          KIND_CONST: c.b = (on_b && outcome == 0) ? 0 : 1;
          default: c.b = (on_b && outcome == 0) ? 0 : 5'h13;
        endcase
        c.vary = !on_b ? c.a : (kind == KIND_CONT) ? alu_cond_class(width) + c.b : -1;
        cases.push_back(c);
        n++;
      end
    end
  end
endfunction

function automatic bit [31:0] alu_cond_get(kmap_frame f, int c);
  int off = (c < CONT_H_BASE) ? c : (c < CONT_W_BASE) ? 32 + 2 * (c - CONT_H_BASE) : 64 + 4 * (c - CONT_W_BASE);
  int n = cont_bytes(c);
  bit [31:0] v = 0;
  if (c == cont_w(21)) return f.ts[63:32];
  if (c == cont_w(22)) return f.ts[31:0];
  for (int i = 0; i < n; i++) v = (v << 8) | f.data[off+i];
  return v;
endfunction

function automatic void alu_cond_put(kmap_frame f, int c, bit [31:0] v);
  int off = (c < CONT_H_BASE) ? c : (c < CONT_W_BASE) ? 32 + 2 * (c - CONT_H_BASE) : 64 + 4 * (c - CONT_W_BASE);
  int n = cont_bytes(c);
  if (c == cont_w(21)) f.ts[63:32] = v;
  else if (c == cont_w(22)) f.ts[31:0] = v;
  else for (int i = 0; i < n; i++) f.data[off+i] = v[8*(n-1-i)+:8];
endfunction

// whether the case writes its destination for this header, from the PHV the parser fills
function automatic bit alu_cond_taken(alu_cond_t c, kmap_frame f, bit [511:0] w);
  bit [ 31:0] mask = (c.width == 32) ? 32'hFFFF_FFFF : (32'h1 << c.width) - 1;
  bit [127:0] ad = ALU_COND_AD >> (8 * c.b);
  bit [ 31:0] operand;
  if (c.opc == OPC_CSET || c.opc == OPC_CSETZ) operand = alu_cond_get(f, c.a);
  else
    case (c.kind)
      KIND_CONT: operand = alu_cond_get(f, alu_cond_class(c.width) + c.b);
      KIND_AD: operand = ad[31:0];
      KIND_CONST: operand = w[INS_CONST0_LO+32*(c.b&1)+:32];
      default: operand = c.b;
    endcase
  operand &= mask;
  case (c.opc)
    OPC_CSET, OPC_CCOPY: return operand != 0;
    OPC_CSETZ, OPC_CCOPYZ: return operand == 0;
    default: return 0;
  endcase
endfunction

task automatic alu_conditional(kmap_prog base);
  int widths[3] = '{8, 16, 32};
  int n_prog = 0;
  int n_case = 0;
  int n_pair_taken = 0;
  int n_pair_kept = 0;
  foreach (widths[wi]) begin
    alu_cond_t cases[$];
    int taken[$];
    int untaken[$];
    int chunk = alu_cond_chunk(widths[wi]);
    alu_cond_list(widths[wi], cases);
    foreach (cases[i]) begin
      taken.push_back(0);
      untaken.push_back(0);
    end
    for (int first = 0; first < cases.size(); first += chunk) begin
      kmap_prog p = base.clone();
      bit [511:0] w = '0;
      int last = (first + chunk < cases.size()) ? first + chunk : cases.size();
      alu_cond_t pair;

      for (int i = first; i < last; i++) begin
        cases[i].dst = alu_cond_dst(widths[wi], i - first);
        w[24*(i-first)+:24] = op(
            cases[i].dst,
            cases[i].opc,
            cases[i].a - alu_cond_class(
                widths[wi]
            ),
            cases[i].kind,
            cases[i].b
        );
      end
      pair.opc = (n_prog % 2) ? OPC_CSETZ : OPC_CSET;
      pair.width = widths[wi];
      pair.kind = KIND_IMM;
      pair.a = alu_cond_source(widths[wi], 0);
      pair.b = 5'h0B;
      pair.vary = pair.a;
      pair.dst = (widths[wi] == 8) ? cont_b(31) : alu_cond_dst(widths[wi], chunk);
      w[24*14+:24] = op(pair.dst, pair.opc, pair.a - alu_cond_class(widths[wi]), KIND_IMM, pair.b);
      w[24*15+:24] = op(pair.dst, OPC_SET, 0, KIND_IMM, 5'h1F);
      w[INS_CONST1_LO+:32] = (widths[wi] == 8) ? 32'h0000_0180 : (widths[wi] == 16) ? 32'h0001_8000 : 32'h8000_0000;
      p.def_instr[0] = w;
      p.def_ad[0] = ALU_COND_AD;
      for (int s = 1; s < STAGES; s++) p.seq_ctrl[s] = 1 << SEQC_BYPASS;
      drv.install_program(p);
      n_prog++;

      for (int h = 0; h < 40; h++) begin
        kmap_frame f = new();
        repeat ($urandom_range(140, 96)) f.data.push_back($urandom_range(255, 1));
        f.data[30] = 0;
        f.port = $urandom_range(15);
        f.ts = {$urandom(), $urandom()};
        for (int i = first; i <= last; i++) begin
          int vary = (i == last) ? pair.vary : cases[i].vary;
          if (vary >= 0) begin
            int n = cont_bytes(vary);
            bit [31:0] v = 0;
            if ($urandom_range(1)) v[8*$urandom_range(n-1)+:8] = $urandom_range(255, 1);
            alu_cond_put(f, vary, v);
          end
        end
        for (int i = first; i < last; i++) begin
          if (alu_cond_taken(cases[i], f, w)) taken[i]++;
          else untaken[i]++;
        end
        if (alu_cond_taken(pair, f, w)) n_pair_taken++;
        else n_pair_kept++;
        send(f);
      end
      drain();
    end

    // both outcomes of every operation and operand B source
    for (int opc = OPC_CSET; opc < 15; opc++) begin
      for (int kind = 0; kind < 4; kind++) begin
        int t = 0;
        int u = 0;
        foreach (cases[i]) begin
          if (cases[i].opc == opc && cases[i].kind == kind) begin
            t += taken[i];
            u += untaken[i];
          end
        end
        check(t > 0 && u > 0, $sformatf(
              "opc %0d width %0d operand B kind %0d: %0d headers wrote and %0d did not",
              opc,
              widths[wi],
              kind,
              t,
              u
              ));
      end
    end
    n_case += cases.size();
  end
  check(n_pair_taken > 0 && n_pair_kept > 0, $sformatf(
        "lowest slot: %0d conditional writes and %0d unchanged destinations under a later SET",
        n_pair_taken,
        n_pair_kept
        ));
  $display("alu: %0d conditional cases in %0d programs, lowest slot %0d written and %0d unchanged",
           n_case, n_prog, n_pair_taken, n_pair_kept);
endtask

task automatic t_alu();
  kmap_prog  p;
  kmap_frame f;
  start();
  for (int round = 0; round < 2; round++) begin
    p = alu_prog(round);
    drv.install_program(p);
    for (int s = 1; s < STAGES; s += 2) begin
      if (round == 0)
        for (int k = 0; k < 64; k++) begin
          drv.mem_write(s, 4, k, {55'h0, $urandom(), $urandom(), $urandom(), $urandom()});
          drv.mem_write(s, 5, k, {55'h0, $urandom(), $urandom(), $urandom(), $urandom()});
        end
      for (int v = 0; v < 128; v++) begin
        add_entry(s, {120'h0, v[7:0]}, (v + round) % 32, (v % 2) * 512 + (v % 64));
      end
    end
    for (int i = 0; i < 250; i++) begin
      f = new();
      repeat ($urandom_range(140, 96)) f.data.push_back($urandom_range(255));
      if ($urandom_range(9) != 0) f.data[30] = 0;
      f.port = $urandom_range(15);
      f.ts   = {$urandom(), $urandom()};
      send(f);
    end
    drain();
  end
  alu_conditional(alu_prog(2));
endtask

task automatic t_random();
  kmap_frame f;
  bit ok;
  start();
  zonal_setup();
  src.idle_pct   = 30;
  sink.ready_pct = 70;
  fork
    begin
      for (int i = 0; i < 1500; i++) begin
        f = zonal_random(150);
        if (f.window() > 64 && $urandom_range(19) == 0) f.beat_gap = $urandom_range(3, 1);
        if ($urandom_range(19) == 0) f.win = 192;
        send(f);
        if (i % 300 == 150) begin
          sink.low_from = axil_if.cycle + 20;
          sink.low_to   = axil_if.cycle + 20 + $urandom_range(400, 50);
        end
        if (src.q.size() > 20) wait_cycles(20);
      end
    end
    begin
      for (int i = 0; i < 40; i++) begin
        drv.mem_write(1, 4, 100 + i, {167'h0, 16'h0040 | i[15:0]});
        drv.insert(1, l2_key(drv.active, {16'h0600, $urandom()}, 0), 0, 100 + i, ok);
        wait_cycles($urandom_range(200));
      end
    end
  join
endtask

function automatic kmap_prog latency_prog();
  kmap_prog p = new();
  p.prs_start = 1;
  p.prs_pace  = 40 | (120 << 8);
  p.hlen[0]   = 20;
  p.hlen[1]   = 60;
  p.hlen[2]   = 100;
  p.hlen[3]   = 120;
  p.hlen[5]   = 40;
  for (int h = 0; h < 4; h++) begin
    p.parser_entry(h, 1, h << 24, 32'hFF00_0000, parser_result(0, h, 1, 1, 0));
  end
  p.parser_entry(4, 1, 0, 0, parser_result(0, 0, 1, 1, 0));
  for (int k = 0; k < 32; k++) p.fmap[cont_w(k)] = fmap_entry(k % 4, 4 * (k / 4));
  p.fmap[cont_b(0)] = fmap_entry(0, MDB_PORT, 1);
  for (int j = 0; j < 4; j++) p.dep_order[j] = 8'h80 | j[7:0];
  p.dep_order[4] = 8'h85;
  p.seq_ctrl[0] = 0;
  p.gw_mode[0] = GWM_C0 | (1 << 6) | (15 << 8);
  p.gw_sel[0][0] = cont_b(0) | (GW_LT << 8);
  p.gw_mask[0][0] = 32'hFF;
  p.gw_const[0][0] = 4;
  p.def_instr[0][INS_HVSET_LO+:32] = 1 << 5;
  return p;
endfunction

task automatic t_latency();
  kmap_frame f;
  int beats[4] = '{0, 0, 0, 0};
  int nb;
  start();
  drv.install_program(latency_prog());
  sb.keep_records = 1;
  for (int i = 0; i < 400; i++) begin
    f = new();
    repeat ($urandom_range(
        2
    ) ? $urandom_range(
        200, 128
    ) : $urandom_range(
        88, 60
    )) begin
      f.data.push_back($urandom_range(255));
    end
    f.data[0] = $urandom_range(4);
    f.port = $urandom_range(7);
    f.ts = i;
    send(f);
  end
  drain();
  foreach (sb.outs[i]) begin
    nb = (sb.outs[i].len + 63) / 64;
    beats[nb]++;
  end
  $display("latency: outputs of 1, 2 and 3 beats: %0d %0d %0d", beats[1], beats[2], beats[3]);
  check(beats[1] > 0 && beats[2] > 0 && beats[3] > 0, "latency test missed an output size");
  check(sb.n_lat_exact == sb.n_out && sb.n_out == 400, $sformatf(
        "%0d of %0d latencies checked", sb.n_lat_exact, sb.n_out));
endtask

task automatic t_gap();
  kmap_frame f;
  int n_gap = 0;
  start();
  zonal_setup();
  sb.keep_records = 1;
  for (int i = 0; i < 600; i++) begin
    f = zonal_random(150);
    if (f.window() > 64 && $urandom_range(3) == 0) begin
      f.beat_gap = $urandom_range(3, 1);
      f.tag = 1;
      n_gap++;
    end else if (f.data.size() > 128 && $urandom_range(4) == 0) f.win = 192;
    send_tracked(f);
  end
  drain();
  check(sb.n_gap == n_gap, $sformatf("%0d headers with a gap seen, %0d sent", sb.n_gap, n_gap));
  foreach (sb.outs[i])
    if (sent[sb.outs[i].index].tag == 1)
      check(sb.outs[i].desc[DSC_DROP] && sb.outs[i].desc[DSC_REASON_LO+:8] == RSN_GAP, $sformatf(
            "header %0d with a gap left with %032h", sb.outs[i].index, sb.outs[i].desc));
endtask

task automatic t_reset();
  int v;
  int resp;
  int unsigned released;
  int unsigned first_acc;
  kmap_frame f;
  start();
  for (int r = 0; r < 3; r++) begin
    zonal_setup();
    for (int i = 0; i < 300; i++) send(zonal_random(150));
    wait_cycles($urandom_range(600, 150));

    // asynchronous assertion in the middle of a cycle
    #($urandom_range(9, 1));
    rst_n = 1'b0;
    src.flush();
    sb.flush();
    km_reset();
    km_set_sweep_done(0);
    drv.reset_state();
    wait_cycles(4);
    check(in_if.tready == 1'b0 && out_if.tvalid == 1'b0 && axil_if.irq == 1'b0,
          "outputs active in reset");

    // a control access and a header in the first cycle after reset
    f = zonal_random();
    send(f);
    rst_n = 1'b1;
    released = axil_if.cycle;
    bus.at_negedge();
    first_acc = sb.n_in;
    drv.rd(REG_ID, v);
    check(v == KMAP_ID, $sformatf("ID %08h right after reset", v));
    // no header may be taken while STATUS still reports the sweep
    do begin
      int unsigned asked = axil_if.cycle;
      drv.rd(REG_STATUS, v, 0);
      if (!v[ST_SWEEP_DONE])
        check(sb.n_in == first_acc || sb.last_acc > asked, $sformatf(
              "header taken in cycle %0d during the sweep", sb.last_acc));
    end while (!v[ST_SWEEP_DONE]);
    km_set_sweep_done(1);
    sb.sweep_seen();
    wait_cycles(10);
    check(sb.n_in == first_acc + 1, "header not taken after the sweep");
    drain();
    drv.sync_check();
  end
  zonal_setup();
  for (int i = 0; i < 200; i++) send(zonal_random(150));
endtask

// The background traffic of commit reads this flag from its own process, so it
// is kept at module level rather than as a task variable that a fork would copy.
bit commit_traffic_paused = 0;

task automatic t_commit();
  kmap_prog p0;
  kmap_prog p1;
  kmap_prog p2;
  kmap_prog p3;
  int v;
  int resp;
  int epoch0;
  bit [191:0] word;
  int unsigned t_end;
  int bypass_stage = (STAGES > 3) ? 3 : STAGES - 1;
  int cmd_stage = (STAGES > 6) ? 6 : STAGES - 1;
  int unsigned count;
  bit [N_PWR_BANK-1:0] idle_banks = (1 << BANK_MATCH) | (1 << BANK_TKEY) | (1 << BANK_ACT) | (1 << BANK_RMW) |
                                     (1 << BANK_IMEM);
  hw_reset();

  // commands are refused during the sweep
  drv.wr(REG_CMD, TGT_MEM | (OP_READ << CMD_OP_LO), RESP_SLVERR);
  drv.rd(REG_STATUS, v, 1);
  check(v[ST_CMD_REFUSED] && !v[ST_SWEEP_DONE], $sformatf(
        "STATUS %08h after a command during the sweep", v));
  drv.rd(REG_IRQ_STATUS, v, 1);
  check(v[IRQ_REFUSED], $sformatf("IRQ_STATUS %08h after a refused command alone", v));
  drv.wr(REG_STATUS, 1 << ST_CMD_REFUSED, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 1 << IRQ_REFUSED, RESP_OKAY);
  drv.wait_sweep();

  zonal_setup();
  p0 = drv.active.clone();
  src.q.delete();
  fork
    while (!test_done && sb.n_in < 6000) begin
      if (!commit_traffic_paused && src.q.size() < 8) send(zonal_random());
      @(negedge clk);
    end
  join_none
  wait_cycles(300);

  // a second commit, a shadow write and a command during the drain
  drv.commit_start();
  drv.wr(REG_COMMIT, 1, RESP_SLVERR);
  drv.wr(RGN_STAGE0 + SEQ_DEF_AD, 32'h1234, RESP_SLVERR);
  drv.wr(REG_CMD, TGT_MEM | (OP_READ << CMD_OP_LO), RESP_SLVERR);
  drv.rd(REG_STATUS, v, 1);
  check(v[ST_COMMIT_REFUSED] && v[ST_WRITE_REFUSED] && v[ST_CMD_REFUSED], $sformatf(
        "STATUS %08h after refusals in the drain", v));
  drv.commit_wait();
  drv.wr(REG_STATUS, 32'h3E0, RESP_OKAY);
  check(sb.flip_index >= 0, "no header carried the new epoch of the first commit");
  check(sb.flip_gap == 2, $sformatf(
        "flip without a role change left a gap of %0d cycles", sb.flip_gap));

  // full traffic, stage 3 (the last stage of a reduced build) goes to bypass. Stage 0 also drops the port
  // from its exact key, so a header keyed with the lanes of the wrong epoch gets the wrong VLAN action.
  p1 = p0.clone();
  p1.seq_ctrl[bypass_stage] = 1;
  p1.xlane[0][0] = LANE_ZERO;
  sb.flip_index = -1;
  drv.install_program(p1);
  check(sb.flip_index >= 0, "no header carried the new epoch");
  check(sb.flip_gap == 2, $sformatf(
        "bypass commit left a gap of %0d cycles at the flip", sb.flip_gap));

  // the bypassed stage keeps its table, action, stateful and instruction banks closed
  commit_traffic_paused = 1;
  drain();
  for (int k = 0; k < 5 + N_PWR_BANK; k++)
    drv.wr(RGN_STAGE0 + RGN_STAGE_STRIDE * bypass_stage + pwr_offset(k), 0, RESP_OKAY);
  wait_cycles(4);
  for (int i = 0; i < 200; i++) send(zonal_random());
  drain();
  pwr_read(bypass_stage, 0, count);
  check(count == 200, $sformatf(
        "bypassed stage %0d counted %0d slots for 200 headers", bypass_stage, count));
  for (int b = 0; b < N_PWR_BANK; b++)
    if (idle_banks[b]) begin
      pwr_read(bypass_stage, 5 + b, count);
      check(count == 0, $sformatf(
            "stage %0d bypassed by a commit under traffic opened bank %0d in %0d cycles",
            bypass_stage,
            b,
            count
            ));
    end
  commit_traffic_paused = 0;

  // way and action data swap units in stage 1
  p2 = p1.clone();
  p2.roles[1] = 32'h0001_4325;
  sb.flip_index = -1;
  drv.install_program(p2);
  check(sb.flip_gap == 12, $sformatf("role change left a gap of %0d cycles at the flip", sb.flip_gap
        ));

  // two commits in a row, the first changes the parse graph, the second a stage register only
  p3 = p2.clone();
  p3.parser_entry(0, ST_ETH, 32'h8100_0000, 32'hFFFF_0000, parser_result(0, H_ETH, 1, 1, 0));
  p3.roles[1] = p0.roles[1];
  drv.install_program(p3);
  p3 = p3.clone();
  p3.def_ad[4] = 128'h5;
  drv.install_program(p3);

  // an indirect command under a long output hold
  wait_cycles(50);
  sink.low_from = axil_if.cycle + 4;
  sink.low_to   = axil_if.cycle + 704;
  wait_cycles(80);
  for (int w = 0; w < 6; w++) drv.wr(REG_STAGING + 4 * w, 32'h0101_0000 * w);
  drv.wr(REG_CMD,
         TGT_MEM | (OP_WRITE << CMD_OP_LO) | (cmd_stage << CMD_STAGE_LO) | (7 << CMD_UNIT_LO) | (9 << CMD_INDEX_LO),
         RESP_OKAY);
  t_end = axil_if.cycle + 400;
  while (axil_if.cycle < t_end) begin
    drv.rd(REG_STATUS, v, 0);
    check(v[ST_CMD_BUSY], $sformatf(
          "command finished in cycle %0d while the output was held", axil_if.cycle));
    if (!v[ST_CMD_BUSY]) break;
  end
  drv.wait_cmd(v);
  check(v[ST_CMD_DONE] && !v[ST_CMD_REFUSED], $sformatf("STATUS %08h after the held command", v));
  drv.wr(REG_STATUS, 32'h3F0, RESP_OKAY);

  // staging rewritten while an accepted write waits for the held output
  sink.low_from = axil_if.cycle + 4;
  sink.low_to   = axil_if.cycle + 604;
  wait_cycles(80);
  for (int w = 0; w < 6; w++) drv.wr(REG_STAGING + 4 * w, 32'h0A0A_0000 + w);
  drv.wr(REG_CMD,
         TGT_MEM | (OP_WRITE << CMD_OP_LO) | (cmd_stage << CMD_STAGE_LO) | (7 << CMD_UNIT_LO) | (10 << CMD_INDEX_LO),
         RESP_OKAY);
  drv.wr(REG_STAGING, 32'h0B0B_0000);
  drv.wr(REG_STAGING + 4, 32'h0B0B_0001);
  drv.wait_cmd(v);
  drv.wr(REG_STATUS, 32'h3F0, RESP_OKAY);
  drv.mem_read(cmd_stage, 7, 10, 0, word, v);
  check(word[63:0] == 64'h0A0A_0001_0A0A_0000, $sformatf(
        "entry written under a hold holds %016h", word[63:0]));

  // a commit written while an accepted command waits for the held output
  sink.low_from = axil_if.cycle + 4;
  sink.low_to   = axil_if.cycle + 604;
  wait_cycles(80);
  for (int w = 0; w < 6; w++) drv.wr(REG_STAGING + 4 * w, 32'h0C0C_0000 + w);
  drv.wr(REG_CMD,
         TGT_MEM | (OP_WRITE << CMD_OP_LO) | (cmd_stage << CMD_STAGE_LO) | (7 << CMD_UNIT_LO) | (11 << CMD_INDEX_LO),
         RESP_OKAY);
  epoch0 = km_status_epoch();
  drv.commit_start();
  do begin
    bus.read_bus(REG_STATUS, v, resp);
    if (v[ST_EPOCH] != epoch0[0])
      check(!v[ST_CMD_BUSY], $sformatf(
            "epoch flipped with the earlier command still busy, STATUS %08h", v));
  end while (v[ST_COMMIT_BUSY]);
  drv.commit_wait();
  drv.wr(REG_STATUS, 32'h3F0, RESP_OKAY);
  drv.mem_read(cmd_stage, 7, 11, 0, word, v);
  check(word[63:0] == 64'h0C0C_0001_0C0C_0000, $sformatf(
        "entry written before the commit holds %016h", word[63:0]));
  while (sb.n_in < 6000) @(negedge clk);
endtask

task automatic t_cuckoo();
  kmap_prog p;
  bit [47:0] mac[$];
  int installed[$];
  bit ok;
  int id;
  int n_flow = 1300;
  int n_check = 0;
  kmap_out r;
  start();
  zonal_setup();
  p = drv.active;
  sb.keep_records = 1;
  for (int k = 0; k < 64; k++)
    drv.mem_write(1, p.ad_unit(1, 0), ZN_AD_FLOW + k, {159'h0, 4'h0, k[3:0], 16'h1000 | k[15:0]});

  // fill three fifths of the table while installed flows keep arriving
  for (int i = 0; i < n_flow; i++) begin
    mac.push_back({16'h0a00, $urandom()});
    drv.insert(1, l2_key(p, mac[i], 0), 0, ZN_AD_FLOW + (i % 64), ok);
    if (ok) installed.push_back(i);
    if (i % 4 == 0 && installed.size() > 0)
      for (int k = 0; k < 3; k++) begin
        id = installed[$urandom_range(installed.size()-1)];
        send_tracked(flow_frame(mac[id], id));
      end
  end
  $display("cuckoo: %0d of %0d flows placed, %0d moves, %0d failures", installed.size(), n_flow,
           drv.n_moves, drv.n_insert_fail);
  check(drv.n_moves > 0, "no entry was moved while filling the table");

  // explicit moves while the moved flow arrives back to back
  for (int j = 0; j < 40; j++) begin
    id = installed[$urandom_range(installed.size()-1)];
    for (int k = 0; k < 40; k++) send_tracked(flow_frame(mac[id], id));
    wait_cycles($urandom_range(20));
    drv.move(1, l2_key(p, mac[id], 0), ok);
    if (ok) drv.move(1, l2_key(p, mac[id], 0), ok);
  end
  drain();

  foreach (sb.outs[i]) begin
    r  = sb.outs[i];
    id = sent[r.index].tag - 1;
    if (id < 0) continue;
    n_check++;
    check(r.desc[DSC_PORTMAP_LO+:16] == (16'h1000 | (id % 64)), $sformatf(
          "flow %0d frame %0d missed, portmap %04h", id, r.index, r.desc[DSC_PORTMAP_LO+:16]));
  end
  $display("cuckoo: %0d flow frames checked, %0d moves", n_check, drv.n_moves);
  check(n_check >= 40 * 40, $sformatf(
        "only %0d flow frames checked, the explicit moves alone send %0d", n_check, 40 * 40));
endtask

task automatic flow_burst(bit [47:0] mac, int n, int id);
  for (int k = 0; k < n; k++) send_tracked(flow_frame(mac, id));
endtask

task automatic t_errors();
  kmap_prog p;
  bit [127:0] key_a;
  bit [127:0] key_b;
  int way;
  int unit;
  int index;
  bit [191:0] raw;
  bit [191:0] word;
  bit [522:0] iraw;
  int st;
  int v;
  int n0;
  int ad_unit;
  int other;
  int other_unit;
  int idx[4];
  int lower_unit;
  int lower_index;
  bit [191:0] saved;
  bit [522:0] iword;
  bit [767:0] rdata;
  kmap_out r;
  start();
  zonal_setup();
  p = drv.active;
  sb.keep_records = 1;
  drv.wr(REG_IRQ_ENABLE, 1 << IRQ_DBE, RESP_OKAY);
  key_a = l2_key(p, ZN_L2_MAC[0], ZN_L2_VID[0]);
  key_b = l2_key(p, ZN_L2_MAC[1], ZN_L2_VID[1]);
  check(ZN_L2_VID[0] == 0 && ZN_L2_VID[1] == 0, "error flows must be untagged");
  void'(drv.find(1, key_a, way, unit, index));

  // single-bit error in a way word
  drv.mem_read(1, unit, index, 1, raw, st);
  raw[7] ^= 1'b1;
  drv.mem_write_raw(1, unit, index, raw);
  n0 = sb.outs.size();
  flow_burst(ZN_L2_MAC[0], 8, 0);
  drain();
  for (int i = n0; i < sb.outs.size(); i++)
    check(sb.outs[i].desc[DSC_PORTMAP_LO+:16] == ZN_L2_PORTMAP[0] && !sb.outs[i].desc[DSC_ERR],
          $sformatf("frame %0d with a corrected way word left with %032h", i, sb.outs[i].desc));
  drv.rd(REG_ERR_SBE, v, 1);
  check(v == 8, $sformatf("ERR_SBE %0d after 8 headers", v));
  drv.mem_read(1, unit, index, 0, word, st);
  check(st[ST_CMD_SBE] && !st[ST_CMD_DBE], $sformatf(
        "STATUS %08h after reading a word with one bad bit", st));
  check(word[182:0] == drv.tword[1][way][index], "corrected read returned other data");
  drv.mem_write(1, unit, index, drv.tword[1][way][index]);
  drv.wr(REG_ERR_SBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  drv.sync_check();

  // double-bit error in a way word
  drv.mem_read(1, unit, index, 1, raw, st);
  raw[3] ^= 1'b1;
  raw[100] ^= 1'b1;
  drv.mem_write_raw(1, unit, index, raw);
  n0 = sb.outs.size();
  flow_burst(ZN_L2_MAC[0], 8, 0);
  drain();
  for (int i = n0; i < sb.outs.size(); i++)
    check(
        sb.outs[i].desc[DSC_PORTMAP_LO+:16] == 16'h03FF && sb.outs[i].desc[DSC_ERR] && !sb.outs[i].desc[DSC_DROP],
        $sformatf("frame %0d with a bad way word left with %032h", i, sb.outs[i].desc));
  drv.rd(REG_ERR_DBE, v, 1);
  check(v == 8, $sformatf("ERR_DBE %0d after 8 headers", v));
  drv.rd(REG_ERR_LOG, v, 1);
  // the first header is logged, the seven after it set the overflow bit
  check(
      v == (1 | (1 << LOG_OVERFLOW) | (1 << LOG_STAGE_LO) | (unit << LOG_MEM_LO) | (index << LOG_ADDR_LO)),
      $sformatf("ERR_LOG %08h", v));
  drv.rd(REG_IRQ_STATUS, v, 1);
  check(v[IRQ_DBE], $sformatf("IRQ_STATUS %08h", v));
  @(negedge clk);
  check(axil_if.irq, "irq low after a double-bit error");
  drv.mem_write(1, unit, index, drv.tword[1][way][index]);
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.wr(REG_ERR_DBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  @(negedge clk);
  check(!axil_if.irq, "irq high after clearing");
  drv.sync_check();

  // double-bit error in another way's word at the key's index there, the key's own word clean
  other = (way + 1) % 4;
  other_unit = p.way_unit(1, other);
  p.way_index(1, key_a, idx);
  drv.mem_read(1, other_unit, idx[other], 1, saved, st);
  raw = saved;
  raw[5] ^= 1'b1;
  raw[120] ^= 1'b1;
  drv.mem_write_raw(1, other_unit, idx[other], raw);
  n0 = sb.outs.size();
  flow_burst(ZN_L2_MAC[0], 8, 0);
  drain();
  for (int i = n0; i < sb.outs.size(); i++)
    check(
        sb.outs[i].desc[DSC_PORTMAP_LO+:16] == 16'h03FF && sb.outs[i].desc[DSC_ERR] && !sb.outs[i].desc[DSC_DROP],
        $sformatf(
        "frame %0d with a bad word in way %0d beside its clean entry in way %0d left with %032h",
        i,
        other,
        way,
        sb.outs[i].desc
        ));
  drv.rd(REG_ERR_DBE, v, 1);
  check(v == 8, $sformatf("ERR_DBE %0d after 8 headers with a bad word in another way", v));
  drv.rd(REG_ERR_LOG, v, 1);
  check(
      v == (1 | (1 << LOG_OVERFLOW) | (1 << LOG_STAGE_LO) | (other_unit << LOG_MEM_LO) | (idx[other] << LOG_ADDR_LO)),
      $sformatf("ERR_LOG %08h after a bad word in unit %0d index %0d", v, other_unit, idx[other]));
  drv.mem_write_raw(1, other_unit, idx[other], saved);
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.wr(REG_ERR_DBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  drv.sync_check();

  // two valid copies of the key as in the middle of a move, then the lower way's copy uncorrectable
  drv.mem_write(1, other_unit, idx[other], drv.tword[1][way][index]);
  n0 = sb.outs.size();
  flow_burst(ZN_L2_MAC[0], 4, 0);
  drain();
  for (int i = n0; i < sb.outs.size(); i++)
    check(sb.outs[i].desc[DSC_PORTMAP_LO+:16] == ZN_L2_PORTMAP[0] && !sb.outs[i].desc[DSC_ERR],
          $sformatf(
          "frame %0d with its entry in ways %0d and %0d left with %032h",
          i,
          way,
          other,
          sb.outs[i].desc
          ));
  lower_unit  = (other < way) ? other_unit : unit;
  lower_index = (other < way) ? idx[other] : index;
  drv.mem_read(1, lower_unit, lower_index, 1, raw, st);
  raw[9] ^= 1'b1;
  raw[160] ^= 1'b1;
  drv.mem_write_raw(1, lower_unit, lower_index, raw);
  n0 = sb.outs.size();
  flow_burst(ZN_L2_MAC[0], 8, 0);
  drain();
  for (int i = n0; i < sb.outs.size(); i++)
    check(
        sb.outs[i].desc[DSC_PORTMAP_LO+:16] == 16'h03FF && sb.outs[i].desc[DSC_ERR] && !sb.outs[i].desc[DSC_DROP],
        $sformatf(
        "frame %0d with two copies of its entry, the lower one bad, left with %032h",
        i,
        sb.outs[i].desc
        ));
  drv.rd(REG_ERR_DBE, v, 1);
  check(v == 8, $sformatf("ERR_DBE %0d after 8 headers with the lower of two copies bad", v));
  drv.rd(REG_ERR_LOG, v, 1);
  check(
      v == (1 | (1 << LOG_OVERFLOW) | (1 << LOG_STAGE_LO) | (lower_unit << LOG_MEM_LO) | (lower_index << LOG_ADDR_LO)),
      $sformatf("ERR_LOG %08h after a bad copy in unit %0d index %0d", v, lower_unit, lower_index));
  drv.mem_write(1, unit, index, drv.tword[1][way][index]);
  drv.mem_write_raw(1, other_unit, idx[other], saved);
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.wr(REG_ERR_DBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  drv.sync_check();

  // double-bit error in action data
  ad_unit = p.ad_unit(1, 0);
  drv.mem_read(1, ad_unit, 1, 1, raw, st);
  raw[0] ^= 1'b1;
  raw[150] ^= 1'b1;
  drv.mem_write_raw(1, ad_unit, 1, raw);
  n0 = sb.outs.size();
  flow_burst(ZN_L2_MAC[1], 8, 1);
  drain();
  for (int i = n0; i < sb.outs.size(); i++)
    check(
        sb.outs[i].desc[DSC_PORTMAP_LO+:16] == 16'h03FF && sb.outs[i].desc[DSC_QUEUE_LO+:4] == 0 &&
          sb.outs[i].desc[DSC_ERR],
        $sformatf("frame %0d with bad action data left with %032h", i, sb.outs[i].desc));
  drv.rd(REG_ERR_LOG, v, 1);
  check(
      v == (1 | (1 << LOG_OVERFLOW) | (1 << LOG_STAGE_LO) | (ad_unit << LOG_MEM_LO) | (1 << LOG_ADDR_LO)),
      $sformatf("ERR_LOG %08h", v));
  drv.mem_write(1, ad_unit, 1, {159'h0, 4'h0, ZN_L2_QUEUE[1], ZN_L2_PORTMAP[1]});
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  drv.sync_check();

  // single-bit errors in action data word 1 and in instruction 0, which every header of flow 1 reads
  drv.mem_read(1, ad_unit, 1, 1, raw, st);
  raw[40] ^= 1'b1;
  drv.mem_write_raw(1, ad_unit, 1, raw);
  drv.instr_read(1, 0, 0, 1, iraw, st);
  iraw[200] ^= 1'b1;
  drv.instr_write_raw(1, 0, iraw);
  drv.commit();
  drv.wr(REG_ERR_SBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  n0 = sb.outs.size();
  flow_burst(ZN_L2_MAC[1], 8, 1);
  drain();
  for (int i = n0; i < sb.outs.size(); i++)
    check(
        sb.outs[i].desc[DSC_PORTMAP_LO+:16] == ZN_L2_PORTMAP[1] && sb.outs[i].desc[DSC_QUEUE_LO+:4] == ZN_L2_QUEUE[1] &&
          !sb.outs[i].desc[DSC_ERR],
        $sformatf(
        "frame %0d with corrected action data and instruction left with %032h", i, sb.outs[i].desc
        ));
  drv.rd(REG_ERR_SBE, v, 1);
  check(v == 16, $sformatf("ERR_SBE %0d after 8 headers that each corrected two words", v));
  drv.rd(REG_IRQ_STATUS, v, 1);
  check(v[IRQ_SBE] && !v[IRQ_DBE], $sformatf("IRQ_STATUS %08h after corrected errors", v));
  drv.rd(REG_ERR_LOG, v, 1);
  check(v == 0, $sformatf("ERR_LOG %08h after corrected errors only", v));
  drv.mem_write(1, ad_unit, 1, {159'h0, 4'h0, ZN_L2_QUEUE[1], ZN_L2_PORTMAP[1]});
  drv.instr_read(1, 0, 1, 0, iword, st);
  drv.cmd(TGT_INSTR, OP_WRITE, 0, 1, 0, 0, {256'h0, iword[511:0]}, 16, rdata, st);
  drv.commit();
  drv.wr(REG_ERR_SBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  drv.sync_check();

  // double-bit error in an instruction word, through two commits
  drv.instr_read(1, 0, 0, 1, iraw, st);
  iraw[17] ^= 1'b1;
  iraw[300] ^= 1'b1;
  drv.instr_write_raw(1, 0, iraw);
  n0 = sb.outs.size();
  fork
    flow_burst(ZN_L2_MAC[0], 300, 0);
  join_none
  wait_cycles(100);
  drv.commit();
  drv.instr_read(1, 0, 0, 0, iraw, st);
  check(st[ST_CMD_DBE], $sformatf("STATUS %08h reading the copied instruction", st));
  drv.commit();
  drain();
  r = sb.outs[sb.outs.size()-1];
  check(r.desc[DSC_ERR] && r.desc[DSC_PORTMAP_LO+:16] == 16'h03FF, $sformatf(
        "last frame after two commits %032h", r.desc));
  drv.rd(REG_IRQ_STATUS, v, 1);
  check(v[IRQ_DBE], $sformatf("IRQ_STATUS %08h after the instruction error", v));
  drv.rd(REG_ERR_LOG, v, 1);
  check(
      v[LOG_VALID] && v[LOG_STAGE_LO+:3] == 1 && v[LOG_MEM_LO+:4] == ERR_MEM_IMEM && v[LOG_ADDR_LO+:5] == 0,
      $sformatf("ERR_LOG %08h after the instruction error", v));
  drv.sync_check();
endtask

// two uncorrectable lookups of stage 1 found in one cycle: the action data of
// header A and the ways of header B, two slots behind it
task automatic t_err_pair();
  kmap_prog p;
  bit [127:0] key_b;
  int way;
  int unit;
  int index;
  int ad_unit;
  int log_unit;
  int log_index;
  int v;
  int mv;
  int resp;
  bit [191:0] raw;
  int st;
  start();
  p = zonal_prog();
  drv.install_program(p);
  zonal_install();
  sb.keep_records = 1;
  key_b = l2_key(p, ZN_L2_MAC[0], ZN_L2_VID[0]);
  check(ZN_L2_VID[0] == 0 && ZN_L2_VID[1] == 0, "error flows must be untagged");
  void'(drv.find(1, key_b, way, unit, index));
  ad_unit = p.ad_unit(1, 0);

  // the lower memory number marks the cycle in the log, so the way must be below the action data
  check(unit < ad_unit, $sformatf("way unit %0d is not below action data unit %0d", unit, ad_unit));
  log_unit  = unit;
  log_index = index;

  // action data of flow 1 and the way word of flow 0
  drv.mem_read(1, ad_unit, 1, 1, raw, st);
  raw[5] ^= 1'b1;
  raw[140] ^= 1'b1;
  drv.mem_write_raw(1, ad_unit, 1, raw);
  drv.mem_read(1, unit, index, 1, raw, st);
  raw[9] ^= 1'b1;
  raw[120] ^= 1'b1;
  drv.mem_write_raw(1, unit, index, raw);
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.wr(REG_ERR_DBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);

  // back to back: A, a header that misses, B
  send_tracked(flow_frame(ZN_L2_MAC[1], 1));
  send_tracked(flow_frame(48'h0200_0000_0999, 2));
  send_tracked(flow_frame(ZN_L2_MAC[0], 0));
  drain();

  drv.rd(REG_ERR_DBE, v, 1);
  check(v == 2, $sformatf("ERR_DBE %0d after two uncorrectable lookups", v));
  bus.read_bus(REG_ERR_LOG, v, resp);
  void'(km_axil_read(REG_ERR_LOG, mv));
  check(v[LOG_VALID] == mv[LOG_VALID] && v[LOG_OVERFLOW] == mv[LOG_OVERFLOW], $sformatf(
        "ERR_LOG %08h, model %08h", v, mv));
  check(
      v == (1 | (1 << LOG_OVERFLOW) | (1 << LOG_STAGE_LO) | (log_unit << LOG_MEM_LO) | (log_index << LOG_ADDR_LO)),
      $sformatf("ERR_LOG %08h, expected the way word of B with overflow", v));

  drv.mem_write(1, ad_unit, 1, {159'h0, 4'h0, ZN_L2_QUEUE[1], ZN_L2_PORTMAP[1]});
  drv.mem_write(1, unit, index, drv.tword[1][way][index]);
  drv.wr(REG_ERR_LOG, 0, RESP_OKAY);
  drv.wr(REG_ERR_DBE, 0, RESP_OKAY);
  drv.wr(REG_IRQ_STATUS, 32'h1F, RESP_OKAY);
  drv.sync_check();
endtask

function automatic kmap_prog throughput_prog();
  kmap_prog p = new();
  p.prs_start = ST_ETH | (12 << 8);
  p.hlen[0]   = 14;
  p.parser_entry(0, ST_ETH, 0, 0, parser_result(0, 0, 1, 1, 0));
  p.fmap[cont_w(0)] = fmap_entry(0, 0);
  p.fmap[cont_h(0)] = fmap_entry(0, 4);
  p.fmap[cont_w(1)] = fmap_entry(0, 6);
  p.fmap[cont_h(1)] = fmap_entry(0, 10);
  p.fmap[cont_h(2)] = fmap_entry(0, 12);
  p.dep_order[0] = 8'h80;
  p.dsc[0] = 32'h80 | 12;
  p.dsc[2] = 32'h80 | 3;
  for (int s = 0; s < STAGES; s++) begin
    p.seq_ctrl[s] = 1 << SEQC_XEN;
    p.gw_mode[s] = 1 << 2;
    p.hash_sel[s][0] = s % 4;
    p.hash_sel[s][1] = (s + 2) % 4;
    p.seed[s][0] = 32'h0101_0101 * s;
    p.seed[s][1] = ~(32'h0101_0101 * s);
    for (int j = 0; j < 16; j++) p.xlane[s][j] = LANE_ZERO;
    for (int i = 0; i < 4; i++) p.xlane[s][i] = phv_byte(cont_w(0), i);
    for (int i = 0; i < 2; i++) p.xlane[s][4+i] = phv_byte(cont_h(0), i);
    p.em_ctrl[s] = 6;
    p.roles[s] = 32'h0005_4321;
    p.instr[s][0][0+:24] = op(cont_h(12), OPC_ADD, 12, KIND_AD, 0);
    p.instr[s][0][24+:24] = op(cont_b(3), OPC_XOR, 3, KIND_AD, 2);
    p.act_ctl[s][0] = 1 << CTL_AD_EN;
    p.def_instr[s][0+:24] = op(cont_h(12), OPC_ADD, 12, KIND_IMM, 1);
  end
  return p;
endfunction

// every entry written during a run reads back as the driver placed it
task automatic entry_readback(string name, int stages[$], bit [127:0] keys[$]);
  int way;
  int unit;
  int index;
  int st;
  int n_read = 0;
  bit [191:0] word;
  foreach (keys[i]) begin
    if (!drv.find(stages[i], keys[i], way, unit, index)) begin
      check(0, $sformatf(
            "%s: written entry %0d of stage %0d is not in the table", name, i, stages[i]));
      continue;
    end
    drv.mem_read(stages[i], unit, index, 0, word, st);
    check(word[182:0] == drv.tword[stages[i]][way][index] && !st[ST_CMD_SBE] && !st[ST_CMD_DBE],
          $sformatf(
          "%s: entry %0d of stage %0d unit %0d index %0d reads %046h, written %046h",
          name,
          i,
          stages[i],
          unit,
          index,
          word[182:0],
          drv.tword[stages[i]][way][index]
          ));
    n_read++;
  end
  $display("%s: %0d written entries read back", name, n_read);
  check(n_read > 0, $sformatf("%s: no written entry read back", name));
endtask

task automatic t_throughput();
  kmap_prog p;
  bit [47:0] mac[64];
  kmap_frame f;
  int n_frame = 2000;
  int n_entry = 0;
  bit ok;
  int unsigned t0;
  int st_last;
  int n_slow = 0;
  bit [127:0] key;
  int written_stage[$];
  bit [127:0] written_key[$];
  start();
  p = throughput_prog();
  drv.install_program(p);
  for (int k = 0; k < 64; k++) mac[k] = {16'h0a00, $urandom()};
  for (int s = 0; s < STAGES; s++)
    for (int k = 0; k < 64; k++) begin
      drv.mem_write(s, 4, k, {55'h0, 96'h0, 8'h0, 8'($urandom()), 16'($urandom())});
      add_entry(s, mac_key(p, s, mac[k]), 0, k);
    end

  // 64-byte frames, one beat each
  for (int i = 0; i < n_frame; i++) begin
    f = make_frame(
        ($urandom_range(
            9
        ) == 0) ? {16'h0b00, $urandom()} : mac[$urandom_range(
            63
        )],
        48'h0200_0000_ee02,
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
    key = mac_key(p, n_entry % STAGES, {16'h0c00, $urandom()});
    drv.insert(n_entry % STAGES, key, 0, 100, ok, 1);
    if (ok) begin
      written_stage.push_back(n_entry % STAGES);
      written_key.push_back(key);
    end
    n_entry++;
    if (axil_if.cycle > t0 + 16) n_slow++;
    while (axil_if.cycle < t0 + 16) @(negedge clk);
  end
  drain();
  drv.rd(REG_STATUS, st_last, 1);
  check(!st_last[ST_CMD_REFUSED], "an entry write was refused");
  $display("throughput: %0d headers accepted in %0d cycles, %0d entries written", sb.n_in,
           sb.last_acc - sb.first_acc + 2, n_entry);
  check(sb.n_in == n_frame && sb.last_acc - sb.first_acc == 2 * (n_frame - 1), $sformatf(
        "%0d headers took %0d cycles", sb.n_in, sb.last_acc - sb.first_acc + 2));
  check(sb.n_lat_exact == n_frame, $sformatf("%0d of %0d latencies exact", sb.n_lat_exact, n_frame
        ));
  check(n_slow == 0, $sformatf("%0d of %0d entry writes took more than 16 cycles", n_slow, n_entry
        ));
  entry_readback("throughput", written_stage, written_key);
endtask

`include "kmap_feature_tests.svh"
`include "kmap_rmw_tests.svh"
