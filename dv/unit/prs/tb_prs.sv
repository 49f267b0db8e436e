module tb_prs;

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"

  import kmap_pcap_pkg::*;

  import "DPI-C" function void km_reset();
  import "DPI-C" function int km_axil_write(
    input int addr,
    input int data
  );
  import "DPI-C" function void km_commit_flip();
  import "DPI-C" function void km_commit_done();
  import "DPI-C" function void km_set_sweep_done(input int done);
  import "DPI-C" function void km_parse(
    input byte unsigned in_bytes[WIN_BYTES],
    input int win_len,
    input int port,
    input int frame_len,
    input longint ts,
    input int gap,
    output int unsigned phv[PHV_W/32],
    output int unsigned hv,
    output int unsigned md[5]
  );

  localparam int WATCHDOG = 3_000_000;
  localparam int TBL_TIMEOUT = 200;
  localparam int NO_ACK_WAIT = 40;
  localparam int FLIP_TIMEOUT = 100;
  localparam int DRAIN_CYCLES = 40;
  localparam int MAX_BYTES = 192;
  localparam int MAX_REPORT = 20000;
  localparam int FM_FIELD_W = 15;

  localparam int IN_IDLE = 0;
  localparam int IN_WAIT2 = 1;
  localparam int IN_DISCARD = 2;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic slot_phase = 1'b0;
  logic slot_hold = 1'b0;
  logic slot_hold_next = 1'b0;
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [AXIS_W-1:0] s_axis_tdata = '0;
  logic [AXIS_KEEP_W-1:0] s_axis_tkeep = '0;
  logic s_axis_tlast = 1'b0;
  logic [IN_TUSER_W-1:0] s_axis_tuser = '0;
  logic s_axis_egr_tvalid = 1'b0;
  logic s_axis_egr_tready;
  logic [AXIS_W-1:0] s_axis_egr_tdata = '0;
  logic [AXIS_KEEP_W-1:0] s_axis_egr_tkeep = '0;
  logic s_axis_egr_tlast = 1'b0;
  logic [EGR_TUSER_W-1:0] s_axis_egr_tuser = '0;
  logic csr_cfg_pass = 1'b0;
  logic [2*ARB_W-1:0] csr_arb_weights = {ARB_EGR_RESET, ARB_ING_RESET};
  logic prs_pkt_egr;
  logic [N_ISO_GROUP-1:0] prs_passes_o;
  logic csr_cfg_wr = 1'b0;
  logic csr_cfg_rd = 1'b0;
  logic [13:0] csr_cfg_addr = '0;
  logic csr_cfg_sel;
  logic [31:0] csr_cfg_wdata = '0;
  logic csr_cfg_copy = 1'b0;
  logic [31:0] prs_cfg_rdata;
  logic prs_cfg_hit;
  logic csr_tbl_req = 1'b0;
  logic [2:0] csr_tbl_tgt = '0;
  logic [1:0] csr_tbl_op = '0;
  logic csr_tbl_view = 1'b0;
  logic [2:0] csr_tbl_stage = '0;
  logic [2:0] csr_tbl_unit = '0;
  logic [11:0] csr_tbl_index = '0;
  logic [STAGING_W-1:0] csr_tbl_wdata = '0;
  logic prs_tbl_ack;
  logic [STAGING_W-1:0] prs_tbl_rdata;
  logic prs_tbl_sbe;
  logic prs_tbl_dbe;
  logic csr_sweep_done = 1'b0;
  logic csr_flip_req = 1'b0;
  logic stg_roles_diff = 1'b0;
  logic prs_flip_ack;
  logic prs_epoch;
  logic prs_pkt_in;
  logic prs_vld_o;
  logic [PHV_W-1:0] prs_phv_o;
  logic [31:0] prs_hv_o;
  logic [MD_W-1:0] prs_md_o;
  logic [N_ISO_GROUP-1:0] prs_epochs_o;
  logic [N_ISO_GROUP-1:0] prs_reaches_o;

  kmap_prs u_prs (
      .clk(clk),
      .rst_n(rst_n),
      .slot_hold_next(slot_hold_next),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_egr_tvalid(s_axis_egr_tvalid),
      .s_axis_egr_tready(s_axis_egr_tready),
      .s_axis_egr_tdata(s_axis_egr_tdata),
      .s_axis_egr_tkeep(s_axis_egr_tkeep),
      .s_axis_egr_tlast(s_axis_egr_tlast),
      .s_axis_egr_tuser(s_axis_egr_tuser),
      .csr_cfg_pass(csr_cfg_pass),
      .csr_arb_weights(csr_arb_weights),
      .csr_cfg_sel(csr_cfg_sel),
      .csr_cfg_wr(csr_cfg_wr),
      .csr_cfg_rd(csr_cfg_rd),
      .csr_cfg_addr(csr_cfg_addr),
      .csr_cfg_wdata(csr_cfg_wdata),
      .csr_cfg_copy(csr_cfg_copy),
      .prs_cfg_rdata(prs_cfg_rdata),
      .prs_cfg_hit(prs_cfg_hit),
      .csr_tbl_req(csr_tbl_req),
      .csr_tbl_tgt(csr_tbl_tgt),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_view(csr_tbl_view),
      .csr_tbl_stage(csr_tbl_stage),
      .csr_tbl_unit(csr_tbl_unit),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_tbl_ack(prs_tbl_ack),
      .prs_tbl_rdata(prs_tbl_rdata),
      .prs_tbl_sbe(prs_tbl_sbe),
      .prs_tbl_dbe(prs_tbl_dbe),
      .csr_sweep_done(csr_sweep_done),
      .csr_flip_req(csr_flip_req),
      .stg_roles_diff(stg_roles_diff),
      .stg_bubble_req(1'b0),
      .prs_flip_ack(prs_flip_ack),
      .prs_epoch(prs_epoch),
      .prs_pkt_in(prs_pkt_in),
      .prs_pkt_egr(prs_pkt_egr),
      .prs_vld_o(prs_vld_o),
      .prs_phv_o(prs_phv_o),
      .prs_hv_o(prs_hv_o),
      .prs_md_o(prs_md_o),
      .prs_epochs_o(prs_epochs_o),
      .prs_passes_o(prs_passes_o),
      .prs_reaches_o(prs_reaches_o)
  );

  // region decode of kmap_csr
  assign csr_cfg_sel = csr_cfg_addr[13:10] == RGN_PRS[15:12];

  always #5 clk = ~clk;

  // reset falls after the first time step
  initial #1 rst_n = 1'b0;

  // random numbers
  int unsigned rng_state = 32'h6b4d_4150;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return urange(0, 99) < percent;
  endfunction

  // errors
  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORT) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // program copy kept by the testbench, indexed by physical bank
  logic [31:0] t_start[2];
  logic [31:0] t_pace[2];
  logic [31:0] t_start_egr[2];
  logic [31:0] t_pace_egr[2];
  logic [31:0] t_ipv4[2];
  logic [31:0] t_hlen[2][8];
  logic [31:0] t_fmap[2][N_CONT];
  logic [7:0] t_evs[2][N_PSTEP][N_PENT];
  logic [31:0] t_evla[2][N_PSTEP][N_PENT];
  logic [7:0] t_ems[2][N_PSTEP][N_PENT];
  logic [31:0] t_emla[2][N_PSTEP][N_PENT];
  logic [23:0] t_eres[2][N_PSTEP][N_PENT];
  bit epoch_exp = 1'b0;

  task automatic clear_program();
    for (int b = 0; b < 2; b++) begin
      t_start[b] = '0;
      t_pace[b] = '0;
      t_start_egr[b] = '0;
      t_pace_egr[b] = '0;
      t_ipv4[b] = '0;
      for (int w = 0; w < 8; w++) t_hlen[b][w] = '0;
      for (int c = 0; c < N_CONT; c++) t_fmap[b][c] = '0;
      for (int s = 0; s < N_PSTEP; s++) begin
        for (int e = 0; e < N_PENT; e++) begin
          t_evs[b][s][e]  = '0;
          t_evla[b][s][e] = '0;
          t_ems[b][s][e]  = '0;
          t_emla[b][s][e] = '0;
          t_eres[b][s][e] = '0;
        end
      end
    end
    epoch_exp = 1'b0;
  endtask

  task automatic copy_program();
    bit active;
    bit shadow;
    active = epoch_exp;
    shadow = !epoch_exp;
    t_start[shadow] = t_start[active];
    t_pace[shadow] = t_pace[active];
    t_start_egr[shadow] = t_start_egr[active];
    t_pace_egr[shadow] = t_pace_egr[active];
    t_ipv4[shadow] = t_ipv4[active];
    for (int w = 0; w < 8; w++) t_hlen[shadow][w] = t_hlen[active][w];
    for (int c = 0; c < N_CONT; c++) t_fmap[shadow][c] = t_fmap[active][c];
    for (int s = 0; s < N_PSTEP; s++)
      for (int e = 0; e < N_PENT; e++) begin
        t_evs[shadow][s][e]  = t_evs[active][s][e];
        t_evla[shadow][s][e] = t_evla[active][s][e];
        t_ems[shadow][s][e]  = t_ems[active][s][e];
        t_emla[shadow][s][e] = t_emla[active][s][e];
        t_eres[shadow][s][e] = t_eres[active][s][e];
      end
  endtask

  // register value at a parser region offset, from one bank
  function automatic bit prs_reg_value(int offset, bit bank, bit pass, output logic [31:0] value);
    value = '0;
    if (offset == int'(PRS_START)) value = pass ? t_start_egr[bank] : t_start[bank];
    else if (offset == int'(PRS_PACE)) value = pass ? t_pace_egr[bank] : t_pace[bank];
    else if (offset == int'(PRS_IPV4)) value = t_ipv4[bank];
    else if (offset >= int'(PRS_HLEN) && offset < int'(PRS_HLEN) + 32 && offset % 4 == 0)
      value = t_hlen[bank][(offset-int'(PRS_HLEN))/4];
    else if (offset >= int'(PRS_FMAP) && offset < int'(PRS_FMAP) + 4 * N_CONT && offset % 4 == 0)
      value = t_fmap[bank][(offset-int'(PRS_FMAP))/4];
    else return 1'b0;
    return 1'b1;
  endfunction

  // stimulus
  class Stim;
    int id;
    byte unsigned data[MAX_BYTES];
    int nbytes;
    int flen;
    int port;
    longint ts;
    bit gap;
    int idle_before;
    bit egr;
    int eport;
    int queue;
    int qdepth;
    int qdelay;
    bit iepoch;
    int bridge;
  endclass

  typedef struct {
    int id;
    int due;
    logic [PHV_W-1:0] phv;
    logic [31:0] hv;
    logic [MD_W-1:0] md;
  } expect_t;

  typedef struct {
    bit wr;
    bit pass;
    logic [13:0] addr;
    logic [31:0] wdata;
    bit exp_hit;
    logic [31:0] exp_rdata;
  } cfg_t;

  typedef struct {
    logic [2:0] tgt;
    logic [1:0] op;
    bit view;
    logic [2:0] unit;
    logic [11:0] index;
    logic [STAGING_W-1:0] wdata;
    bit exp_ack;
    bit check_rdata;
    logic [151:0] exp_rdata;
  } tbl_t;

  Stim stim_q[$];
  expect_t exp_q[$];
  cfg_t cfg_q[$];
  tbl_t tbl_q[$];

  // engine state
  int cycle = 0;
  int ncyc = 0;
  int rst_cycles = 8;
  int sweep_wait = 0;
  int hold_percent = 0;
  int hold_burst = 0;
  int next_id = 0;

  // input bus functional model
  Stim bfm_cur;
  int bfm_beat = 0;
  int bfm_idle = 0;
  bit bfm_gap_pending = 1'b0;

  Stim egr_cur;
  int egr_beat = 0;
  int egr_idle = 0;
  bit egr_gap_pending = 1'b0;
  bit egr_taken = 1'b0;
  bit egr_taken_last = 1'b0;
  bit beat_taken_last = 1'b0;
  bit in_lazy = 1'b0;
  bit egr_lazy = 1'b0;
  Stim egr_q[$];

  // what the parser should be doing at its inputs
  int in_state = IN_IDLE;
  int egr_state = IN_IDLE;
  bit slot_hdr_egr = 1'b0;

  // Arbiter reference, from the rules of the interface specification. The
  // turn and run are unknown after a slot whose closing the testbench cannot
  // tell, and known again after 15 used grants to one input in a row.
  int arb_grant = 0;
  int arb_last = 0;
  int arb_turn = 0;
  int arb_run = 0;
  bit arb_known = 1'b1;
  int arb_sync = 0;
  int arb_sync_input = 0;
  int cov_grant[5];
  int cov_weight_one = 0;
  int cov_weight_fifteen = 0;
  bit acc_record = 1'b0;
  int acc_input[$];
  int acc_ncyc[$];
  int egr_accepted = 0;
  int egr_pkt_count = 0;
  int egr_checked = 0;
  int egr_gap_seen = 0;
  int arb_tests = 0;

  Stim slot_hdr;
  int slot_hdr_ncyc = 0;
  int slot_hdr_win = 0;
  bit slot_hdr_gap = 1'b0;
  bit slot_has_hdr = 1'b0;
  bit pace_block = 1'b0;
  bit pace_dontcare = 1'b0;
  int roles_block = 0;
  int sweep_dontcare = 0;

  // commit handshake
  bit flip_request = 1'b0;
  bit flip_ack_seen = 1'b0;
  bit flip_done = 1'b0;
  int flip_wait = 0;
  bit copy_request = 1'b0;
  int since_ack = 100;

  // control buses, an access is answered in the cycle after its strobe
  bit cfg_issued = 1'b0;
  cfg_t cfg_issue;
  bit cfg_check = 1'b0;
  cfg_t cfg_last;
  bit beat_taken = 1'b0;
  bit was_reset = 1'b1;
  bit tbl_busy = 1'b0;
  tbl_t tbl_cur;
  int tbl_wait = 0;

  // counts
  int accepted = 0;
  int pkt_in_count = 0;
  int checked = 0;
  int reason_seen[256];
  int depth_seen[9];
  int alt_seen = 0;
  int negla_seen = 0;
  int ipvld_seen = 0;
  int epoch_seen[2];
  int pace_seen = 0;
  int roles_seen = 0;
  int hold_seen = 0;
  int gap_seen = 0;
  int beat3_seen = 0;
  int cfg_seen = 0;
  int tbl_seen = 0;
  int readback_seen = 0;
  int drop_open_diffs = 0;
  bit show_open = 1'b0;
  bit zonal_program = 1'b0;

  function automatic int keep_count(logic [AXIS_KEEP_W-1:0] keep);
    int count = 0;
    for (int i = 0; i < AXIS_KEEP_W; i++) count += int'(keep[i]);
    return count;
  endfunction

  function automatic int popcount32(logic [31:0] v);
    int count = 0;
    for (int i = 0; i < 32; i++) count += int'(v[i]);
    return count;
  endfunction

  // reference model result for one accepted header
  task automatic model_header(Stim s, int win, bit gap, int accept_ncyc);
    byte unsigned window[WIN_BYTES];
    int unsigned phv_words[PHV_W/32];
    int unsigned hv_word;
    int unsigned md_words[5];
    expect_t e;
    for (int i = 0; i < WIN_BYTES; i++) window[i] = (i < win) ? s.data[i] : 8'h00;
    km_parse(window, win, s.port, s.flen, s.ts, int'(gap), phv_words, hv_word, md_words);
    e.id  = s.id;
    e.due = accept_ncyc + LAT_PRS;
    for (int w = 0; w < PHV_W / 32; w++) e.phv[32*w+:32] = phv_words[w];
    e.hv = hv_word;
    for (int w = 0; w < 4; w++) e.md[32*w+:32] = md_words[w];
    e.md[MD_W-1:128] = md_words[4][MD_W-129:0];
    if (s.egr) egress_expect(s, e);
    exp_q.push_back(e);

    reason_seen[e.md[MD_REASON_LO+:MD_REASON_W]]++;
    if (!e.md[MD_DROP]) begin
      depth_seen[popcount32(e.hv)>8?8 : popcount32(e.hv)]++;
      if (e.md[MD_IPVLD]) ipvld_seen++;
      if (zonal_program && (e.hv[4] || e.hv[5])) alt_seen++;
      if (zonal_program && (e.hv[7] || e.hv[8])) negla_seen++;
    end
    epoch_seen[e.md[MD_EPOCH]]++;
  endtask

  // The model knows one pass, so the egress-only parts of the expected header
  // are filled in here: the pass bit, the first table of the egress copy of
  // PRS_START and every container that the field map takes from the metadata.
  task automatic egress_expect(Stim s, ref expect_t e);
    byte unsigned meta[MDB_BYTES];
    bit bank;
    logic [31:0] fm;
    int offset;
    int top;
    bank = e.md[MD_EPOCH];
    e.md[MD_PASS] = 1'b1;
    e.md[MD_NTBL_LO+:MD_NTBL_W] = t_start_egr[bank][START_FIRST_LO+:MD_NTBL_W];
    for (int i = 0; i < MDB_BYTES; i++) meta[i] = 8'h00;
    meta[MDB_PORT]   = 8'(s.port);
    meta[MDB_FLEN]   = 8'(s.flen >> 8);
    meta[MDB_FLEN+1] = 8'(s.flen);
    for (int i = 0; i < 8; i++) meta[MDB_TS+i] = 8'(s.ts >> (56 - 8 * i));
    meta[MDB_EPORT] = 8'(s.eport);
    meta[MDB_QUEUE] = 8'(s.queue);
    meta[MDB_QDEPTH] = 8'(s.qdepth >> 8);
    meta[MDB_QDEPTH+1] = 8'(s.qdepth);
    for (int i = 0; i < 4; i++) meta[MDB_QDELAY+i] = 8'(s.qdelay >> (24 - 8 * i));
    for (int i = 0; i < 4; i++) meta[MDB_BRIDGE+i] = 8'(s.bridge >> (24 - 8 * i));
    meta[MDB_IEPOCH] = {7'd0, s.iepoch};
    meta[MDB_PASS]   = 8'd1;
    if (e.md[MD_DROP]) return;
    for (int c = 0; c < N_CONT; c++) begin
      fm = t_fmap[bank][c];
      if (!fm[FM_EN] || !fm[FM_META]) continue;
      offset = int'(fm[FM_OFF_LO+:FM_OFF_W]);
      top = c < CONT_H_BASE ? PHV_B_BYTE + c :
          (c < CONT_W_BASE ? PHV_H_BYTE + 2 * (c - CONT_H_BASE) + 1 : PHV_W_BYTE + 4 * (c - CONT_W_BASE) + 3);
      for (int i = 0; i < cont_bytes(c); i++)
      e.phv[8*(top-i)+:8] = (offset + i < MDB_BYTES) ? meta[offset+i] : 8'h00;
    end
  endtask

  function automatic string md_text(logic [MD_W-1:0] md);
    return $sformatf(
        "port %0d flen %0d ts %0h epoch %0d ntbl %0d drop %0d reason %02h pend %0d ipsum %04h ipvld %0d iphdr %0d err %0d pass %0d",
        md[MD_PORT_LO+:MD_PORT_W],
        md[MD_FLEN_LO+:MD_FLEN_W],
        md[MD_TS_LO+:MD_TS_W],
        md[MD_EPOCH],
        md[MD_NTBL_LO+:MD_NTBL_W],
        md[MD_DROP],
        md[MD_REASON_LO+:MD_REASON_W],
        md[MD_PEND_LO+:MD_PEND_W],
        md[MD_IPSUM_LO+:MD_IPSUM_W],
        md[MD_IPVLD],
        md[MD_IPHDR_LO+:MD_IPHDR_W],
        md[MD_ERR],
        md[MD_PASS]
    );
  endfunction

  // containers, parse end and ipv4 fields of a dropped header are undefined, so they are counted but not checked
  function automatic logic [MD_W-1:0] drop_open_fields();
    logic [MD_W-1:0] mask;
    mask = '0;
    mask[MD_PEND_LO+:MD_PEND_W] = '1;
    mask[MD_IPSUM_LO+:MD_IPSUM_W] = '1;
    mask[MD_IPVLD] = 1'b1;
    mask[MD_IPHDR_LO+:MD_IPHDR_W] = '1;
    return mask;
  endfunction

  task automatic compare_output(expect_t e, bit first);
    logic [MD_W-1:0] open_fields;
    open_fields = e.md[MD_DROP] ? drop_open_fields() : '0;
    if (prs_hv_o !== e.hv)
      fail($sformatf("header %0d hv %08h, expected %08h", e.id, prs_hv_o, e.hv));
    if ((prs_md_o & ~open_fields) !== (e.md & ~open_fields))
      fail($sformatf(
           "header %0d md\n  got      %s\n  expected %s", e.id, md_text(prs_md_o), md_text(e.md)));
    // stage 0 is reached by a header that is not dropped and names table 0
    if (prs_passes_o !== {N_ISO_GROUP{e.md[MD_PASS]}})
      fail($sformatf("header %0d pass copies %07h", e.id, prs_passes_o));
    if (prs_epochs_o !== {N_ISO_GROUP{e.md[MD_EPOCH]}} ||
        prs_reaches_o !== {N_ISO_GROUP{!e.md[MD_DROP] && e.md[MD_NTBL_LO+:MD_NTBL_W] == 0}})
      fail($sformatf(
           "header %0d isolation copies epoch %07h reach %07h", e.id, prs_epochs_o, prs_reaches_o));
    if (first && e.md[MD_DROP] && (prs_md_o !== e.md || prs_phv_o !== e.phv)) begin
      drop_open_diffs++;
      if (show_open && drop_open_diffs <= 5)
        $display(
            "open fields of dropped header %0d: phv %s\n  got      %s\n  model    %s",
            e.id,
            prs_phv_o === e.phv ? "same" : "diff",
            md_text(
                prs_md_o
            ),
            md_text(
                e.md
            )
        );
    end
    if (!e.md[MD_DROP] && prs_phv_o !== e.phv) begin
      for (int b = 0; b < PHV_BYTES; b++) begin
        if (prs_phv_o[8*b+:8] !== e.phv[8*b+:8]) begin
          fail($sformatf(
               "header %0d phv byte %0d %02h, expected %02h (%s)",
               e.id,
               b,
               prs_phv_o[8*b+:8],
               e.phv[8*b+:8],
               md_text(
                   e.md
               )
               ));
          break;
        end
      end
    end
    if (first) checked++;
    if (first && e.md[MD_PASS]) egr_checked++;
  endtask

  // whether an even cycle may take a header, -1 where the testbench cannot tell
  function automatic int slot_free();
    if (!csr_sweep_done) return 0;
    if (sweep_dontcare > 0) return -1;
    if (pace_dontcare) return -1;
    if (roles_block > 0) return 0;
    if (pace_block) return 0;
    if (flip_request && stg_roles_diff && !flip_ack_seen) return -1;
    return 1;
  endfunction

  // expected tready of an input, -1 where either level is allowed
  function automatic int expected_ready(int input_id);
    int state;
    int free;
    state = input_id != 0 ? egr_state : in_state;
    if (!csr_sweep_done) return 0;
    if (sweep_dontcare > 0) return -1;
    if (slot_hold) return 0;
    if (state != IN_IDLE) return 1;
    if (slot_phase) return 0;
    free = slot_free();
    if (free <= 0) return free;
    if (arb_grant < 0) return -1;
    return int'(arb_grant == input_id);
  endfunction

  function automatic int arb_weight(int input_id);
    logic [ARB_W-1:0] weight;
    weight = csr_arb_weights[ARB_W*input_id+:ARB_W];
    return weight == '0 ? 1 : int'(weight);
  endfunction

  // an even cycle that may take a header uses the grant, taken or not
  task automatic arb_use(int free);
    if (free == 0) return;
    if (free < 0 || arb_grant < 0) begin
      arb_known = 1'b0;
      arb_sync  = 0;
    end else if (arb_known) begin
      if (arb_grant != arb_turn) begin
        arb_turn = arb_grant;
        arb_run  = 1;
      end else if (arb_run < 15) arb_run++;
    end else begin
      if (arb_sync > 0 && arb_grant == arb_sync_input) arb_sync++;
      else begin
        arb_sync_input = arb_grant;
        arb_sync = 1;
      end
      if (arb_sync >= 15) begin
        arb_known = 1'b1;
        arb_turn  = arb_grant;
        arb_run   = 15;
      end
    end
  endtask

  // grant for the next even cycle, at the end of an odd one
  task automatic arb_decide();
    bit ingress_waiting;
    bit egress_waiting;
    ingress_waiting = s_axis_tvalid && in_state != IN_DISCARD;
    egress_waiting  = s_axis_egr_tvalid && egr_state != IN_DISCARD;
    if (ingress_waiting && egress_waiting) begin
      if (!arb_known) arb_grant = -1;
      else if (arb_run < arb_weight(arb_turn)) begin
        arb_grant = arb_turn;
        cov_grant[3]++;
      end else begin
        arb_grant = 1 - arb_turn;
        cov_grant[4]++;
        if (arb_weight(arb_turn) == 1 && arb_run == 1) cov_weight_one++;
        if (arb_weight(arb_turn) == 15 && arb_run == 15) cov_weight_fifteen++;
      end
    end else if (ingress_waiting) begin
      arb_grant = 0;
      cov_grant[0]++;
    end else if (egress_waiting) begin
      arb_grant = 1;
      cov_grant[1]++;
    end else begin
      arb_grant = arb_last;
      cov_grant[2]++;
    end
  endtask

  // checks sample at the rising edge, inputs change at the falling edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      fail("watchdog");
      finish_test();
    end
    if (!rst_n) reset_cycle();
    else run_cycle();
  end

  always @(negedge clk) drive_next();

  task automatic reset_cycle();
    if (s_axis_tready !== 1'b0) fail("s_axis_tready high in reset");
    if (s_axis_egr_tready !== 1'b0) fail("s_axis_egr_tready high in reset");
    if (prs_pkt_egr !== 1'b0) fail("prs_pkt_egr high in reset");
    if (prs_vld_o !== 1'b0) fail("prs_vld_o high in reset");
    if (prs_tbl_ack !== 1'b0) fail("prs_tbl_ack high in reset");
    if (prs_flip_ack !== 1'b0) fail("prs_flip_ack high in reset");
    if (prs_pkt_in !== 1'b0) fail("prs_pkt_in high in reset");
  endtask

  task automatic run_cycle();
    int want;
    int want_egr;
    int free;
    bit held;
    bit odd;
    held = slot_hold;
    odd  = slot_phase;
    if (held) hold_seen++;
    free = slot_free();

    // input handshakes
    want = expected_ready(0);
    want_egr = expected_ready(1);
    if (want_egr >= 0 && s_axis_egr_tready !== want_egr[0])
      fail($sformatf(
           "s_axis_egr_tready %b, expected %0d (state %0d phase %b hold %b grant %0d)",
           s_axis_egr_tready,
           want_egr,
           egr_state,
           slot_phase,
           slot_hold,
           arb_grant
           ));
    if (want >= 0 && s_axis_tready !== want[0])
      fail($sformatf(
           "s_axis_tready %b, expected %0d (state %0d phase %b hold %b pace %b roles %0d)",
           s_axis_tready,
           want,
           in_state,
           slot_phase,
           slot_hold,
           pace_block,
           roles_block
           ));
    if (free == 0 && s_axis_tvalid && !slot_phase && !held && in_state == IN_IDLE) begin
      if (pace_block) pace_seen++;
      if (roles_block > 0) roles_seen++;
    end
    if (s_axis_tvalid && s_axis_tready) begin
      beat_taken_last = s_axis_tlast;
      take_beat();
      beat_taken = 1'b1;
    end else if (in_state == IN_WAIT2 && !held) begin
      slot_hdr_gap = 1'b1;
      in_state = IN_DISCARD;
      gap_seen++;
    end
    if (s_axis_egr_tvalid && s_axis_egr_tready) begin
      egr_taken_last = s_axis_egr_tlast;
      egr_take_beat();
      egr_taken = 1'b1;
    end else if (egr_state == IN_WAIT2 && !held) begin
      slot_hdr_gap = 1'b1;
      egr_state = IN_DISCARD;
      gap_seen++;
      egr_gap_seen++;
    end
    if (prs_pkt_in === 1'b1) pkt_in_count++;
    if (prs_pkt_egr === 1'b1) egr_pkt_count++;

    // arbiter reference
    if (!held && !odd) arb_use(free);
    if (!held && odd) arb_decide();

    // commit handshake
    if (prs_flip_ack === 1'b1) begin
      if (!flip_request || flip_ack_seen) fail("prs_flip_ack without a request");
      flip_ack_seen = 1'b1;
      since_ack = 0;
    end else if (since_ack < 100) since_ack++;
    if (since_ack > 2 && !flip_request && prs_epoch !== epoch_exp)
      fail($sformatf("prs_epoch %b, expected %b", prs_epoch, epoch_exp));
    if (flip_request && !flip_ack_seen && !held) begin
      flip_wait++;
      if (flip_wait > FLIP_TIMEOUT) begin
        fail("no prs_flip_ack");
        flip_request = 1'b0;
        flip_done = 1'b1;
      end
    end

    check_cfg();
    check_tbl();
    check_output();

    // end of a slot
    if (odd && !held) begin
      end_slot();
    end
    if (!held) ncyc++;
    if (sweep_dontcare > 0) sweep_dontcare--;
  endtask

  task automatic take_beat();
    int count;
    count = keep_count(s_axis_tkeep);
    case (in_state)
      IN_IDLE: begin
        if (slot_phase) fail("first beat accepted in an odd cycle");
        if (slot_has_hdr) fail("two headers accepted in one slot");
        slot_has_hdr = 1'b1;
        slot_hdr_egr = 1'b0;
        arb_last = 0;
        if (acc_record) begin
          acc_input.push_back(0);
          acc_ncyc.push_back(ncyc);
        end
        slot_hdr = bfm_cur;
        slot_hdr_ncyc = ncyc;
        slot_hdr_win = count;
        slot_hdr_gap = 1'b0;
        accepted++;
        in_state = s_axis_tlast ? IN_IDLE : IN_WAIT2;
      end
      IN_WAIT2: begin
        slot_hdr_win += count;
        in_state = s_axis_tlast ? IN_IDLE : IN_DISCARD;
        if (!s_axis_tlast) beat3_seen++;
      end
      default: begin
        if (s_axis_tlast) in_state = IN_IDLE;
      end
    endcase
    bfm_advance();
  endtask

  task automatic egr_take_beat();
    int count;
    count = keep_count(s_axis_egr_tkeep);
    case (egr_state)
      IN_IDLE: begin
        if (slot_phase) fail("egress first beat accepted in an odd cycle");
        if (slot_has_hdr) fail("two headers accepted in one slot");
        slot_has_hdr = 1'b1;
        slot_hdr_egr = 1'b1;
        arb_last = 1;
        if (acc_record) begin
          acc_input.push_back(1);
          acc_ncyc.push_back(ncyc);
        end
        slot_hdr = egr_cur;
        slot_hdr_ncyc = ncyc;
        slot_hdr_win = count;
        slot_hdr_gap = 1'b0;
        accepted++;
        egr_accepted++;
        egr_state = s_axis_egr_tlast ? IN_IDLE : IN_WAIT2;
      end
      IN_WAIT2: begin
        slot_hdr_win += count;
        egr_state = s_axis_egr_tlast ? IN_IDLE : IN_DISCARD;
        if (!s_axis_egr_tlast) beat3_seen++;
      end
      default: begin
        if (s_axis_egr_tlast) egr_state = IN_IDLE;
      end
    endcase
    egr_advance();
  endtask

  task automatic end_slot();
    int max_parse;
    int growth;
    int basis;
    logic [31:0] pace;
    if (flip_ack_seen && !flip_done) begin
      km_commit_flip();
      epoch_exp = !epoch_exp;
      flip_done = 1'b1;
      if (stg_roles_diff) begin
        if (slot_has_hdr) fail("header accepted in the flip slot of a commit that changes a role");
        roles_block = 5;
      end
    end
    pace_block = 1'b0;
    pace_dontcare = 1'b0;
    if (slot_has_hdr) begin
      model_header(slot_hdr, slot_hdr_gap ? AXIS_BYTES : slot_hdr_win, slot_hdr_gap, slot_hdr_ncyc);
      pace = slot_hdr_egr ? t_pace_egr[epoch_exp] : t_pace[epoch_exp];
      max_parse = int'(pace[15:8]);
      growth = int'(pace[7:0]);
      basis = slot_hdr_win < max_parse ? slot_hdr_win : max_parse;
      // the window of a gap header is open, but no window passes max_parse
      if (slot_hdr_gap) pace_dontcare = max_parse + growth > WIN_BYTES;
      else pace_block = basis + growth > WIN_BYTES;
    end
    slot_has_hdr = 1'b0;
    if (roles_block > 0) roles_block--;
  endtask

  task automatic check_output();
    while (exp_q.size() > 0 && ncyc > exp_q[0].due + 1) void'(exp_q.pop_front());
    if (exp_q.size() > 0 && (ncyc == exp_q[0].due || ncyc == exp_q[0].due + 1)) begin
      if (prs_vld_o !== 1'b1)
        fail($sformatf("header %0d: prs_vld_o low in its output slot", exp_q[0].id));
      else compare_output(exp_q[0], ncyc == exp_q[0].due && !slot_hold);
    end else if (prs_vld_o !== 1'b0) fail("prs_vld_o high outside an output slot");
  endtask

  task automatic check_cfg();
    if (cfg_check) begin
      if (prs_cfg_hit !== cfg_last.exp_hit)
        fail($sformatf(
             "cfg %s %04h: hit %b, expected %b",
             cfg_last.wr ? "write" : "read",
             {
               cfg_last.addr, 2'b00
             },
             prs_cfg_hit,
             cfg_last.exp_hit
             ));
      if (!cfg_last.wr && cfg_last.exp_hit) begin
        readback_seen++;
        if (prs_cfg_rdata !== cfg_last.exp_rdata)
          fail($sformatf(
               "cfg read %04h: %08h, expected %08h",
               {
                 cfg_last.addr, 2'b00
               },
               prs_cfg_rdata,
               cfg_last.exp_rdata
               ));
      end else if (prs_cfg_rdata !== 32'd0)
        fail($sformatf(
             "cfg %04h: rdata %08h without a read hit", {cfg_last.addr, 2'b00}, prs_cfg_rdata));
      cfg_seen++;
    end else begin
      if (prs_cfg_hit !== 1'b0) fail("prs_cfg_hit without an access");
      if (prs_cfg_rdata !== 32'd0) fail("prs_cfg_rdata not zero without an access");
    end
    cfg_check  = cfg_issued;
    cfg_last   = cfg_issue;
    cfg_issued = 1'b0;
  endtask

  task automatic check_tbl();
    if (prs_tbl_ack === 1'b1) begin
      if (!tbl_busy) fail("prs_tbl_ack without a command");
      else if (!tbl_cur.exp_ack) fail($sformatf("prs_tbl_ack for target %0d", tbl_cur.tgt));
      else begin
        if (prs_tbl_sbe !== 1'b0 || prs_tbl_dbe !== 1'b0)
          fail("parser entry access reports a memory error");
        if (tbl_cur.check_rdata) begin
          if (prs_tbl_rdata[7:0] !== tbl_cur.exp_rdata[7:0] || prs_tbl_rdata[63:32] !== tbl_cur.exp_rdata[63:32] ||
              prs_tbl_rdata[71:64] !== tbl_cur.exp_rdata[71:64] ||
              prs_tbl_rdata[127:96] !== tbl_cur.exp_rdata[127:96] ||
              prs_tbl_rdata[151:128] !== tbl_cur.exp_rdata[151:128])
            fail($sformatf(
                 "entry read step %0d index %0d view %0d: %038h, expected %038h",
                 tbl_cur.unit,
                 tbl_cur.index,
                 tbl_cur.view,
                 prs_tbl_rdata[151:0],
                 tbl_cur.exp_rdata
                 ));
        end
        tbl_seen++;
      end
      tbl_busy = 1'b0;
    end else begin
      if (prs_tbl_rdata !== '0 || prs_tbl_sbe !== 1'b0 || prs_tbl_dbe !== 1'b0)
        fail("table answer not zero without an acknowledge");
      if (tbl_busy) begin
        tbl_wait++;
        if (tbl_cur.exp_ack && tbl_wait > TBL_TIMEOUT) begin
          fail($sformatf("no prs_tbl_ack for step %0d index %0d", tbl_cur.unit, tbl_cur.index));
          tbl_busy = 1'b0;
        end else if (!tbl_cur.exp_ack && tbl_wait > NO_ACK_WAIT) tbl_busy = 1'b0;
      end
    end
  endtask

  // next stimulus header, beat by beat
  task automatic bfm_advance();
    bfm_beat++;
    if (bfm_cur.gap && bfm_beat == 1) bfm_gap_pending = 1'b1;
    if (bfm_beat * AXIS_BYTES >= bfm_cur.nbytes) bfm_cur = null;
  endtask

  task automatic egr_advance();
    egr_beat++;
    if (egr_cur.gap && egr_beat == 1) egr_gap_pending = 1'b1;
    if (egr_beat * AXIS_BYTES >= egr_cur.nbytes) egr_cur = null;
  endtask

  task automatic egr_drive_beat();
    int lo;
    int count;
    lo = egr_beat * AXIS_BYTES;
    count = egr_cur.nbytes - lo;
    if (count > AXIS_BYTES) count = AXIS_BYTES;
    s_axis_egr_tvalid = 1'b1;
    s_axis_egr_tdata  = '0;
    s_axis_egr_tkeep  = '0;
    for (int i = 0; i < count; i++) begin
      s_axis_egr_tdata[8*i+:8] = egr_cur.data[lo+i];
      s_axis_egr_tkeep[i] = 1'b1;
    end
    s_axis_egr_tlast = lo + count >= egr_cur.nbytes;
    s_axis_egr_tuser = '0;
    s_axis_egr_tuser[ETU_EPORT_LO+:PORT_W] = 8'(egr_cur.eport);
    s_axis_egr_tuser[ETU_FLEN_LO+:16] = 16'(egr_cur.flen);
    s_axis_egr_tuser[ETU_TS_LO+:64] = egr_cur.ts;
    s_axis_egr_tuser[ETU_IPORT_LO+:PORT_W] = 8'(egr_cur.port);
    s_axis_egr_tuser[ETU_QUEUE_LO+:QUEUE_W] = 8'(egr_cur.queue);
    s_axis_egr_tuser[ETU_QDEPTH_LO+:QDEPTH_W] = 16'(egr_cur.qdepth);
    s_axis_egr_tuser[ETU_QDELAY_LO+:QDELAY_W] = 32'(egr_cur.qdelay);
    s_axis_egr_tuser[ETU_EPOCH] = egr_cur.iepoch;
    // the unused bits carry noise, which the parser must ignore
    s_axis_egr_tuser[ETU_EPOCH+1+:7] = 7'(rnd());
    s_axis_egr_tuser[ETU_BRIDGE_LO+:BRIDGE_W] = 32'(egr_cur.bridge);
  endtask

  task automatic drive_beat();
    int lo;
    int count;
    lo = bfm_beat * AXIS_BYTES;
    count = bfm_cur.nbytes - lo;
    if (count > AXIS_BYTES) count = AXIS_BYTES;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = '0;
    s_axis_tkeep  = '0;
    for (int i = 0; i < count; i++) begin
      s_axis_tdata[8*i+:8] = bfm_cur.data[lo+i];
      s_axis_tkeep[i] = 1'b1;
    end
    s_axis_tlast = lo + count >= bfm_cur.nbytes;
    s_axis_tuser = {bfm_cur.ts[63:0], bfm_cur.flen[15:0], bfm_cur.port[7:0]};
  endtask

  task automatic drive_next();
    bit next_hold;

    // reset and sweep
    if (rst_cycles > 0) begin
      rst_cycles--;
      rst_n = 1'b0;
      csr_sweep_done = 1'b0;
      slot_phase = 1'b0;
      slot_hold = 1'b0;
      slot_hold_next = 1'b0;
      reset_state();
      was_reset = 1'b1;
      return;
    end
    if (!rst_n) begin
      km_reset();
      km_set_sweep_done(1);
    end
    rst_n = 1'b1;
    if (sweep_wait > 0) begin
      sweep_wait--;
      if (sweep_wait == 0) begin
        csr_sweep_done = 1'b1;
        sweep_dontcare = 4;
      end
    end

    // slot phase and hold
    if (was_reset) slot_phase = 1'b0;
    else if (!slot_hold) slot_phase = !slot_phase;
    was_reset = 1'b0;
    next_hold = 1'b0;
    if (hold_burst > 0) begin
      hold_burst--;
      next_hold = 1'b1;
    end else if (hold_percent > 0 && chance(hold_percent)) begin
      hold_burst = urange(0, 2);
      next_hold  = 1'b1;
    end
    // the parser registers its own copy of the hold, so the hold is driven one cycle ahead
    slot_hold = slot_hold_next;
    slot_hold_next = next_hold;

    // header inputs, a lazy source raises tvalid a cycle after each header
    if (!s_axis_tvalid || beat_taken) begin
      bit pause;
      pause = beat_taken && beat_taken_last && in_lazy;
      beat_taken = 1'b0;
      s_axis_tvalid = 1'b0;
      s_axis_tdata = '0;
      s_axis_tkeep = '0;
      s_axis_tlast = 1'b0;
      if (pause);
      else if (bfm_gap_pending) bfm_gap_pending = 1'b0;
      else if (bfm_cur != null) drive_beat();
      else if (stim_q.size() > 0) begin
        if (bfm_idle < stim_q[0].idle_before) bfm_idle++;
        else begin
          bfm_idle = 0;
          bfm_cur  = stim_q.pop_front();
          bfm_beat = 0;
          drive_beat();
        end
      end
    end
    if (!s_axis_egr_tvalid || egr_taken) begin
      bit pause;
      pause = egr_taken && egr_taken_last && egr_lazy;
      egr_taken = 1'b0;
      s_axis_egr_tvalid = 1'b0;
      s_axis_egr_tdata = '0;
      s_axis_egr_tkeep = '0;
      s_axis_egr_tlast = 1'b0;
      if (pause);
      else if (egr_gap_pending) egr_gap_pending = 1'b0;
      else if (egr_cur != null) egr_drive_beat();
      else if (egr_q.size() > 0) begin
        if (egr_idle < egr_q[0].idle_before) egr_idle++;
        else begin
          egr_idle = 0;
          egr_cur  = egr_q.pop_front();
          egr_beat = 0;
          egr_drive_beat();
        end
      end
    end

    // commit strobes
    csr_flip_req = flip_request && !flip_ack_seen;
    csr_cfg_copy = 1'b0;
    if (copy_request) begin
      copy_request = 1'b0;
      csr_cfg_copy = 1'b1;
      km_commit_done();
      copy_program();
    end

    // configuration bus
    csr_cfg_wr = 1'b0;
    csr_cfg_rd = 1'b0;
    csr_cfg_addr = '0;
    csr_cfg_wdata = '0;
    csr_cfg_pass = 1'b0;
    if (cfg_q.size() > 0) begin
      cfg_issue = cfg_q.pop_front();
      csr_cfg_pass = cfg_issue.pass;
      csr_cfg_wr = cfg_issue.wr;
      csr_cfg_rd = !cfg_issue.wr;
      csr_cfg_addr = cfg_issue.addr;
      csr_cfg_wdata = cfg_issue.wr ? cfg_issue.wdata : 32'd0;
      cfg_issued = 1'b1;
    end

    // table access bus
    csr_tbl_req = 1'b0;
    if (!tbl_busy && tbl_q.size() > 0 && csr_sweep_done) begin
      tbl_cur = tbl_q.pop_front();
      tbl_busy = 1'b1;
      tbl_wait = 0;
      csr_tbl_req = 1'b1;
      csr_tbl_tgt = tbl_cur.tgt;
      csr_tbl_op = tbl_cur.op;
      csr_tbl_view = tbl_cur.view;
      csr_tbl_stage = '0;
      csr_tbl_unit = tbl_cur.unit;
      csr_tbl_index = tbl_cur.index;
      csr_tbl_wdata = tbl_cur.wdata;
    end
  endtask

  task automatic reset_state();
    s_axis_tvalid = 1'b0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_egr_tvalid = 1'b0;
    s_axis_egr_tkeep = '0;
    s_axis_egr_tlast = 1'b0;
    egr_cur = null;
    egr_gap_pending = 1'b0;
    egr_idle = 0;
    egr_taken = 1'b0;
    egr_q.delete();
    egr_state = IN_IDLE;
    egr_accepted = 0;
    egr_pkt_count = 0;
    arb_grant = 0;
    arb_last = 0;
    arb_turn = 0;
    arb_run = 0;
    arb_known = 1'b1;
    arb_sync = 0;
    csr_cfg_pass = 1'b0;
    csr_cfg_wr = 1'b0;
    csr_cfg_rd = 1'b0;
    csr_cfg_copy = 1'b0;
    csr_tbl_req = 1'b0;
    csr_flip_req = 1'b0;
    bfm_cur = null;
    bfm_gap_pending = 1'b0;
    bfm_idle = 0;
    stim_q.delete();
    exp_q.delete();
    tbl_q.delete();
    cfg_check = 1'b0;
    cfg_issued = 1'b0;
    beat_taken = 1'b0;
    tbl_busy = 1'b0;
    in_state = IN_IDLE;
    slot_has_hdr = 1'b0;
    pace_block = 1'b0;
    pace_dontcare = 1'b0;
    roles_block = 0;
    hold_burst = 0;
    if (flip_request) flip_done = 1'b1;
    flip_request = 1'b0;
    flip_ack_seen = 1'b0;
    copy_request = 1'b0;
    since_ack = 100;
    ncyc = 0;
    accepted = 0;
    pkt_in_count = 0;
    clear_program();
  endtask

  // control plane, applied to the design and the model alike
  // Only the ingress copy goes to the model, which knows one pass. The egress
  // copies of PRS_START and PRS_PACE stay in the testbench.
  task automatic cfg_write(int offset, logic [31:0] data, bit pass = 1'b0);
    cfg_t op;
    bit   shadow;
    shadow = !epoch_exp;
    op.wr = 1'b1;
    op.pass = pass;
    op.addr = 14'((int'(RGN_PRS) + offset) >> 2);
    op.wdata = data;
    op.exp_hit = 1'b1;
    op.exp_rdata = '0;
    cfg_q.push_back(op);
    if (pass && offset == int'(PRS_START)) t_start_egr[shadow] = data;
    else if (pass && offset == int'(PRS_PACE)) t_pace_egr[shadow] = data;
    else if (offset == int'(PRS_START)) t_start[shadow] = data;
    else if (offset == int'(PRS_PACE)) t_pace[shadow] = data;
    else if (offset == int'(PRS_IPV4)) t_ipv4[shadow] = data;
    else if (offset >= int'(PRS_HLEN) && offset < int'(PRS_HLEN) + 32)
      t_hlen[shadow][(offset-int'(PRS_HLEN))/4] = data;
    else if (offset >= int'(PRS_FMAP) && offset < int'(PRS_FMAP) + 4 * N_CONT)
      t_fmap[shadow][(offset-int'(PRS_FMAP))/4] = data;
    if (!pass || (offset != int'(PRS_START) && offset != int'(PRS_PACE)))
      void'(km_axil_write(int'(RGN_PRS) + offset, data));
  endtask

  task automatic cfg_read(int address, bit pass = 1'b0);
    cfg_t op;
    int   offset;
    bit   active;
    op.wr = 1'b0;
    op.pass = pass;
    op.addr = 14'(address >> 2);
    op.wdata = '0;
    op.exp_hit = 1'b0;
    op.exp_rdata = '0;
    if (address >= int'(RGN_PRS) && address < int'(RGN_PRS) + int'(RGN_SIZE)) begin
      offset = address - int'(RGN_PRS);
      active = offset >= int'(VIEW_ACTIVE);
      if (active) offset -= int'(VIEW_ACTIVE);
      op.exp_hit = prs_reg_value(offset, active ? epoch_exp : !epoch_exp, pass, op.exp_rdata);
    end
    cfg_q.push_back(op);
  endtask

  task automatic entry_write(int step, int index, logic [7:0] vstate, logic [31:0] vla,
                             logic [7:0] mstate, logic [31:0] mla, logic [23:0] result,
                             bit raw = 1'b0);
    tbl_t op;
    bit shadow;
    logic [31:0] command;
    shadow = !epoch_exp;
    op.tgt = TGT_PARSER;
    op.op = raw ? OP_WRITE_RAW : OP_WRITE;
    op.view = 1'b0;
    op.unit = 3'(step);
    op.index = 12'(index);
    op.wdata = '0;
    op.wdata[7:0] = vstate;
    op.wdata[63:32] = vla;
    op.wdata[71:64] = mstate;
    op.wdata[127:96] = mla;
    op.wdata[151:128] = result;
    op.exp_ack = 1'b1;
    op.check_rdata = 1'b0;
    op.exp_rdata = '0;
    tbl_q.push_back(op);
    t_evs[shadow][step][index]  = vstate;
    t_evla[shadow][step][index] = vla;
    t_ems[shadow][step][index]  = mstate;
    t_emla[shadow][step][index] = mla;
    t_eres[shadow][step][index] = result;

    void'(km_axil_write(int'(RGN_GLOBAL) + int'(REG_STAGING) + 0, {24'd0, vstate}));
    void'(km_axil_write(int'(RGN_GLOBAL) + int'(REG_STAGING) + 4, vla));
    void'(km_axil_write(int'(RGN_GLOBAL) + int'(REG_STAGING) + 8, {24'd0, mstate}));
    void'(km_axil_write(int'(RGN_GLOBAL) + int'(REG_STAGING) + 12, mla));
    void'(km_axil_write(int'(RGN_GLOBAL) + int'(REG_STAGING) + 16, {8'd0, result}));
    command = '0;
    command[CMD_TGT_LO+:CMD_TGT_W] = TGT_PARSER;
    command[CMD_OP_LO+:CMD_OP_W] = raw ? OP_WRITE_RAW : OP_WRITE;
    command[CMD_UNIT_LO+:3] = 3'(step);
    command[CMD_INDEX_LO+:CMD_INDEX_W] = 12'(index);
    void'(km_axil_write(int'(RGN_GLOBAL) + int'(REG_CMD), command));
  endtask

  task automatic entry_read(int step, int index, bit view, bit raw = 1'b0);
    tbl_t op;
    bit   bank;
    bank = view ? epoch_exp : !epoch_exp;
    op.tgt = TGT_PARSER;
    op.op = raw ? OP_READ_RAW : OP_READ;
    op.view = view;
    op.unit = 3'(step);
    op.index = 12'(index);
    op.wdata = '0;
    op.exp_ack = 1'b1;
    op.check_rdata = 1'b1;
    op.exp_rdata = '0;
    op.exp_rdata[7:0] = t_evs[bank][step][index];
    op.exp_rdata[63:32] = t_evla[bank][step][index];
    op.exp_rdata[71:64] = t_ems[bank][step][index];
    op.exp_rdata[127:96] = t_emla[bank][step][index];
    op.exp_rdata[151:128] = t_eres[bank][step][index];
    tbl_q.push_back(op);
  endtask

  task automatic foreign_command(logic [2:0] target);
    tbl_t op;
    op.tgt = target;
    op.op = OP_READ;
    op.view = 1'b0;
    op.unit = 3'd1;
    op.index = 12'd5;
    op.wdata = '0;
    op.exp_ack = 1'b0;
    op.check_rdata = 1'b0;
    op.exp_rdata = '0;
    tbl_q.push_back(op);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_control();
    while (cfg_q.size() > 0 || cfg_issued || cfg_check || tbl_q.size() > 0 || tbl_busy)
      @(negedge clk);
    wait_cycles(2);
  endtask

  task automatic wait_traffic();
    while (stim_q.size() > 0 || bfm_cur != null || bfm_gap_pending || in_state != IN_IDLE ||
           egr_q.size() > 0 || egr_cur != null || egr_gap_pending || egr_state != IN_IDLE ||
           exp_q.size() > 0)
      @(negedge clk);
    wait_cycles(4);
  endtask

  task automatic commit(bit live, bit roles);
    wait_control();
    if (!live) wait_traffic();
    stg_roles_diff = roles;
    flip_ack_seen = 1'b0;
    flip_done = 1'b0;
    flip_wait = 0;
    void'(km_axil_write(int'(RGN_GLOBAL) + int'(REG_COMMIT), 1));
    flip_request = 1'b1;
    while (!flip_done) @(negedge clk);
    flip_request  = 1'b0;
    flip_ack_seen = 1'b0;
    wait_cycles(DRAIN_CYCLES);
    copy_request = 1'b1;
    while (copy_request) @(negedge clk);
    wait_cycles(2);
    stg_roles_diff = 1'b0;
  endtask

  // register and entry read back, both views
  task automatic readback(bit entries);
    for (int view = 0; view < 2; view++) begin
      int base;
      base = int'(RGN_PRS) + (view != 0 ? int'(VIEW_ACTIVE) : 0);
      cfg_read(base + int'(PRS_START));
      cfg_read(base + int'(PRS_PACE));
      cfg_read(base + int'(PRS_START), 1'b1);
      cfg_read(base + int'(PRS_PACE), 1'b1);
      cfg_read(base + int'(PRS_IPV4), 1'b1);
      cfg_read(base + int'(PRS_IPV4));
      for (int w = 0; w < 8; w++) cfg_read(base + int'(PRS_HLEN) + 4 * w);
      for (int c = 0; c < N_CONT; c++) begin
        if (c % 7 == 0 || c == N_CONT - 1) cfg_read(base + int'(PRS_FMAP) + 4 * c);
      end
      cfg_read(base + 12'h00C);
      cfg_read(base + 12'h060);
      cfg_read(base + 12'h280);
      if (entries)
        for (int s = 0; s < N_PSTEP; s++) begin
          for (int e = 0; e < N_PENT; e += 5) entry_read(s, e, view[0], e == 10);
        end
    end
    cfg_read(int'(RGN_DEP) + int'(DEP_CTRL));
    cfg_read(int'(RGN_STAGE0) + int'(SEQ_CTRL));
    wait_control();
  endtask

  task automatic check_maps();
    logic [N_CONT*FM_FIELD_W-1:0] fmap;
    logic [N_HDR*HLEN_W-1:0] hlen;
    for (int b = 0; b < 2; b++) begin
      fmap = b == 0 ? u_prs.prs_fmap_b0 : u_prs.prs_fmap_b1;
      hlen = b == 0 ? u_prs.prs_hlen_b0 : u_prs.prs_hlen_b1;
      for (int c = 0; c < N_CONT; c++) begin
        if (fmap[FM_FIELD_W*c+:FM_FIELD_W] !== t_fmap[b][c][FM_FIELD_W-1:0])
          fail($sformatf(
               "prs_fmap_b%0d container %0d %04h, expected %04h",
               b,
               c,
               fmap[FM_FIELD_W*c+:FM_FIELD_W],
               t_fmap[b][c][FM_FIELD_W-1:0]
               ));
      end
      for (int h = 0; h < N_HDR; h++) begin
        if (hlen[HLEN_W*h+:HLEN_W] !== t_hlen[b][h/4][8*(h%4)+:HLEN_W])
          fail($sformatf(
               "prs_hlen_b%0d header %0d %0d, expected %0d",
               b,
               h,
               hlen[HLEN_W*h+:HLEN_W],
               t_hlen[b][h/4][8*(h%4)+:HLEN_W]
               ));
      end
    end
  endtask

  // field map entries
  function automatic logic [31:0] fmap_hdr(int hdr, int offset);
    return {17'd0, 7'(offset), 1'b0, 5'(hdr), 1'b0, 1'b1};
  endfunction

  function automatic logic [31:0] fmap_meta(int offset);
    return {17'd0, 7'(offset), 1'b0, 5'd0, 1'b1, 1'b1};
  endfunction

  function automatic logic [23:0] result(int next_state, int hdr, bit hdr_en, bit accept,
                                         int la_next);
    return {8'(la_next), 1'b1, accept, hdr_en, 5'(hdr), 8'(next_state)};
  endfunction

  function automatic int cont_bytes(int c);
    return c < CONT_H_BASE ? 1 : (c < CONT_W_BASE ? 2 : 4);
  endfunction

  function automatic int cont_index(int cls, int k);
    return cls == 0 ? k : (cls == 1 ? CONT_H_BASE + k : CONT_W_BASE + k);
  endfunction

  // eth 0, vlan 1 and 2, ipv4 3 to 6, tcp 7, udp 8
  task automatic load_zonal(int pace);
    int n;
    logic [31:0] fmap[N_CONT];
    cfg_write(int'(PRS_START), {12'd0, 4'd0, 8'd12, 8'd0});
    cfg_write(int'(PRS_PACE), 32'(pace));
    cfg_write(int'(PRS_IPV4), 32'h0000_0078);
    cfg_write(int'(PRS_HLEN) + 0, {8'd20, 8'd4, 8'd4, 8'd14});
    cfg_write(int'(PRS_HLEN) + 4, {8'd20, 8'd20, 8'd28, 8'd24});
    cfg_write(int'(PRS_HLEN) + 8, {8'd0, 8'd0, 8'd0, 8'd8});
    for (int w = 3; w < 8; w++) cfg_write(int'(PRS_HLEN) + 4 * w, 32'd0);

    for (int c = 0; c < N_CONT; c++) fmap[c] = '0;
    fmap[cont_index(2, 0)]  = fmap_hdr(0, 0);
    fmap[cont_index(1, 0)]  = fmap_hdr(0, 4);
    fmap[cont_index(2, 1)]  = fmap_hdr(0, 6);
    fmap[cont_index(1, 1)]  = fmap_hdr(0, 10);
    fmap[cont_index(1, 2)]  = fmap_hdr(0, 12);
    fmap[cont_index(1, 3)]  = fmap_hdr(1, 0);
    fmap[cont_index(1, 4)]  = fmap_hdr(1, 2);
    fmap[cont_index(1, 5)]  = fmap_hdr(2, 0);
    fmap[cont_index(0, 0)]  = fmap_hdr(3, 8);
    fmap[cont_index(0, 1)]  = fmap_hdr(3, 9);
    fmap[cont_index(1, 6)]  = fmap_hdr(3, 10);
    fmap[cont_index(2, 2)]  = fmap_hdr(3, 12);
    fmap[cont_index(2, 3)]  = fmap_hdr(3, 16);
    fmap[cont_index(2, 4)]  = fmap_hdr(4, 16);
    fmap[cont_index(2, 5)]  = fmap_hdr(5, 20);
    fmap[cont_index(2, 6)]  = fmap_hdr(6, 12);
    fmap[cont_index(1, 7)]  = fmap_hdr(7, 0);
    fmap[cont_index(1, 8)]  = fmap_hdr(7, 2);
    fmap[cont_index(2, 7)]  = fmap_hdr(7, 4);
    fmap[cont_index(1, 9)]  = fmap_hdr(8, 0);
    fmap[cont_index(1, 10)] = fmap_hdr(8, 2);
    fmap[cont_index(2, 8)]  = fmap_hdr(7, 18);
    fmap[cont_index(2, 9)]  = fmap_hdr(0, 126);
    fmap[cont_index(0, 2)]  = fmap_meta(MDB_PORT);
    fmap[cont_index(1, 11)] = fmap_meta(MDB_FLEN);
    fmap[cont_index(2, 10)] = fmap_meta(MDB_TS);
    fmap[cont_index(2, 11)] = fmap_meta(MDB_TS + 4);
    fmap[cont_index(0, 3)]  = fmap_meta(11);
    fmap[cont_index(1, 12)] = fmap_meta(14);
    fmap[cont_index(2, 12)] = fmap_meta(2);
    for (int c = 0; c < N_CONT; c++) cfg_write(int'(PRS_FMAP) + 4 * c, fmap[c]);

    // the same entries at every step, unused ones invalid
    for (int s = 0; s < N_PSTEP; s++) begin
      n = 0;
      entry_write(s, n++, 8'd0, 32'h8100_0000, 8'hFF, 32'hFFFF_0000, result(1, 0, 1, 0, 2));
      entry_write(s, n++, 8'd0, 32'h0800_0000, 8'hFF, 32'hFFFF_0000, result(3, 0, 1, 0, 0));
      entry_write(s, n++, 8'd0, 32'h0000_0000, 8'hFF, 32'h0000_0000, result(0, 0, 1, 1, 0));
      entry_write(s, n++, 8'd1, 32'h8100_0000, 8'hFF, 32'hFFFF_0000, result(2, 1, 1, 0, 2));
      entry_write(s, n++, 8'd1, 32'h0800_0000, 8'hFF, 32'hFFFF_0000, result(3, 1, 1, 0, 0));
      entry_write(s, n++, 8'd1, 32'h0000_0000, 8'hFF, 32'h0000_0000, result(0, 1, 1, 1, 0));
      entry_write(s, n++, 8'd2, 32'h0800_0000, 8'hFF, 32'hFFFF_0000, result(3, 2, 1, 0, 0));
      entry_write(s, n++, 8'd2, 32'h0000_0000, 8'hFF, 32'h0000_0000, result(0, 2, 1, 1, 0));
      entry_write(s, n++, 8'd3, 32'h4500_0000, 8'hFF, 32'hFF00_0000, result(4, 3, 1, 0, -11));
      entry_write(s, n++, 8'd3, 32'h4600_0000, 8'hFF, 32'hFF00_0000, result(0, 4, 1, 1, 0));
      entry_write(s, n++, 8'd3, 32'h4700_0000, 8'hFF, 32'hFF00_0000, result(0, 5, 1, 1, 0));
      entry_write(s, n++, 8'd3, 32'h4000_0000, 8'hFF, 32'hF000_0000, result(0, 6, 1, 1, 0));
      entry_write(s, n++, 8'd4, 32'h0600_0000, 8'hFF, 32'hFF00_0000, result(0, 7, 1, 1, 0));
      entry_write(s, n++, 8'd4, 32'h1100_0000, 8'hFF, 32'hFF00_0000, result(0, 8, 1, 1, 0));
      entry_write(s, n++, 8'd4, 32'h0000_0000, 8'hFF, 32'h0000_0000, result(0, 0, 0, 1, 0));
      while (n < N_PENT) entry_write(s, n++, 8'd0, 32'd0, 8'd0, 32'd0, 24'd0);
    end
  endtask

  // random parse graph over a few states and a small byte alphabet
  function automatic byte unsigned alphabet_byte();
    case (urange(
        0, 7
    ))
      0: return 8'h00;
      1: return 8'h45;
      2: return 8'h81;
      3: return 8'hAA;
      4: return 8'h0F;
      default: return 8'(rnd());
    endcase
  endfunction

  task automatic load_random(bit light);
    logic [31:0] word;
    logic [31:0] vla;
    logic [31:0] mla;
    logic [7:0] vs;
    logic [7:0] ms;
    int count;
    int hdr_max;
    int width;
    logic [31:0] ipv4;
    hdr_max = urange(3, 12);
    ipv4 = rnd() & 32'h0000_0FFF;
    cfg_write(int'(PRS_START), {12'd0, 4'(urange(0, 15)), 8'(urange(0, 6)), 8'(urange(0, 3))});
    cfg_write(int'(PRS_PACE), {16'd0, 8'(chance(30) ? urange(0, 128) : 128), 8'(urange(0, 40))});
    cfg_write(int'(PRS_IPV4), ipv4);

    // ipv4 headers get even lengths because the sum over an odd length is undefined
    for (int w = 0; w < 8; w++) begin
      word = '0;
      for (int k = 0; k < 4; k++) begin
        word[8*k+:7] = 7'(chance(10) ? urange(40, 127) : urange(1, 32));
        if (ipv4[4*w+k]) word[8*k] = 1'b0;
        if (word[8*k+:7] == 7'd0) word[8*k+:7] = 7'd2;
      end
      cfg_write(int'(PRS_HLEN) + 4 * w, word);
    end
    for (int c = 0; c < N_CONT; c++) begin
      width = cont_bytes(c);
      if (light && c % 3 != 0) continue;
      if (chance(15)) word = '0;
      else if (chance(15)) word = fmap_meta(urange(0, MDB_BYTES - width));
      else word = fmap_hdr(urange(0, hdr_max), chance(10) ? urange(0, 127) : urange(0, 24));
      cfg_write(int'(PRS_FMAP) + 4 * c, word);
    end
    for (int s = 0; s < N_PSTEP; s++) begin
      count = light ? urange(1, 4) : urange(4, 14);
      for (int e = 0; e < (light ? count : N_PENT); e++) begin
        if (e >= count) begin
          entry_write(s, e, 8'd0, 32'd0, 8'd0, 32'd0, 24'd0);
          continue;
        end
        vs = 8'(urange(0, 3));
        ms = chance(10) ? 8'h00 : (chance(10) ? 8'h03 : 8'hFF);
        case (urange(
            0, 5
        ))
          0: mla = 32'h0000_0000;
          1: mla = 32'hFF00_0000;
          2: mla = 32'hF000_0000;
          3: mla = 32'hFFFF_0000;
          4: mla = 32'h00FF_00FF;
          default: mla = 32'h0000_FF00;
        endcase
        vla = {alphabet_byte(), alphabet_byte(), alphabet_byte(), alphabet_byte()} & mla;
        word = {
          8'(urange(-16, 16)),
          chance(92) ? 1'b1 : 1'b0,
          chance(25) ? 1'b1 : 1'b0,
          chance(75) ? 1'b1 : 1'b0,
          5'(urange(0, hdr_max)),
          8'(urange(0, 3))
        };
        entry_write(s, e, vs & ms, vla, ms, mla, word[23:0], chance(10));
      end
    end
  endtask

  // every step takes a one-byte header and no entry accepts, so parsing runs out of steps
  task automatic load_deep();
    cfg_write(int'(PRS_START), 32'd0);
    cfg_write(int'(PRS_PACE), {16'd0, 8'd128, 8'd0});
    cfg_write(int'(PRS_IPV4), 32'd0);
    cfg_write(int'(PRS_HLEN), 32'h0000_0101);
    for (int s = 0; s < N_PSTEP; s++)
      for (int e = 0; e < N_PENT; e++)
        entry_write(s, e, 8'd0, 32'd0, 8'd0, 32'd0,
                    (e == 0) ? {8'd0, 1'b1, 1'b0, 1'b1, 5'd1, 8'd0} : 24'd0);
  endtask

  // traffic
  function automatic Stim new_stim(int idle);
    Stim s;
    s = new();
    s.id = next_id++;
    s.port = urange(0, 255);
    s.ts = {rnd(), rnd()};
    s.gap = 1'b0;
    s.idle_before = idle;
    return s;
  endfunction

  function automatic int random_idle();
    return chance(50) ? 0 : urange(1, 6);
  endfunction

  task automatic send_random(int count);
    Stim s;
    int  win;
    for (int n = 0; n < count; n++) begin
      s = new_stim(random_idle());
      case (urange(
          0, 9
      ))
        0, 1: win = urange(1, 40);
        2: win = AXIS_BYTES;
        3: win = WIN_BYTES;
        default: win = urange(41, WIN_BYTES);
      endcase
      s.nbytes = win;
      if (win == WIN_BYTES && chance(30)) s.nbytes = urange(WIN_BYTES + 1, MAX_BYTES);
      s.flen = s.nbytes + (chance(40) ? urange(0, 300) : 0);
      if (s.nbytes > AXIS_BYTES && chance(5)) s.gap = 1'b1;
      for (int i = 0; i < MAX_BYTES; i++) s.data[i] = alphabet_byte();
      stim_q.push_back(s);
      while (stim_q.size() > 16) @(negedge clk);
    end
  endtask

  task automatic send_pcap(string frames_path, string side_path, int extra_beats_percent);
    int hin;
    int hside;
    int len;
    longint ts;
    longint port;
    longint side_ts;
    longint unused0;
    longint unused1;
    byte unsigned frame[KP_MAX_FRAME];
    Stim s;
    hin   = kp_open_read(frames_path);
    hside = kp_side_open(side_path);
    if (hin < 0 || hside < 0) begin
      fail($sformatf("cannot open %s or %s", frames_path, side_path));
      return;
    end
    while (kp_read(
        hin, frame, KP_MAX_FRAME, len, ts
    ) == 1) begin
      if (kp_side_read(hside, port, side_ts, unused0, unused1) != 2 || side_ts != ts)
        fail("sidecar does not match the frames");
      s = new_stim(random_idle());
      s.port = int'(port);
      s.ts = ts;
      s.flen = len;
      s.nbytes = len < WIN_BYTES ? len : WIN_BYTES;
      if (len > WIN_BYTES && chance(extra_beats_percent))
        s.nbytes = len < MAX_BYTES ? len : MAX_BYTES;
      for (int i = 0; i < MAX_BYTES; i++) s.data[i] = i < len ? frame[i] : 8'h00;
      stim_q.push_back(s);
      while (stim_q.size() > 16) @(negedge clk);
    end
    kp_close(hin);
    kp_close(hside);
  endtask

  task automatic send_gaps(int count);
    Stim s;
    for (int n = 0; n < count; n++) begin
      s = new_stim(urange(0, 3));
      s.nbytes = urange(AXIS_BYTES + 1, MAX_BYTES);
      s.flen = s.nbytes;
      s.gap = 1'b1;
      for (int i = 0; i < MAX_BYTES; i++) s.data[i] = alphabet_byte();
      stim_q.push_back(s);
    end
  endtask

  // egress pass program: its own first table and containers from every metadata byte
  task automatic load_egress();
    cfg_write(int'(PRS_START), {12'd0, 4'd5, 8'd12, 8'd0}, 1'b1);
    // a parse limit past the window with no growth must never pace
    cfg_write(int'(PRS_PACE), 32'h0000_C800, 1'b1);
    cfg_write(int'(PRS_FMAP) + 4 * cont_index(2, 24), fmap_meta(MDB_EPORT));
    cfg_write(int'(PRS_FMAP) + 4 * cont_index(2, 25), fmap_meta(MDB_QDELAY));
    cfg_write(int'(PRS_FMAP) + 4 * cont_index(2, 26), fmap_meta(MDB_BRIDGE));
    cfg_write(int'(PRS_FMAP) + 4 * cont_index(2, 27), fmap_meta(MDB_IEPOCH));
    cfg_write(int'(PRS_FMAP) + 4 * cont_index(1, 30), fmap_meta(MDB_BYTES - 2));
    cfg_write(int'(PRS_FMAP) + 4 * cont_index(0, 30), fmap_meta(MDB_PASS));
    cfg_write(int'(PRS_FMAP) + 4 * cont_index(0, 31), fmap_meta(MDB_TS + 7));
  endtask

  function automatic Stim arb_stim(bit egress, bit gap);
    Stim s;
    s = new_stim(0);
    s.egr = egress;
    s.gap = gap;
    s.nbytes = gap ? urange(AXIS_BYTES + 1, WIN_BYTES) : urange(14, AXIS_BYTES);
    s.flen = s.nbytes + (chance(50) ? urange(0, 300) : 0);
    s.eport = urange(0, 255);
    s.queue = urange(0, 255);
    s.qdepth = urange(0, 65535);
    s.qdelay = int'(rnd());
    s.iepoch = chance(50);
    s.bridge = int'(rnd());
    for (int i = 0; i < MAX_BYTES; i++) s.data[i] = alphabet_byte();
    return s;
  endfunction

  function automatic Stim arb_stim_random(bit egress);
    Stim s;
    s = arb_stim(egress, 1'b0);
    s.idle_before = random_idle();
    case (urange(
        0, 9
    ))
      0, 1, 2: s.nbytes = urange(14, AXIS_BYTES);
      3: s.nbytes = WIN_BYTES;
      4: s.nbytes = urange(WIN_BYTES + 1, MAX_BYTES);
      default: s.nbytes = urange(AXIS_BYTES + 1, WIN_BYTES);
    endcase
    s.flen = s.nbytes + (chance(40) ? urange(0, 300) : 0);
    if (s.nbytes > AXIS_BYTES && chance(8)) s.gap = 1'b1;
    return s;
  endfunction

  // A burst with both queues full from the start. The acceptance log gives
  // the throughput while both inputs hold headers and, with eager sources,
  // the runs of consecutive grants, which must equal the weights.
  task automatic arb_burst(string name, int ingress_count, int egress_count, int weight_ingress,
                           int weight_egress, bit lazy_ingress, bit lazy_egress, int gap_ingress,
                           int gap_egress, bit check_runs);
    int last_index[2];
    int end_index;
    int run_start;
    int runs;
    int length;
    int errors_before;
    string verdict;
    errors_before = errors;
    csr_arb_weights = {4'(weight_egress), 4'(weight_ingress)};
    in_lazy = lazy_ingress;
    egr_lazy = lazy_egress;
    wait_cycles(40);
    acc_input.delete();
    acc_ncyc.delete();
    acc_record = 1'b1;
    for (int n = 0; n < ingress_count; n++)
      stim_q.push_back(arb_stim(1'b0, gap_ingress > 0 && n % gap_ingress == gap_ingress - 1));
    for (int n = 0; n < egress_count; n++)
      egr_q.push_back(arb_stim(1'b1, gap_egress > 0 && n % gap_egress == gap_egress - 1));
    wait_traffic();
    acc_record = 1'b0;
    in_lazy = 1'b0;
    egr_lazy = 1'b0;

    if (acc_input.size() != ingress_count + egress_count)
      fail(
          $sformatf(
          "%s: %0d headers accepted, %0d sent", name, acc_input.size(), ingress_count + egress_count
          ));
    last_index[0] = -1;
    last_index[1] = -1;
    foreach (acc_input[i]) last_index[acc_input[i]] = i;
    end_index = acc_input.size() - 1;
    if (ingress_count > 0 && egress_count > 0)
      end_index = last_index[0] < last_index[1] ? last_index[0] : last_index[1];

    // one header every two cycles while a header waits
    for (int i = 1; i <= end_index; i++)
      if (acc_ncyc[i] - acc_ncyc[i-1] != 2)
        fail($sformatf(
             "%s: headers %0d and %0d accepted %0d cycles apart",
             name,
             i - 1,
             i,
             acc_ncyc[i] - acc_ncyc[i-1]
             ));

    // every run of grants but the first and the last
    runs = 0;
    run_start = 0;
    if (check_runs)
      for (int i = 1; i <= end_index + 1; i++) begin
        if (i <= end_index && acc_input[i] == acc_input[run_start]) continue;
        length = i - run_start;
        if (run_start > 0 && i <= end_index) begin
          runs++;
          if (length != arb_weight(acc_input[run_start]))
            fail($sformatf(
                 "%s: run of %0d %s headers, weight %0d",
                 name,
                 length,
                 acc_input[run_start] != 0 ? "egress" : "ingress",
                 arb_weight(
                     acc_input[run_start]
                 )
                 ));
        end
        run_start = i;
      end
    if (check_runs && runs < 4) fail($sformatf("%s: only %0d full runs", name, runs));
    verdict = errors == errors_before ? "ok" : "FAIL";
    $display("arbiter %s: %0d headers, %0d full runs checked, %s", name, acc_input.size(), runs,
             verdict);
    arb_tests++;
  endtask

  // random headers on both inputs with holds, weight changes, lazy sources and a live commit
  task automatic arb_random(int count);
    hold_percent = 10;
    fork
      for (int n = 0; n < count; n++) begin
        stim_q.push_back(arb_stim_random(1'b0));
        while (stim_q.size() > 8) @(negedge clk);
      end
      for (int n = 0; n < count; n++) begin
        egr_q.push_back(arb_stim_random(1'b1));
        while (egr_q.size() > 8) @(negedge clk);
      end
      for (int n = 0; n < 12; n++) begin
        wait_cycles(urange(20, 200));
        csr_arb_weights = 8'(rnd());
        in_lazy = chance(30);
        egr_lazy = chance(30);
      end
      begin
        wait_cycles(600);
        commit(1'b1, 1'b0);
      end
    join
    wait_traffic();
    hold_percent = 0;
    in_lazy = 1'b0;
    egr_lazy = 1'b0;
    arb_tests++;
  endtask

  task automatic finish_test();
    if (pkt_in_count != accepted)
      fail($sformatf("prs_pkt_in pulsed %0d times for %0d headers", pkt_in_count, accepted));
    if (egr_pkt_count != egr_accepted)
      fail($sformatf(
           "prs_pkt_egr pulsed %0d times for %0d egress headers", egr_pkt_count, egr_accepted));
    for (int c = 0; c < 5; c++)
      if (cov_grant[c] == 0) fail($sformatf("grant case %0d not seen", c));
    if (cov_weight_one == 0) fail("no turn switched at weight 1");
    if (cov_weight_fifteen == 0) fail("no turn switched at weight 15");
    if (egr_checked == 0) fail("no egress header checked");
    if (egr_gap_seen == 0) fail("no egress input gap");
    if (arb_tests != 14) fail($sformatf("%0d of 14 arbiter tests ran", arb_tests));

    // coverage that the run must reach
    for (int r = 0; r <= 4; r++)
      if (reason_seen[r] == 0) fail($sformatf("no header with reason %02h", r));
    for (int d = 1; d <= 3; d++)
      if (depth_seen[d] == 0) fail($sformatf("no parse with %0d headers", d));
    if (alt_seen == 0) fail("no alternative header number chosen");
    if (negla_seen == 0) fail("no header found through a negative lookahead");
    if (ipvld_seen == 0) fail("no IPv4 sum recorded");
    if (epoch_seen[0] == 0 || epoch_seen[1] == 0) fail("both epochs not seen");
    if (pace_seen == 0) fail("no paced slot");
    if (roles_seen == 0) fail("no slot withheld by a role change");
    if (hold_seen == 0) fail("no held cycle");
    if (gap_seen == 0) fail("no input gap");
    if (beat3_seen == 0) fail("no header with a third beat");
    if (readback_seen == 0 || tbl_seen == 0) fail("no control plane access");
    if (checked == 0) fail("no header checked");

    $display("headers checked %0d, reasons ok %0d runt %0d depth %0d nomatch %0d gap %0d", checked,
             reason_seen[0], reason_seen[1], reason_seen[2], reason_seen[3], reason_seen[4]);
    $display(
        "parse depth 1 %0d, 2 %0d, 3 %0d, 4+ %0d, alternative %0d, negative lookahead %0d, ipv4 %0d",
        depth_seen[1], depth_seen[2], depth_seen[3],
        depth_seen[4] + depth_seen[5] + depth_seen[6] + depth_seen[7] + depth_seen[8], alt_seen,
        negla_seen, ipvld_seen);
    if (drop_open_diffs > 0)
      $display(
          "note: %0d dropped headers differ from the model only in fields the specification leaves open",
          drop_open_diffs
      );
    $display(
        "grants: ingress alone %0d, egress alone %0d, neither %0d, both kept %0d, both switched %0d, at weight 1 %0d, at weight 15 %0d",
        cov_grant[0], cov_grant[1], cov_grant[2], cov_grant[3], cov_grant[4], cov_weight_one,
        cov_weight_fifteen);
    $display("egress headers checked %0d, egress gaps %0d", egr_checked, egr_gap_seen);
    $display("epochs %0d/%0d, paced %0d, role slots %0d, held %0d, cfg %0d, entries %0d, reads %0d",
             epoch_seen[0], epoch_seen[1], pace_seen, roles_seen, hold_seen, cfg_seen, tbl_seen,
             readback_seen);
    if (errors == 0) $display("TEST prs_unit PASS");
    else $display("TEST prs_unit FAIL (%0d errors)", errors);
    $finish;
  endtask

  string frames_path;
  string side_path;

  initial begin
    if (!$value$plusargs("frames=%s", frames_path)) frames_path = "dv/tests/cases/zonal_in.pcap";
    if (!$value$plusargs("sidecar=%s", side_path)) side_path = "dv/tests/cases/zonal_in.txt";
    show_open = $test$plusargs("show_open");
    clear_program();

    // reset, then a register read in the first cycle after it
    rst_cycles = 6;
    sweep_wait = 24;
    cfg_read(int'(RGN_PRS) + int'(PRS_START));
    wait (rst_n === 1'b1);
    cfg_read(int'(RGN_PRS) + int'(VIEW_ACTIVE) + int'(PRS_FMAP));
    wait (csr_sweep_done === 1'b1);
    wait_cycles(4);

    // no program: every header is dropped as no match
    send_random(20);
    wait_traffic();

    // zonal parse graph, read back before and after the flip
    load_zonal(32'h0000_4010);
    readback(1'b1);
    check_maps();
    commit(1'b0, 1'b0);
    zonal_program = 1'b1;
    readback(1'b1);
    check_maps();
    send_pcap(frames_path, side_path, 30);
    wait_traffic();

    // the same frames with holds, gaps and pacing
    hold_percent = 12;
    send_pcap(frames_path, side_path, 50);
    send_gaps(6);
    wait_traffic();
    hold_percent = 0;

    // foreign targets are not the parser's
    foreign_command(TGT_MEM);
    foreign_command(TGT_INSTR);
    wait_control();

    // random graphs written while the previous one carries traffic
    for (int round = 0; round < 10; round++) begin
      fork
        begin
          load_random(1'b0);
          wait_control();
        end
        begin
          if (round % 2 == 0) send_pcap(frames_path, side_path, 20);
          send_random(150);
        end
      join
      readback(round == 0);
      check_maps();
      hold_percent = round % 3 == 1 ? 15 : 0;
      if (round % 2 == 1)
        fork
          send_random(120);
          begin
            wait_cycles(50);
            commit(1'b1, round % 4 == 1);
          end
        join
      else commit(1'b0, round % 4 == 2);
      zonal_program = 1'b0;
      check_maps();
      send_random(400);
      send_gaps(3);
      wait_traffic();
    end

    // a graph that never accepts, so every long enough header is over depth
    hold_percent = 0;
    load_deep();
    wait_control();
    commit(1'b0, 1'b0);
    check_maps();
    send_random(40);
    wait_traffic();

    // a commit under traffic that changes a role, with back to back headers
    hold_percent = 0;
    load_random(1'b1);
    fork
      begin
        for (int n = 0; n < 60; n++) begin
          Stim s;
          s = new_stim(0);
          s.nbytes = urange(14, 64);
          s.flen = s.nbytes;
          for (int i = 0; i < MAX_BYTES; i++) s.data[i] = alphabet_byte();
          stim_q.push_back(s);
          while (stim_q.size() > 4) @(negedge clk);
        end
      end
      begin
        wait_cycles(40);
        commit(1'b1, 1'b1);
      end
    join
    wait_traffic();

    // reset in mid traffic, then the zonal graph again
    fork
      send_random(200);
      begin
        wait_cycles(urange(150, 300));
        rst_cycles = 3;
        sweep_wait = 16;
      end
    join_any
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    cfg_read(int'(RGN_PRS) + int'(PRS_START));
    wait (csr_sweep_done === 1'b1);
    send_random(10);
    wait_traffic();
    load_zonal(32'h0000_8000);
    commit(1'b0, 1'b0);
    zonal_program = 1'b1;
    check_maps();
    send_pcap(frames_path, side_path, 40);
    wait_traffic();

    // the egress input beside the ingress one
    load_egress();
    commit(1'b0, 1'b0);
    check_maps();
    readback(1'b0);
    arb_burst("ingress alone", 40, 0, 7, 1, 1'b0, 1'b0, 0, 0, 1'b0);
    arb_burst("ingress alone, lazy source", 40, 0, 7, 1, 1'b1, 1'b0, 0, 0, 1'b0);
    arb_burst("egress alone", 0, 40, 7, 1, 1'b0, 1'b0, 0, 0, 1'b0);
    arb_burst("egress alone, lazy source", 0, 40, 7, 1, 1'b0, 1'b1, 0, 0, 1'b0);
    arb_burst("weights 1:1", 60, 60, 1, 1, 1'b0, 1'b0, 0, 0, 1'b1);
    arb_burst("weights 7:1", 140, 20, 7, 1, 1'b0, 1'b0, 0, 0, 1'b1);
    arb_burst("weights 15:1", 150, 10, 15, 1, 1'b0, 1'b0, 0, 0, 1'b1);
    arb_burst("weights 1:15", 10, 150, 1, 15, 1'b0, 1'b0, 0, 0, 1'b1);
    arb_burst("weights 0:0", 40, 40, 0, 0, 1'b0, 1'b0, 0, 0, 1'b1);
    arb_burst("weights 3:5", 60, 100, 3, 5, 1'b0, 1'b0, 0, 0, 1'b1);
    arb_burst("egress gaps, ingress streams", 60, 30, 1, 1, 1'b0, 1'b0, 0, 3, 1'b0);
    arb_burst("ingress gaps, egress streams", 30, 60, 1, 1, 1'b0, 1'b0, 3, 0, 1'b0);
    arb_burst("both sources lazy", 40, 40, 1, 1, 1'b1, 1'b1, 0, 0, 1'b0);
    arb_random(400);

    finish_test();
  end

endmodule

bind kmap_prs kmap_prs_sva u_prs_sva (.*);
bind kmap_prs_in kmap_prs_in_sva u_in_sva (.*);
