// roles of stage 0 after a commit that moves every read-modify-write client but the meter:
// register array 0 from unit 4 to unit 1, array 1 from unit 5 to unit 7, counters from unit 7 to unit 4
localparam bit [31:0] REROLE_ROLES = 32'h890A_6571;

// both stateful ALUs, the meter and the counters run in the default action of stage 0, indexed by B0
function automatic kmap_prog rmw_prog();
  kmap_prog p = mtr_prog();
  p.seq_idx[0] |= (cont_b(0) << IDXC_SFU0_LO) | (cont_b(0) << IDXC_SFU1_LO);
  p.def_ctl[0] = ctl_sfu(0, SRC_CONT, 0) | ctl_sfu(1, SRC_CONT, 0) | ctl_mtr(SRC_CONT) | ctl_cnt(SRC_CONT);
  p.gw_mode[0] = GWM_C0 | (1 << 6);
  p.gw_sel[0][0] = cont_b(1) | (GW_LT << 8);
  p.gw_mask[0][0] = 32'hFF;
  p.gw_const[0][0] = 8'hC0;
  p.sfu_program(0, 0, 0, sfu_pctl_of(0, SBK_CONT, cont_w(1), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NEW, cont_w(2)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 0);
  p.sfu_program(0, 1, 0, sfu_pctl_of(0, SBK_CONT, cont_w(4), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_OLD, cont_w(3)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_XOR, 0), 0);
  return p;
endfunction

function automatic bit [191:0] rmw_random_word();
  return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
endfunction

// A memory unit command that the active program does not perform. It goes around the driver's
// command bookkeeping, which expects every memory unit command to enable its unit once, so that
// any enable it causes is reported by the enable check.
task automatic rmw_mem_cmd(input int s, input int unit, input int op, input int index, input bit [191:0] data,
                           output bit [191:0] rdata);
  int word = TGT_MEM | (op << CMD_OP_LO) | (s << CMD_STAGE_LO) | (unit << CMD_UNIT_LO) | (index << CMD_INDEX_LO);
  int model;
  int resp;
  int st;
  int v;
  if (op == OP_WRITE || op == OP_WRITE_RAW) for (int w = 0; w < 6; w++) drv.wr(REG_STAGING + 4 * w, data[32*w+:32]);
  model = sb.model_write(REG_CMD, word, RESP_OKAY);
  bus.write_bus(REG_CMD, word, resp);
  check(resp == RESP_OKAY && model == RESP_OKAY, $sformatf("command %08h answered %0d, model %0d", word, resp, model));
  drv.wait_cmd(st);
  check(st[ST_CMD_DONE] && !st[ST_CMD_REFUSED] && !st[ST_CMD_SBE] && !st[ST_CMD_DBE],
        $sformatf("command %08h to unit %0d ended with status %08h", word, unit, st));
  rdata = '0;
  if (op == OP_READ || op == OP_READ_RAW) begin
    for (int w = 0; w < 6; w++) begin
      drv.rd(REG_RDATA + 4 * w, v);
      rdata[32*w+:32] = v;
    end
    check(rdata == '0, $sformatf("command %08h to unit %0d returned %048h", word, unit, rdata));
  end
  drv.wr(REG_STATUS, (1 << ST_CMD_DONE) | (1 << ST_CMD_SBE) | (1 << ST_CMD_DBE));
endtask

// every register cell, meter and counter of words 0 to 3 (cells 0 to 15), compared with the model
task automatic rmw_compare(string when);
  bit [31:0] v;
  bit [127:0] m;
  bit [63:0] packets;
  bit [63:0] bytes;
  int unsigned words[4];
  int st;
  for (int c = 0; c < 16; c++)
    for (int alu = 0; alu < 2; alu++) begin
      drv.reg_read(0, alu, c, v, st);
      check(v == km_reg_peek(0, alu, c), $sformatf("%s: alu %0d cell %0d reads %08h, model %08h", when, alu, c, v,
                                                    km_reg_peek(0, alu, c)));
    end
  for (int k = 0; k < 16; k++) begin
    drv.count_read(0, k, 0, packets, bytes, st);
    km_count_peek(0, k, words);
    check({bytes, packets} == {words[3], words[2], words[1], words[0]},
          $sformatf("%s: counter %0d reads %0d packets and %0d bytes", when, k, packets, bytes));
    drv.meter_read(0, k, m, st);
    km_meter_peek(0, k, words);
    check(m == {words[3], words[2], words[1], words[0]}, $sformatf("%s: meter %0d reads %032h", when, k, m));
  end
endtask

// memory unit commands to register, meter and counter units while headers update them
task automatic t_rmw_memcmd();
  kmap_prog p = rmw_prog();
  kmap_prog p2;
  bit [191:0] rdata;
  bit [191:0] word;
  bit [127:0] m;
  int n_cmd = 0;
  bit cmds_done = 0;
  int n0;
  int st;
  start();
  drv.install_program(p);

  // distinct contents in every client
  for (int c = 0; c < 16; c++) begin
    drv.reg_write(0, 0, c, 32'h1000_0000 + 32'h0101 * c);
    drv.reg_write(0, 1, c, 32'h2000_0000 + 32'h0202 * c);
  end
  for (int k = 0; k < 16; k++) begin
    m = '0;
    m[MTRW_PROF_LO+:MTRW_PROF_W] = k % 5;
    drv.meter_write(0, k, m);
    drv.count_write(0, k, 64'h100 * k, 64'h1_0000 * k);
  end

  // an unused unit of another role is accessed as usual
  drv.mem_write(0, FT_TAD, 7, 183'h5_A5A5_0000_1111_2222_3333);
  drv.mem_read(0, FT_TAD, 7, 0, word, st);
  check(word[182:0] == 183'h5_A5A5_0000_1111_2222_3333, $sformatf("action data word reads %046h", word[182:0]));

  // every operation on the four units, at words the headers hit, with ordered reads between them
  fork
    while (!cmds_done) begin
      if (src.q.size() < 4) begin
        kmap_frame f = ft_frame($urandom_range(1500, FT_FRAME));
        ft_set(f, cont_b(0), $urandom_range(15));
        ft_set(f, cont_b(3), $urandom_range(3));
        send_tracked(f);
      end
      @(negedge clk);
    end
    for (int i = 0; i < 64; i++) begin
      int unit = 4 + i % 4;
      int op = (i / 4) % 4;
      rmw_mem_cmd(0, unit, op, $urandom_range(3) == 0 ? $urandom_range(511) : $urandom_range(15), rmw_random_word(),
                  rdata);
      n_cmd++;
      if (i % 4 == 3) begin
        bit [31:0] v;
        bit [63:0] packets;
        bit [63:0] bytes;
        case ($urandom_range(2))
          0: drv.reg_read(0, $urandom_range(1), $urandom_range(15), v, st);
          1: drv.meter_read(0, $urandom_range(15), m, st);
          default: drv.count_read(0, $urandom_range(15), 0, packets, bytes, st);
        endcase
      end
      wait_cycles($urandom_range(16));
      if (i == 63) cmds_done = 1;
    end
  join
  drain();
  rmw_compare("after the commands");

  // The role in the active epoch decides. Unit 1 takes the counters from unit 7 in the
  // shadow, and is written before the commit, when it is still a way unit.
  p2 = p.clone();
  p2.roles[0] = 32'h0987_65A1;
  drv.load(p2);
  for (int k = 0; k < 16; k++) drv.mem_write(0, 1, k, {55'h0, 64'h3000 + k, 64'h30 + k});
  rmw_mem_cmd(0, 7, OP_READ, 2, '0, rdata);
  n0 = sb.n_in;
  fork
    for (int i = 0; i < 400; i++) begin
      kmap_frame f = ft_frame($urandom_range(1500, FT_FRAME));
      ft_set(f, cont_b(0), $urandom_range(15));
      send_tracked(f);
    end
    begin
      while (sb.n_in < n0 + 100) @(negedge clk);
      drv.commit();
    end
  join
  drain();
  for (int k = 0; k < 4; k++) begin
    drv.mem_read(0, 7, k, 0, word, st);
    rmw_mem_cmd(0, 1, OP_READ, k, '0, rdata);
    rmw_mem_cmd(0, 1, OP_WRITE_RAW, k, rmw_random_word(), rdata);
    n_cmd += 2;
  end
  rmw_compare("after the commit");
  $display("rmw_memcmd: %0d memory unit commands not performed, %0d headers", n_cmd, sb.n_in);
  ft_quiet_checks();
endtask

// register arrays and counters move to other units in a commit under back-to-back traffic on one cell
task automatic t_rmw_rerole();
  kmap_prog pa = rmw_prog();
  kmap_prog pb;
  int n_sent = 0;
  int total = 1400;
  int flip_at[2] = '{300, 800};
  int unsigned gaps[2];
  int flips[2];
  start();
  pa.def_ctl[0] = ctl_sfu(0, SRC_CONT, 0) | ctl_sfu(1, SRC_CONT, 0) | ctl_cnt(SRC_CONT);
  pa.gw_mode[0] = 0;
  pb = pa.clone();
  pb.roles[0] = REROLE_ROLES;
  drv.install_program(pa);

  // Units 1 and 7 hold the cells of the second epoch. Unit 1 is a way unit here and is written
  // as a memory unit word. Unit 7 serves the counters here, so only counter commands reach it.
  for (int c = 0; c < 16; c++) begin
    drv.reg_write(0, 0, c, 32'hA000_0000 + 32'h0111 * c);
    drv.reg_write(0, 1, c, 32'hB000_0000 + 32'h0222 * c);
  end
  for (int k = 0; k < 4; k++) begin
    drv.mem_write(0, 1, k, {55'h0, 32'hC000_0003 + 32'h10 * k, 32'hC000_0002 + 32'h10 * k,
                            32'hC000_0001 + 32'h10 * k, 32'hC000_0000 + 32'h10 * k});
    drv.count_write(0, k, {32'hD000_0001 + 32'h10 * k, 32'hD000_0000 + 32'h10 * k},
                    {32'hD000_0003 + 32'h10 * k, 32'hD000_0002 + 32'h10 * k});
  end
  for (int k = 4; k < 16; k++) drv.count_write(0, k, 64'h40 * k, 64'h4000 * k);
  drv.load(pb);

  // Cell 5 in nearly every slot, its word neighbours and counter 1 (the word of cells 4 to 7 in
  // the other epoch) in the rest. The input is kept full, so the flips see back-to-back headers.
  fork
    while (n_sent < total) begin
      if (src.q.size() < 8) begin
        kmap_frame f = ft_frame();
        int pick = $urandom_range(9);
        ft_set(f, cont_b(0), (pick < 7) ? 5 : (pick < 9) ? $urandom_range(7, 4) : $urandom_range(15));
        send_tracked(f);
        n_sent++;
      end
      @(negedge clk);
    end
    for (int k = 0; k < 2; k++) begin
      while (sb.n_in < flip_at[k]) @(negedge clk);
      sb.flip_index = -1;
      drv.commit();
      gaps[k] = sb.flip_gap;
      flips[k] = sb.flip_index;
      check(sb.flip_index >= 0, $sformatf("commit %0d: no header carried the new epoch", k));
      check(sb.flip_gap == 12, $sformatf("commit %0d moved the clients with a gap of %0d cycles at the flip", k,
                                         sb.flip_gap));
      if (k == 0) drv.load(pa);
    end
  join
  drain();
  rmw_compare("back in the first epoch");

  // the second epoch once more, its cells read where the ordered commands now reach them
  drv.install_program(pb);
  rmw_compare("in the second epoch");
  $display("rmw_rerole: %0d headers, flips at headers %0d and %0d with gaps of %0d and %0d cycles", sb.n_in,
           flips[0], flips[1], gaps[0], gaps[1]);
  ft_quiet_checks();
endtask

task automatic rmw_test(input string name, output bit found);
  found = 1;
  case (name)
    "rmw_memcmd": t_rmw_memcmd();
    "rmw_rerole": t_rmw_rerole();
    default: found = 0;
  endcase
endtask
