package kmap_tb_pkg;

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"

  // reference model
  import "DPI-C" function void km_reset();
`ifdef KMAP_HIER
  import "DPI-C" function int kmap_obs_mem_en(input int stage);
  import "DPI-C" function int kmap_obs_ord_go(input int stage);
  import "DPI-C" function int kmap_obs_tc_wr(input int stage);
  import "DPI-C" function int kmap_obs_count_gate(input int stage);
`endif
  import "DPI-C" function void km_init(input int stages);
  import "DPI-C" function int km_axil_write(
    input int addr,
    input int data
  );
  import "DPI-C" function int km_axil_read(
    input  int addr,
    output int data
  );
  import "DPI-C" function void km_commit_flip();
  import "DPI-C" function void km_commit_done();
  import "DPI-C" function int km_status_epoch();
  import "DPI-C" function int km_irq();
  import "DPI-C" function void km_set_sweep_done(input int done);
  import "DPI-C" function void km_packet(
    input byte unsigned in_bytes[128],
    input int win_len,
    input int port,
    input int frame_len,
    input longint ts,
    input int gap,
    output byte unsigned out_bytes[160],
    output int out_len,
    output int unsigned desc[4],
    output int unsigned mem_en[32]
  );
  import "DPI-C" function void km_packet_egr(
    input byte unsigned in_bytes[128],
    input int win_len,
    input int unsigned tuser[6],
    input int gap,
    output byte unsigned out_bytes[160],
    output int out_len,
    output int unsigned desc[4],
    output int unsigned mem_en[32]
  );
  import "DPI-C" function void km_arb_reset();
  import "DPI-C" function int km_arb_grant();
  import "DPI-C" function void km_arb_even(
    input int open,
    input int taken
  );
  import "DPI-C" function void km_arb_odd(
    input int ingress_waiting,
    input int egress_waiting
  );
  import "DPI-C" function int km_pace_slot_pass(
    input int win_len,
    input int pass
  );
  import "DPI-C" function int km_ordered_pending();
  import "DPI-C" function int km_ordered_apply();
  import "DPI-C" function void km_set_cycle(input longint cycle);
  import "DPI-C" function int km_ordered_peek(
    output int tgt,
    output int stage,
    output int unit,
    output int op
  );
  import "DPI-C" function void km_ordered_enables(
    output int stage,
    output int unit,
    output int read,
    output int write
  );
  import "DPI-C" function int unsigned km_reg_peek(
    input int stage,
    input int alu,
    input int index
  );
  import "DPI-C" function void km_meter_peek(
    input int stage,
    input int index,
    output int unsigned words[4]
  );
  import "DPI-C" function void km_count_peek(
    input int stage,
    input int index,
    output int unsigned words[4]
  );
  import "DPI-C" function void km_tern_peek(
    input int stage,
    input int entry,
    output int unsigned words[12]
  );
  import "DPI-C" function void km_mem_peek(
    input int stage,
    input int unit,
    input int index,
    output int unsigned word[6]
  );
  import "DPI-C" function int km_pwr_exact(
    input int stage,
    input int offset
  );

  // switching activity of the gate-level and activity builds
`ifdef KMAP_SAIF
  import "DPI-C" context function int kmap_saif_open(input string path);
  import "DPI-C" context function int kmap_saif_close();
`endif

  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_UNPREDICTED = 16;
  // stages of the build under test, 8 unless the build is reduced
`ifndef KMAP_STAGES
  `define KMAP_STAGES 8
`endif
  localparam int STAGES = `KMAP_STAGES;
  // figures of the interface specification, not of the design's include files
  localparam int LATENCY_SPEC = 130;
  localparam int LATENCY_PER_STAGE = 12;
  localparam int LATENCY = LATENCY_SPEC - LATENCY_PER_STAGE * (8 - STAGES);

  class kmap_log;
    static int n_err   = 0;
    static int n_note  = 0;
    static int n_shown = 40;

    static function void error(string msg);
      n_err++;
      if (n_err <= n_shown) $display("ERROR %0t: %s", $time, msg);
      if (n_err == n_shown) $display("ERROR further errors are counted only");
    endfunction

    static function void note(string msg);
      n_note++;
      if (n_note <= 200) $display("NOTE %0t: %s", $time, msg);
    endfunction
  endclass

  // container numbers and their bytes in the key crossbar numbering
  function automatic int cont_b(int k);
    return k;
  endfunction

  function automatic int cont_h(int k);
    return CONT_H_BASE + k;
  endfunction

  function automatic int cont_w(int k);
    return CONT_W_BASE + k;
  endfunction

  function automatic int cont_bytes(int c);
    return (c < CONT_H_BASE) ? 1 : (c < CONT_W_BASE) ? 2 : 4;
  endfunction

  // PHV byte holding byte i of container c, i = 0 being the most significant
  function automatic int phv_byte(int c, int i);
    int n = cont_bytes(c);
    if (c < CONT_H_BASE) return c;
    if (c < CONT_W_BASE) return PHV_H_BYTE + 2 * (c - CONT_H_BASE) + (n - 1 - i);
    return PHV_W_BYTE + 4 * (c - CONT_W_BASE) + (n - 1 - i);
  endfunction

  function automatic void set_cont(ref bit [7:0] phv[PHV_BYTES], input int c, input bit [31:0] v);
    int n = cont_bytes(c);
    for (int i = 0; i < n; i++) phv[phv_byte(c, i)] = v[8*(n-1-i)+:8];
  endfunction

  function automatic bit [127:0] key_of(bit [7:0] lanes[16], bit [7:0] phv[PHV_BYTES]);
    bit [127:0] k = '0;
    for (int j = 0; j < 16; j++) if (lanes[j] < PHV_BYTES) k[8*j+:8] = phv[lanes[j]];
    return k;
  endfunction

  function automatic bit [31:0] poly_of(int sel);
    case (sel & 3)
      0: return POLY_CRC32;
      1: return POLY_CRC32C;
      2: return POLY_CRC32K;
      default: return POLY_CRC32Q;
    endcase
  endfunction

  function automatic bit [31:0] crc128(bit [127:0] k, bit [31:0] poly, bit [31:0] seed);
    bit [31:0] crc = seed;
    bit f;
    for (int i = 127; i >= 0; i--) begin
      f   = crc[31] ^ k[i];
      crc = {crc[30:0], 1'b0} ^ (f ? poly : 32'h0);
    end
    return crc;
  endfunction

  function automatic bit [23:0] op(int dst, int opc, int a, int kind, int b);
    bit [23:0] o;
    o[OPF_EN] = 1'b1;
    o[OPF_DST_LO+:OPF_DST_W] = dst[6:0];
    o[OPF_OPC_LO+:OPF_OPC_W] = opc[3:0];
    o[OPF_SRCA_LO+:OPF_SRCA_W] = a[4:0];
    o[OPF_KIND_LO+:OPF_KIND_W] = kind[1:0];
    o[OPF_SRCB_LO+:OPF_SRCB_W] = b[4:0];
    return o;
  endfunction

  function automatic bit [23:0] parser_result(int next, int hdr, bit hdr_en, bit accept,
                                              int la_next);
    bit [23:0] r = '0;
    r[PRES_NSTATE_LO+:8] = next[7:0];
    r[PRES_HDR_LO+:5] = hdr[4:0];
    r[PRES_HDR_EN] = hdr_en;
    r[PRES_ACCEPT] = accept;
    r[PRES_VALID] = 1'b1;
    r[PRES_LAOFF_LO+:8] = la_next[7:0];
    return r;
  endfunction

  function automatic bit [14:0] fmap_entry(int hdr, int off, bit meta = 1'b0);
    bit [14:0] f = '0;
    f[FM_EN] = 1'b1;
    f[FM_META] = meta;
    f[FM_HDR_LO+:5] = hdr[4:0];
    f[FM_OFF_LO+:FM_OFF_W] = off[6:0];
    return f;
  endfunction

  function automatic bit [182:0] entry_word(bit [127:0] key, int kb, int ad_ptr, int instr);
    bit [182:0] w = '0;
    if (kb <= 0 || kb > 16) kb = 16;
    for (int j = 0; j < kb; j++) w[8*j+:8] = key[8*j+:8];
    w[MU_EXT_LO+EXT_AD_LO+:EXT_AD_W] = ad_ptr[10:0];
    w[MU_VALID] = 1'b1;
    w[MU_INSTR_LO+:5] = instr[4:0];
    return w;
  endfunction

  // entry immediates: action data pointer, stateful, meter and counter indexes
  function automatic bit [47:0] imm_of(int ad_ptr, int reg_index, int mtr_index, int cnt_index);
    bit [47:0] m = '0;
    m[EXT_AD_LO+:EXT_AD_W]   = ad_ptr[10:0];
    m[EXT_REG_LO+:EXT_REG_W] = reg_index[10:0];
    m[EXT_MTR_LO+:EXT_MTR_W] = mtr_index[8:0];
    m[EXT_CNT_LO+:EXT_CNT_W] = cnt_index[8:0];
    return m;
  endfunction

  function automatic bit [182:0] entry_word_imm(bit [127:0] key, int kb, bit [47:0] imm, int instr);
    bit [182:0] w = entry_word(key, kb, 0, instr);
    w[MU_EXT_LO+:MU_EXT_W] = imm;
    return w;
  endfunction

  // action control words
  function automatic bit [31:0] ctl_of(int ntbl, bit ad_en = 0);
    bit [31:0] c = '0;
    c[CTL_NTBL_LO+:CTL_NTBL_W] = ntbl[3:0];
    c[CTL_AD_EN] = ad_en;
    return c;
  endfunction

  function automatic bit [31:0] ctl_sfu(int alu, int src, int prog);
    bit [31:0] c = '0;
    c[alu?CTL_SFU1_EN : CTL_SFU0_EN] = 1'b1;
    c[(alu?CTL_SFU1_SRC_LO : CTL_SFU0_SRC_LO)+:2] = src[1:0];
    c[(alu?CTL_SFU1_PROG_LO : CTL_SFU0_PROG_LO)+:2] = prog[1:0];
    return c;
  endfunction

  function automatic bit [31:0] ctl_mtr(int src);
    bit [31:0] c = '0;
    c[CTL_MTR_EN] = 1'b1;
    c[CTL_MTR_SRC_LO+:2] = src[1:0];
    return c;
  endfunction

  function automatic bit [31:0] ctl_cnt(int src);
    bit [31:0] c = '0;
    c[CTL_CNT_EN] = 1'b1;
    c[CTL_CNT_SRC_LO+:2] = src[1:0];
    return c;
  endfunction

  // stateful program registers
  function automatic bit [31:0] sfu_pctl_of(bit pair, int bkind, int bsel, int adw, int p0op,
                                            bit p0lhs, bit p0rhs, int p1op, bit p1lhs, bit p1rhs,
                                            int rsel, int rdst);
    bit [31:0] c = '0;
    c[SFUP_PAIR] = pair;
    c[SFUP_BSEL_LO+:7] = bsel[6:0];
    c[SFUP_BKIND_LO+:2] = bkind[1:0];
    c[SFUP_ADW_LO+:2] = adw[1:0];
    c[SFUP_P0OP_LO+:3] = p0op[2:0];
    c[SFUP_P1OP_LO+:3] = p1op[2:0];
    c[SFUP_P0LHS] = p0lhs;
    c[SFUP_P0RHS] = p0rhs;
    c[SFUP_P1LHS] = p1lhs;
    c[SFUP_P1RHS] = p1rhs;
    c[SFUP_RSEL_LO+:2] = rsel[1:0];
    c[SFUP_RDST_LO+:7] = rdst[6:0];
    return c;
  endfunction

  // expressions 0 to 3, each an update op and whether its operand is K
  function automatic bit [31:0] sfu_pexp_of(int op0, bit k0, int op1, bit k1, int op2 = 0,
                                            bit k2 = 0, int op3 = 0, bit k3 = 0);
    return {3'b0, k3, op3[3:0], 3'b0, k2, op2[3:0], 3'b0, k1, op1[3:0], 3'b0, k0, op0[3:0]};
  endfunction

  // a ternary entry in the command data layout
  function automatic bit [767:0] tern_data(bit [79:0] value, bit [79:0] mask, bit [79:0] hvalue,
                                           bit [79:0] hmask, bit valid, int instr, bit [47:0] imm);
    bit [767:0] d = '0;
    d[TCS_VAL_LO+:80] = value;
    d[TCS_MASK_LO+:80] = mask;
    d[TCS_HVAL_LO+:80] = hvalue;
    d[TCS_HMASK_LO+:80] = hmask;
    d[TCS_VALID] = valid;
    d[TCS_INSTR_LO+:5] = instr[4:0];
    d[TCS_EXT_LO+:48] = imm;
    return d;
  endfunction

  class kmap_frame;
    byte unsigned data[$];
    int port = 0;
    longint ts = 0;
    int flen = -1;
    int win = -1;
    int idle = 0;
    int beat_gap = 0;
    int tag = 0;

    // egress input fields, port and ts being the ingress port and dequeue time
    bit [7:0] eport = 0;
    bit [7:0] queue = 0;
    bit [15:0] qdepth = 0;
    bit [31:0] qdelay = 0;
    bit iepoch = 0;
    bit [31:0] bridge = 0;

    function bit [EGR_TUSER_W-1:0] egress_tuser();
      bit [EGR_TUSER_W-1:0] u = '0;
      u[ETU_EPORT_LO+:PORT_W] = eport;
      u[ETU_FLEN_LO+:TU_FLEN_W] = 16'(frame_len());
      u[ETU_TS_LO+:TU_TS_W] = ts;
      u[ETU_IPORT_LO+:PORT_W] = port[7:0];
      u[ETU_QUEUE_LO+:QUEUE_W] = queue;
      u[ETU_QDEPTH_LO+:QDEPTH_W] = qdepth;
      u[ETU_QDELAY_LO+:QDELAY_W] = qdelay;
      u[ETU_EPOCH] = iepoch;
      u[ETU_BRIDGE_LO+:BRIDGE_W] = bridge;
      return u;
    endfunction

    function int frame_len();
      return (flen < 0) ? data.size() : flen;
    endfunction

    // bytes presented on the input, up to three beats
    function int window();
      int w = (win < 0) ? ((data.size() < WIN_BYTES) ? data.size() : WIN_BYTES) : win;
      if (w > data.size()) w = data.size();
      return w;
    endfunction
  endclass

  class kmap_hdr;
    int unsigned acc;
    int unsigned pacc;
    int index;
    byte unsigned win[128];
    int win_len;
    int port;
    int flen;
    longint ts;
    int gap;
    int pass;
    bit [EGR_TUSER_W-1:0] etuser;
  endclass

  class kmap_out;
    int index;
    int unsigned acc;
    int unsigned pacc;
    int latency;
    bit [127:0] desc;
    byte unsigned bytes[160];
    int len;
  endclass

  class kmap_axis_source;
    virtual kmap_axis_if vif;
    kmap_frame q[$];
    int idle_pct = 0;
    int idle_max = 4;
    int sent = 0;
    bit busy = 0;
    // egress carries the egress tuser, late raises tvalid a cycle after each handshake
    bit egress = 0;
    bit late = 0;

    function new(virtual kmap_axis_if v);
      vif = v;
    endfunction

    function void idle_bus();
      vif.tvalid = 1'b0;
      vif.tlast  = 1'b0;
      vif.tkeep  = '0;
      vif.tdata  = '0;
    endfunction

    function void flush();
      q.delete();
    endfunction

    task run();
      kmap_frame f;
      int n_idle;
      idle_bus();
      @(negedge vif.clk);
      forever begin
        if (q.size() == 0 || !vif.rst_n) begin
          busy = 0;
          idle_bus();
          @(negedge vif.clk);
          continue;
        end
        busy = 1;
        f = q.pop_front();
        n_idle = f.idle + late;
        if (idle_pct > 0 && $urandom_range(99) < idle_pct) n_idle += $urandom_range(idle_max, 1);
        if (n_idle > 0) begin
          idle_bus();
          repeat (n_idle) @(negedge vif.clk);
        end
        send(f);
        sent++;
      end
    endtask

    task send(kmap_frame f);
      int w = f.window();
      int n_beat = (w + 63) / 64;
      int cnt;
      if (n_beat == 0) n_beat = 1;
      for (int b = 0; b < n_beat; b++) begin
        if (b == 1 && f.beat_gap > 0) begin
          idle_bus();
          repeat (f.beat_gap) @(negedge vif.clk);
        end
        cnt = w - 64 * b;
        if (cnt > 64) cnt = 64;
        vif.tdata = '0;
        vif.tkeep = '0;
        for (int i = 0; i < cnt; i++) begin
          vif.tdata[8*i+:8] = f.data[64*b+i];
          vif.tkeep[i] = 1'b1;
        end
        vif.tlast = (b == n_beat - 1);
        vif.tuser = '0;
        if (egress) vif.tuser = f.egress_tuser();
        else begin
          vif.tuser[TU_PORT_LO+:TU_PORT_W] = f.port[7:0];
          vif.tuser[TU_FLEN_LO+:TU_FLEN_W] = f.frame_len();
          vif.tuser[TU_TS_LO+:TU_TS_W] = f.ts;
        end
        vif.tvalid = 1'b1;
        do @(negedge vif.clk); while (!vif.fire_q && vif.rst_n);
        if (!vif.rst_n) begin
          idle_bus();
          return;
        end
      end
      idle_bus();
    endtask
  endclass

  class kmap_axis_sink;
    virtual kmap_axis_if vif;
    int ready_pct = 100;
    int unsigned low_from = 0;
    int unsigned low_to = 0;

    function new(virtual kmap_axis_if v);
      vif = v;
    endfunction

    task run();
      int unsigned next;
      vif.tready = 1'b0;
      forever begin
        @(negedge vif.clk);
        next = vif.cycle + 1;
        if (next >= low_from && next < low_to) vif.tready = 1'b0;
        else if (ready_pct >= 100) vif.tready = 1'b1;
        else vif.tready = ($urandom_range(99) < ready_pct);
      end
    endtask
  endclass

  class kmap_axil_master;
    virtual kmap_axil_if vif;
    realtime last_neg = -1.0;
    int unsigned last_aw_cycle = 0;
    int unsigned last_start = 0;
    int unsigned last_b_cycle = 0;
    int unsigned last_w_cycle = 0;
    int unsigned last_ar_cycle = 0;
    int unsigned last_r_cycle = 0;

    function new(virtual kmap_axil_if v);
      vif = v;
    endfunction

    function void idle_bus();
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.arvalid = 1'b0;
      vif.bready  = 1'b1;
      vif.rready  = 1'b1;
      vif.wstrb   = 4'hF;
    endfunction

    // callers may sit anywhere in a cycle, while the bus is driven at falling edges
    task sync();
      if ($realtime != last_neg) @(negedge vif.clk);
    endtask

    function void at_negedge();
      last_neg = $realtime;
    endfunction

    // posted writes: the responses are checked in order by collect()
    typedef struct {
      int addr;
      int data;
      int model;
      int want;
    } posted_t;
    posted_t posted[$];

    task write_post(input int addr, input int data, input int model, input int want);
      bit aw_done = 0;
      bit w_done = 0;
      posted_t entry;
      sync();
      last_start  = vif.cycle;
      vif.awvalid = 1'b1;
      vif.awaddr  = addr[15:0];
      vif.wvalid  = 1'b1;
      vif.wdata   = data;
      vif.wstrb   = 4'hF;
      while (!(aw_done && w_done)) begin
        @(negedge vif.clk);
        if (vif.aw_fire_q) begin
          aw_done = 1;
          last_aw_cycle = vif.cycle;
          vif.awvalid = 1'b0;
        end
        if (vif.w_fire_q) begin
          w_done = 1;
          vif.wvalid = 1'b0;
        end
      end
      entry.addr  = addr;
      entry.data  = data;
      entry.model = model;
      entry.want  = want;
      posted.push_back(entry);
      last_neg = $realtime;
    endtask

    task collect();
      posted_t entry;
      forever begin
        @(negedge vif.clk);
        if (vif.b_fire_q && posted.size() > 0) begin
          entry = posted.pop_front();
          last_b_cycle = vif.cycle;
          if (entry.model >= 0 && vif.bresp_q != entry.model)
            kmap_log::error($sformatf(
                            "write %04h <= %08h response %0d, model %0d",
                            entry.addr,
                            entry.data,
                            vif.bresp_q,
                            entry.model
                            ));
          if (entry.want >= 0 && vif.bresp_q != entry.want)
            kmap_log::error($sformatf(
                            "write %04h <= %08h response %0d, expected %0d",
                            entry.addr,
                            entry.data,
                            vif.bresp_q,
                            entry.want
                            ));
        end
      end
    endtask

    task drain_posted();
      while (posted.size() > 0) @(negedge vif.clk);
      last_neg = $realtime;
    endtask

    task write_bus(input int addr, input int data, output int resp);
      bit aw_done = 0;
      bit w_done = 0;
      drain_posted();
      sync();
      last_start  = vif.cycle;
      vif.awvalid = 1'b1;
      vif.awaddr  = addr[15:0];
      vif.wvalid  = 1'b1;
      vif.wdata   = data;
      vif.wstrb   = 4'hF;
      while (!(aw_done && w_done)) begin
        @(negedge vif.clk);
        if (vif.aw_fire_q) begin
          aw_done = 1;
          last_aw_cycle = vif.cycle;
          vif.awvalid = 1'b0;
        end
        if (vif.w_fire_q) begin
          w_done = 1;
          vif.wvalid = 1'b0;
        end
      end
      do @(negedge vif.clk); while (!vif.b_fire_q);
      last_b_cycle = vif.cycle;
      resp = vif.bresp_q;
      last_neg = $realtime;
    endtask

    // A write and a read whose address valids rise in the same cycle. W follows after w_delay
    // cycles, and bready and rready rise after their own delays, before or after the responses.
    task write_read_bus(input int waddr, input int wdata, input int raddr, input int w_delay,
                        input int b_delay, input int r_delay, output int bresp, output int rdata,
                        output int rresp);
      bit w_sent = (w_delay == 0);
      bit b_done = 0;
      bit r_done = 0;
      int n = 0;
      drain_posted();
      sync();
      last_start = vif.cycle;
      vif.awvalid = 1'b1;
      vif.awaddr = waddr[15:0];
      vif.wvalid = w_sent;
      vif.wdata = wdata;
      vif.wstrb = 4'hF;
      vif.arvalid = 1'b1;
      vif.araddr = raddr[15:0];
      vif.bready = (b_delay == 0);
      vif.rready = (r_delay == 0);
      bresp = -1;
      rresp = -1;
      rdata = 0;
      while (!(b_done && r_done) && n < 200) begin
        @(negedge vif.clk);
        n++;
        if (vif.aw_fire_q) begin
          last_aw_cycle = vif.cycle;
          vif.awvalid   = 1'b0;
        end
        if (vif.w_fire_q) begin
          last_w_cycle = vif.cycle;
          vif.wvalid   = 1'b0;
        end
        if (vif.ar_fire_q) begin
          last_ar_cycle = vif.cycle;
          vif.arvalid   = 1'b0;
        end
        if (vif.b_fire_q) begin
          b_done = 1;
          bresp = vif.bresp_q;
          last_b_cycle = vif.cycle;
        end
        if (vif.r_fire_q) begin
          r_done = 1;
          rdata = vif.rdata_q;
          rresp = vif.rresp_q;
          last_r_cycle = vif.cycle;
        end
        if (!w_sent && n >= w_delay) begin
          vif.wvalid = 1'b1;
          w_sent = 1;
        end
        if (n >= b_delay) vif.bready = 1'b1;
        if (n >= r_delay) vif.rready = 1'b1;
      end
      if (!(b_done && r_done)) begin
        kmap_log::error($sformatf(
                        "write %04h and read %04h together: %s after %0d cycles",
                        waddr,
                        raddr,
                        b_done ? "no read data" : r_done ? "no write response" : "no response",
                        n
                        ));
        idle_bus();
      end
      last_neg = $realtime;
    endtask

    task read_bus(input int addr, output int data, output int resp);
      drain_posted();
      sync();
      vif.arvalid = 1'b1;
      vif.araddr  = addr[15:0];
      do @(negedge vif.clk); while (!vif.ar_fire_q);
      vif.arvalid = 1'b0;
      do @(negedge vif.clk); while (!vif.r_fire_q);
      data = vif.rdata_q;
      resp = vif.rresp_q;
      last_neg = $realtime;
    endtask
  endclass

  class kmap_prog;
    bit [31:0] prs_start;
    bit [31:0] prs_pace;
    bit [31:0] prs_ipv4;
    bit [6:0] hlen[32];
    bit [14:0] fmap[96];
    bit [7:0] pe_state[8][32];
    bit [7:0] pe_smask[8][32];
    bit [31:0] pe_la[8][32];
    bit [31:0] pe_lmask[8][32];
    bit [23:0] pe_res[8][32];
    bit [31:0] dep_ctrl;
    bit [7:0] dep_order[32];
    bit [31:0] dsc[N_DEP_DSC];
    bit [7:0] xlane[8][16];
    bit [31:0] hash_sel[8][2];
    bit [31:0] seed[8][2];
    bit [31:0] seq_ctrl[8];
    bit [31:0] gw_mode[8];
    bit [31:0] gw_sel[8][2];
    bit [31:0] gw_mask[8][2];
    bit [31:0] gw_const[8][2];
    bit [31:0] def_ctl[8];
    bit [511:0] def_instr[8];
    bit [127:0] def_ad[8];
    bit [31:0] roles[8];
    bit [31:0] em_ctrl[8];
    bit [31:0] act_ctl[8][32];
    bit [511:0] instr[8][32];
    bit [7:0] tlane[8][10];
    bit [31:0] seq_idx[8];
    bit [31:0] seq_sel[8];
    bit [31:0] tc_ctrl[8];
    bit [31:0] sfu_pctl[8][2][4];
    bit [31:0] sfu_pexp[8][2][4];
    bit [31:0] sfu_pk[8][2][4];
    bit [31:0] mtr_cir[8][8];
    bit [31:0] mtr_pir[8][8];
    bit [31:0] mtr_cbs[8][8];
    bit [31:0] mtr_pbs[8][8];
    bit [31:0] mtr_ctl[8];

    // egress pass copy of the per-pass registers, the fields above being the ingress copy
    bit [31:0] e_prs_start;
    bit [31:0] e_prs_pace;
    bit [31:0] e_dsc[N_DEP_DSC];
    bit [31:0] e_seq_ctrl[8];
    bit [31:0] e_gw_mode[8];
    bit [31:0] e_gw_sel[8][2];
    bit [31:0] e_gw_mask[8][2];
    bit [31:0] e_gw_const[8][2];
    bit [31:0] e_def_ctl[8];
    bit [511:0] e_def_instr[8];
    bit [127:0] e_def_ad[8];
    bit [31:0] e_seq_idx[8];
    bit [31:0] e_seq_sel[8];

    function new();
      prs_start = 0;
      prs_pace  = 0;
      prs_ipv4  = 0;
      dep_ctrl  = 0;
      foreach (hlen[h]) hlen[h] = 0;
      foreach (fmap[c]) fmap[c] = 0;
      foreach (dep_order[j]) dep_order[j] = 0;
      foreach (dsc[j]) dsc[j] = 0;
      for (int p = 0; p < 8; p++)
        for (int e = 0; e < 32; e++) begin
          pe_state[p][e] = 0;
          pe_smask[p][e] = 0;
          pe_la[p][e] = 0;
          pe_lmask[p][e] = 0;
          pe_res[p][e] = 0;
        end
      for (int s = 0; s < 8; s++) begin
        for (int j = 0; j < 16; j++) xlane[s][j] = 0;
        for (int n = 0; n < 2; n++) begin
          hash_sel[s][n] = 0;
          seed[s][n] = 0;
          gw_sel[s][n] = 0;
          gw_mask[s][n] = 0;
          gw_const[s][n] = 0;
        end
        seq_ctrl[s] = 32'h1;
        gw_mode[s] = 0;
        def_ctl[s] = 0;
        def_instr[s] = '0;
        def_ad[s] = '0;
        roles[s] = 0;
        em_ctrl[s] = 0;
        for (int i = 0; i < 32; i++) begin
          act_ctl[s][i] = 0;
          instr[s][i]   = '0;
        end
        for (int j = 0; j < 10; j++) tlane[s][j] = 0;
        seq_idx[s] = 0;
        seq_sel[s] = 0;
        tc_ctrl[s] = 0;
        mtr_ctl[s] = 0;
        for (int a = 0; a < 2; a++) begin
          for (int q = 0; q < 4; q++) begin
            sfu_pctl[s][a][q] = 0;
            sfu_pexp[s][a][q] = 0;
            sfu_pk[s][a][q]   = 0;
          end
        end
        for (int q = 0; q < 8; q++) begin
          mtr_cir[s][q] = 0;
          mtr_pir[s][q] = 0;
          mtr_cbs[s][q] = 0;
          mtr_pbs[s][q] = 0;
        end
      end
      e_prs_start = 0;
      e_prs_pace  = 0;
      foreach (e_dsc[j]) e_dsc[j] = 0;
      for (int s = 0; s < 8; s++) begin
        e_seq_ctrl[s] = 32'h1;
        e_gw_mode[s]  = 0;
        for (int n = 0; n < 2; n++) begin
          e_gw_sel[s][n]   = 0;
          e_gw_mask[s][n]  = 0;
          e_gw_const[s][n] = 0;
        end
        e_def_ctl[s] = 0;
        e_def_instr[s] = '0;
        e_def_ad[s] = '0;
        e_seq_idx[s] = 0;
        e_seq_sel[s] = 0;
      end
    endfunction

    function kmap_prog clone();
      kmap_prog p = new();
      p.prs_start = prs_start;
      p.prs_pace = prs_pace;
      p.prs_ipv4 = prs_ipv4;
      p.hlen = hlen;
      p.fmap = fmap;
      p.pe_state = pe_state;
      p.pe_smask = pe_smask;
      p.pe_la = pe_la;
      p.pe_lmask = pe_lmask;
      p.pe_res = pe_res;
      p.dep_ctrl = dep_ctrl;
      p.dep_order = dep_order;
      p.dsc = dsc;
      p.xlane = xlane;
      p.hash_sel = hash_sel;
      p.seed = seed;
      p.seq_ctrl = seq_ctrl;
      p.gw_mode = gw_mode;
      p.gw_sel = gw_sel;
      p.gw_mask = gw_mask;
      p.gw_const = gw_const;
      p.def_ctl = def_ctl;
      p.def_instr = def_instr;
      p.def_ad = def_ad;
      p.roles = roles;
      p.em_ctrl = em_ctrl;
      p.act_ctl = act_ctl;
      p.instr = instr;
      p.tlane = tlane;
      p.seq_idx = seq_idx;
      p.seq_sel = seq_sel;
      p.tc_ctrl = tc_ctrl;
      p.sfu_pctl = sfu_pctl;
      p.sfu_pexp = sfu_pexp;
      p.sfu_pk = sfu_pk;
      p.mtr_cir = mtr_cir;
      p.mtr_pir = mtr_pir;
      p.mtr_cbs = mtr_cbs;
      p.mtr_pbs = mtr_pbs;
      p.mtr_ctl = mtr_ctl;
      p.e_prs_start = e_prs_start;
      p.e_prs_pace = e_prs_pace;
      p.e_dsc = e_dsc;
      p.e_seq_ctrl = e_seq_ctrl;
      p.e_gw_mode = e_gw_mode;
      p.e_gw_sel = e_gw_sel;
      p.e_gw_mask = e_gw_mask;
      p.e_gw_const = e_gw_const;
      p.e_def_ctl = e_def_ctl;
      p.e_def_instr = e_def_instr;
      p.e_def_ad = e_def_ad;
      p.e_seq_idx = e_seq_idx;
      p.e_seq_sel = e_seq_sel;
      return p;
    endfunction

    // the egress pass copy, written with REG_PASS set
    function void egress_regs(ref int unsigned addr[$], ref int unsigned data[$]);
      int unsigned b;
      addr.delete();
      data.delete();
      addr.push_back(RGN_PRS + PRS_START);
      data.push_back(e_prs_start);
      addr.push_back(RGN_PRS + PRS_PACE);
      data.push_back(e_prs_pace);
      for (int j = 0; j < N_DEP_DSC; j++) begin
        addr.push_back(RGN_DEP + DEP_DSC_PORT + 4 * j);
        data.push_back(e_dsc[j]);
      end
      for (int s = 0; s < STAGES; s++) begin
        b = stage_base(s);
        addr.push_back(b + SEQ_CTRL);
        data.push_back(e_seq_ctrl[s]);
        addr.push_back(b + SEQ_GW_MODE);
        data.push_back(e_gw_mode[s]);
        for (int n = 0; n < 2; n++) begin
          addr.push_back(b + SEQ_GW0_SEL + 12 * n);
          data.push_back(e_gw_sel[s][n]);
          addr.push_back(b + SEQ_GW0_MASK + 12 * n);
          data.push_back(e_gw_mask[s][n]);
          addr.push_back(b + SEQ_GW0_CONST + 12 * n);
          data.push_back(e_gw_const[s][n]);
        end
        addr.push_back(b + SEQ_DEF_CTL);
        data.push_back(e_def_ctl[s]);
        for (int w = 0; w < 16; w++) begin
          addr.push_back(b + SEQ_DEF_INSTR + 4 * w);
          data.push_back(e_def_instr[s][32*w+:32]);
        end
        for (int w = 0; w < 4; w++) begin
          addr.push_back(b + SEQ_DEF_AD + 4 * w);
          data.push_back(e_def_ad[s][32*w+:32]);
        end
        addr.push_back(b + SEQ_IDX);
        data.push_back(e_seq_idx[s]);
        addr.push_back(b + SEQ_SEL);
        data.push_back(e_seq_sel[s]);
      end
    endfunction

    // same entries in every parser step
    function void parser_entry(int e, int state, bit [31:0] la, bit [31:0] la_mask, bit [23:0] res);
      for (int p = 0; p < N_PSTEP; p++) begin
        pe_state[p][e] = state[7:0];
        pe_smask[p][e] = 8'hFF;
        pe_la[p][e] = la;
        pe_lmask[p][e] = la_mask;
        pe_res[p][e] = res;
      end
    endfunction

    function int unsigned stage_base(int s);
      return RGN_STAGE0 + RGN_STAGE_STRIDE * s;
    endfunction

    function void regs(ref int unsigned addr[$], ref int unsigned data[$]);
      int unsigned b;
      addr.delete();
      data.delete();
      addr.push_back(RGN_PRS + PRS_START);
      data.push_back(prs_start);
      addr.push_back(RGN_PRS + PRS_PACE);
      data.push_back(prs_pace);
      addr.push_back(RGN_PRS + PRS_IPV4);
      data.push_back(prs_ipv4);
      for (int w = 0; w < 8; w++) begin
        addr.push_back(RGN_PRS + PRS_HLEN + 4 * w);
        data.push_back({1'b0, hlen[4*w+3], 1'b0, hlen[4*w+2], 1'b0, hlen[4*w+1], 1'b0, hlen[4*w]});
      end
      for (int c = 0; c < N_CONT; c++) begin
        addr.push_back(RGN_PRS + PRS_FMAP + 4 * c);
        data.push_back({17'h0, fmap[c]});
      end
      addr.push_back(RGN_DEP + DEP_CTRL);
      data.push_back(dep_ctrl);
      for (int w = 0; w < 8; w++) begin
        addr.push_back(RGN_DEP + DEP_ORDER + 4 * w);
        data.push_back({dep_order[4*w+3], dep_order[4*w+2], dep_order[4*w+1], dep_order[4*w]});
      end
      for (int j = 0; j < N_DEP_DSC; j++) begin
        addr.push_back(RGN_DEP + DEP_DSC_PORT + 4 * j);
        data.push_back(dsc[j]);
      end
      for (int s = 0; s < STAGES; s++) begin
        b = stage_base(s);
        for (int w = 0; w < 4; w++) begin
          addr.push_back(b + KX_XLANE + 4 * w);
          data.push_back({xlane[s][4*w+3], xlane[s][4*w+2], xlane[s][4*w+1], xlane[s][4*w]});
        end
        addr.push_back(b + KX_HASH0);
        data.push_back(hash_sel[s][0]);
        addr.push_back(b + KX_SEED0);
        data.push_back(seed[s][0]);
        addr.push_back(b + KX_HASH1);
        data.push_back(hash_sel[s][1]);
        addr.push_back(b + KX_SEED1);
        data.push_back(seed[s][1]);
        addr.push_back(b + SEQ_CTRL);
        data.push_back(seq_ctrl[s]);
        addr.push_back(b + SEQ_GW_MODE);
        data.push_back(gw_mode[s]);
        for (int n = 0; n < 2; n++) begin
          addr.push_back(b + SEQ_GW0_SEL + 12 * n);
          data.push_back(gw_sel[s][n]);
          addr.push_back(b + SEQ_GW0_MASK + 12 * n);
          data.push_back(gw_mask[s][n]);
          addr.push_back(b + SEQ_GW0_CONST + 12 * n);
          data.push_back(gw_const[s][n]);
        end
        addr.push_back(b + SEQ_DEF_CTL);
        data.push_back(def_ctl[s]);
        for (int w = 0; w < 16; w++) begin
          addr.push_back(b + SEQ_DEF_INSTR + 4 * w);
          data.push_back(def_instr[s][32*w+:32]);
        end
        for (int w = 0; w < 4; w++) begin
          addr.push_back(b + SEQ_DEF_AD + 4 * w);
          data.push_back(def_ad[s][32*w+:32]);
        end
        addr.push_back(b + EM_ROLES);
        data.push_back(roles[s]);
        addr.push_back(b + EM_CTRL);
        data.push_back(em_ctrl[s]);
        for (int i = 0; i < N_INSTR; i++) begin
          addr.push_back(b + ACT_CTL + 4 * i);
          data.push_back(act_ctl[s][i]);
        end

        // ternary, stateful and meter registers
        for (int w = 0; w < 3; w++) begin
          addr.push_back(b + KX_TLANE + 4 * w);
          data.push_back(
              (w < 2) ? {tlane[s][4*w+3], tlane[s][4*w+2], tlane[s][4*w+1], tlane[s][4*w]} :
                                   {16'h0, tlane[s][9], tlane[s][8]});
        end
        addr.push_back(b + SEQ_IDX);
        data.push_back(seq_idx[s]);
        addr.push_back(b + SEQ_SEL);
        data.push_back(seq_sel[s]);
        addr.push_back(b + TC_CTRL);
        data.push_back(tc_ctrl[s]);
        for (int a = 0; a < 2; a++) begin
          for (int q = 0; q < 4; q++) begin
            addr.push_back(b + SFU_PCTL + SFU_ALU_STRIDE * a + SFU_PROG_STRIDE * q);
            data.push_back(sfu_pctl[s][a][q]);
            addr.push_back(b + SFU_PEXP + SFU_ALU_STRIDE * a + SFU_PROG_STRIDE * q);
            data.push_back(sfu_pexp[s][a][q]);
            addr.push_back(b + SFU_PK + SFU_ALU_STRIDE * a + SFU_PROG_STRIDE * q);
            data.push_back(sfu_pk[s][a][q]);
          end
        end
        for (int q = 0; q < 8; q++) begin
          addr.push_back(b + MTR_CIR + MTR_PROF_STRIDE * q);
          data.push_back(mtr_cir[s][q]);
          addr.push_back(b + MTR_PIR + MTR_PROF_STRIDE * q);
          data.push_back(mtr_pir[s][q]);
          addr.push_back(b + MTR_CBS + MTR_PROF_STRIDE * q);
          data.push_back(mtr_cbs[s][q]);
          addr.push_back(b + MTR_PBS + MTR_PROF_STRIDE * q);
          data.push_back(mtr_pbs[s][q]);
        end
        addr.push_back(b + MTR_CTL);
        data.push_back(mtr_ctl[s]);
      end
    endfunction

    // both rates share the exponent
    function void meter_profile(int s, int q, int cir_m, int pir_m, int exponent, int cbs, int pbs,
                                bit bytes, bit aware);
      mtr_cir[s][q] = (cir_m & 12'hFFF) | ((exponent & 5'h1F) << MTRR_EXP_LO) | (bytes << MTRR_BYTES) |
                      (aware << MTRR_AWARE);
      mtr_pir[s][q] = pir_m & 12'hFFF;
      mtr_cbs[s][q] = cbs & 24'hFFFFFF;
      mtr_pbs[s][q] = pbs & 24'hFFFFFF;
    endfunction

    function void sfu_program(int s, int a, int q, bit [31:0] pctl, bit [31:0] pexp, bit [31:0] k);
      sfu_pctl[s][a][q] = pctl;
      sfu_pexp[s][a][q] = pexp;
      sfu_pk[s][a][q]   = k;
    endfunction

    // lowest unit with a role, or -1
    function int role_unit(int s, int role);
      for (int u = 0; u < N_UNIT; u++) if (roles[s][4*u+:4] == role) return u;
      return -1;
    endfunction

    function bit [767:0] parser_staging(int p, int e);
      bit [767:0] v = '0;
      v[7:0] = pe_state[p][e];
      v[63:32] = pe_la[p][e];
      v[71:64] = pe_smask[p][e];
      v[127:96] = pe_lmask[p][e];
      v[151:128] = pe_res[p][e];
      return v;
    endfunction

    function int key_bytes(int s);
      int kb = em_ctrl[s][4:0];
      return (kb == 0 || kb > 16) ? 16 : kb;
    endfunction

    // lowest unit serving way w of stage s, or -1
    function int way_unit(int s, int w);
      for (int u = 0; u < N_UNIT; u++) if (roles[s][4*u+:4] == ROLE_WAY0 + w) return u;
      return -1;
    endfunction

    function int ad_unit(int s, int k);
      int n = 0;
      for (int u = 0; u < N_UNIT; u++) begin
        if (roles[s][4*u+:4] == ROLE_XAD) begin
          if (n == k) return u;
          n++;
        end
      end
      return -1;
    endfunction

    function void way_index(int s, bit [127:0] key, output int idx[4]);
      bit [31:0] h0 = crc128(key, poly_of(hash_sel[s][0]), seed[s][0]);
      bit [31:0] h1 = crc128(key, poly_of(hash_sel[s][1]), seed[s][1]);
      idx[0] = h0[8:0];
      idx[1] = h1[8:0];
      idx[2] = h0[24:16];
      idx[3] = h1[24:16];
    endfunction
  endclass

  // an ordered command as issued on the port, placed by the hardware and applied to the model
  class kmap_ord;
    int tgt;
    int op;
    int view;
    int stage;
    int alu;
    int index;
    int mem_unit;
    bit tern;
    bit needs_place;
    int unsigned pc_write;
    int lower;
    bit placed = 0;
    int unsigned pc_place;
    int bound;
    bit done = 0;
  endclass

  // accesses whose cycle the specification leaves open: a memory command or a commit's copy
  class kmap_float;
    int stage;
    int bit_no;
    int unsigned lo;
    int unsigned hi = 32'hFFFF_FFFF;
    int count;
    bit odd_only;
    string what;
  endclass

  typedef struct {
    int addr;
    int data;
    int want;
  } held_write_t;

  class kmap_scoreboard;
    virtual kmap_axis_if iv;
    virtual kmap_axis_if ev;
    virtual kmap_axis_if ov;
    virtual kmap_obs_if obs;

    kmap_hdr pend[$];
    int unsigned gate_open[8][14];
    int n_in = 0;
    int n_out = 0;
    int n_gap = 0;
    int n_lost = 0;
    int unsigned first_acc = 0;
    int unsigned last_acc = 0;
    int unsigned prev_first = 0;
    bit any_first = 0;

    // commit bookkeeping shared with the driver
    bit flip_pending = 0;
    int unsigned commit_cycle = 0;
    int flip_index = -1;
    int unsigned flip_gap = 0;
    int unsigned pend_prev_acc = 0;
    bit pend_prev_acc_valid = 0;

    // output backpressure history
    bit ever_low = 0;
    int unsigned last_low = 0;
    int n_lat_exact = 0;
    int lat_max = 0;

    bit keep_records = 0;
    kmap_out outs[$];

    // Memory enables are kept in rings indexed by pipeline cycle, which counts
    // only cycles that are not held, so that headers and commands keep their
    // stage cycles under backpressure. A cycle is checked lag cycles late,
    // once every header that could enable a memory in it has left, and lag
    // must stay well below RING.
    localparam int RING = 1024;
    int lag = 240;
    bit memcheck = 1;

    // The gate-level build has no stage nets to observe, so it compares
    // neither memory enables nor command placements with the model.
`ifdef KMAP_GL
    bit observe_stage = 0;
`else
    bit observe_stage = 1;
`endif
    bit checking = 0;
    int unsigned pc = 0;
    int unsigned checked = 0;
    int unsigned last_c = 0;
    int unsigned pc_at[RING];
    bit [10:0] exp_hdr[8][RING];
    bit [10:0] exp_cmd[8][RING];
    bit [10:0] obs_en[8][RING];
    bit obs_odd[RING];
    kmap_float floats[$];
    int n_memchk = 0;
    int n_mem_err = 0;

    // ordered commands and the model writes held behind one the model has not applied
    kmap_ord ords[$];
    held_write_t held[$];

    // A placement can come before the port's write response, and so before the driver
    // knows the command. It waits here for a few cycles.
    int early_stage[$];
    int unsigned early_pc[$];
    bit early_tern[$];
    int n_placed = 0;
    int unsigned places[$];
    int unsigned last_place = 0;
    int last_bound = 0;

    // even cycles in which the input refused a waiting header
    int unsigned withheld[$];

    // input state of ingress [0] and egress [1]: 0 idle, 1 second beat due, 2 discarding
    int in_state[2] = '{0, 0};
    kmap_hdr cur[2];
    int unsigned second_due[2] = '{0, 0};
    bit skip_step = 0;
    int n_egr = 0;

    // Grant checker. The slot-open flag of an even cycle is taken from the two
    // tready being both low, except where the granted input is discarding late
    // beats and its tready says nothing about the slot. The closing reasons
    // themselves (pacing, commit slots, withheld slots, sweep) are checked by
    // their own tests.
    bit arb_check = 0;
    int n_arb_err = 0;
    int n_grant_checks = 0;
    int unsigned pace_close_pc = 0;
    bit pace_close = 0;
    // per even cycle that is not held, after the sweep: the grant, whether the slot was open and the taker
    bit keep_slots = 0;
    int slot_grant[$];
    bit slot_open[$];
    int slot_taken[$];
    int unsigned slot_pc[$];
    bit slot_why[$];

    // output state
    bit o_started = 0;
    int unsigned o_start = 0;
    byte unsigned o_bytes[$];
    bit [63:0] o_keep[$];
    bit [127:0] o_user[$];

    function new(virtual kmap_axis_if i, virtual kmap_axis_if o, virtual kmap_obs_if b);
      iv  = i;
      ov  = o;
      obs = b;
      clear_rings();
    endfunction

    function void clear_rings();
      for (int k = 0; k < RING; k++) begin
        for (int s = 0; s < 8; s++) begin
          exp_hdr[s][k] = '0;
          exp_cmd[s][k] = '0;
          obs_en[s][k]  = '0;
        end
        obs_odd[k] = 0;
      end
    endfunction

    // everything in flight is lost in a reset
    function void flush();
      skip_step = 1;
      n_lost += pend.size();
      pend.delete();
      in_state   = '{0, 0};
      pace_close = 0;
      o_started  = 0;
      o_bytes.delete();
      o_keep.delete();
      o_user.delete();
      flip_pending = 0;
      any_first = 0;
      pend_prev_acc_valid = 0;
      checking = 0;
      floats.delete();
      ords.delete();
      held.delete();
      early_stage.delete();
      early_pc.delete();
      early_tern.delete();
      withheld.delete();
      clear_rings();
    endfunction

    // the driver has seen the sweep end, so from here on every enable is accounted for
    function void sweep_seen();
      checking = 1;
      checked  = pc;
    endfunction

    function void attach_egress(virtual kmap_axis_if e);
      ev = e;
    endfunction

    function bit inputs_idle();
      return in_state[0] == 0 && in_state[1] == 0;
    endfunction

    function int unsigned pc_of(int unsigned c);
      return (c > last_c) ? pc : pc_at[c%RING];
    endfunction

    task run();
      forever begin
        @(negedge iv.clk);
        step();
      end
    endtask

    // a stage's memory enables and command placement in the cycle just ended
`ifdef KMAP_HIER
    function bit [10:0] obs_mem_en(int s);
      return s < STAGES ? 11'(kmap_obs_mem_en(s)) : '0;
    endfunction

    function bit obs_ord_go(int s);
      return s < STAGES && kmap_obs_ord_go(s) != 0;
    endfunction

    function bit obs_tc_wr(int s);
      return s < STAGES && kmap_obs_tc_wr(s) != 0;
    endfunction

    function bit [13:0] obs_count_gate(int s);
      return s < STAGES ? 14'(kmap_obs_count_gate(s)) : '0;
    endfunction
`else
    function bit [10:0] obs_mem_en(int s);
      return obs.mem_en_q[s];
    endfunction

    function bit obs_ord_go(int s);
      return obs.ord_go_q[s];
    endfunction

    function bit obs_tc_wr(int s);
      return obs.tc_wr_q[s];
    endfunction

    function bit [13:0] obs_count_gate(int s);
      return obs.count_gate_q[s];
    endfunction
`endif

    // open cycles of each stage's counter gates and event register gate, from reset on
    function void count_gates();
      bit [13:0] open;
      for (int s = 0; s < STAGES; s++) begin
        open = obs_count_gate(s);
        for (int g = 0; g < 14; g++) gate_open[s][g] += open[g];
      end
    endfunction

    function void step();
      int unsigned c = iv.cycle;
      bit live = obs.rst_n_q && !skip_step;
      bit moving = live && !obs.hold_q;
      int k = pc % RING;
      count_gates();
      if (!ov.ready_q) begin
        ever_low = 1;
        last_low = c;
      end
      pc_at[c%RING] = pc;
      last_c = c;
      if (moving) begin
        for (int s = 0; s < 8; s++) obs_en[s][k] = obs_mem_en(s);
        obs_odd[k] = obs.phase_q;
      end
      if (live) begin
        if (checking && moving && !obs.phase_q && !iv.ready_q && (ev == null || !ev.ready_q) &&
            ((iv.valid_q && in_state[0] == 0) || (ev != null && ev.valid_q && in_state[1] == 0)))
          withheld.push_back(pc);
        if (moving && ev != null) arb_step();
        in_monitor(c);
        for (int s = 0; s < STAGES; s++) begin
          if ((obs_ord_go(s) || obs_tc_wr(s)) && !moving)
            kmap_log::error($sformatf("stage %0d places a command in held cycle %0d", s, c));
          if (obs_ord_go(s)) ord_place(s, pc, 0);
          if (obs_tc_wr(s)) ord_place(s, pc, 1);
        end
        out_monitor(c);
        ord_advance(next_index());
        if (early_pc.size() > 0 && pc > early_pc[0] + 64) begin
          kmap_log::error($sformatf(
                          "stage %0d %s in cycle %0d with no command waiting",
                          early_stage[0],
                          early_tern[0] ? "stg_tc_wr" : "stg_ord_go",
                          early_pc[0]
                          ));
          void'(early_stage.pop_front());
          void'(early_pc.pop_front());
          void'(early_tern.pop_front());
        end
      end
      skip_step = 0;
      if (moving) pc++;
      while (checking && checked + lag <= pc) begin
        mem_check(checked);
        checked++;
      end
    endfunction

    function int next_index();
      return (pend.size() > 0) ? pend[0].index : n_in;
    endfunction

    function void in_monitor(int unsigned c);
      port_monitor(0, iv, c);
      if (ev != null) port_monitor(1, ev, c);
    endfunction

    function void port_monitor(int p, virtual kmap_axis_if v, int unsigned c);
      int cnt;
      if (v.fire_q) begin
        cnt = $countones(v.keep_q);
        case (in_state[p])
          0: begin
            cur[p] = new();
            cur[p].acc = c;
            cur[p].pacc = pc;
            cur[p].index = n_in;
            cur[p].pass = p;
            foreach (cur[p].win[i]) cur[p].win[i] = 0;
            for (int i = 0; i < cnt; i++) cur[p].win[i] = v.data_q[8*i+:8];
            cur[p].win_len = cnt;
            cur[p].etuser  = v.user_q[EGR_TUSER_W-1:0];
            if (p == 0) begin
              cur[p].port = v.user_q[TU_PORT_LO+:TU_PORT_W];
              cur[p].flen = v.user_q[TU_FLEN_LO+:TU_FLEN_W];
              cur[p].ts   = v.user_q[TU_TS_LO+:TU_TS_W];
            end else begin
              cur[p].port = v.user_q[ETU_IPORT_LO+:PORT_W];
              cur[p].flen = v.user_q[ETU_FLEN_LO+:TU_FLEN_W];
              cur[p].ts   = v.user_q[ETU_TS_LO+:TU_TS_W];
            end
            cur[p].gap = 0;
            if (any_first && c - prev_first < 2)
              kmap_log::error($sformatf("first beats accepted in cycles %0d and %0d", prev_first, c
                              ));
            prev_first = c;
            any_first  = 1;
            if (v.last_q) finish_hdr(p);
            else begin
              in_state[p]   = 1;
              second_due[p] = c + 1;
            end
          end
          1: begin
            for (int i = 0; i < cnt; i++) cur[p].win[64+i] = v.data_q[8*i+:8];
            cur[p].win_len += cnt;
            finish_hdr(p);
            in_state[p] = v.last_q ? 0 : 2;
          end
          default: if (v.last_q) in_state[p] = 0;
        endcase
      end else if (in_state[p] == 1 && c >= second_due[p] && v.ready_q) begin
        cur[p].gap = 1;
        n_gap++;
        finish_hdr(p);
        in_state[p] = 2;
      end
    endfunction

    // Grant of the even cycle just ended against the model's prediction, and
    // the waiting flags of an odd one, before in_monitor moves the input states.
    function void arb_step();
      bit ready[2];
      bit discard[2];
      bit fire[2];
      bit last[2];
      bit open;
      int grant = km_arb_grant();
      int taken = -1;
      fire[0] = iv.fire_q;
      fire[1] = ev.fire_q;
      last[0] = iv.last_q;
      last[1] = ev.last_q;
      for (int p = 0; p < 2; p++) discard[p] = (in_state[p] == 2);
      ready[0] = iv.ready_q && !discard[0];
      ready[1] = ev.ready_q && !discard[1];
      if (!obs.phase_q) begin
        for (int p = 0; p < 2; p++) if (fire[p] && in_state[p] == 0) taken = p;
        open = ready[0] || ready[1];
        if (discard[grant] && !ready[!grant])
          open = !(pace_close && pace_close_pc == pc) && ords.size() == 0 && !flip_pending &&
              checking;
        if (arb_check && checking) begin
          n_grant_checks++;
          if (ready[0] && ready[1]) arb_error("both inputs ready in one even cycle");
          else if (ready[!grant])
            arb_error($sformatf(
                      "%s ready, grant predicted for %s",
                      grant ? "ingress" : "egress",
                      grant ? "egress" : "ingress"
                      ));
        end
        if (keep_slots && checking) begin
          slot_grant.push_back(grant);
          slot_open.push_back(open);
          slot_taken.push_back(taken);
          slot_pc.push_back(pc);
          slot_why.push_back(
              (pace_close && pace_close_pc == pc) || ords.size() != 0 || flip_pending);
        end
        km_arb_even(open, taken);
      end else begin
        bit waiting[2];
        if (arb_check && checking)
          for (int p = 0; p < 2; p++)
          if ((p ? ev.ready_q : iv.ready_q) && in_state[p] == 0)
            arb_error($sformatf(
                      "%s ready in an odd cycle with no beat due", p ? "egress" : "ingress"));
        for (int p = 0; p < 2; p++) begin
          bit valid = p ? ev.valid_q : iv.valid_q;
          bit discard_next = (in_state[p] == 2 && !(fire[p] && last[p])) ||
              (in_state[p] == 1 && !(fire[p] && last[p]));
          waiting[p] = valid && !discard_next;
        end
        km_arb_odd(waiting[0], waiting[1]);
      end
    endfunction

    function void arb_error(string msg);
      n_arb_err++;
      kmap_log::error($sformatf("grant, pipeline cycle %0d: %s", pc, msg));
    endfunction

    function void finish_hdr(int p);
      pend.push_back(cur[p]);
      if (n_in == 0) first_acc = cur[p].acc;
      last_acc = cur[p].acc;
      if (km_pace_slot_pass(cur[p].win_len, p) != 0) begin
        pace_close = 1;
        pace_close_pc = cur[p].pacc + 2;
      end
      n_in++;
      if (p) n_egr++;
    endfunction

    function void out_monitor(int unsigned c);
      if (ov.valid_q && !o_started) begin
        o_started = 1;
        o_start   = c;
      end
      if (ov.fire_q) begin
        for (int i = 0; i < 64; i++) o_bytes.push_back(ov.data_q[8*i+:8]);
        o_keep.push_back(ov.keep_q);
        o_user.push_back(ov.user_q);
        if (ov.last_q) begin
          out_done();
          o_started = 0;
          o_bytes.delete();
          o_keep.delete();
          o_user.delete();
        end
      end
    endfunction

    function void out_done();
      kmap_hdr h;
      kmap_out r;
      byte unsigned ob[160];
      int olen;
      int unsigned d[4];
      int unsigned me[32];
      bit [127:0] exp_desc;
      bit [127:0] desc = o_user[0];
      int n_beat;
      int cnt;
      bit [63:0] keep;
      int lat;
      int unsigned at;

      n_out++;
      if (pend.size() == 0) begin
        kmap_log::error($sformatf("output header %0d with no accepted header left", n_out));
        return;
      end
      h = pend.pop_front();

      // commands placed ahead of this header reach the model first
      ord_advance(h.index);

      // the first new-epoch header out marks the flip for the model
      if (flip_pending && desc[DSC_EPOCH] != km_status_epoch()) begin
        if (h.acc <= commit_cycle)
          kmap_log::error($sformatf(
                          "header %0d accepted in cycle %0d carries the new epoch before the commit write in %0d",
                          h.index,
                          h.acc,
                          commit_cycle
                          ));
        km_commit_flip();
        flip_pending = 0;
        flip_index = h.index;
        flip_gap = (pend_prev_acc_valid ? h.acc - pend_prev_acc : 0);
      end
      pend_prev_acc = h.acc;
      pend_prev_acc_valid = 1;

      foreach (ob[i]) ob[i] = 0;
      km_set_cycle(longint'(h.pacc));
      if (h.pass) begin
        int unsigned tu[6];
        for (int k = 0; k < 6; k++) tu[k] = h.etuser[32*k+:32];
        km_packet_egr(h.win, h.win_len, tu, h.gap, ob, olen, d, me);
      end else km_packet(h.win, h.win_len, h.port, h.flen, h.ts, h.gap, ob, olen, d, me);
      exp_desc = {d[3], d[2], d[1], d[0]};

      if (desc !== exp_desc)
        kmap_log::error($sformatf(
                        "header %0d descriptor %032h, model %032h", h.index, desc, exp_desc));
      foreach (o_user[k]) begin
        if (o_user[k] !== desc)
          kmap_log::error($sformatf("header %0d descriptor changes in beat %0d", h.index, k));
      end
      n_beat = (olen + 63) / 64;
      if (n_beat == 0) n_beat = 1;
      if (o_keep.size() != n_beat)
        kmap_log::error(
            $sformatf("header %0d left in %0d beats, model %0d bytes", h.index, o_keep.size(), olen
            ));
      else begin
        for (int b = 0; b < n_beat; b++) begin
          cnt = olen - 64 * b;
          if (cnt > 64) cnt = 64;
          keep = (cnt >= 64) ? {64{1'b1}} : ((64'h1 << cnt) - 1);
          if (o_keep[b] !== keep)
            kmap_log::error(
                $sformatf(
                "header %0d beat %0d tkeep %016h, expected %016h", h.index, b, o_keep[b], keep));
          for (int i = 0; i < cnt; i++) begin
            if (o_bytes[64*b+i] !== ob[64*b+i]) begin
              kmap_log::error($sformatf(
                              "header %0d byte %0d is %02h, model %02h",
                              h.index,
                              64 * b + i,
                              o_bytes[64*b+i],
                              ob[64*b+i]
                              ));
              break;
            end
          end
        end
      end

      // latency is exact unless the output was held around this header
      lat = o_start - h.acc;
      if (lat > lat_max) lat_max = lat;
      if (!ever_low || last_low + 200 < h.acc) begin
        n_lat_exact++;
        if (lat != LATENCY) kmap_log::error($sformatf("header %0d latency %0d", h.index, lat));
      end else if (lat < LATENCY)
        kmap_log::error($sformatf("header %0d latency %0d under backpressure", h.index, lat));

      // enables of stage cycles 2, 6 and 11
      for (int s = 0; s < STAGES; s++) begin
        at = h.pacc + LAT_PRS + LAT_STAGE * s;
        expect_en(s, at + 2, me[4*s][10:0] & ~(11'h1 << MEN_IMEM), 0);
        expect_en(s, at + 6, me[4*s+1][8:0], 0);
        expect_en(s, at + 11, me[4*s+2][7:0], 0);
      end

      if (keep_records) begin
        r = new();
        r.index = h.index;
        r.acc = h.acc;
        r.pacc = h.pacc;
        r.latency = lat;
        r.desc = desc;
        r.bytes = ob;
        for (int i = 0; i < 160 && i < o_bytes.size(); i++) begin
          r.bytes[i] = (i < olen) ? o_bytes[i] : 8'h0;
        end
        r.len = olen;
        outs.push_back(r);
      end
    endfunction

    function void expect_en(int s, int unsigned x, bit [10:0] bits, bit by_cmd);
      if (!checking || !observe_stage || bits == '0) return;
      if (x < checked || x >= checked + RING) begin
        kmap_log::error($sformatf(
                        "stage %0d enables %03h for cycle %0d arrive outside the checked range from %0d",
                        s,
                        bits,
                        x,
                        checked
                        ));
        return;
      end
      if (by_cmd) exp_cmd[s][x%RING] |= bits;
      else exp_hdr[s][x%RING] |= bits;
    endfunction

    // an access that may fall in any matching cycle of a window
    function void expect_float(int s, int bit_no, int count, bit odd_only, string what,
                               int unsigned lo);
      kmap_float f;
      if (!checking || !observe_stage) return;
      f = new();
      f.stage = s;
      f.bit_no = bit_no;
      f.lo = lo;
      f.count = count;
      f.odd_only = odd_only;
      f.what = what;
      floats.push_back(f);
    endfunction

    // the windows still open for this kind of access end now
    function void close_floats(string what);
      foreach (floats[i]) begin
        if (floats[i].hi == 32'hFFFF_FFFF && floats[i].what == what) floats[i].hi = pc;
      end
    endfunction

    function void mem_check(int unsigned x);
      int k = x % RING;
      bit [10:0] e;
      bit [10:0] o;
      bit [10:0] extra;
      bit found;
      if (memcheck && observe_stage) begin
        n_memchk++;
        for (int s = 0; s < STAGES; s++) begin
          e = exp_hdr[s][k] | exp_cmd[s][k];
          o = obs_en[s][k];
          if ((exp_hdr[s][k] & exp_cmd[s][k]) != '0)
            kmap_log::error($sformatf(
                            "stage %0d cycle %0d: a command shares enables %03h with a header",
                            s,
                            x,
                            exp_hdr[s][k] & exp_cmd[s][k]
                            ));
          extra = o & ~e;
          for (int b = 0; b < 11; b++) begin
            if (extra[b]) begin
              found = 0;
              foreach (floats[i]) begin
                if (!found && floats[i].stage == s && floats[i].bit_no == b && floats[i].count > 0 &&
                    floats[i].lo <= x && x <= floats[i].hi && (!floats[i].odd_only || obs_odd[k])) begin
                  floats[i].count--;
                  found = 1;
                end
              end
              if (found) o[b] = 1'b0;
            end
          end
          if (o !== e) begin
            n_mem_err++;
            kmap_log::error($sformatf(
                            "stage %0d cycle %0d (%s) memory enables %03h, model %03h",
                            s,
                            x,
                            obs_odd[k] ? "odd" : "even",
                            obs_en[s][k],
                            e
                            ));
          end
        end
        for (int i = floats.size() - 1; i >= 0; i--) begin
          if (floats[i].count == 0) floats.delete(i);
          else if (floats[i].hi < x) begin
            kmap_log::error($sformatf(
                            "stage %0d: %0d enables of memory %0d missing for %s between cycles %0d and %0d",
                            floats[i].stage,
                            floats[i].count,
                            floats[i].bit_no,
                            floats[i].what,
                            floats[i].lo,
                            floats[i].hi
                            ));
            floats.delete(i);
          end
        end
      end
      for (int s = 0; s < 8; s++) begin
        exp_hdr[s][k] = '0;
        exp_cmd[s][k] = '0;
        obs_en[s][k]  = '0;
      end
    endfunction

    // every enable up to now, once nothing is in flight
    function void final_check();
      while (checking && checked < pc) begin
        mem_check(checked);
        checked++;
      end
      foreach (floats[i]) begin
        kmap_log::error($sformatf(
                        "stage %0d: %0d enables of memory %0d never seen for %s after cycle %0d",
                        floats[i].stage,
                        floats[i].count,
                        floats[i].bit_no,
                        floats[i].what,
                        floats[i].lo
                        ));
      end
      floats.delete();
      foreach (ords[i]) begin
        kmap_log::error($sformatf(
                        "command tgt %0d op %0d stage %0d index %0d written in cycle %0d never %s",
                        ords[i].tgt,
                        ords[i].op,
                        ords[i].stage,
                        ords[i].index,
                        ords[i].pc_write,
                        ords[i].placed ? "reached the model" : "placed"
                        ));
      end
      ords.delete();
      if (held.size() > 0) kmap_log::error($sformatf("%0d model writes still held", held.size()));
      held.delete();
    endfunction

    // model writes stay behind a queued ordered command, in port order
    function int model_write(int addr, int data, int want);
      held_write_t w;
      int a = addr & 16'hFFFF;
      bit staging = (a >= REG_STAGING && a < REG_STAGING + 4 * N_STAGING);
      if (held.size() > 0 || (km_ordered_pending() != 0 && !staging)) begin
        w.addr = addr;
        w.data = data;
        w.want = want;
        held.push_back(w);
        return -1;
      end
      return km_axil_write(addr, data);
    endfunction

    function void replay();
      held_write_t w;
      int r;
      while (held.size() > 0 && km_ordered_pending() == 0) begin
        w = held.pop_front();
        r = km_axil_write(w.addr, w.data);
        if (w.want >= 0 && r != w.want)
          kmap_log::error($sformatf(
                          "model answers held write %04h <= %08h with %0d, expected %0d",
                          w.addr,
                          w.data,
                          r,
                          w.want
                          ));
      end
    endfunction

    function bit ord_busy();
      return ords.size() > 0 || held.size() > 0 || km_ordered_pending() != 0;
    endfunction

    // a command accepted by the port, aw_cycle being its address handshake
    function void ord_issue(int word, int unsigned aw_cycle, int mem_unit);
      kmap_ord r = new();
      r.tgt = word[CMD_TGT_LO+:CMD_TGT_W];
      r.op = word[CMD_OP_LO+:CMD_OP_W];
      r.view = word[CMD_VIEW];
      r.stage = word[CMD_STAGE_LO+:3];
      r.alu = word[CMD_UNIT_LO];
      r.index = word[CMD_INDEX_LO+:CMD_INDEX_W];
      r.mem_unit = mem_unit;
      r.tern = (r.tgt == TGT_TERN);
      r.needs_place = observe_stage && (r.tern ? (r.op == OP_WRITE || r.op == OP_WRITE_RAW) : 1);
      r.pc_write = pc_of(aw_cycle);
      r.lower = n_in;
      foreach (pend[j]) begin
        if (pend[j].acc >= aw_cycle) begin
          r.lower = pend[j].index;
          break;
        end
      end
      for (int p = 0; p < 2; p++)
      if (in_state[p] == 1 && cur[p].acc < aw_cycle && r.lower == n_in) r.lower = n_in + 1;
      ords.push_back(r);
      while (early_pc.size() > 0) begin
        ord_place(early_stage.pop_front(), early_pc.pop_front(), early_tern.pop_front());
      end
    endfunction

    // A command without a placement signal changes nothing that a header reads, so it
    // goes to the model as soon as the commands ahead of it have.
    function void ord_resolve(kmap_ord r);
      r.placed = 1;
      r.pc_place = pc;
      r.bound = next_index();
    endfunction

    function void ord_place(int s, int unsigned p, bit tern);
      kmap_ord r;
      int i = 0;
      int unsigned at;
      while (i < ords.size() && ords[i].placed) i++;
      while (i < ords.size() && !ords[i].needs_place) begin
        ord_resolve(ords[i]);
        i++;
      end
      if (i == ords.size()) begin
        early_stage.push_back(s);
        early_pc.push_back(p);
        early_tern.push_back(tern);
        return;
      end
      r = ords[i];
      if (r.stage != s || r.tern != tern)
        kmap_log::error($sformatf(
                        "stage %0d %s in cycle %0d, the waiting command is tgt %0d in stage %0d",
                        s,
                        tern ? "stg_tc_wr" : "stg_ord_go",
                        p,
                        r.tgt,
                        r.stage
                        ));
      r.placed = 1;
      r.pc_place = p;

      // A ternary write lands at the end of the odd cycle, before the compare of the next slot.
      // The header in the slot of a register, meter or counter command does not use its
      // memory, so the window check leaves it out. The window opens at the headers that had
      // reached the command's stage cycle when the CMD write was accepted.
      at = tern ? p + 1 : p;
      r.bound = n_in;
      foreach (pend[j]) begin
        if (pend[j].pacc + LAT_PRS + LAT_STAGE * s + (tern ? 2 : 6) >= at) begin
          r.bound = pend[j].index;
          break;
        end
      end
      if (p <= r.pc_write)
        kmap_log::error($sformatf("command placed in cycle %0d, written in cycle %0d", p, r.pc_write
                        ));
      foreach (pend[j]) begin
        if (pend[j].pacc + LAT_PRS + LAT_STAGE * s + (tern ? 2 : 6) <= r.pc_write &&
            pend[j].pacc + LAT_PRS + LAT_STAGE * s + (tern ? 2 : 6) >= at + !tern) begin
          kmap_log::error($sformatf(
                          {
                            "stage %0d command tgt %0d written in cycle %0d placed in cycle %0d, ahead of ",
                            "header %0d accepted in cycle %0d, which had reached the stage"
                          },
                          s,
                          r.tgt,
                          r.pc_write,
                          p,
                          pend[j].index,
                          pend[j].pacc
                          ));
          break;
        end
      end
      if (obs_odd[p%RING] != tern)
        kmap_log::error($sformatf(
                        "stage %0d %s in an %s cycle",
                        s,
                        tern ? "stg_tc_wr" : "stg_ord_go",
                        tern ? "even" : "odd"
                        ));
      if (!tern && p + 6 - r.pc_write > 2 * 160)
        kmap_log::error($sformatf(
                        "command written in cycle %0d completes %0d slots later",
                        r.pc_write,
                        (p + 6 - r.pc_write) / 2
                        ));
      n_placed++;
      places.push_back(p);
      last_place = p;
      last_bound = r.bound;
    endfunction

    function void ord_done();
      foreach (ords[i]) begin
        if (!ords[i].done) begin
          ords[i].done = 1;
          if (!ords[i].placed) begin
            if (ords[i].needs_place)
              kmap_log::error($sformatf(
                              "command tgt %0d stage %0d reported done before its placement",
                              ords[i].tgt,
                              ords[i].stage
                              ));
            ord_resolve(ords[i]);
          end
          return;
        end
      end
    endfunction

    function void ord_advance(int next);
      kmap_ord r;
      int tgt;
      int stage;
      int unit;
      int op;
      int rd;
      int wr;
      while (ords.size() > 0 && ords[0].placed && ords[0].bound <= next) begin
        r = ords.pop_front();
        if (km_ordered_peek(tgt, stage, unit, op) == 0) begin
          kmap_log::error(
              $sformatf("command tgt %0d stage %0d placed, the model holds none", r.tgt, r.stage));
          replay();
          continue;
        end
        if (tgt != r.tgt || stage != r.stage || op != r.op)
          kmap_log::error($sformatf(
                          "model command tgt %0d stage %0d op %0d, placed tgt %0d stage %0d op %0d",
                          tgt,
                          stage,
                          op,
                          r.tgt,
                          r.stage,
                          r.op
                          ));
        if (!r.tern && unit != r.mem_unit)
          kmap_log::error(
              $sformatf(
              "model command on unit %0d, the program serves it from unit %0d", unit, r.mem_unit));
        km_ordered_enables(stage, unit, rd, wr);
        if (r.needs_place && !r.tern) begin
          if (rd != 0 && unit >= 0) expect_en(stage, r.pc_place, 11'h1 << unit, 1);
          if (wr != 0 && unit >= 0) expect_en(stage, r.pc_place + 5, 11'h1 << unit, 1);
        end else if (observe_stage && (rd != 0 || wr != 0))
          kmap_log::error(
              $sformatf(
              "model enables unit %0d for command tgt %0d that was never placed", unit, r.tgt));
        if (!r.tern) km_set_cycle(longint'(r.pc_place) - (LAT_PRS + LAT_STAGE * r.stage + 6));
        void'(km_ordered_apply());
        replay();
      end
    endfunction
  endclass

  class kmap_driver;
    kmap_axil_master bus;
    kmap_scoreboard sb;
    virtual kmap_axil_if vif;
    kmap_prog shadow;
    kmap_prog active;

    // exact table contents as placed by this driver
    bit tocc[8][4][512];
    bit [127:0] tkey[8][4][512];
    bit [182:0] tword[8][4][512];
    int n_moves = 0;
    int n_insert_fail = 0;

    // An accepted command stays open until a STATUS read through this driver
    // shows cmd_busy clear. A commit written with none open flips at once.
    bit cmd_open = 0;
    bit commit_cmd_open = 0;

    // REG_PASS as last written through this driver
    bit pass_select = 0;

    function new(kmap_axil_master b, kmap_scoreboard s);
      bus = b;
      sb  = s;
      vif = b.vif;
      reset_state();
    endfunction

    function void reset_state();
      shadow = new();
      active = new();
      cmd_open = 0;
      pass_select = 0;
      for (int s = 0; s < 8; s++) begin
        for (int w = 0; w < 4; w++) for (int i = 0; i < 512; i++) tocc[s][w][i] = 0;
      end
    endfunction

    function bit pwr_addr(int addr);
      int a = addr & 16'hFFFF;
      return a >= RGN_STAGE0 && (a & 12'h7FF) >= PWR_BASE && (a & 12'h7FF) < PWR_BASE + 12'h40;
    endfunction

    function bit volatile_addr(int addr);
      int a = addr & 16'hFFFF;
      if (a == REG_STATUS || a == REG_ERR_SBE || a == REG_ERR_DBE || a == REG_ERR_LOG) return 1;
      if (a == REG_IRQ_STATUS || a == REG_PKT_IN || a == REG_PKT_OUT || a == REG_PKT_DROP) return 1;
      if (a == REG_PKT_EGR) return 1;
      if (pwr_addr(a)) return 1;
      if (a >= RGN_PRS && a[11] && sb.flip_pending) return 1;
      return 0;
    endfunction

    // unit serving an ordered command in the active program, -1 for none or a ternary entry
    function bit rmw_role(bit [3:0] role);
      return role inside {ROLE_REG0, ROLE_REG0 + 1, ROLE_METER, ROLE_COUNT};
    endfunction

    function int rmw_unit(int tgt, int stage, int alu);
      int role;
      case (tgt)
        TGT_REG:   role = ROLE_REG0 + (alu & 1);
        TGT_METER: role = ROLE_METER;
        TGT_COUNT: role = ROLE_COUNT;
        default:   return -1;
      endcase
      for (int u = 0; u < N_UNIT; u++) if (active.roles[stage][4*u+:4] == role) return u;
      return -1;
    endfunction

    // an accepted command: memory accesses in a spare cycle, ordered ones tracked to their placement
    function void note_cmd(int word, int unsigned aw_cycle);
      int tgt = word[CMD_TGT_LO+:CMD_TGT_W];
      int stage = word[CMD_STAGE_LO+:3];
      int unsigned lo = sb.pc_of(aw_cycle);
      sb.close_floats("memory command");
      sb.close_floats("instruction command");
      case (tgt)
        // a unit in a register, meter or counter role completes the command without an access
        TGT_MEM:
        if (!rmw_role(active.roles[stage][4*word[CMD_UNIT_LO+:3]+:4]))
          sb.expect_float(stage, word[CMD_UNIT_LO+:3], 1, 1, "memory command", lo);
        TGT_INSTR: sb.expect_float(stage, MEN_IMEM, 1, 1, "instruction command", lo);
        TGT_TERN, TGT_REG, TGT_METER, TGT_COUNT:
        sb.ord_issue(word, aw_cycle, rmw_unit(tgt, stage, word[CMD_UNIT_LO]));
        default: ;
      endcase
    endfunction

    task wr(input int addr, input int data, input int expect_resp = -1);
      int exp = sb.model_write(addr, data, expect_resp);
      int resp;
      bus.write_bus(addr, data, resp);
      if (exp >= 0 && resp != exp)
        kmap_log::error($sformatf(
                        "write %04h <= %08h response %0d, model %0d", addr, data, resp, exp));
      if (expect_resp >= 0 && resp != expect_resp)
        kmap_log::error(
            $sformatf("write %04h <= %08h response %0d, expected %0d", addr, data, resp, expect_resp
            ));
      if ((addr & 16'hFFFF) == REG_CMD && resp == RESP_OKAY) begin
        cmd_open = 1;
        note_cmd(data, bus.last_aw_cycle);
      end
      if ((addr & 16'hFFFF) == REG_PASS && resp == RESP_OKAY) pass_select = data[0];
    endtask

    // a write whose response is checked later, so that writes can follow each other
    task wr_post(input int addr, input int data, input int expect_resp = -1);
      int exp = sb.model_write(addr, data, expect_resp);
      bus.write_post(addr, data, exp, expect_resp);
      if ((addr & 16'hFFFF) == REG_CMD && (exp >= 0 ? exp : expect_resp) == RESP_OKAY) begin
        cmd_open = 1;
        note_cmd(data, bus.last_aw_cycle);
      end
    endtask

    // a write that the model cannot judge, because it depends on timing
    task wr_nomodel(input int addr, input int data, input int expect_resp);
      int resp;
      bus.write_bus(addr, data, resp);
      if (expect_resp >= 0 && resp != expect_resp)
        kmap_log::error(
            $sformatf("write %04h <= %08h response %0d, expected %0d", addr, data, resp, expect_resp
            ));
    endtask

    // global and activity registers are compared once the model has every ordered command
    task sync_model(int addr);
      int a = addr & 16'hFFFF;
      if (a < RGN_PRS || pwr_addr(a)) while (sb.ord_busy()) @(negedge vif.clk);
    endtask

    task rd(input int addr, output int data, input bit full = 0);
      int exp_data;
      int exp;
      int resp;
      if (full || !volatile_addr(addr)) sync_model(addr);
      exp = km_axil_read(addr, exp_data);
      bus.read_bus(addr, data, resp);
      if ((addr & 16'hFFFF) == REG_STATUS && resp == RESP_OKAY && !data[ST_CMD_BUSY]) cmd_open = 0;
      if (exp == RESP_UNPREDICTED) begin
        if (resp != RESP_OKAY)
          kmap_log::error($sformatf("read %04h response %0d, expected OKAY", addr, resp));
        return;
      end
      if (resp != exp)
        kmap_log::error($sformatf("read %04h response %0d, model %0d", addr, resp, exp));
      if ((addr & 16'hFFFF) == REG_STATUS && sb.flip_pending) begin
        data[ST_EPOCH] = 1'b0;
        exp_data[ST_EPOCH] = 1'b0;
      end
      if ((full || !volatile_addr(addr)) && data != exp_data)
        kmap_log::error($sformatf("read %04h = %08h, model %08h", addr, data, exp_data));
    endtask

    task status(output int st);
      rd(REG_STATUS, st);
    endtask

    task wait_sweep();
      int st;
      do status(st); while (!st[ST_SWEEP_DONE]);
      km_set_sweep_done(1);
      sb.sweep_seen();
    endtask

    task wait_cmd(output int st);
      do status(st); while (st[ST_CMD_BUSY]);
    endtask

    task cmd(input int tgt, input int op, input int view, input int stage, input int unit,
             input int index, input bit [767:0] data, input int n_words, output bit [767:0] rdata,
             output int st);
      int word;
      int v;
      rdata = '0;
      if (op == OP_WRITE || op == OP_WRITE_RAW)
        for (int w = 0; w < n_words; w++) wr(REG_STAGING + 4 * w, data[32*w+:32]);
      word = tgt | (op << CMD_OP_LO) | (view << CMD_VIEW) | (stage << CMD_STAGE_LO) | (unit << CMD_UNIT_LO) |
             (index << CMD_INDEX_LO);
      wr(REG_CMD, word, RESP_OKAY);
      wait_cmd(st);
      if (!st[ST_CMD_DONE] || st[ST_CMD_REFUSED])
        kmap_log::error($sformatf("command %08h ended with status %08h", word, st));
      if (tgt == TGT_MEM) sb.close_floats("memory command");
      if (tgt == TGT_INSTR) sb.close_floats("instruction command");
      if (tgt >= TGT_TERN && tgt != TGT_PARSER) begin
        int model_st;
        sb.ord_done();
        while (sb.ord_busy()) @(negedge vif.clk);
        void'(km_axil_read(REG_STATUS, model_st));
        if (st[ST_CMD_SBE] != model_st[ST_CMD_SBE] || st[ST_CMD_DBE] != model_st[ST_CMD_DBE])
          kmap_log::error($sformatf(
                          "command %08h ended with status %08h, model %08h", word, st, model_st));
      end
      if (op == OP_READ || op == OP_READ_RAW || (tgt == TGT_COUNT && view))
        for (int w = 0; w < n_words; w++) begin
          rd(REG_RDATA + 4 * w, v);
          rdata[32*w+:32] = v;
        end
      wr(REG_STATUS, (1 << ST_CMD_DONE) | (1 << ST_CMD_SBE) | (1 << ST_CMD_DBE));
    endtask

    // a command without waiting for it, one write every two cycles
    task cmd_fast(input int tgt, input int op, input int stage, input int unit, input int index,
                  input bit [767:0] data, input int n_words);
      for (int w = 0; w < n_words; w++) wr_post(REG_STAGING + 4 * w, data[32*w+:32]);
      wr_post(REG_CMD,
              tgt | (op << CMD_OP_LO) | (stage << CMD_STAGE_LO) | (unit << CMD_UNIT_LO) |
              (index << CMD_INDEX_LO),
              RESP_OKAY);
    endtask

    task mem_write(int s, int u, int index, bit [182:0] word);
      bit [767:0] r;
      int st;
      cmd(TGT_MEM, OP_WRITE, 0, s, u, index, {585'h0, word}, 6, r, st);
    endtask

    task mem_read(int s, int u, int index, bit raw, output bit [191:0] word, output int st);
      bit [767:0] r;
      cmd(TGT_MEM, raw ? OP_READ_RAW : OP_READ, 0, s, u, index, '0, 6, r, st);
      word = r[191:0];
    endtask

    task mem_write_raw(int s, int u, int index, bit [191:0] word);
      bit [767:0] r;
      int st;
      cmd(TGT_MEM, OP_WRITE_RAW, 0, s, u, index, {576'h0, word}, 6, r, st);
    endtask

    task instr_read(int s, int index, bit view, bit raw, output bit [522:0] word, output int st);
      bit [767:0] r;
      cmd(TGT_INSTR, raw ? OP_READ_RAW : OP_READ, view, s, 0, index, '0, 17, r, st);
      word = r[522:0];
    endtask

    task instr_write_raw(int s, int index, bit [522:0] word);
      bit [767:0] r;
      int st;
      cmd(TGT_INSTR, OP_WRITE_RAW, 0, s, 0, index, {245'h0, word}, 17, r, st);
    endtask

    // write into the shadow whatever differs from it
    task load(kmap_prog p);
      int unsigned a0[$];
      int unsigned d0[$];
      int unsigned a1[$];
      int unsigned d1[$];
      bit [767:0] r;
      int st;
      bit changed;
      p.regs(a1, d1);
      shadow.regs(a0, d0);
      if (pass_select) set_pass(0);
      foreach (a1[i]) if (d1[i] != d0[i]) wr(a1[i], d1[i], RESP_OKAY);
      p.egress_regs(a1, d1);
      shadow.egress_regs(a0, d0);
      changed = 0;
      foreach (a1[i]) if (d1[i] != d0[i]) changed = 1;
      if (changed) begin
        set_pass(1);
        foreach (a1[i]) if (d1[i] != d0[i]) wr(a1[i], d1[i], RESP_OKAY);
        set_pass(0);
      end
      for (int s = 0; s < N_PSTEP; s++)
        for (int e = 0; e < N_PENT; e++)
          if (p.parser_staging(s, e) != shadow.parser_staging(s, e))
            cmd(TGT_PARSER, OP_WRITE, 0, 0, s, e, p.parser_staging(s, e), 5, r, st);
      for (int s = 0; s < STAGES; s++)
        for (int i = 0; i < N_INSTR; i++)
          if (p.instr[s][i] != shadow.instr[s][i])
            cmd(TGT_INSTR, OP_WRITE, 0, s, 0, i, {256'h0, p.instr[s][i]}, 16, r, st);
      shadow = p.clone();
    endtask

    task set_pass(bit pass);
      wr(REG_PASS, pass, RESP_OKAY);
    endtask

    // the copy reads and writes each of the 32 instruction words of every stage once
    task commit_start();
      commit_cmd_open = cmd_open;
      wr(REG_COMMIT, 1, RESP_OKAY);
      sb.flip_pending = 1;
      sb.commit_cycle = bus.last_aw_cycle;
      for (int s = 0; s < STAGES; s++)
        sb.expect_float(s, MEN_IMEM, 2 * N_INSTR, 0, "commit copy", sb.pc_of(bus.last_aw_cycle));
    endtask

    task commit_wait();
      int st;
      do status(st); while (st[ST_COMMIT_BUSY]);

      // Two slots after the commit write the flip is due when no command was
      // open, so an old-epoch header accepted later means a late flip.
      if (sb.flip_pending && !commit_cmd_open && sb.pend_prev_acc_valid && sb.pend_prev_acc >= sb.commit_cycle + 4)
        kmap_log::error($sformatf(
                        {
                          "commit written in cycle %0d with no command open ended with the flip unseen, ",
                          "although a header accepted in cycle %0d left in the old epoch"
                        },
                        sb.commit_cycle,
                        sb.pend_prev_acc
                        ));
      if (sb.flip_pending) begin
        km_commit_flip();
        sb.flip_pending = 0;
      end
      km_commit_done();
      sb.close_floats("commit copy");
      active = shadow.clone();
    endtask

    task commit();
      commit_start();
      commit_wait();
    endtask

    task install_program(kmap_prog p);
      load(p);
      commit();
    endtask

    function void entry_slots(int s, bit [127:0] key, output int idx[4]);
      active.way_index(s, key, idx);
    endfunction

    // place one exact entry, moving one resident entry if every way is taken
    task insert(input int s, input bit [127:0] key, input int instr, input int ad_ptr,
                output bit ok, input bit fast = 0);
      int idx[4];
      int vidx[4];
      int unit[4];
      int n_way = 0;
      bit [182:0] word = entry_word(key, active.key_bytes(s), ad_ptr, instr);
      ok = 0;
      for (int w = 0; w < 4; w++) begin
        unit[w] = active.way_unit(s, w);
        if (unit[w] >= 0) n_way = w + 1;
      end
      entry_slots(s, key, idx);
      for (int w = 0; w < n_way; w++)
        if (tocc[s][w][idx[w]] && tkey[s][w][idx[w]] == key) begin
          place(s, w, unit[w], idx[w], key, word, fast);
          ok = 1;
          return;
        end
      for (int w = 0; w < n_way; w++)
        if (!tocc[s][w][idx[w]]) begin
          place(s, w, unit[w], idx[w], key, word, fast);
          ok = 1;
          return;
        end
      if (fast) return;
      for (int w = 0; w < n_way; w++) begin
        entry_slots(s, tkey[s][w][idx[w]], vidx);
        for (int w2 = 0; w2 < n_way; w2++) begin
          if (w2 != w && !tocc[s][w2][vidx[w2]]) begin
            // new copy first, so the resident entry always hits somewhere
            place(s, w2, unit[w2], vidx[w2], tkey[s][w][idx[w]], tword[s][w][idx[w]], 0);
            place(s, w, unit[w], idx[w], key, word, 0);
            n_moves++;
            ok = 1;
            return;
          end
        end
      end
      n_insert_fail++;
    endtask

    task place(int s, int w, int u, int index, bit [127:0] key, bit [182:0] word, bit fast);
      if (fast) cmd_fast(TGT_MEM, OP_WRITE, s, u, index, {585'h0, word}, 6);
      else mem_write(s, u, index, word);
      tocc[s][w][index]  = 1;
      tkey[s][w][index]  = key;
      tword[s][w][index] = word;
    endtask

    // move a resident entry to another of its ways, copy first, then clear the old slot
    task move(input int s, input bit [127:0] key, output bit ok);
      int idx[4];
      int from = -1;
      int w2;
      entry_slots(s, key, idx);
      ok = 0;
      for (int w = 0; w < 4; w++)
        if (active.way_unit(s, w) >= 0 && tocc[s][w][idx[w]] && tkey[s][w][idx[w]] == key) from = w;
      if (from < 0) return;
      for (int k = 1; k < 4; k++) begin
        w2 = (from + k) % 4;
        if (active.way_unit(s, w2) >= 0 && !tocc[s][w2][idx[w2]]) begin
          place(s, w2, active.way_unit(s, w2), idx[w2], key, tword[s][from][idx[from]], 0);
          mem_write(s, active.way_unit(s, from), idx[from], '0);
          tocc[s][from][idx[from]] = 0;
          n_moves++;
          ok = 1;
          return;
        end
      end
    endtask

    function bit find(int s, bit [127:0] key, output int way, output int unit, output int index);
      int idx[4];
      entry_slots(s, key, idx);
      for (int w = 0; w < 4; w++) begin
        if (active.way_unit(s, w) >= 0 && tocc[s][w][idx[w]] && tkey[s][w][idx[w]] == key) begin
          way   = w;
          unit  = active.way_unit(s, w);
          index = idx[w];
          return 1;
        end
      end
      return 0;
    endfunction

    // ordered commands, each waited for and compared with the model
    function int ord_words(int tgt, int op);
      if (op == OP_READ_RAW || op == OP_WRITE_RAW) return (tgt == TGT_TERN) ? 12 : 6;
      case (tgt)
        TGT_TERN: return 12;
        TGT_REG:  return 1;
        default:  return 4;
      endcase
    endfunction

    task ocmd(input int tgt, input int op, input int view, input int s, input int unit,
              input int index, input bit [767:0] data, output bit [767:0] rdata, output int st);
      cmd(tgt, op, view, s, unit, index, data, ord_words(tgt, op), rdata, st);
    endtask

    // an ordered command posted without waiting, placed and checked by the scoreboard
    task ocmd_post(int tgt, int op, int view, int s, int unit, int index, bit [767:0] data,
                   int first_word = 0);
      if (op == OP_WRITE || op == OP_WRITE_RAW)
        for (int w = first_word; w < ord_words(tgt, op); w++)
          wr_post(REG_STAGING + 4 * w, data[32*w+:32]);
      wr_post(REG_CMD,
              tgt | (op << CMD_OP_LO) | (view << CMD_VIEW) | (s << CMD_STAGE_LO) | (unit << CMD_UNIT_LO) |
              (index << CMD_INDEX_LO),
              RESP_OKAY);
    endtask

    // hardware STATUS without the model, for polling
    task hw_status(output int st);
      int resp;
      bus.read_bus(REG_STATUS, st, resp);
    endtask

    task tern_write(int s, int e, bit [767:0] data);
      bit [767:0] r;
      int st;
      ocmd(TGT_TERN, OP_WRITE, 0, s, 0, e, data, r, st);
    endtask

    task tern_read(input int s, input int e, output bit [767:0] data);
      int st;
      ocmd(TGT_TERN, OP_READ, 0, s, 0, e, '0, data, st);
    endtask

    task reg_write(int s, int alu, int cell_index, bit [31:0] v);
      bit [767:0] r;
      int st;
      ocmd(TGT_REG, OP_WRITE, 0, s, alu, cell_index, {736'h0, v}, r, st);
    endtask

    task reg_read(input int s, input int alu, input int cell_index, output bit [31:0] v,
                  output int st);
      bit [767:0] r;
      ocmd(TGT_REG, OP_READ, 0, s, alu, cell_index, '0, r, st);
      v = r[31:0];
    endtask

    task reg_raw(input int s, input int alu, input int cell_index, input bit write,
                 input bit [191:0] w_in, output bit [191:0] w_out);
      bit [767:0] r;
      int st;
      ocmd(TGT_REG, write ? OP_WRITE_RAW : OP_READ_RAW, 0, s, alu, cell_index, {576'h0, w_in}, r,
           st);
      w_out = r[191:0];
    endtask

    task meter_write(int s, int index, bit [127:0] v);
      bit [767:0] r;
      int st;
      ocmd(TGT_METER, OP_WRITE, 0, s, 0, index, {640'h0, v}, r, st);
    endtask

    task meter_read(input int s, input int index, output bit [127:0] v, output int st);
      bit [767:0] r;
      ocmd(TGT_METER, OP_READ, 0, s, 0, index, '0, r, st);
      v = r[127:0];
    endtask

    task count_write(int s, int index, bit [63:0] packets, bit [63:0] bytes);
      bit [767:0] r;
      int st;
      ocmd(TGT_COUNT, OP_WRITE, 0, s, 0, index, {640'h0, bytes, packets}, r, st);
    endtask

    task count_read(input int s, input int index, input bit clear, output bit [63:0] packets,
                    output bit [63:0] bytes, output int st);
      bit [767:0] r;
      ocmd(TGT_COUNT, OP_READ, clear, s, 0, index, '0, r, st);
      packets = r[63:0];
      bytes   = r[127:64];
    endtask

    // raw access to a meter or counter word
    task rmw_raw(input int tgt, input int s, input int index, input bit write,
                 input bit [191:0] w_in, output bit [191:0] w_out);
      bit [767:0] r;
      int st;
      ocmd(tgt, write ? OP_WRITE_RAW : OP_READ_RAW, 0, s, 0, index, {576'h0, w_in}, r, st);
      w_out = r[191:0];
    endtask

    // activity counters: exact ones compared once the stage is quiet, open counts read only
    task pwr_check(int s);
      int unsigned b = RGN_STAGE0 + RGN_STAGE_STRIDE * s;
      int v;
      int resp;
      sync_model(b + PWR_SLOTS);
      for (int off = PWR_SLOTS; off <= PWR_MEMEN; off += 4) begin
        if (km_pwr_exact(s, off)) begin
          rd(b + off, v, 1);
          rd(b + VIEW_ACTIVE + off, v, 1);
        end else bus.read_bus(b + off, v, resp);
      end
      for (int k = 0; k < N_PWR_BANK; k++) rd(b + PWR_OPEN + 4 * k, v);
    endtask

    // compare the volatile registers with the model once the block is quiet
    task sync_check();
      int v;
      rd(REG_STATUS, v, 1);
      rd(REG_ERR_SBE, v, 1);
      rd(REG_ERR_DBE, v, 1);
      rd(REG_ERR_LOG, v, 1);
      rd(REG_IRQ_STATUS, v, 1);
      rd(REG_PKT_IN, v, 1);
      rd(REG_PKT_OUT, v, 1);
      rd(REG_PKT_DROP, v, 1);
      rd(REG_PKT_EGR, v, 1);
      @(negedge vif.clk);
      if (vif.irq !== (km_irq() != 0))
        kmap_log::error($sformatf("irq %b, model %0d", vif.irq, km_irq()));
      bus.at_negedge();
    endtask
  endclass

endpackage
