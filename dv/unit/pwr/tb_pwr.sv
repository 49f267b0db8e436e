module tb_pwr;

  `include "kmap_defs.vh"
  `include "kmap_regs.vh"

  localparam int N_COUNT = 13;
  localparam int N_GCOUNT = N_COUNT - 1;
  localparam int BANK_OWN = N_PWR_BANK - 1;
  localparam int NARROW_W = 5;
  localparam int N_DUT = 3;
  localparam int SPLIT = 3;
  localparam int DUT_SPLIT = 2;
  localparam int CYCLES = 40_000;
  localparam int RESET_AT = 17_000;
  localparam int RESET_LEN = 4;
  localparam int MAX_REPORT = 20;
  localparam logic [2:0] STAGE = 3'd5;

  // counter register offsets, in counter order
  localparam logic [10:0] OFFSETS[N_COUNT] = '{
      PWR_SLOTS,
      PWR_XLOOK,
      PWR_TLOOK,
      PWR_RMW,
      PWR_MEMEN,
      PWR_OPEN + 11'h00,
      PWR_OPEN + 11'h04,
      PWR_OPEN + 11'h08,
      PWR_OPEN + 11'h0C,
      PWR_OPEN + 11'h10,
      PWR_OPEN + 11'h14,
      PWR_OPEN + 11'h18,
      PWR_OPEN + 11'h1C
  };

  // addresses near the counters that name no register of this stage
  localparam logic [15:0] FOREIGN[8] = '{
      16'h4714,
      16'h4718,
      16'h471C,
      16'h4740,
      16'h46FC,
      16'h1700,
      16'h2704,
      16'h0700
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic csr_cfg_wr = 1'b0;
  logic csr_cfg_rd = 1'b0;
  logic [13:0] csr_cfg_addr = '0;
  logic csr_cfg_sel;
  logic [31:0] csr_cfg_wdata = '0;
  logic [N_PWR_BANK-1:0] pwr_bank_en = '0;
  logic [SPLIT-1:0] pwr_carriage_en = '0;
  logic pwr_test_en = 1'b0;
  logic pwr_ev_slot = 1'b0;
  logic pwr_ev_xlook = 1'b0;
  logic pwr_ev_tlook = 1'b0;
  logic [PWR_RMW_W-1:0] pwr_ev_rmw = '0;
  logic [PWR_MEMEN_W-1:0] pwr_ev_memen = '0;

  logic [31:0] cfg_rdata[N_DUT];
  logic cfg_hit[N_DUT];
  logic [N_PWR_BANK-1:0] gclk[N_DUT];
  logic whole_gclk[DUT_SPLIT];
  logic [SPLIT-1:0] carriage_gclk;
  logic [N_COUNT-1:0] counter_gclk[N_DUT];
  logic event_gclk[N_DUT];

  // region select as the control unit decodes it beside the address
  assign csr_cfg_sel = csr_cfg_addr[13:10] == RGN_STAGE0[15:12] + 4'(STAGE);

  kmap_pwr u_wide (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg_sel      (csr_cfg_sel),
      .csr_cfg_wr       (csr_cfg_wr),
      .csr_cfg_rd       (csr_cfg_rd),
      .csr_cfg_addr     (csr_cfg_addr),
      .csr_cfg_wdata    (csr_cfg_wdata),
      .pwr_cfg_rdata    (cfg_rdata[0]),
      .pwr_cfg_hit      (cfg_hit[0]),
      .pwr_bank_en      (pwr_bank_en),
      .pwr_test_en      (pwr_test_en),
      .pwr_gclk         (gclk[0]),
      .pwr_carriage_en  (1'b0),
      .pwr_carriage_gclk(whole_gclk[0]),
      .pwr_ev_slot      (pwr_ev_slot),
      .pwr_ev_xlook     (pwr_ev_xlook),
      .pwr_ev_tlook     (pwr_ev_tlook),
      .pwr_ev_rmw       (pwr_ev_rmw),
      .pwr_ev_memen     (pwr_ev_memen)
  );

  // a narrow copy reaches the top of its counters within the run
  kmap_pwr #(
      .COUNT_W(NARROW_W)
  ) u_narrow (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg_sel      (csr_cfg_sel),
      .csr_cfg_wr       (csr_cfg_wr),
      .csr_cfg_rd       (csr_cfg_rd),
      .csr_cfg_addr     (csr_cfg_addr),
      .csr_cfg_wdata    (csr_cfg_wdata),
      .pwr_cfg_rdata    (cfg_rdata[1]),
      .pwr_cfg_hit      (cfg_hit[1]),
      .pwr_bank_en      (pwr_bank_en),
      .pwr_test_en      (pwr_test_en),
      .pwr_gclk         (gclk[1]),
      .pwr_carriage_en  (1'b0),
      .pwr_carriage_gclk(whole_gclk[1]),
      .pwr_ev_slot      (pwr_ev_slot),
      .pwr_ev_xlook     (pwr_ev_xlook),
      .pwr_ev_tlook     (pwr_ev_tlook),
      .pwr_ev_rmw       (pwr_ev_rmw),
      .pwr_ev_memen     (pwr_ev_memen)
  );

  // bank 0 split into carriage gates, counted as open when any of them is
  kmap_pwr #(
      .CARRIAGE(SPLIT)
  ) u_split (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg_sel      (csr_cfg_sel),
      .csr_cfg_wr       (csr_cfg_wr),
      .csr_cfg_rd       (csr_cfg_rd),
      .csr_cfg_addr     (csr_cfg_addr),
      .csr_cfg_wdata    (csr_cfg_wdata),
      .pwr_cfg_rdata    (cfg_rdata[DUT_SPLIT]),
      .pwr_cfg_hit      (cfg_hit[DUT_SPLIT]),
      .pwr_bank_en      (pwr_bank_en),
      .pwr_test_en      (pwr_test_en),
      .pwr_gclk         (gclk[DUT_SPLIT]),
      .pwr_carriage_en  (pwr_carriage_en),
      .pwr_carriage_gclk(carriage_gclk),
      .pwr_ev_slot      (pwr_ev_slot),
      .pwr_ev_xlook     (pwr_ev_xlook),
      .pwr_ev_tlook     (pwr_ev_tlook),
      .pwr_ev_rmw       (pwr_ev_rmw),
      .pwr_ev_memen     (pwr_ev_memen)
  );

  always #5 clk = ~clk;

  // the gates in front of each copy's counters
  assign counter_gclk[0] = u_wide.pwr_counter_gclk;
  assign counter_gclk[1] = u_narrow.pwr_counter_gclk;
  assign counter_gclk[DUT_SPLIT] = u_split.pwr_counter_gclk;
  assign event_gclk[0] = u_wide.pwr_event_gclk;
  assign event_gclk[1] = u_narrow.pwr_event_gclk;
  assign event_gclk[DUT_SPLIT] = u_split.pwr_event_gclk;

  // model state, with the events and the clear that reach the counters in the next cycle
  longint unsigned model[N_DUT][N_COUNT];
  longint unsigned pending[N_DUT][N_COUNT];
  int pending_clear;
  longint unsigned top[N_DUT];
  bit [N_PWR_BANK-1:0] expect_pulse[N_DUT];
  bit [SPLIT-1:0] expect_carriage;
  int unsigned pulses[N_DUT][N_PWR_BANK];
  int unsigned expect_pulses[N_DUT][N_PWR_BANK];
  int unsigned carriage_pulses[SPLIT];
  int unsigned expect_carriage_pulses[SPLIT];
  bit [N_COUNT-1:0] expect_counter[N_DUT];
  bit expect_event[N_DUT];
  int unsigned counter_pulses[N_DUT][N_COUNT];
  int unsigned expect_counter_pulses[N_DUT][N_COUNT];
  int unsigned event_pulses[N_DUT];
  int unsigned expect_event_pulses[N_DUT];

  int errors = 0;
  int checks = 0;

  // what the run reached, so that no check passes by never firing
  int seen_clear_inc = 0;
  int seen_read_after_clear = 0;
  int seen_saturate = 0;
  int seen_memen_cross = 0;
  int seen_read_hit = 0;
  int seen_foreign = 0;
  int seen_own_gated = 0;
  int seen_own_open = 0;
  int seen_idle_closed = 0;
  int seen_after_reset = 0;
  int seen_split_gated = 0;
  int seen_split_partly = 0;
  int seen_counter_partly = 0;
  int seen_event_gated = 0;

  function automatic void expect_that(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_REPORT) $display("mismatch at %0t: %s", $time, what);
    end
  endfunction

  // the counter a byte address names in this stage, or -1
  function automatic int counter_of(logic [15:0] address);
    if (address[15:12] != RGN_STAGE0[15:12] + STAGE) return -1;
    for (int count = 0; count < N_COUNT; count++) begin
      if (address[10:0] == OFFSETS[count]) return count;
    end
    return -1;
  endfunction

  // pulse counts from the gated clocks themselves
  for (genvar dut = 0; dut < N_DUT; dut++) begin : g_dut
    for (genvar bank = 0; bank < N_PWR_BANK; bank++) begin : g_bank
      always @(posedge gclk[dut][bank]) pulses[dut][bank]++;
    end
  end
  for (genvar carry = 0; carry < SPLIT; carry++) begin : g_carry
    always @(posedge carriage_gclk[carry]) carriage_pulses[carry]++;
  end

  // counter and event gates, counted outside reset
  for (genvar dut = 0; dut < N_DUT; dut++) begin : g_gate
    for (genvar count = 0; count < N_COUNT; count++) begin : g_counter
      always @(posedge counter_gclk[dut][count]) if (rst_n) counter_pulses[dut][count]++;
    end
    always @(posedge event_gclk[dut]) if (rst_n) event_pulses[dut]++;
  end

  // One cycle of the model, from the inputs held over the cycle. The counters
  // take the events and the clear of the cycle before, and each counter's gate
  // opens for its own, so a clear still discards the events of its own cycle.
  function automatic void model_cycle(bit in_reset, int clear);
    longint unsigned inc[N_COUNT];
    bit own_change;
    bit any_inc;
    bit any_pending;
    inc[0] = pwr_ev_slot;
    inc[1] = pwr_ev_xlook;
    inc[2] = pwr_ev_tlook;
    inc[3] = pwr_ev_rmw;
    inc[4] = pwr_ev_memen;
    for (int bank = 0; bank < BANK_OWN; bank++) inc[5+bank] = pwr_bank_en[bank] || pwr_test_en;

    for (int dut = 0; dut < N_DUT; dut++) begin
      inc[5] = (dut == DUT_SPLIT) ? (|pwr_carriage_en || pwr_test_en) : (pwr_bank_en[0] || pwr_test_en);
      // each counter gate opens for a clear or an increment below the top
      for (int count = 0; count < N_COUNT; count++) begin
        expect_counter[dut][count] = !in_reset && (pwr_test_en || count == pending_clear ||
                                                   (pending[dut][count] != 0 && model[dut][count] != top[dut]));
      end
      own_change = (pending_clear >= 0 && pending_clear < N_GCOUNT);
      for (int count = 0; count < N_GCOUNT; count++) begin
        if (pending[dut][count] != 0 && model[dut][count] != top[dut]) own_change = 1'b1;
      end

      // bank 7 has no clock of its own, and counts the cycles in which another counter changes
      expect_pulse[dut] = pwr_bank_en | {N_PWR_BANK{pwr_test_en}};
      expect_pulse[dut][BANK_OWN] = 1'b0;
      inc[5+BANK_OWN] = pwr_test_en || own_change;

      // the event gate opens for a new event or clear, and once more to load the zero after it
      any_inc = (clear >= 0);
      for (int count = 0; count < N_COUNT; count++) any_inc |= (inc[count] != 0);
      any_pending = !in_reset && pending_clear >= 0;
      for (int count = 0; count < N_COUNT; count++)
      any_pending |= !in_reset && (pending[dut][count] != 0);
      expect_event[dut] = pwr_test_en || any_inc || any_pending;
      if (dut == 0 && !in_reset && !pwr_test_en && !expect_event[0]) seen_event_gated++;
      if (dut == 0 && !in_reset && !pwr_test_en && expect_counter[0] != '0 && !(&expect_counter[0]))
        seen_counter_partly++;
      if (dut == DUT_SPLIT) begin
        expect_pulse[dut][0] = 1'b0;
        expect_carriage = pwr_carriage_en | {SPLIT{pwr_test_en}};
        if (!in_reset && !pwr_test_en && pwr_carriage_en == '0 && pwr_bank_en[0])
          seen_split_gated++;
        if (!in_reset && !pwr_test_en && pwr_carriage_en != '0 && !(&pwr_carriage_en))
          seen_split_partly++;
      end
      if (dut == 0) begin
        if (inc[5+BANK_OWN] != 0) seen_own_open++;
        else seen_own_gated++;
        if (inc[5+BANK_OWN] == 0 && !in_reset && pwr_bank_en[BANK_OWN-1:0] == '0)
          seen_idle_closed++;
      end

      if (in_reset) begin
        for (int count = 0; count < N_COUNT; count++) begin
          model[dut][count]   = 0;
          pending[dut][count] = 0;
        end
        continue;
      end
      for (int count = 0; count < N_COUNT; count++) begin
        if (count == pending_clear) begin
          if (pending[dut][count] != 0) seen_clear_inc++;
          model[dut][count] = 0;
        end else if (model[dut][count] + pending[dut][count] >= top[dut]) begin
          if (dut == 1 && model[dut][count] != top[dut]) begin
            seen_saturate++;
            if (count == 4 && model[dut][count] + pending[dut][count] > top[dut])
              seen_memen_cross++;
          end
          model[dut][count] = top[dut];
        end else begin
          model[dut][count] += pending[dut][count];
        end
        pending[dut][count] = inc[count];
      end
    end
    pending_clear = in_reset ? -1 : clear;
  endfunction

  // random inputs for the next cycle, with long idle runs
  task automatic drive_inputs(int cycle);
    pwr_ev_slot  = ($urandom_range(0, 3) == 0);
    pwr_ev_xlook = pwr_ev_slot && $urandom_range(0, 1);
    pwr_ev_tlook = pwr_ev_slot && $urandom_range(0, 2) == 0;
    pwr_ev_rmw   = $urandom_range(0, 5) == 0 ? PWR_RMW_W'($urandom_range(1, 4)) : '0;
    pwr_ev_memen = $urandom_range(0, 2) == 0 ? PWR_MEMEN_W'($urandom_range(1, 9)) : '0;
    for (int bank = 0; bank < N_PWR_BANK; bank++) begin
      pwr_bank_en[bank] = ($urandom_range(0, 4) == 0);
    end
    for (int carry = 0; carry < SPLIT; carry++) begin
      pwr_carriage_en[carry] = ($urandom_range(0, 5) == 0);
    end

    // quiet windows, where only the counter bank decides its own gate
    if ((cycle / 500) % 4 == 3) begin
      pwr_ev_slot = 1'b0;
      pwr_ev_xlook = 1'b0;
      pwr_ev_tlook = 1'b0;
      pwr_ev_rmw = '0;
      pwr_ev_memen = '0;
      pwr_bank_en = '0;
      pwr_carriage_en = '0;
    end
    pwr_bank_en[BANK_OWN] = ($urandom_range(0, 15) == 0);
    pwr_test_en = ((cycle / 700) % 9 == 4);
  endtask

  // one strobe of the configuration bus, or none
  task automatic drive_cfg(int cycle, bit first_after_reset, output int clear, output int read,
                           output bit hit);
    logic [15:0] address;
    int kind;
    int count;
    bit view;

    clear = -1;
    read = -1;
    hit = 1'b0;
    csr_cfg_wr = 1'b0;
    csr_cfg_rd = 1'b0;
    kind = $urandom_range(0, 15);
    if (first_after_reset) kind = 0;
    count = $urandom_range(0, N_COUNT - 1);

    // often read the counter cleared in the cycle before, which still shows its old count
    if (pending_clear >= 0 && $urandom_range(0, 1)) begin
      kind  = 0;
      count = pending_clear;
    end
    if (kind > 5) return;

    view = $urandom_range(0, 1);
    address = RGN_STAGE0 + RGN_STAGE_STRIDE * STAGE + (view ? VIEW_ACTIVE : 16'h0) + OFFSETS[count];
    if (kind == 5) begin
      address = FOREIGN[$urandom_range(0, 7)];
      seen_foreign++;
    end
    csr_cfg_addr = address[15:2];
    csr_cfg_wdata = $urandom;
    count = counter_of(address);
    hit = (count >= 0);
    if (kind <= 2 || (kind == 5 && $urandom_range(0, 1)) || first_after_reset) begin
      csr_cfg_rd = 1'b1;
      read = count;
    end else begin
      // a write of any value clears, at the shadow view only
      csr_cfg_wr = 1'b1;
      if (!view) clear = count;
    end
  endtask

  // counter and event gates in the cycle just ended
  function automatic void gate_check(int dut, bit in_reset);
    for (int count = 0; count < N_COUNT; count++) begin
      expect_that(counter_gclk[dut][count] == expect_counter[dut][count], $sformatf(
                  "dut %0d counter %0d gate clock %0b, expected %0b",
                  dut,
                  count,
                  counter_gclk[dut][count],
                  expect_counter[dut][count]
                  ));
      if (expect_counter[dut][count]) expect_counter_pulses[dut][count]++;
    end
    expect_that(
        event_gclk[dut] == expect_event[dut], $sformatf(
        "dut %0d event gate clock %0b, expected %0b", dut, event_gclk[dut], expect_event[dut]));
    if (expect_event[dut] && !in_reset) expect_event_pulses[dut]++;
  endfunction

  initial begin
    int clear;
    int read;
    bit hit;
    bit in_reset;
    bit first_after_reset;
    logic [31:0] expect_rdata[N_DUT];

    top[0] = 64'hFFFF_FFFF;
    top[1] = (64'd1 << NARROW_W) - 1;
    top[DUT_SPLIT] = 64'hFFFF_FFFF;
    for (int dut = 0; dut < N_DUT; dut++) begin
      for (int count = 0; count < N_COUNT; count++) model[dut][count] = 0;
      for (int bank = 0; bank < N_PWR_BANK; bank++) expect_pulses[dut][bank] = 0;
    end
    for (int carry = 0; carry < SPLIT; carry++) expect_carriage_pulses[carry] = 0;
    for (int dut = 0; dut < N_DUT; dut++) begin
      for (int count = 0; count < N_COUNT; count++) pending[dut][count] = 0;
      for (int count = 0; count < N_COUNT; count++) expect_counter_pulses[dut][count] = 0;
      expect_event_pulses[dut] = 0;
    end
    pending_clear = -1;

    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // the first reset, whose cycles the model does not step
    for (int dut = 0; dut < N_DUT; dut++) begin
      for (int bank = 0; bank < N_PWR_BANK; bank++) pulses[dut][bank] = 0;
    end
    for (int carry = 0; carry < SPLIT; carry++) carriage_pulses[carry] = 0;
    for (int dut = 0; dut < N_DUT; dut++) begin
      for (int count = 0; count < N_COUNT; count++) counter_pulses[dut][count] = 0;
      event_pulses[dut] = 0;
    end
    first_after_reset = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic, asserted between two edges
      if (cycle == RESET_AT) rst_n = 1'b0;
      if (cycle == RESET_AT + RESET_LEN) begin
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end
      in_reset = !rst_n;

      drive_inputs(cycle);
      drive_cfg(cycle, first_after_reset && !in_reset, clear, read, hit);
      if (first_after_reset && !in_reset) seen_after_reset++;
      first_after_reset = first_after_reset && in_reset;
      if (in_reset) begin
        csr_cfg_wr = 1'b0;
        csr_cfg_rd = 1'b0;
        clear = -1;
        read = -1;
        hit = 1'b0;
      end
      if (!csr_cfg_wr) clear = -1;

      for (int dut = 0; dut < N_DUT; dut++) begin
        expect_rdata[dut] = (read >= 0) ? 32'(model[dut][read]) : 32'd0;
      end
      if (read >= 0 && read == pending_clear && expect_rdata[0] != 0) seen_read_after_clear++;
      model_cycle(in_reset, clear);

      @(posedge clk);
      #1;
      for (int dut = 0; dut < N_DUT; dut++) begin
        for (int bank = 0; bank < N_PWR_BANK; bank++) begin
          expect_that(gclk[dut][bank] == expect_pulse[dut][bank], $sformatf(
                      "dut %0d bank %0d clock %0b, expected %0b",
                      dut,
                      bank,
                      gclk[dut][bank],
                      expect_pulse[dut][bank]
                      ));
          if (expect_pulse[dut][bank]) expect_pulses[dut][bank]++;
        end
        gate_check(dut, in_reset);
        if (dut < DUT_SPLIT) begin
          expect_that(whole_gclk[dut] == gclk[dut][0], $sformatf(
                      "dut %0d carriage clock is not bank 0", dut));
        end else begin
          for (int carry = 0; carry < SPLIT; carry++) begin
            expect_that(carriage_gclk[carry] == expect_carriage[carry], $sformatf(
                        "carriage gate %0d clock %0b, expected %0b",
                        carry,
                        carriage_gclk[carry],
                        expect_carriage[carry]
                        ));
            if (expect_carriage[carry]) expect_carriage_pulses[carry]++;
          end
        end
        if (!in_reset) begin
          expect_that(cfg_hit[dut] == hit, $sformatf(
                      "dut %0d hit %0b at %h", dut, cfg_hit[dut], {csr_cfg_addr, 2'b00}));
          expect_that(
              cfg_rdata[dut] == expect_rdata[dut], $sformatf(
              "dut %0d read %0d got %h, expected %h", dut, read, cfg_rdata[dut], expect_rdata[dut]
              ));
          if (read >= 0 && hit && expect_rdata[dut] != 0) seen_read_hit++;
        end
      end
      @(negedge clk);
    end

    // every counter through the bus, both views, then the pulse totals
    csr_cfg_wr   = 1'b0;
    pwr_ev_slot  = 1'b0;
    pwr_ev_xlook = 1'b0;
    pwr_ev_tlook = 1'b0;
    pwr_ev_rmw   = '0;
    pwr_ev_memen = '0;
    pwr_bank_en  = '1;
    pwr_test_en  = 1'b0;
    for (int count = 0; count < N_COUNT; count++) begin
      for (int view = 0; view < 2; view++) begin
        logic [15:0] address;
        address = RGN_STAGE0 + RGN_STAGE_STRIDE * STAGE + (view ? VIEW_ACTIVE : 16'h0) + OFFSETS[count];
        csr_cfg_addr = address[15:2];
        csr_cfg_rd = 1'b1;
        for (int dut = 0; dut < N_DUT; dut++) expect_rdata[dut] = 32'(model[dut][count]);
        model_cycle(1'b0, -1);
        @(posedge clk);
        #1;
        for (int dut = 0; dut < N_DUT; dut++) begin
          expect_that(cfg_hit[dut] && cfg_rdata[dut] == expect_rdata[dut], $sformatf(
                      "dut %0d final counter %0d got %h, expected %h",
                      dut,
                      count,
                      cfg_rdata[dut],
                      expect_rdata[dut]
                      ));
          for (int bank = 0; bank < N_PWR_BANK; bank++) begin
            if (expect_pulse[dut][bank]) expect_pulses[dut][bank]++;
          end
          gate_check(dut, 1'b0);
        end
        for (int carry = 0; carry < SPLIT; carry++) begin
          if (expect_carriage[carry]) expect_carriage_pulses[carry]++;
        end
        @(negedge clk);
      end
    end
    csr_cfg_rd = 1'b0;

    for (int dut = 0; dut < N_DUT; dut++) begin
      for (int bank = 0; bank < N_PWR_BANK; bank++) begin
        expect_that(pulses[dut][bank] == expect_pulses[dut][bank], $sformatf(
                    "dut %0d bank %0d pulses %0d, expected %0d",
                    dut,
                    bank,
                    pulses[dut][bank],
                    expect_pulses[dut][bank]
                    ));
      end
      for (int count = 0; count < N_COUNT; count++) begin
        expect_that(counter_pulses[dut][count] == expect_counter_pulses[dut][count], $sformatf(
                    "dut %0d counter %0d gate pulses %0d, expected %0d",
                    dut,
                    count,
                    counter_pulses[dut][count],
                    expect_counter_pulses[dut][count]
                    ));
      end
      expect_that(event_pulses[dut] == expect_event_pulses[dut], $sformatf(
                  "dut %0d event gate pulses %0d, expected %0d",
                  dut,
                  event_pulses[dut],
                  expect_event_pulses[dut]
                  ));
    end

    for (int carry = 0; carry < SPLIT; carry++) begin
      expect_that(carriage_pulses[carry] == expect_carriage_pulses[carry], $sformatf(
                  "carriage gate %0d pulses %0d, expected %0d",
                  carry,
                  carriage_pulses[carry],
                  expect_carriage_pulses[carry]
                  ));
    end

    expect_that(seen_split_gated > 1000, "split carriage closed while the bank 0 enable was high");
    expect_that(seen_split_partly > 1000, "split carriage partly open");
    expect_that(seen_clear_inc > 10, "a clear met an increment of its counter");
    expect_that(seen_read_after_clear > 100,
                "reads in the cycle after a clear returned the old count");
    expect_that(seen_saturate >= N_COUNT, "every narrow counter reached the top");
    expect_that(seen_memen_cross > 0, "an enable count stepped past the top");
    expect_that(seen_read_hit > 100, "reads returned counts");
    expect_that(seen_foreign > 100, "foreign addresses were tried");
    expect_that(seen_own_gated > 1000 && seen_own_open > 1000, "counter bank both gated and open");
    expect_that(seen_idle_closed > 1000, "counter bank closed while every other bank was gated");
    expect_that(seen_counter_partly > 1000, "some counter gates open and others closed");
    expect_that(seen_event_gated > 1000, "event gate closed");
    expect_that(seen_after_reset == 2, "reads in the first cycle after each reset");

    $display(
        "checks %0d, errors %0d, clears on increments %0d, reads after clears %0d, saturations %0d, counter bank gated %0d of %0d",
        checks, errors, seen_clear_inc, seen_read_after_clear, seen_saturate, seen_own_gated,
        seen_own_gated + seen_own_open);
    if (errors == 0) $display("TEST pwr_unit PASS");
    else $display("TEST pwr_unit FAIL");
    $finish;
  end

endmodule
