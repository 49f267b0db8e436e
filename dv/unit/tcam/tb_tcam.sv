module tb_tcam;

  `include "kmap_defs.vh"
  `include "kmap_regs.vh"

  localparam int N_ENT = N_TBLK * TC_DEPTH;
  localparam int RES_W = TC_RES_W;
  localparam int INSTR_W = 5;
  localparam int STAGE_ID = 5;
  localparam int N_PATTERN = 8;
  localparam int ACK_TIMEOUT = 64;
  localparam int MAX_REPORT = 20;
  localparam int N_SEED = 3;
  localparam int unsigned SEEDS[N_SEED] = '{32'h1, 32'h2c4f, 32'h9e37};

  typedef logic [TKEY_W-1:0] key_t;
  typedef logic [RES_W-1:0] res_t;
  typedef logic [STAGING_W-1:0] staging_t;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic slot_phase = 1'b0;
  logic slot_hold = 1'b0;
  logic prs_epoch = 1'b0;
  logic [2:0] stg_id = STAGE_ID[2:0];
  logic csr_cfg_wr = 1'b0;
  logic csr_cfg_rd = 1'b0;
  logic [13:0] csr_cfg_addr = '0;
  logic csr_cfg_sel;
  logic [31:0] csr_cfg_wdata = '0;
  logic csr_cfg_copy = 1'b0;
  logic [31:0] tc_cfg_rdata;
  logic tc_cfg_hit;
  logic csr_tbl_req = 1'b0;
  logic [2:0] csr_tbl_tgt = '0;
  logic [1:0] csr_tbl_op = '0;
  logic csr_tbl_view = 1'b0;
  logic [2:0] csr_tbl_stage = '0;
  logic [2:0] csr_tbl_unit = '0;
  logic [11:0] csr_tbl_index = '0;
  staging_t csr_tbl_wdata = '0;
  logic tc_tbl_ack;
  staging_t tc_tbl_rdata;
  logic tc_tbl_sbe;
  logic tc_tbl_dbe;
  key_t kx_tkey_c0 = '0;
  logic [XKEY_W-1:0] kx_xkey_c1 = '0;
  logic seq_tapply_c1 = 1'b0;
  logic seq_tepoch_c1 = 1'b0;
  logic tc_hit_c5;
  logic [INSTR_W-1:0] tc_instr_c5;
  logic [MU_EXT_W-1:0] tc_ext_c5;
  logic [SEL_B_W-1:0] tc_bkt_c5;
  logic [N_TBLK-1:0] tc_mem_en;
  logic tc_wr_go;
  logic tc_key_en;
  logic tc_ent_en;
  logic gclk_key;

  // The key registers run on their own gate, so a load missing from tc_key_en
  // shows in the results.
  kmap_icg u_key_gate (
      .clk        (clk),
      .icg_en     (tc_key_en),
      .icg_test_en(1'b0),
      .icg_gclk   (gclk_key)
  );

  logic tc_cfg_en;
  wire  gclk_cfg;

  // program and entries on the stage's configuration gate
  kmap_icg u_icg_cfg (
      .clk        (clk),
      .icg_en     (tc_cfg_en || tc_ent_en),
      .icg_test_en(1'b0),
      .icg_gclk   (gclk_cfg)
  );

  kmap_tcam u_tc (
      .clk(clk),
      .gclk_key(gclk_key),
      .gclk_cfg(gclk_cfg),
      .rst_n(rst_n),
      .slot_phase(slot_phase),
      .slot_hold(slot_hold),
      .prs_epoch(prs_epoch),
      .stg_id(stg_id),
      .csr_cfg_sel(csr_cfg_sel),
      .csr_cfg_wr(csr_cfg_wr),
      .csr_cfg_rd(csr_cfg_rd),
      .csr_cfg_addr(csr_cfg_addr),
      .csr_cfg_wdata(csr_cfg_wdata),
      .csr_cfg_copy(csr_cfg_copy),
      .tc_cfg_rdata(tc_cfg_rdata),
      .tc_cfg_hit(tc_cfg_hit),
      .tc_cfg_en(tc_cfg_en),
      .csr_tbl_req(csr_tbl_req),
      .csr_tbl_tgt(csr_tbl_tgt),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_view(csr_tbl_view),
      .csr_tbl_stage(csr_tbl_stage),
      .csr_tbl_unit(csr_tbl_unit),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .tc_tbl_ack(tc_tbl_ack),
      .tc_tbl_rdata(tc_tbl_rdata),
      .tc_tbl_sbe(tc_tbl_sbe),
      .tc_tbl_dbe(tc_tbl_dbe),
      .kx_tkey_c0(kx_tkey_c0),
      .kx_xkey_c1(kx_xkey_c1),
      .seq_tapply_c1(seq_tapply_c1),
      .seq_tepoch_c1(seq_tepoch_c1),
      .tc_hit_c5(tc_hit_c5),
      .tc_instr_c5(tc_instr_c5),
      .tc_ext_c5(tc_ext_c5),
      .kx_hash0_c2(32'h1357_9BA5),
      .kx_hash1_c2(32'h2468_AC5A),
      .tc_bkt_c5(tc_bkt_c5),
      .tc_mem_en(tc_mem_en),
      .tc_wr_go(tc_wr_go),
      .tc_key_en(tc_key_en),
      .tc_ent_en(tc_ent_en)
  );

  // region select as the control unit decodes it beside the address
  assign csr_cfg_sel = csr_cfg_addr[13:10] == RGN_STAGE0[15:12] + 4'(stg_id);

  always #5 clk = ~clk;

  // reset falls after the first time step
  initial #1 rst_n = 1'b0;

  // random numbers, xorshift with a fixed seed so every simulator draws the same stream
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic key_t rand_key();
    return {rand32(), rand32(), rand32()};
  endfunction

  // reference model of the ternary table: entry e of the 128-entry table is
  // block e/64 entry e%64, so the chained high half of entry e is entry 64+e
  key_t m_value[N_ENT];
  key_t m_mask[N_ENT];
  bit m_valid[N_ENT];
  res_t m_res[N_ENT];
  bit m_chain[2];

  function automatic bit half_match(key_t key, int entry);
    return ((key ^ m_value[entry]) & m_mask[entry]) == '0;
  endfunction

  function automatic void ref_lookup(key_t tkey, key_t xkey, bit chain, output bit hit,
                                     output res_t res);
    hit = 1'b0;
    res = '0;
    if (!chain) begin
      for (int e = 0; e < N_ENT; e++) begin
        if (m_valid[e] && half_match(tkey, e)) begin
          hit = 1'b1;
          res = m_res[e];
          return;
        end
      end
    end else begin
      for (int e = 0; e < TC_DEPTH; e++) begin
        if (m_valid[e] && half_match(tkey, e) && half_match(xkey, TC_DEPTH + e)) begin
          hit = 1'b1;
          res = m_res[e];
          return;
        end
      end
    end
  endfunction

  function automatic int count_matches(key_t tkey, key_t xkey, bit chain);
    int count = 0;
    for (int e = 0; e < (chain ? TC_DEPTH : N_ENT); e++) begin
      if (m_valid[e] && half_match(tkey, e) && (!chain || half_match(xkey, TC_DEPTH + e))) count++;
    end
    return count;
  endfunction

  function automatic staging_t ref_read(logic [11:0] index, bit chain);
    staging_t word = '0;
    int entry = chain ? int'(index[5:0]) : int'(index[6:0]);
    word[TCS_VAL_LO+:TKEY_W]  = m_value[entry];
    word[TCS_MASK_LO+:TKEY_W] = m_mask[entry];
    if (chain) begin
      word[TCS_HVAL_LO+:TKEY_W]  = m_value[TC_DEPTH+entry];
      word[TCS_HMASK_LO+:TKEY_W] = m_mask[TC_DEPTH+entry];
    end
    word[TCS_VALID] = m_valid[entry];
    word[TCS_INSTR_LO+:RES_W] = m_res[entry];
    return word;
  endfunction

  // a chained write stores the valid bit and the result in both blocks
  function automatic void ref_write(logic [11:0] index, staging_t data, bit chain);
    int entry = chain ? int'(index[5:0]) : int'(index[6:0]);
    m_value[entry] = data[TCS_VAL_LO+:TKEY_W];
    m_mask[entry]  = data[TCS_MASK_LO+:TKEY_W];
    m_valid[entry] = data[TCS_VALID];
    m_res[entry]   = data[TCS_INSTR_LO+:RES_W];
    if (chain) begin
      m_value[TC_DEPTH+entry] = data[TCS_HVAL_LO+:TKEY_W];
      m_mask[TC_DEPTH+entry]  = data[TCS_HMASK_LO+:TKEY_W];
      m_valid[TC_DEPTH+entry] = data[TCS_VALID];
      m_res[TC_DEPTH+entry]   = data[TCS_INSTR_LO+:RES_W];
    end
  endfunction

  // model timing state
  bit m_phase;
  bit m_pend;
  bit m_look;
  key_t m_key0;
  key_t m_key1;
  bit m_look_chain;
  bit m_cmp_hit;
  res_t m_cmp_res;
  bit m_hit;
  res_t m_out_res;
  bit m_ack;
  staging_t m_rdata;
  bit m_cfg_hit;
  logic [31:0] m_cfg_rdata;

  function automatic void model_reset();
    for (int e = 0; e < N_ENT; e++) begin
      m_value[e] = '0;
      m_mask[e]  = '0;
      m_valid[e] = 1'b0;
      m_res[e]   = '0;
    end
    m_chain = '{1'b0, 1'b0};
    m_phase = 1'b0;
    m_pend = 1'b0;
    m_look = 1'b0;
    m_cmp_hit = 1'b0;
    m_hit = 1'b0;
    m_ack = 1'b0;
    m_rdata = '0;
    m_cfg_hit = 1'b0;
    m_cfg_rdata = '0;
  endfunction

  // checks and counts
  int errors;
  int checks;
  int n_cycles;
  int n_lookups;
  int n_hits;
  int n_overlap;
  int n_writes;
  int n_reads;
  int n_held;
  int n_resets;
  int n_torn_old;
  int n_torn_new;
  int n_cfg;
  int n_foreign;

  function automatic void expect_that(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_REPORT) $display("[%0t] mismatch: %s", $time, what);
    end
  endfunction

  // stimulus state
  bit cmd_active;
  bit cmd_foreign;
  int cmd_wait;
  int cmd_release;
  bit ack_seen;
  key_t pattern[N_PATTERN];
  key_t xpattern[N_PATTERN];

  // knobs of the running phase, in percent
  int p_hold;
  int p_apply;
  int p_cmd;
  int p_write;
  int p_foreign;
  int p_cfg;
  int p_flip;
  int p_other_epoch;
  int hot_entries;
  bit p_cfg_write;

  function automatic key_t near(key_t base);
    key_t key = base;
    for (int b = 0; b < TKEY_W; b++) if (below(24) == 0) key[b] = ~key[b];
    return key;
  endfunction

  function automatic key_t rand_mask();
    if (chance(2)) return '0;
    case (below(
        4
    ))
      0: return rand_key() & rand_key();
      1: return rand_key() | rand_key();
      2: return rand_key();
      default: return rand_key() & rand_key() & rand_key();
    endcase
  endfunction

  function automatic staging_t rand_entry();
    staging_t data = '0;
    int k = below(N_PATTERN);
    key_t mask = rand_mask();
    key_t hmask = rand_mask();
    data[TCS_VAL_LO+:TKEY_W] = (pattern[k] & mask) | (rand_key() & ~mask);
    data[TCS_MASK_LO+:TKEY_W] = mask;
    data[TCS_HVAL_LO+:TKEY_W] = (xpattern[k] & hmask) | (rand_key() & ~hmask);
    data[TCS_HMASK_LO+:TKEY_W] = hmask;
    data[TCS_VALID] = !chance(10);
    data[TCS_INSTR_LO+:RES_W] = {rand32(), rand32()};
    // bits past the entry must be ignored
    for (int w = TCS_W; w < STAGING_W; w++) data[w] = rand32() & 1;
    return data;
  endfunction

  // commands waiting to be issued, one at a time
  typedef struct {
    logic [2:0] tgt;
    logic [1:0] op;
    logic [2:0] stage;
    logic [11:0] index;
    staging_t data;
  } cmd_t;

  cmd_t cmd_queue[$];
  bit force_cfg;
  bit force_cfg_wr;
  logic [13:0] force_cfg_addr;
  logic [31:0] force_cfg_wdata;
  bit force_copy;
  bit force_flip;
  bit prev_odd_held;
  bit first_after_reset;
  bit fixed_key;
  key_t fixed_tkey;
  key_t fixed_xkey;

  function automatic logic [13:0] cfg_word_addr(int stage, bit active, int offset);
    logic [15:0] byte_addr;
    byte_addr = RGN_STAGE0 + 16'(stage) * RGN_STAGE_STRIDE + (active ? VIEW_ACTIVE : 16'h0) + 16'(offset);
    return byte_addr[15:2];
  endfunction

  function automatic cmd_t rand_cmd();
    cmd_t cmd;
    cmd.tgt   = TGT_TERN;
    cmd.stage = stg_id;
    if (chance(p_foreign)) begin
      if (rand32() & 1) cmd.tgt = 3'(below(8));
      else cmd.stage = 3'(below(8));
    end
    cmd.op = chance(p_write) ?
        (rand32() & 1 ? OP_WRITE : OP_WRITE_RAW) : (rand32() & 1 ? OP_READ : OP_READ_RAW);
    cmd.index = 12'(rand32());
    if (chance(70)) cmd.index[6:0] = 7'(below(hot_entries));
    cmd.data = rand_entry();
    return cmd;
  endfunction

  // inputs of one cycle, set after the falling edge
  function automatic void drive_inputs(bit in_reset);
    int   k;
    cmd_t cmd;

    slot_phase = m_phase;
    slot_hold  = in_reset ? 1'(rand32()) : chance(p_hold);

    // the header in its cycle 1 keeps its inputs while held
    if (!slot_phase) begin
      seq_tapply_c1 = 1'(rand32());
      seq_tepoch_c1 = 1'(rand32());
      kx_tkey_c0 = rand_key();
      kx_xkey_c1 = {rand_key(), rand_key()};
    end else if (!prev_odd_held) begin
      k = below(N_PATTERN);
      seq_tapply_c1 = chance(p_apply);
      seq_tepoch_c1 = chance(p_other_epoch) ? !prs_epoch : prs_epoch;
      kx_tkey_c0 = fixed_key ? fixed_tkey : chance(70) ? near(pattern[k]) : rand_key();
      kx_xkey_c1 = {
        rand_key(), fixed_key ? fixed_xkey : chance(85) ? near(xpattern[k]) : rand_key()
      };
    end
    if (in_reset) seq_tapply_c1 = 1'(rand32());

    // configuration bus, one strobe per cycle
    csr_cfg_wr = 1'b0;
    csr_cfg_rd = 1'b0;
    csr_cfg_copy = 1'b0;
    csr_cfg_addr = 14'(rand32());
    csr_cfg_wdata = rand32();
    if (in_reset) begin
    end else if (force_copy) begin
      csr_cfg_copy = 1'b1;
      force_copy   = 1'b0;
    end else if (force_cfg) begin
      csr_cfg_wr = force_cfg_wr;
      csr_cfg_rd = !force_cfg_wr;
      csr_cfg_addr = force_cfg_addr;
      csr_cfg_wdata = force_cfg_wdata;
      force_cfg = 1'b0;
    end else if (first_after_reset || chance(p_cfg)) begin
      n_cfg++;
      case (below(
          6
      ))
        0: csr_cfg_addr = cfg_word_addr(stg_id, 1'b0, TC_CTRL);
        1: csr_cfg_addr = cfg_word_addr(stg_id, 1'b1, TC_CTRL);
        2: csr_cfg_addr = cfg_word_addr((stg_id + 1 + below(7)) % 8, 1'(rand32()), TC_CTRL);
        3: csr_cfg_addr = cfg_word_addr(stg_id, 1'(rand32()), 4 * below(512));
        4: csr_cfg_addr = cfg_word_addr(stg_id, 1'(rand32()), TC_CTRL + 4 * (1 + below(63)));
        default: csr_cfg_addr = 14'(rand32());
      endcase
      if (rand32() & 1) csr_cfg_wr = 1'b1;
      else csr_cfg_rd = 1'b1;

      // the mode itself is written at random only in the chaos phase
      if (csr_cfg_wr && !p_cfg_write && csr_cfg_addr == cfg_word_addr(stg_id, 1'b0, TC_CTRL)) begin
        csr_cfg_wr = 1'b0;
        csr_cfg_rd = 1'b1;
      end
    end

    // indirect commands
    csr_tbl_req = 1'b0;
    if (in_reset) begin
    end else if (!cmd_active && force_flip) begin
      prs_epoch  = !prs_epoch;
      force_flip = 1'b0;
    end else if (!cmd_active && p_flip != 0 && chance(p_flip)) begin
      prs_epoch = !prs_epoch;
    end else if (!cmd_active && (cmd_queue.size() != 0 || first_after_reset || chance(p_cmd))) begin
      cmd = cmd_queue.size() != 0 ? cmd_queue.pop_front() : rand_cmd();
      csr_tbl_req = 1'b1;
      csr_tbl_tgt = cmd.tgt;
      csr_tbl_op = cmd.op;
      csr_tbl_stage = cmd.stage;
      csr_tbl_index = cmd.index;
      csr_tbl_wdata = cmd.data;
      csr_tbl_view = 1'(rand32());
      csr_tbl_unit = 3'(rand32());
      cmd_active = 1'b1;
      cmd_wait = 0;
      cmd_foreign = cmd.tgt != TGT_TERN || cmd.stage != stg_id;
      cmd_release = 1 + below(4);
      if (cmd_foreign) n_foreign++;
    end else if (!cmd_active) begin
      csr_tbl_tgt = 3'(rand32());
      csr_tbl_op = 2'(rand32());
      csr_tbl_stage = 3'(rand32());
      csr_tbl_index = 12'(rand32());
      csr_tbl_wdata = rand_entry();
    end
    first_after_reset = 1'b0;
  endfunction

  // outputs of this cycle against the model, before the rising edge
  function automatic void check_outputs();
    bit write;
    bit go;
    bit compare;
    bit select;
    bit load;

    write = csr_tbl_op == OP_WRITE || csr_tbl_op == OP_WRITE_RAW;
    go = m_pend && slot_phase && !slot_hold;
    compare = m_look && !slot_phase && !slot_hold;
    select = m_look && slot_phase && !slot_hold;
    load = seq_tapply_c1 && slot_phase && !slot_hold;

    expect_that(tc_hit_c5 == m_hit, $sformatf("hit %0b, expected %0b", tc_hit_c5, m_hit));
    if (m_hit) begin
      expect_that({tc_ext_c5, tc_instr_c5} == m_out_res, $sformatf(
                  "result %h, expected %h", {tc_ext_c5, tc_instr_c5}, m_out_res));
    end
    expect_that(tc_mem_en == (compare ? 2'b11 : 2'b00), $sformatf("mem_en %b", tc_mem_en));
    expect_that(tc_wr_go == (go && write), $sformatf("wr_go %0b", tc_wr_go));
    expect_that(tc_ent_en == (go && write), $sformatf("ent_en %0b", tc_ent_en));
    expect_that(tc_key_en == (load || select || (m_hit && slot_phase && !slot_hold)), $sformatf(
                "key_en %0b", tc_key_en));
    expect_that(tc_tbl_ack == m_ack, $sformatf("ack %0b, expected %0b", tc_tbl_ack, m_ack));
    expect_that(tc_tbl_rdata == m_rdata, $sformatf("rdata %h, expected %h", tc_tbl_rdata, m_rdata));
    expect_that(!tc_tbl_sbe && !tc_tbl_dbe, "sbe or dbe set");
    expect_that(tc_cfg_hit == m_cfg_hit, $sformatf(
                "cfg hit %0b, expected %0b", tc_cfg_hit, m_cfg_hit));
    expect_that(tc_cfg_rdata == m_cfg_rdata, $sformatf(
                "cfg rdata %h, expected %h", tc_cfg_rdata, m_cfg_rdata));

    // the driver's view of the command
    if (cmd_active) begin
      cmd_wait++;
      if (cmd_foreign) begin
        expect_that(!tc_tbl_ack, "ack of a command for another target or stage");
        if (cmd_wait > cmd_release) cmd_active = 1'b0;
      end else if (tc_tbl_ack) begin
        cmd_active = 1'b0;
      end else begin
        expect_that(cmd_wait < ACK_TIMEOUT, "command not acknowledged");
        if (cmd_wait >= ACK_TIMEOUT) cmd_active = 1'b0;
      end
    end else begin
      expect_that(!tc_tbl_ack, "ack without a command");
    end
  endfunction

  // next state of the model from the inputs of this cycle
  function automatic void model_step();
    bit   write;
    bit   go;
    bit   chain;
    bit   region;
    bit   known;
    bit   before_hit;
    bit   after_hit;
    res_t before_res;
    res_t after_res;
    bit   load;

    write = csr_tbl_op == OP_WRITE || csr_tbl_op == OP_WRITE_RAW;
    go = m_pend && slot_phase && !slot_hold;
    chain = m_chain[prs_epoch];
    load = seq_tapply_c1 && slot_phase && !slot_hold;
    n_cycles++;
    if (slot_hold) n_held++;

    // configuration answer and program banks
    region = csr_cfg_addr[13:10] == RGN_STAGE0[15:12] + 4'(stg_id);
    known = csr_cfg_addr[8:0] == TC_CTRL[10:2];
    m_cfg_hit = (csr_cfg_wr || csr_cfg_rd) && region && known;
    m_cfg_rdata = '0;
    if (csr_cfg_rd && region && known)
      m_cfg_rdata[TCC_CHAIN] = csr_cfg_addr[VIEW_BIT-2] ? m_chain[prs_epoch] : m_chain[!prs_epoch];

    // compare in cycle 2, result in cycles 4 and 5
    if (m_look && !slot_phase && !slot_hold) begin
      ref_lookup(m_key0, m_key1, m_look_chain, m_cmp_hit, m_cmp_res);
      n_lookups++;
      if (m_cmp_hit) n_hits++;
      if (count_matches(m_key0, m_key1, m_look_chain) > 1) n_overlap++;
    end
    if (slot_phase && !slot_hold) begin
      m_hit = m_look && m_cmp_hit;
      if (m_look) m_out_res = m_cmp_res;
    end

    // command in its odd cycle, answered in the next
    m_ack   = go;
    m_rdata = (go && !write) ? ref_read(csr_tbl_index, chain) : '0;
    if (go && !write) n_reads++;
    if (go && write) begin
      n_writes++;
      if (load)
        ref_lookup(kx_tkey_c0, kx_xkey_c1[TKEY_W-1:0], m_chain[seq_tepoch_c1], before_hit,
                   before_res);
      ref_write(csr_tbl_index, csr_tbl_wdata, chain);

      // a write between two slots: the header leaving cycle 3 keeps the old
      // entry, the header entering cycle 2 sees the new one
      if (m_look && slot_phase && !slot_hold) begin
        ref_lookup(m_key0, m_key1, m_look_chain, after_hit, after_res);
        if (after_hit != m_cmp_hit || (after_hit && after_res != m_cmp_res)) n_torn_old++;
      end
      if (load) begin
        ref_lookup(kx_tkey_c0, kx_xkey_c1[TKEY_W-1:0], m_chain[seq_tepoch_c1], after_hit,
                   after_res);
        if (after_hit != before_hit || (after_hit && after_res != before_res)) n_torn_new++;
      end
    end

    if (slot_phase && !slot_hold) begin
      m_look = seq_tapply_c1;
      if (seq_tapply_c1) begin
        m_key0 = kx_tkey_c0;
        m_key1 = kx_xkey_c1[TKEY_W-1:0];
        m_look_chain = m_chain[seq_tepoch_c1];
      end
    end

    if (csr_tbl_req && csr_tbl_tgt == TGT_TERN && csr_tbl_stage == stg_id) m_pend = 1'b1;
    else if (go) m_pend = 1'b0;

    // the banks change after everything above has read them
    if (csr_cfg_copy) m_chain[!prs_epoch] = m_chain[prs_epoch];
    else if (csr_cfg_wr && region && known && !csr_cfg_addr[VIEW_BIT-2])
      m_chain[!prs_epoch] = csr_cfg_wdata[TCC_CHAIN];

    if (!slot_hold) m_phase = !m_phase;
    prev_odd_held = slot_phase && slot_hold;
  endfunction

  // one cycle engine: inputs after the falling edge, outputs checked and the
  // model stepped before the rising edge. The scenario below only sets knobs
  // and requests, between rising edges.
  bit engine_on;
  bit reset_req;
  bit leave_req;

  always @(negedge clk) begin
    if (engine_on) begin
      if (leave_req) begin
        rst_n = 1'b1;
        first_after_reset = 1'b1;
        prev_odd_held = 1'b0;
        leave_req = 1'b0;
      end
      drive_inputs(!rst_n);
      #1;
      check_outputs();
      model_step();
      if (!rst_n) model_reset();

      // asynchronous reset between the two edges
      if (reset_req) begin
        #1;
        rst_n = 1'b0;
        prs_epoch = 1'b0;
        cmd_active = 1'b0;
        cmd_queue.delete();
        model_reset();
        n_resets++;
        reset_req = 1'b0;
      end
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // reset for some cycles, then release after a falling edge so that the
  // next cycle is the first one out of reset
  task automatic reset_now(int cycles);
    reset_req = 1'b1;
    while (reset_req) @(posedge clk);
    run(cycles);
    leave_req = 1'b1;
    while (leave_req) @(posedge clk);
  endtask

  task automatic wait_idle();
    int guard = 0;
    while ((cmd_active || cmd_queue.size() != 0 || force_flip || force_cfg || force_copy) && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    expect_that(guard < 2000, "driver never went idle");
  endtask

  // program the mode into the shadow, flip the epoch and copy it back
  task automatic set_mode(bit chain);
    int saved = p_cmd;
    p_cmd = 0;
    wait_idle();
    force_cfg = 1'b1;
    force_cfg_wr = 1'b1;
    force_cfg_addr = cfg_word_addr(stg_id, 1'b0, TC_CTRL);
    force_cfg_wdata = {31'd0, chain};
    wait_idle();
    force_flip = 1'b1;
    wait_idle();
    force_copy = 1'b1;
    wait_idle();
    p_cmd = saved;
    expect_that(m_chain[0] == chain && m_chain[1] == chain, "mode not set in both banks");
  endtask

  task automatic fill(int entries);
    cmd_t cmd;
    for (int e = 0; e < entries; e++) begin
      cmd = rand_cmd();
      cmd.tgt = TGT_TERN;
      cmd.stage = stg_id;
      cmd.op = OP_WRITE;
      cmd.index = 12'(e);
      cmd_queue.push_back(cmd);
    end
    wait_idle();
  endtask

  task automatic knobs(int hold, int apply, int cmd, int write, int foreign, int cfg, int flip,
                       int other);
    p_hold = hold;
    p_apply = apply;
    p_cmd = cmd;
    p_write = write;
    p_foreign = foreign;
    p_cfg = cfg;
    p_flip = flip;
    p_other_epoch = other;
  endtask

  // an entry rewritten with the command at every offset against a header
  // stream whose key matches the old or only the new entry
  task automatic torn(bit chain, int hold);
    cmd_t old_cmd;
    cmd_t new_cmd;
    cmd_t low_cmd;
    key_t mask;
    int   entry;
    int   lower;

    knobs(hold, 100, 0, 100, 0, 0, 0, 0);
    set_mode(chain);
    fixed_key = 1'b1;
    fixed_tkey = rand_key();
    fixed_xkey = rand_key();
    entry = 3;
    lower = chain ? 40 : 100;
    mask = rand_key() | rand_key();

    old_cmd.tgt = TGT_TERN;
    old_cmd.stage = stg_id;
    old_cmd.op = OP_WRITE;
    old_cmd.data = '0;
    old_cmd.data[TCS_VAL_LO+:TKEY_W] = fixed_tkey;
    old_cmd.data[TCS_MASK_LO+:TKEY_W] = mask;
    old_cmd.data[TCS_HVAL_LO+:TKEY_W] = fixed_xkey;
    old_cmd.data[TCS_HMASK_LO+:TKEY_W] = mask;
    old_cmd.data[TCS_VALID] = 1'b1;
    old_cmd.data[TCS_INSTR_LO+:RES_W] = {rand32(), rand32()};
    low_cmd = old_cmd;
    low_cmd.index = 12'(lower);
    low_cmd.data[TCS_INSTR_LO+:RES_W] = {rand32(), rand32()};
    old_cmd.index = 12'(entry);

    // the new entry misses the key in the block that the mode tests last
    new_cmd = old_cmd;
    new_cmd.data[TCS_INSTR_LO+:RES_W] = {rand32(), rand32()};
    if (chain) new_cmd.data[TCS_HVAL_LO+:TKEY_W] = fixed_xkey ^ (mask & -mask);
    else new_cmd.data[TCS_VAL_LO+:TKEY_W] = fixed_tkey ^ (mask & -mask);

    cmd_queue.push_back(low_cmd);
    wait_idle();
    for (int offset = 0; offset < 12; offset++) begin
      cmd_queue.push_back(offset % 2 ? new_cmd : old_cmd);
      wait_idle();
      run(offset);
      cmd_queue.push_back(offset % 2 ? old_cmd : new_cmd);
      wait_idle();
      run(6);
    end
    fixed_key = 1'b0;
  endtask

  task automatic run_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'd0, seed};
    for (int k = 0; k < N_PATTERN; k++) begin
      pattern[k]  = rand_key();
      xpattern[k] = rand_key();
    end
    hot_entries = N_ENT;
    p_cfg_write = 0;
    knobs(10, 70, 0, 100, 0, 10, 0, 0);
    reset_now(3);

    // after reset every entry reads as zero
    knobs(10, 70, 40, 0, 0, 10, 0, 0);
    run(600);

    // 128 entries under lookups, then random traffic
    knobs(10, 80, 0, 100, 0, 5, 0, 0);
    fill(N_ENT);
    knobs(15, 80, 30, 60, 15, 10, 0, 20);
    hot_entries = 24;
    run(4000);
    hot_entries = N_ENT;
    run(2000);

    // chained mode
    set_mode(1'b1);
    knobs(10, 80, 0, 100, 0, 5, 0, 0);
    fill(TC_DEPTH);
    knobs(15, 80, 30, 60, 15, 10, 0, 20);
    hot_entries = 24;
    run(4000);

    // torn lookups in both modes, with and without hold
    torn(1'b0, 0);
    torn(1'b0, 30);
    torn(1'b1, 0);
    torn(1'b1, 30);

    // reset in mid-traffic, then traffic in both epochs with a mode per epoch
    knobs(15, 80, 30, 60, 15, 10, 0, 20);
    run(500 + below(50));
    reset_now(1 + below(4));
    fill(N_ENT);
    set_mode(1'b0);
    force_cfg = 1'b1;
    force_cfg_wr = 1'b1;
    force_cfg_addr = cfg_word_addr(stg_id, 1'b0, TC_CTRL);
    force_cfg_wdata = 32'd1;
    wait_idle();
    knobs(15, 80, 30, 60, 15, 10, 0, 50);
    run(3000);

    // chaos: mode writes, flips and copies among everything else
    p_cfg_write = 1;
    knobs(20, 80, 30, 60, 15, 20, 2, 30);
    for (int round = 0; round < 4; round++) begin
      run(1500 + below(200));
      reset_now(1 + below(3));
    end
    run(1500);
    p_cfg_write = 0;
    wait_idle();
  endtask

  initial begin
    model_reset();
    engine_on = 1'b1;
    for (int s = 0; s < N_SEED; s++) begin
      run_seed(SEEDS[s]);
      $display("seed %0h: %0d cycles, %0d lookups, %0d hits", SEEDS[s], n_cycles, n_lookups,
               n_hits);
    end
    $display(
        "%0d writes, %0d reads, %0d foreign commands, %0d cfg accesses, %0d held cycles, %0d resets",
        n_writes, n_reads, n_foreign, n_cfg, n_held, n_resets);
    $display("%0d lookups matched more than one entry", n_overlap);
    $display("torn windows: %0d lookups kept the old entry, %0d saw the new one", n_torn_old,
             n_torn_new);

    // every case must have happened, or the run proves nothing
    expect_that(n_hits > 1000 && n_lookups - n_hits > 1000 && n_overlap > 1000,
                "too few hits, misses or overlaps");
    expect_that(n_torn_old > 10 && n_torn_new > 10, "torn windows not exercised");
    expect_that(n_reads > 500 && n_writes > 500 && n_foreign > 100, "too few commands");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST tcam_unit PASS");
    else $display("TEST tcam_unit FAIL");
    $finish;
  end

endmodule
