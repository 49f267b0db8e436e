module tb_secded;

  localparam int MU_DATA = 183;
  localparam int MU_CHK = 9;
  localparam int IM_DATA = 512;
  localparam int IM_CHK = 11;

  logic [MU_DATA-1:0] mu_data;
  logic [MU_CHK-1:0] mu_chk;
  logic [MU_DATA-1:0] mu_rd_data;
  logic [MU_CHK-1:0] mu_rd_chk;
  logic [MU_DATA-1:0] mu_fixed;
  logic mu_sbe;
  logic mu_dbe;

  logic [IM_DATA-1:0] im_data;
  logic [IM_CHK-1:0] im_chk;
  logic [IM_DATA-1:0] im_rd_data;
  logic [IM_CHK-1:0] im_rd_chk;
  logic [IM_DATA-1:0] im_fixed;
  logic im_sbe;
  logic im_dbe;

  int errors = 0;
  int checks = 0;

  kmap_secded_enc #(
      .DATA_W(MU_DATA),
      .CHK_W (MU_CHK)
  ) u_mu_enc (
      .secded_data(mu_data),
      .secded_chk (mu_chk)
  );
  kmap_secded_dec #(
      .DATA_W(MU_DATA),
      .CHK_W (MU_CHK)
  ) u_mu_dec (
      .secded_data (mu_rd_data),
      .secded_chk  (mu_rd_chk),
      .secded_fixed(mu_fixed),
      .secded_sbe  (mu_sbe),
      .secded_dbe  (mu_dbe)
  );
  kmap_secded_enc #(
      .DATA_W(IM_DATA),
      .CHK_W (IM_CHK)
  ) u_im_enc (
      .secded_data(im_data),
      .secded_chk (im_chk)
  );
  kmap_secded_dec #(
      .DATA_W(IM_DATA),
      .CHK_W (IM_CHK)
  ) u_im_dec (
      .secded_data (im_rd_data),
      .secded_chk  (im_rd_chk),
      .secded_fixed(im_fixed),
      .secded_sbe  (im_sbe),
      .secded_dbe  (im_dbe)
  );

  function automatic void expect_that(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 10) $display("mismatch: %s", what);
    end
  endfunction

  // reference hamming position, counted independently of the rtl
  function automatic int ref_pos(int bit_index);
    int position = 0;
    int count = 0;
    for (position = 1;; position++) begin
      if (position > 2 && (position & (position - 1)) != 0) begin
        if (count == bit_index) return position;
        count++;
      end
    end
  endfunction

  task automatic check_mu(logic [MU_DATA-1:0] data);
    logic [MU_DATA+MU_CHK-1:0] word;
    logic [MU_CHK-2:0] ham;
    mu_data = data;
    #1;
    ham = '0;
    for (int i = 0; i < MU_DATA; i++) if (data[i]) ham ^= ref_pos(i);
    expect_that(mu_chk[MU_CHK-2:0] == ham, "mu hamming bits");
    expect_that(mu_chk[MU_CHK-1] == ^{data, ham}, "mu parity bit");
    word = {mu_chk, data};
    {mu_rd_chk, mu_rd_data} = word;
    #1;
    expect_that(!mu_sbe && !mu_dbe && mu_fixed == data, "mu clean word");
    for (int i = 0; i < MU_DATA + MU_CHK; i++) begin
      {mu_rd_chk, mu_rd_data} = word ^ ((MU_DATA + MU_CHK)'(1) << i);
      #1;
      expect_that(mu_sbe && !mu_dbe && mu_fixed == data, $sformatf("mu single flip %0d", i));
    end
    for (int n = 0; n < 64; n++) begin
      int a = $urandom_range(MU_DATA + MU_CHK - 1);
      int b = $urandom_range(MU_DATA + MU_CHK - 1);
      if (a == b) continue;
      {mu_rd_chk, mu_rd_data} = word ^ ((MU_DATA + MU_CHK)'(1) << a) ^ ((MU_DATA + MU_CHK)'(1) << b);
      #1;
      expect_that(!mu_sbe && mu_dbe, $sformatf("mu double flip %0d %0d", a, b));
    end
  endtask

  task automatic check_im(logic [IM_DATA-1:0] data);
    logic [IM_DATA+IM_CHK-1:0] word;
    im_data = data;
    #1;
    word = {im_chk, data};
    {im_rd_chk, im_rd_data} = word;
    #1;
    expect_that(!im_sbe && !im_dbe && im_fixed == data, "im clean word");
    for (int i = 0; i < IM_DATA + IM_CHK; i++) begin
      {im_rd_chk, im_rd_data} = word ^ ((IM_DATA + IM_CHK)'(1) << i);
      #1;
      expect_that(im_sbe && !im_dbe && im_fixed == data, $sformatf("im single flip %0d", i));
    end
    for (int n = 0; n < 64; n++) begin
      int a = $urandom_range(IM_DATA + IM_CHK - 1);
      int b = $urandom_range(IM_DATA + IM_CHK - 1);
      if (a == b) continue;
      {im_rd_chk, im_rd_data} = word ^ ((IM_DATA + IM_CHK)'(1) << a) ^ ((IM_DATA + IM_CHK)'(1) << b);
      #1;
      expect_that(!im_sbe && im_dbe, $sformatf("im double flip %0d %0d", a, b));
    end
  endtask

  initial begin
    logic [IM_DATA-1:0] wide;
    process::self().srandom(1);

    // zero is a codeword
    mu_data = '0;
    im_data = '0;
    #1;
    expect_that(mu_chk == '0 && im_chk == '0, "zero check bits");

    for (int n = 0; n < 16; n++) begin
      for (int w = 0; w < IM_DATA / 32; w++) wide[w*32+:32] = $urandom;
      check_mu(wide[MU_DATA-1:0]);
      check_im(wide);
    end

    $display("secded checks %0d, mismatches %0d", checks, errors);
    $display("TEST secded %s", errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
