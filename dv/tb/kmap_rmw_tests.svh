// roles of stage 0 after a commit that moves every read-modify-write client but the meter:
// register array 0 from unit 4 to unit 1, array 1 from unit 5 to unit 7, counters from unit 7 to unit 4
localparam bit [31:0] REROLE_ROLES = 32'h890A_6571;

// both stateful ALUs, the meter and the counters run in the default action of stage 0, indexed by B0
function automatic kmap_prog rmw_prog();
  kmap_prog p = mtr_prog();
  p.seq_idx[0] |= (cont_b(0) << IDXC_SFU0_LO) | (cont_b(0) << IDXC_SFU1_LO);
  p.def_ctl[0] = ctl_sfu(0, SRC_CONT, 0) | ctl_sfu(1, SRC_CONT, 0) | ctl_mtr(SRC_CONT) |
      ctl_cnt(SRC_CONT);
  p.gw_mode[0] = GWM_C0 | (1 << 6);
  p.gw_sel[0][0] = cont_b(1) | (GW_LT << 8);
  p.gw_mask[0][0] = 32'hFF;
  p.gw_const[0][0] = 8'hC0;
  p.sfu_program(0, 0, 0, sfu_pctl_of(
                0, SBK_CONT, cont_w(1), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NEW, cont_w(2)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 0);
  p.sfu_program(0, 1, 0, sfu_pctl_of(
                0, SBK_CONT, cont_w(4), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_OLD, cont_w(3)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_XOR, 0), 0);
  return p;
endfunction

function automatic bit [191:0] rmw_random_word();
  return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
endfunction

// A memory unit command that the active program does not perform. It goes around the driver's
// command bookkeeping, which expects every memory unit command to enable its unit once, so that
// any enable it causes is reported by the enable check.
task automatic rmw_mem_cmd(input int s, input int unit, input int op, input int index,
                           input bit [191:0] data, output bit [191:0] rdata);
  int word = TGT_MEM | (op << CMD_OP_LO) | (s << CMD_STAGE_LO) | (unit << CMD_UNIT_LO) | (index << CMD_INDEX_LO);
  int model;
  int resp;
  int st;
  int v;
  if (op == OP_WRITE || op == OP_WRITE_RAW)
    for (int w = 0; w < 6; w++) drv.wr(REG_STAGING + 4 * w, data[32*w+:32]);
  model = sb.model_write(REG_CMD, word, RESP_OKAY);
  bus.write_bus(REG_CMD, word, resp);
  check(resp == RESP_OKAY && model == RESP_OKAY, $sformatf(
        "command %08h answered %0d, model %0d", word, resp, model));
  drv.wait_cmd(st);
  check(st[ST_CMD_DONE] && !st[ST_CMD_REFUSED] && !st[ST_CMD_SBE] && !st[ST_CMD_DBE], $sformatf(
        "command %08h to unit %0d ended with status %08h", word, unit, st));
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
      check(v == km_reg_peek(0, alu, c), $sformatf(
            "%s: alu %0d cell %0d reads %08h, model %08h", when, alu, c, v, km_reg_peek(0, alu, c)
            ));
    end
  for (int k = 0; k < 16; k++) begin
    drv.count_read(0, k, 0, packets, bytes, st);
    km_count_peek(0, k, words);
    check({bytes, packets} == {words[3], words[2], words[1], words[0]}, $sformatf(
          "%s: counter %0d reads %0d packets and %0d bytes", when, k, packets, bytes));
    drv.meter_read(0, k, m, st);
    km_meter_peek(0, k, words);
    check(m == {words[3], words[2], words[1], words[0]}, $sformatf(
          "%s: meter %0d reads %032h", when, k, m));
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
  check(word[182:0] == 183'h5_A5A5_0000_1111_2222_3333, $sformatf(
        "action data word reads %046h", word[182:0]));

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
      rmw_mem_cmd(0, unit, op, $urandom_range(3) == 0 ? $urandom_range(511) : $urandom_range(15),
                  rmw_random_word(), rdata);
      n_cmd++;
      if (i % 4 == 3) begin
        bit [31:0] v;
        bit [63:0] packets;
        bit [63:0] bytes;
        case ($urandom_range(
            2
        ))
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
    drv.mem_write(0, 1, k, {
                  55'h0,
                  32'hC000_0003 + 32'h10 * k,
                  32'hC000_0002 + 32'h10 * k,
                  32'hC000_0001 + 32'h10 * k,
                  32'hC000_0000 + 32'h10 * k
                  });
    drv.count_write(0, k, {32'hD000_0001 + 32'h10 * k, 32'hD000_0000 + 32'h10 * k}, {
                    32'hD000_0003 + 32'h10 * k, 32'hD000_0002 + 32'h10 * k});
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
        ft_set(f, cont_b(0), (pick < 7) ? 5 : (pick < 9) ? $urandom_range(7, 4) : $urandom_range(15
               ));
        send_tracked(f);
        n_sent++;
      end
      @(negedge clk);
    end
    for (int k = 0; k < 2; k++) begin
      while (sb.n_in < flip_at[k]) @(negedge clk);
      sb.flip_index = -1;
      drv.commit();
      gaps[k]  = sb.flip_gap;
      flips[k] = sb.flip_index;
      check(sb.flip_index >= 0, $sformatf("commit %0d: no header carried the new epoch", k));
      check(sb.flip_gap == 12, $sformatf(
            "commit %0d moved the clients with a gap of %0d cycles at the flip", k, sb.flip_gap));
      if (k == 0) drv.load(pa);
    end
  join
  drain();
  rmw_compare("back in the first epoch");

  // the second epoch once more, its cells read where the ordered commands now reach them
  drv.install_program(pb);
  rmw_compare("in the second epoch");
  $display("rmw_rerole: %0d headers, flips at headers %0d and %0d with gaps of %0d and %0d cycles",
           sb.n_in, flips[0], flips[1], gaps[0], gaps[1]);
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
  km_mem_peek(0, drv.rmw_unit(sbe_target(client), 0, client & 1), (client < 2) ? index >> 2 : index,
              word);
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
task automatic sbe_plant(input int client, input int index, input int bit_no,
                         output bit [191:0] planted);
  bit [191:0] raw;
  bit [191:0] unused;
  sbe_raw(client, index, 0, '0, raw);
  check(sbe_codeword(raw) && raw == sbe_model_word(client, index), $sformatf(
        "%s index %0d before the error stores %048h, model %048h",
        sbe_name(
            client
        ),
        index,
        raw,
        sbe_model_word(
            client, index
        )
        ));
  planted = raw;
  planted[bit_no] = ~planted[bit_no];
  check(!sbe_codeword(planted), $sformatf(
        "bit %0d flipped in %048h still reads as a codeword", bit_no, raw));
  sbe_raw(client, index, 1, planted, unused);
  wait_cycles(4);
endtask

// the stored word equals the model's and carries check bits of its data
task automatic sbe_stored(int client, int index, string when);
  bit [191:0] raw;
  bit [191:0] unused;
  sbe_raw(client, index, 0, '0, raw);
  check(sbe_codeword(raw), $sformatf(
        "%s: %s index %0d stores %048h, not a codeword", when, sbe_name(client), index, raw));
  check(raw == sbe_model_word(client, index), $sformatf(
        "%s: %s index %0d stores %048h, model %048h",
        when,
        sbe_name(
            client
        ),
        index,
        raw,
        sbe_model_word(
            client, index
        )
        ));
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
        1:
        bit_no = (client < 2) ? 32 * ((cell_no + 1 + $urandom_range(2)) % 4) + $urandom_range(31) :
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
          check(new_cell == old_cell + ft_cont(f, cont_w(1)), $sformatf(
                "%s: cell %08h after adding %08h to %08h",
                when,
                new_cell,
                ft_cont(
                    f, cont_w(1)
                ),
                old_cell
                ));
          check(ft_out(r, cont_w(2)) == new_cell, $sformatf(
                "%s: new cell result %08h, expected %08h", when, ft_out(r, cont_w(2)), new_cell));
        end
        1: begin
          check(new_cell == (old_cell ^ ft_cont(f, cont_w(4))), $sformatf(
                "%s: cell %08h after XOR of %08h into %08h",
                when,
                new_cell,
                ft_cont(
                    f, cont_w(4)
                ),
                old_cell
                ));
          check(ft_out(r, cont_w(3)) == old_cell, $sformatf(
                "%s: old cell result %08h, expected %08h", when, ft_out(r, cont_w(3)), old_cell));
        end
        2:
        check(later[MTRW_PROF_LO+:MTRW_PROF_W] == prior[MTRW_PROF_LO+:MTRW_PROF_W], $sformatf(
              "%s: profile %0d became %0d",
              when,
              prior[MTRW_PROF_LO+:MTRW_PROF_W],
              later[MTRW_PROF_LO+:MTRW_PROF_W]
              ));
        default: begin
          drv.count_read(0, index, 0, packets, bytes, st);
          check(packets == prior[63:0] + 1 && bytes == prior[127:64] + f.frame_len(), $sformatf(
                "%s: %0d packets and %0d bytes after %0d and %0d",
                when,
                packets,
                bytes,
                prior[63:0],
                prior[127:64]
                ));
        end
      endcase
      for (int other = 0; other < 4; other++) begin
        if (client < 2 && other != cell_no)
          check(later[32*other+:32] == prior[32*other+:32], $sformatf(
                "%s: cell %0d of the word changed", when, 4 * (index / 4) + other));
      end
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
    for (int i = first + 1; i < sb.outs.size(); i++) begin
      check(sb.outs[i].acc == sb.outs[i-1].acc + 2, $sformatf(
            "burst header %0d accepted %0d cycles after the one ahead",
            i - first,
            sb.outs[i].acc - sb.outs[i-1].acc
            ));
    end
  end
  n_sbe += 3;
  n_header += 9;
  sbe_stored(0, 21, "forwarded register word");
  sbe_stored(2, 26, "forwarded meter word");
  sbe_stored(3, 28, "forwarded counter word");
  later = sbe_model_data(3, 28);
  check(later[63:0] == prior[63:0] + 3, $sformatf(
        "counter 28 counted %0d of three headers", later[63:0] - prior[63:0]));
  sbe_reports(n_sbe, "forwarded words");

  // errors in all four clients' words, met by one header
  for (int client = 0; client < 4; client++)
    sbe_plant(client, 29, $urandom_range(MU_DATA_W + 8), planted);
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
    check(st[ST_CMD_SBE] && !st[ST_CMD_DBE] && v == prior[32*(cell_no%4)+:32], $sformatf(
          "register read of cell %0d: %08h with status %08h, stored %08h",
          cell_no,
          v,
          st,
          prior[32*(cell_no%4)+:32]
          ));
    n_sbe++;
    sbe_raw(0, 13, 0, '0, raw);
    check(raw == planted, "a register read wrote its word back");
  end
  drv.reg_write(0, 0, 14, 32'h5BE0_0014);
  n_sbe++;
  sbe_stored(0, 13, "register write");
  later = sbe_model_data(0, 13);
  check(later == {prior[127:96], 32'h5BE0_0014, prior[63:0]}, $sformatf(
        "register write over a corrected word left %032h", later));

  prior = sbe_model_data(2, 9);
  sbe_plant(2, 9, 100, planted);
  drv.meter_read(0, 9, m, st);
  check(st[ST_CMD_SBE] && m == prior, $sformatf(
        "meter read %032h with status %08h, stored %032h", m, st, prior));
  n_sbe++;
  m[31:0] = 32'h0000_5BE0;
  drv.meter_write(0, 9, m);
  n_sbe++;
  sbe_stored(2, 9, "meter write");

  prior = sbe_model_data(3, 11);
  sbe_plant(3, 11, 3, planted);
  drv.count_read(0, 11, 1, packets, bytes, st);
  check(st[ST_CMD_SBE] && {bytes, packets} == prior, $sformatf(
        "clearing counter read %0d and %0d with status %08h", packets, bytes, st));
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

// extended Hamming code of a memory unit word, written out here rather than taken from the model
function automatic bit [191:0] raw_encode(bit [182:0] data);
  bit [191:0] word = {9'h0, data};
  int position = 3;
  int syndrome = 0;
  for (int i = 0; i < MU_DATA_W; i++) begin
    while ((position & (position - 1)) == 0) position++;
    if (data[i]) syndrome ^= position;
    position++;
  end
  word[MU_DATA_W+:8] = syndrome[7:0];
  word[MU_DATA_W+8]  = ^word[MU_DATA_W+7:0];
  return word;
endfunction

// The word that a client of stage 0 in rmw_prog addresses with B0, -1 for a header that skips
// the stage. Register cells 8 to 11 share word 2, and meters and counters have one word each.
function automatic int raw_word_of(int client, kmap_frame f);
  int index = ft_cont(f, cont_b(0));
  if (ft_cont(f, cont_b(1)) >= 8'hC0) return -1;
  return (client < 2) ? index / 4 : index;
endfunction

// A raw write of a register, meter or counter word while headers use it, then, for some writes, a
// command on the same word as soon as the port takes one. The headers of the next two slots work on
// the written data bits unchecked, later ones on the checked word. The model follows the slot of
// every operation, so the outputs, the state and the error counters are compared with it.
task automatic t_rmw_raw_near();
  kmap_prog p = rmw_prog();
  int raw_index[4] = '{9, 9, 8, 8};
  int raw_word[4] = '{2, 2, 8, 8};
  string variant_name[4] = '{
      "a codeword",
      "one data bit flipped",
      "two data bits flipped",
      "one check bit flipped"
  };
  int near[4][4][3];
  int follow_gap[$];
  int unsigned raw_place[$];
  int raw_client[$];
  int raw_variant[$];
  bit feeding = 1;
  int n_sent = 0;
  bit [127:0] m;
  int st;
  int v;
  start();
  drv.install_program(p);
  sb.keep_records = 1;
  foreach (near[c, k, d]) near[c][k][d] = 0;
  for (int c = 0; c < 16; c++) begin
    drv.reg_write(0, 0, c, $urandom());
    drv.reg_write(0, 1, c, $urandom());
  end
  for (int k = 0; k < 16; k++) begin
    m = {$urandom(), $urandom(), $urandom(), $urandom()};
    m[MTRW_PROF_LO+:MTRW_PROF_W] = k % 5;
    drv.meter_write(0, k, m);
    drv.count_write(0, k, {$urandom_range(255), $urandom()}, {$urandom_range(255), $urandom()});
  end

  fork
    // headers on the written word in most slots, on other words and skipping the stage in the rest
    while (feeding) begin
      if (src.q.size() < 4) begin
        kmap_frame f = ft_frame($urandom_range(1500, FT_FRAME));
        int pick = $urandom_range(99);
        ft_set(f, cont_b(0), (pick < 55) ? 8 : (pick < 70) ? $urandom_range(11, 9) : $urandom_range(
               7));
        ft_set(f, cont_b(1), (pick >= 75) ? $urandom_range(8'hFF, 8'hC0) : $urandom_range(8'hBF));
        ft_set(f, cont_b(3), $urandom_range(3));
        send_tracked(f);
        n_sent++;
      end
      @(negedge clk);
    end
    begin
      for (int trial = 0; trial < 64; trial++) begin
        int client = trial % 4;
        int variant = (trial / 4) % 4;
        int tgt = sbe_target(client);
        bit [182:0] data = {55'h0, $urandom(), $urandom(), $urandom(), $urandom()};
        bit [191:0] word;
        int first_bit = $urandom_range(127);
        int placed = sb.n_placed;

        if (client == 2) data[MTRW_PROF_LO+:MTRW_PROF_W] = $urandom_range(4);
        word = raw_encode(data);
        case (variant)
          1: word[first_bit] = ~word[first_bit];
          2: begin
            word[first_bit] = ~word[first_bit];
            word[(first_bit+1+$urandom_range(125))%128] ^= 1'b1;
          end
          3: word[MU_DATA_W+$urandom_range(8)] ^= 1'b1;
          default: ;
        endcase
        drv.ocmd_post(tgt, OP_WRITE_RAW, 0, 0, client & 1, raw_index[client], {576'h0, word});
        do drv.hw_status(st); while (st[ST_CMD_BUSY]);

        // a command on the same word at once, for half of the writes
        if (trial % 8 >= 4) begin
          int op = (trial / 8) % 4;
          int view = 0;
          if (op == OP_READ && tgt == TGT_COUNT && trial >= 32) view = 1;
          drv.ocmd_post(tgt, op, view, 0, client & 1, raw_index[client], {576'h0, raw_encode(data)
                        });
          do drv.hw_status(st); while (st[ST_CMD_BUSY]);
        end
        while (sb.n_placed < placed + 1 + (trial % 8 >= 4)) @(negedge clk);
        raw_place.push_back(sb.places[placed]);
        raw_client.push_back(client);
        raw_variant.push_back(variant);
        if (trial % 8 >= 4) follow_gap.push_back((sb.places[placed+1] - sb.places[placed]) / 2);

        // The read data and status of both commands, once the model has them. The error counters
        // are compared after the drain, because the model counts a header's errors as it leaves.
        for (int w = 0; w < 6; w++) drv.rd(REG_RDATA + 4 * w, v, 1);
        drv.rd(REG_STATUS, v, 1);
        drv.wr(REG_STATUS, (1 << ST_CMD_DONE) | (1 << ST_CMD_SBE) | (1 << ST_CMD_DBE));
        wait_cycles($urandom_range(40));
      end
      feeding = 0;
    end
  join
  drain();

  // which headers met each raw write one, two and more slots after it
  foreach (raw_place[r]) begin
    bit met = 0;
    foreach (sb.outs[i]) begin
      int unsigned at = sb.outs[i].pacc + LAT_PRS + 6;
      int word_no = raw_word_of(raw_client[r], sent[sb.outs[i].index]);
      if (!met && at > raw_place[r] && word_no == raw_word[raw_client[r]]) begin
        int slots = (at - raw_place[r]) / 2;
        near[raw_client[r]][raw_variant[r]][(slots>2)?0 : slots]++;
        met = 1;
      end
    end
  end
  for (int c = 0; c < 4; c++)
    for (int k = 0; k < 4; k++) begin
      $display(
          "rmw_raw_near: %s, %s: first header one slot after %0d times, two slots after %0d, later %0d",
          sbe_name(c), variant_name[k], near[c][k][1], near[c][k][2], near[c][k][0]);
      if (k > 0)
        check(near[c][k][1] + near[c][k][2] > 0, $sformatf(
              "%s, %s: no header within two slots", sbe_name(c), variant_name[k]));
    end
  for (int c = 0; c < 4; c++) begin
    int one = 0;
    int two = 0;
    for (int k = 0; k < 4; k++) begin
      one += near[c][k][1];
      two += near[c][k][2];
    end
    check(one > 0 && two > 0, $sformatf(
          "%s: %0d raw writes met one slot and %0d two slots after", sbe_name(c), one, two));
  end
  follow_gap.sort();
  if (follow_gap.size() > 0)
    $display(
        "rmw_raw_near: the command after a raw write came %0d to %0d slots after it",
        follow_gap[0],
        follow_gap[$]
    );
  rmw_compare("after the raw writes");
  $display("rmw_raw_near: %0d raw writes, %0d headers", raw_place.size(), n_sent);
  ft_quiet_checks();
endtask

// default action data of stage 0, word k at [32k+31:32k]
localparam bit [127:0] DAD_WORDS = {32'h4400_0004, 32'h0033_0003, 32'h0000_2202, 32'h0000_0011};

// Every action of stage 0 adds action data word adw to cell 0 of ALU 0 and word 3 - adw to
// cell 0 of ALU 1, and runs the meter and counter 0. Headers with B1 of 0xC0 or more apply no table.
function automatic kmap_prog dad_prog(int adw);
  kmap_prog p = mtr_prog();
  bit [31:0] sidefx = ctl_sfu(
      0, SRC_ZERO, adw
  ) | ctl_sfu(
      1, SRC_IMM, adw
  ) | ctl_mtr(
      SRC_IMM
  ) | ctl_cnt(
      SRC_ZERO
  );
  ft_key_lanes(p, 0);
  p.em_ctrl[0] = 6;
  p.seq_ctrl[0] = 1 << SEQC_XEN;
  p.gw_mode[0] = GWM_C0 | (1 << 2);
  p.gw_sel[0][0] = cont_b(1) | (GW_LT << 8);
  p.gw_mask[0][0] = 32'hFF;
  p.gw_const[0][0] = 8'hC0;
  for (int q = 0; q < 4; q++) begin
    p.sfu_program(0, 0, q, sfu_pctl_of(
                  0, SBK_AD, 0, q, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NEW, cont_w(2)),
                  sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 0);
    p.sfu_program(0, 1, q, sfu_pctl_of(
                  0, SBK_AD, 0, 3 - q, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_OLD, cont_w(3)),
                  sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 0);
  end
  p.def_ad[0] = DAD_WORDS;
  p.def_instr[0] = '0;
  p.def_instr[0][0+:24] = op(cont_w(5), OPC_SET, 0, KIND_AD, 4 * adw);
  p.def_ctl[0] = sidefx;
  for (int i = 1; i < 4; i++) begin
    p.instr[0][i]   = p.def_instr[0];
    p.act_ctl[0][i] = ctl_of(0, i != 3) | sidefx;
  end
  return p;
endfunction

// action data word adw of a header, as the specification gives it
function automatic bit [31:0] dad_operand(kmap_frame f, int adw, bit [127:0] hit_ad[4]);
  if (ft_cont(f, cont_b(1)) >= 8'hC0 || f.tag == 0) return DAD_WORDS[32*adw+:32];
  return hit_ad[f.tag][32*adw+:32];
endfunction

// The default action's stateful operands come from SEQ_DEF_AD, first alone, then beside hits
// whose action data comes from memory (instructions 1 and 2) or is zero (instruction 3).
task automatic t_sfu_default_ad();
  kmap_prog p;
  bit [31:0] hit_w0[4] = '{0, 32'hE000_0001, 32'hE000_0002, 32'hE000_0003};
  bit [127:0] hit_ad[4];
  bit [31:0] base[2];
  bit [31:0] expect_cell[2];
  bit [31:0] v;
  bit [63:0] packets;
  bit [63:0] bytes;
  longint n_action = 0;
  int st;
  start();
  hit_ad[0] = '0;
  hit_ad[1] = {32'h0D00_0013, 32'h0C00_0012, 32'h0B00_0011, 32'h0A00_0010};
  hit_ad[2] = {32'h0000_D023, 32'h0000_C022, 32'h0000_B021, 32'h0000_A020};
  hit_ad[3] = '0;

  for (int adw = 0; adw < 4; adw++) begin
    p = dad_prog(adw);
    drv.install_program(p);
    if (adw == 0)
      for (int i = 1; i < 4; i++) begin
        drv.mem_write(0, FT_XAD, i, {55'h0, hit_ad[i]});
        add_entry(0, ft_xkey(p, 0, frame_with_w0(hit_w0[i])), i, i);
      end
    for (int alu = 0; alu < 2; alu++) begin
      base[alu] = 32'h1000_0000 * (alu + 1) + 32'h100 * adw;
      drv.reg_write(0, alu, 0, base[alu]);
      expect_cell[alu] = base[alu];
    end

    // every header runs the default action, half of them after a miss
    for (int i = 0; i < 24; i++) begin
      kmap_frame f = frame_with_w0(32'h5000_0000 | i);
      ft_set(f, cont_b(1), (i % 2) ? 8'hC0 + i : i);
      f.tag = 0;
      for (int alu = 0; alu < 2; alu++) begin
        expect_cell[alu] += dad_operand(f, alu ? 3 - adw : adw, hit_ad);
      end
      send_tracked(f);
    end
    drain();
    n_action += 24;
    for (int alu = 0; alu < 2; alu++) begin
      drv.reg_read(0, alu, 0, v, st);
      check(v == km_reg_peek(0, alu, 0) && v == expect_cell[alu], $sformatf(
            "adw %0d, misses only: alu %0d cell 0 reads %08h, model %08h, from SEQ_DEF_AD %08h",
            adw,
            alu,
            v,
            km_reg_peek(
                0, alu, 0
            ),
            expect_cell[alu]
            ));
    end

    // hits, misses and headers that apply no table, back to back on the same cells
    for (int i = 0; i < 60; i++) begin
      int pick = $urandom_range(5);
      kmap_frame f = frame_with_w0((pick < 3) ? hit_w0[pick+1] : 32'h6000_0000 | i);
      ft_set(f, cont_b(1), (pick == 5) ? $urandom_range(8'hFF, 8'hC0) : $urandom_range(8'hBF));
      f.tag = (pick < 3) ? pick + 1 : 0;
      for (int alu = 0; alu < 2; alu++) begin
        expect_cell[alu] += dad_operand(f, alu ? 3 - adw : adw, hit_ad);
      end
      send_tracked(f);
    end
    drain();
    n_action += 60;
    for (int alu = 0; alu < 2; alu++) begin
      drv.reg_read(0, alu, 0, v, st);
      check(v == km_reg_peek(0, alu, 0) && v == expect_cell[alu], $sformatf(
            "adw %0d, hits and misses: alu %0d cell 0 reads %08h, model %08h, expected %08h",
            adw,
            alu,
            v,
            km_reg_peek(
                0, alu, 0
            ),
            expect_cell[alu]
            ));
    end
  end

  // meter and counter 0 took every header, and no other cell moved
  drv.count_read(0, 0, 0, packets, bytes, st);
  check(packets == n_action, $sformatf(
        "counter 0 holds %0d packets, %0d actions ran", packets, n_action));
  rmw_compare("after the default action data rounds");
  $display("sfu_default_ad: %0d headers", sb.n_in);
  ft_quiet_checks();
endtask

// stage 0 after the commit: unit 4 (register array 0) serves way 2 and unit 7 (counters) is
// a second exact action data unit
localparam bit [31:0] CMDRR_ROLES = 32'h5983_6521;
localparam int CMDRR_WAY_UNIT = 4;
localparam int CMDRR_AD_UNIT = 7;

function automatic kmap_prog cmdrr_prog();
  kmap_prog p = mtr_prog();
  bit [31:0] sidefx = ctl_sfu(1, SRC_CONT, 0) | ctl_cnt(SRC_CONT);
  ft_key_lanes(p, 0);
  p.em_ctrl[0]  = 6;
  p.seq_ctrl[0] = 1 << SEQC_XEN;
  p.gw_mode[0]  = 1 << 2;
  p.seq_idx[0] |= (cont_b(0) << IDXC_SFU0_LO) | (cont_b(0) << IDXC_SFU1_LO);
  p.def_ctl[0] = ctl_sfu(0, SRC_CONT, 0) | sidefx;
  p.sfu_program(0, 0, 0, sfu_pctl_of(
                0, SBK_CONT, cont_w(1), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_NEW, cont_w(2)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_ADD, 0), 0);
  p.sfu_program(0, 1, 0, sfu_pctl_of(
                0, SBK_CONT, cont_w(4), 0, SPR_TRUE, 0, 0, SPR_FALSE, 0, 0, SRS_OLD, cont_w(3)),
                sfu_pexp_of(SOP_KEEP, 0, SOP_XOR, 0), 0);
  for (int i = 1; i < 3; i++) begin
    p.instr[0][i][0+:24] = op(cont_w(5), OPC_SET, 0, KIND_AD, 0);
    p.instr[0][i][24+:24] = op(cont_w(6), OPC_SET, 0, KIND_AD, 4 * i);
    p.act_ctl[0][i] = ctl_of(0, 1) | sidefx;
  end
  return p;
endfunction

// A memory unit command to a register or counter unit, then a commit that makes the unit a way or
// action data unit, with 0, 3 or 60 slots between them. Entries are then written to the re-roled
// units and read back while headers look them up.
task automatic t_rmw_cmd_rerole();
  kmap_prog pa = cmdrr_prog();
  kmap_prog pb;
  bit [31:0] way0_w0[2] = '{32'hA000_0001, 32'hA000_0002};
  bit [31:0] live_w0[$];
  int gap_slots[3] = '{0, 3, 60};
  bit feeding = 1;
  bit [191:0] rdata;
  bit [191:0] word;
  bit [127:0] m;
  int flips[6];
  int st;
  int v;
  start();
  pb = pa.clone();
  pb.roles[0] = CMDRR_ROLES;
  drv.install_program(pa);

  for (int c = 0; c < 16; c++) begin
    drv.reg_write(0, 0, c, 32'h1000_0000 + 32'h0101 * c);
    drv.reg_write(0, 1, c, 32'h2000_0000 + 32'h0202 * c);
    drv.count_write(0, c, 64'h100 * c, 64'h1_0000 * c);
  end
  for (int k = 0; k < 4; k++)
    drv.mem_write(0, FT_XAD, k, {
                  55'h0, 32'h0AD0_0003 + k, 32'h0AD0_0002, 32'h0AD0_0001, 32'h0AD0_0000 + k});

  // Way 0 entries whose action data is in the second action data unit, which only the second epoch
  // has. They point above the words rewritten under traffic, because the model applies a memory
  // unit write at once and cannot follow a header that read the word before the write landed.
  foreach (way0_w0[j]) begin
    add_entry(0, ft_xkey(pa, 0, frame_with_w0(way0_w0[j])), 1, 512 + 8 + j);
    live_w0.push_back(way0_w0[j]);
  end

  fork
    while (feeding) begin
      if (src.q.size() < 6) begin
        int pick = $urandom_range(9);
        kmap_frame f = frame_with_w0(
            (pick < 6) ? live_w0[$urandom_range(live_w0.size()-1)] : $urandom()
        );
        ft_set(f, cont_b(0), $urandom_range(15));
        send_tracked(f);
      end
      @(negedge clk);
    end
    begin
      for (int r = 0; r < 6; r++) begin
        int gap = gap_slots[r%3];
        int last_op = (r < 3) ? OP_READ : OP_WRITE;
        int last_index = $urandom_range(3);
        int cmd_word = TGT_MEM | (last_op << CMD_OP_LO) | (CMDRR_WAY_UNIT << CMD_UNIT_LO) | (last_index << CMD_INDEX_LO);
        int way_index[$];
        bit [182:0] entry[$];
        bit [127:0] ad[$];

        way_index.delete();
        entry.delete();
        ad.delete();

        // every operation on both units, waited for
        for (int k = 0; k < 4; k++) begin
          rmw_mem_cmd(0, CMDRR_WAY_UNIT, (k + r) % 4, $urandom_range(3), rmw_random_word(), rdata);
          rmw_mem_cmd(0, CMDRR_AD_UNIT, (k + r + 1) % 4, $urandom_range(15), rmw_random_word(),
                      rdata);
        end

        // the last command posted, the commit after the gap
        drv.load(pb);
        if (last_op == OP_WRITE) begin
          word = rmw_random_word();
          for (int w = 0; w < 6; w++) drv.wr(REG_STAGING + 4 * w, word[32*w+:32]);
        end
        drv.wr_post(REG_CMD, cmd_word, RESP_OKAY);
        wait_cycles(2 * gap);
        sb.flip_index = -1;
        drv.commit();
        flips[r] = sb.flip_gap;
        check(sb.flip_index >= 0 && sb.flip_gap == 12, $sformatf(
              "round %0d: commit to way roles flipped at header %0d with a gap of %0d cycles",
              r,
              sb.flip_index,
              sb.flip_gap
              ));
        drv.rd(REG_STATUS, st, 1);
        check(
            st[ST_CMD_DONE] && !st[ST_CMD_BUSY] && !st[ST_CMD_REFUSED] && !st[ST_CMD_SBE] && !st[ST_CMD_DBE],
            $sformatf(
            "round %0d: command %08h %0d slots before the commit left STATUS %08h",
            r,
            cmd_word,
            gap,
            st
            ));
        if (last_op == OP_READ)
          for (int w = 0; w < 6; w++) begin
            drv.rd(REG_RDATA + 4 * w, v);
            check(v == 0, $sformatf(
                  "round %0d: command %08h returned %08h in RDATA%0d", r, cmd_word, v, w));
          end
        drv.wr(REG_STATUS, (1 << ST_CMD_DONE) | (1 << ST_CMD_SBE) | (1 << ST_CMD_DBE));

        // the words the commands addressed still hold what the register and counter operations left
        for (int k = 0; k < 4; k++) drv.mem_read(0, CMDRR_WAY_UNIT, k, 0, word, st);
        for (int k = 0; k < 16; k += 3) drv.mem_read(0, CMDRR_AD_UNIT, k, 0, word, st);

        // way 2 entries and their action data in the second action data unit, under traffic
        for (int j = 0; way_index.size() < 4; j++) begin
          bit [31:0] w0 = 32'hB000_0000 | (r << 8) | j;
          bit [127:0] key = ft_xkey(pb, 0, frame_with_w0(w0));
          int idx[4];
          bit taken = 0;
          drv.entry_slots(0, key, idx);
          foreach (way_index[k]) if (way_index[k] == idx[2]) taken = 1;
          if (taken) continue;
          way_index.push_back(idx[2]);
          entry.push_back(entry_word(key, pb.key_bytes(0), 512 + way_index.size() - 1, 2));
          ad.push_back({
                       32'h7A00_0000 | (r << 8) | j,
                       32'h7B00_0000 | (r << 8),
                       32'h7C00_0000 | j,
                       32'h7D00_0000 | r
                       });
          drv.mem_write(0, CMDRR_AD_UNIT, way_index.size() - 1, {55'h0, ad[$]});
          drv.place(0, 2, CMDRR_WAY_UNIT, idx[2], key, entry[$], 0);
          live_w0.push_back(w0);
        end
        foreach (way_index[j]) begin
          drv.mem_read(0, CMDRR_WAY_UNIT, way_index[j], 0, word, st);
          check(word[182:0] == entry[j], $sformatf(
                "round %0d: way 2 word %0d reads %046h, written %046h",
                r,
                way_index[j],
                word[182:0],
                entry[j]
                ));
          drv.mem_read(0, CMDRR_AD_UNIT, j, 0, word, st);
          check(
              word[127:0] == ad[j], $sformatf(
              "round %0d: action data word %0d reads %032h, written %032h", r, j, word[127:0], ad[j]
              ));
        end
        wait_cycles(200);

        // back to register and counter roles
        drv.load(pa);
        sb.flip_index = -1;
        drv.commit();
        check(sb.flip_index >= 0 && sb.flip_gap == 12, $sformatf(
              "round %0d: commit back flipped at header %0d with a gap of %0d cycles",
              r,
              sb.flip_index,
              sb.flip_gap
              ));
        repeat (4) void'(live_w0.pop_back());
        wait_cycles(100);
      end
      feeding = 0;
    end
  join
  drain();
  rmw_compare("after the re-role rounds");
  $display("rmw_cmd_rerole: %0d headers, flip gaps %p", sb.n_in, flips);
  ft_quiet_checks();
endtask

task automatic rmw_test(input string name, output bit found);
  found = 1;
  case (name)
    "rmw_memcmd": t_rmw_memcmd();
    "rmw_rerole": t_rmw_rerole();
    "sbe_stateful": t_sbe_stateful();
    "rmw_raw_near": t_rmw_raw_near();
    "sfu_default_ad": t_sfu_default_ad();
    "rmw_cmd_rerole": t_rmw_cmd_rerole();
    default: found = 0;
  endcase
endtask
