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

// A stored word is a codeword when its Hamming syndrome and overall parity are zero. Data bit i
// sits at position p(i), the (i+1)-th integer from 3 upward that is not a power of two.
function automatic bit sbe_codeword(bit [191:0] word);
  int position = 3;
  int syndrome = 0;
  for (int i = 0; i < MU_DATA_W; i++) begin
    while ((position & (position - 1)) == 0) position++;
    if (word[i]) syndrome ^= position;
    position++;
  end
  for (int j = 0; j < 8; j++) if (word[MU_DATA_W+j]) syndrome ^= 1 << j;
  return syndrome == 0 && !(^word);
endfunction

// clients of stage 0 in rmw_prog: stateful ALU 0 and 1, meter, counter
function automatic int sbe_target(int client);
  return (client < 2) ? TGT_REG : (client == 2) ? TGT_METER : TGT_COUNT;
endfunction

function automatic string sbe_name(int client);
  case (client)
    0: return "register array 0";
    1: return "register array 1";
    2: return "meter";
    default: return "counter";
  endcase
endfunction

// the model's stored word that holds the index of a client
function automatic bit [191:0] sbe_model_word(int client, int index);
  int unsigned word[6];
  km_mem_peek(0, drv.rmw_unit(sbe_target(client), 0, client & 1), (client < 2) ? index >> 2 : index, word);
  return {word[5], word[4], word[3], word[2], word[1], word[0]};
endfunction

function automatic bit [127:0] sbe_model_data(int client, int index);
  bit [191:0] word = sbe_model_word(client, index);
  return word[127:0];
endfunction

task automatic sbe_raw(input int client, input int index, input bit write, input bit [191:0] w_in,
                       output bit [191:0] w_out);
  if (client < 2) drv.reg_raw(0, client, index, write, w_in, w_out);
  else drv.rmw_raw(sbe_target(client), 0, index, write, w_in, w_out);
endtask

// one stored bit flipped in a clean word, then two slots before anything uses the word
task automatic sbe_plant(input int client, input int index, input int bit_no, output bit [191:0] planted);
  bit [191:0] raw;
  bit [191:0] unused;
  sbe_raw(client, index, 0, '0, raw);
  check(sbe_codeword(raw) && raw == sbe_model_word(client, index),
        $sformatf("%s index %0d before the error stores %048h, model %048h", sbe_name(client), index, raw,
                  sbe_model_word(client, index)));
  planted = raw;
  planted[bit_no] = ~planted[bit_no];
  check(!sbe_codeword(planted), $sformatf("bit %0d flipped in %048h still reads as a codeword", bit_no, raw));
  sbe_raw(client, index, 1, planted, unused);
  wait_cycles(4);
endtask

// the stored word equals the model's and carries check bits of its data
task automatic sbe_stored(int client, int index, string when);
  bit [191:0] raw;
  bit [191:0] unused;
  sbe_raw(client, index, 0, '0, raw);
  check(sbe_codeword(raw), $sformatf("%s: %s index %0d stores %048h, not a codeword", when, sbe_name(client), index,
                                     raw));
  check(raw == sbe_model_word(client, index), $sformatf("%s: %s index %0d stores %048h, model %048h", when,
                                                        sbe_name(client), index, raw, sbe_model_word(client, index)));
endtask

// corrected errors counted, nothing logged, the interrupt raised and then cleared
task automatic sbe_reports(int expected, string when);
  int v;
  drv.rd(REG_ERR_SBE, v, 1);
  check(v == expected, $sformatf("%s: ERR_SBE %0d, expected %0d", when, v, expected));
  drv.rd(REG_ERR_DBE, v, 1);
  check(v == 0, $sformatf("%s: ERR_DBE %0d", when, v));
  drv.rd(REG_ERR_LOG, v, 1);
  check(v == 0, $sformatf("%s: ERR_LOG %08h after corrected errors only", when, v));
  drv.rd(REG_IRQ_STATUS, v, 1);
  check(v[IRQ_SBE] && !v[IRQ_DBE], $sformatf("%s: IRQ_STATUS %08h", when, v));
  @(negedge clk);
  check(axil_if.irq == 1'b1, $sformatf("%s: irq low with IRQ_STATUS.sbe enabled", when));
  drv.wr(REG_IRQ_STATUS, 1 << IRQ_SBE, RESP_OKAY);
  @(negedge clk);
  check(axil_if.irq == 1'b0, $sformatf("%s: irq high after clearing IRQ_STATUS.sbe", when));
endtask

task automatic sbe_send(int index);
  kmap_frame f = ft_frame();
  ft_set(f, cont_b(0), index);
  send_tracked(f);
endtask

// Single-bit errors in register, meter and counter words, found by headers and by commands.
// Every header uses both register arrays, the meter and the counter at the index in B0.
task automatic t_sbe_stateful();
  kmap_prog p = rmw_prog();
  bit [191:0] planted;
  bit [191:0] raw;
  bit [127:0] prior;
  bit [127:0] later;
  bit [31:0] old_cell;
  bit [31:0] new_cell;
  bit [127:0] m;
  bit [31:0] v;
  bit [63:0] packets;
  bit [63:0] bytes;
  int n_sbe = 0;
  int n_header = 0;
  int st;
  kmap_out r;
  kmap_frame f;
  start();
  p.gw_mode[0] = 0;
  drv.install_program(p);
  drv.wr(REG_IRQ_ENABLE, 1 << IRQ_SBE, RESP_OKAY);
  sb.keep_records = 1;
  for (int c = 0; c < 48; c++) begin
    drv.reg_write(0, 0, c, $urandom());
    drv.reg_write(0, 1, c, $urandom());
  end
  for (int k = 0; k < 32; k++) begin
    m = {$urandom(), $urandom(), $urandom(), $urandom()};
    m[MTRW_PROF_LO+:MTRW_PROF_W] = k % 5;
    drv.meter_write(0, k, m);
    drv.count_write(0, k, {$urandom_range(255), $urandom()}, {$urandom_range(255), $urandom()});
  end

  // one error per header, in the operand cell, a neighbouring cell, an unused data bit,
  // a Hamming check bit and the overall parity bit
  for (int client = 0; client < 4; client++)
    for (int place = 0; place < 5; place++) begin
      int index = 4 * place + client;
      int cell_no = index % 4;
      int bit_no;
      string when = $sformatf("%s index %0d, error %0d", sbe_name(client), index, place);
      case (place)
        0: bit_no = (client < 2) ? 32 * cell_no + $urandom_range(31) : $urandom_range(63);
        1: bit_no = (client < 2) ? 32 * ((cell_no + 1 + $urandom_range(2)) % 4) + $urandom_range(31) :
            $urandom_range(127, 64);
        2: bit_no = $urandom_range(MU_DATA_W - 1, 128);
        3: bit_no = MU_DATA_W + $urandom_range(7);
        default: bit_no = MU_DATA_W + 8;
      endcase
      prior = sbe_model_data(client, index);
      sbe_plant(client, index, bit_no, planted);
      f = ft_frame();
      ft_set(f, cont_b(0), index);
      send_tracked(f);
      drain();
      n_sbe++;
      n_header++;
      r = sb.outs[$];
      later = sbe_model_data(client, index);
      sbe_stored(client, index, when);
      old_cell = prior[32*cell_no+:32];
      new_cell = later[32*cell_no+:32];
      case (client)
        0: begin
          check(new_cell == old_cell + ft_cont(f, cont_w(1)),
                $sformatf("%s: cell %08h after adding %08h to %08h", when, new_cell, ft_cont(f, cont_w(1)), old_cell));
          check(ft_out(r, cont_w(2)) == new_cell,
                $sformatf("%s: new cell result %08h, expected %08h", when, ft_out(r, cont_w(2)), new_cell));
        end
        1: begin
          check(new_cell == (old_cell ^ ft_cont(f, cont_w(4))),
                $sformatf("%s: cell %08h after XOR of %08h into %08h", when, new_cell, ft_cont(f, cont_w(4)),
                          old_cell));
          check(ft_out(r, cont_w(3)) == old_cell,
                $sformatf("%s: old cell result %08h, expected %08h", when, ft_out(r, cont_w(3)), old_cell));
        end
        2: check(later[MTRW_PROF_LO+:MTRW_PROF_W] == prior[MTRW_PROF_LO+:MTRW_PROF_W],
                 $sformatf("%s: profile %0d became %0d", when, prior[MTRW_PROF_LO+:MTRW_PROF_W],
                           later[MTRW_PROF_LO+:MTRW_PROF_W]));
        default: begin
          drv.count_read(0, index, 0, packets, bytes, st);
          check(packets == prior[63:0] + 1 && bytes == prior[127:64] + f.frame_len(),
                $sformatf("%s: %0d packets and %0d bytes after %0d and %0d", when, packets, bytes, prior[63:0],
                          prior[127:64]));
        end
      endcase
      for (int other = 0; other < 4; other++)
        if (client < 2 && other != cell_no)
          check(later[32*other+:32] == prior[32*other+:32],
                $sformatf("%s: cell %0d of the word changed", when, 4 * (index / 4) + other));
      sbe_reports(n_sbe, when);
    end

  // The first of three back-to-back headers on one word reads the error, and the other two take
  // the word forwarded from the header ahead, so only one read counts per word.
  sbe_plant(0, 21, 32 + 7, planted);
  sbe_plant(2, 26, 70, planted);
  sbe_plant(3, 28, MU_DATA_W + 3, planted);
  prior = sbe_model_data(3, 28);
  begin
    int burst[9] = '{20, 21, 22, 26, 26, 26, 28, 28, 28};
    int first = sb.outs.size();
    foreach (burst[i]) sbe_send(burst[i]);
    drain();
    for (int i = first + 1; i < sb.outs.size(); i++)
      check(sb.outs[i].acc == sb.outs[i-1].acc + 2,
            $sformatf("burst header %0d accepted %0d cycles after the one ahead", i - first,
                      sb.outs[i].acc - sb.outs[i-1].acc));
  end
  n_sbe += 3;
  n_header += 9;
  sbe_stored(0, 21, "forwarded register word");
  sbe_stored(2, 26, "forwarded meter word");
  sbe_stored(3, 28, "forwarded counter word");
  later = sbe_model_data(3, 28);
  check(later[63:0] == prior[63:0] + 3,
        $sformatf("counter 28 counted %0d of three headers", later[63:0] - prior[63:0]));
  sbe_reports(n_sbe, "forwarded words");

  // errors in all four clients' words, met by one header
  for (int client = 0; client < 4; client++) sbe_plant(client, 29, $urandom_range(MU_DATA_W + 8), planted);
  sbe_send(29);
  drain();
  n_sbe += 4;
  n_header++;
  for (int client = 0; client < 4; client++) sbe_stored(client, 29, "one header on four words");
  sbe_reports(n_sbe, "one header on four words");

  // A command that only reads corrects and counts but writes nothing back, a write replaces
  // the corrected word and a clearing read writes zero.
  prior = sbe_model_data(0, 13);
  sbe_plant(0, 13, 32 + 5, planted);
  for (int cell_no = 13; cell_no >= 12; cell_no--) begin
    drv.reg_read(0, 0, cell_no, v, st);
    check(st[ST_CMD_SBE] && !st[ST_CMD_DBE] && v == prior[32*(cell_no%4)+:32],
          $sformatf("register read of cell %0d: %08h with status %08h, stored %08h", cell_no, v, st,
                    prior[32*(cell_no%4)+:32]));
    n_sbe++;
    sbe_raw(0, 13, 0, '0, raw);
    check(raw == planted, "a register read wrote its word back");
  end
  drv.reg_write(0, 0, 14, 32'h5BE0_0014);
  n_sbe++;
  sbe_stored(0, 13, "register write");
  later = sbe_model_data(0, 13);
  check(later == {prior[127:96], 32'h5BE0_0014, prior[63:0]},
        $sformatf("register write over a corrected word left %032h", later));

  prior = sbe_model_data(2, 9);
  sbe_plant(2, 9, 100, planted);
  drv.meter_read(0, 9, m, st);
  check(st[ST_CMD_SBE] && m == prior, $sformatf("meter read %032h with status %08h, stored %032h", m, st, prior));
  n_sbe++;
  m[31:0] = 32'h0000_5BE0;
  drv.meter_write(0, 9, m);
  n_sbe++;
  sbe_stored(2, 9, "meter write");

  prior = sbe_model_data(3, 11);
  sbe_plant(3, 11, 3, planted);
  drv.count_read(0, 11, 1, packets, bytes, st);
  check(st[ST_CMD_SBE] && {bytes, packets} == prior, $sformatf("clearing counter read %0d and %0d with status %08h",
                                                                packets, bytes, st));
  n_sbe++;
  sbe_stored(3, 11, "clearing counter read");
  later = sbe_model_data(3, 11);
  check(later == 0, "clearing counter read left counts");

  // an error that a command read leaves in the word is found again by a header
  prior = sbe_model_data(3, 12);
  sbe_plant(3, 12, 127, planted);
  drv.count_read(0, 12, 0, packets, bytes, st);
  n_sbe++;
  sbe_send(12);
  drain();
  n_sbe++;
  n_header++;
  sbe_stored(3, 12, "header after a counter read");
  later = sbe_model_data(3, 12);
  check(later[63:0] == prior[63:0] + 1, "header after a counter read did not count");
  sbe_reports(n_sbe, "commands");

  $display("sbe_stateful: %0d corrected errors, %0d headers", n_sbe, n_header);
  ft_quiet_checks();
endtask

task automatic rmw_test(input string name, output bit found);
  found = 1;
  case (name)
    "rmw_memcmd": t_rmw_memcmd();
    "rmw_rerole": t_rmw_rerole();
    "sbe_stateful": t_sbe_stateful();
    default: found = 0;
  endcase
endtask
