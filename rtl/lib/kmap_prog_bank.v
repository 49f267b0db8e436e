module kmap_prog_bank #(
    parameter integer WORD_W = 32,
    parameter integer PASSES = 1,
    parameter [WORD_W-1:0] RESET_WORD = {WORD_W{1'b0}}
) (
    gclk_cfg,
    rst_n,
    prs_epoch,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_copy,
    bank_view,
    bank_pass,
    bank_field,
    bank_known,
    bank_word_next,
    bank_value,
    bank_cfg_word,
    bank_shadow_word,
    bank_active_word,
    bank_load_word,
    bank0_q,
    bank1_q,
    bank_rdata,
    bank_hit,
    bank_shadow_en,
    bank_cfg_en
);

  localparam integer PASS_W = (PASSES > 1) ? $clog2(PASSES) : 1;
  localparam integer BANK_W = WORD_W * PASSES;

  input wire gclk_cfg;
  input wire rst_n;
  input wire prs_epoch;
  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire csr_cfg_copy;
  input wire bank_view;
  // verilator lint_off UNUSEDSIGNAL
  // a single pass has no pass select
  input wire [PASS_W-1:0] bank_pass;
  // verilator lint_on UNUSEDSIGNAL
  input wire bank_field;
  input wire bank_known;
  input wire [WORD_W-1:0] bank_word_next;
  input wire [31:0] bank_value;
  output wire [WORD_W-1:0] bank_cfg_word;
  output wire [WORD_W-1:0] bank_shadow_word;
  output wire [WORD_W-1:0] bank_active_word;
  output wire [WORD_W-1:0] bank_load_word;
  output reg [BANK_W-1:0] bank0_q;
  output reg [BANK_W-1:0] bank1_q;
  output reg [31:0] bank_rdata;
  output reg bank_hit;
  output wire bank_shadow_en;
  output wire bank_cfg_en;

  wire [BANK_W-1:0] bank_active;
  wire [BANK_W-1:0] bank_shadow;
  wire [BANK_W-1:0] bank_viewed;
  reg [BANK_W-1:0] bank_shadow_next;
  wire [BANK_W-1:0] bank_shadow_load;
  wire bank_access;
  integer pass;

  // active and shadow by epoch
  assign bank_active = prs_epoch ? bank1_q : bank0_q;
  assign bank_shadow = prs_epoch ? bank0_q : bank1_q;
  assign bank_viewed = bank_view ? bank_active : bank_shadow;

  // addressed pass copy
  generate
    if (PASSES > 1) begin : g_pass_sel
      assign bank_cfg_word = bank_viewed[WORD_W*bank_pass+:WORD_W];
      assign bank_shadow_word = bank_shadow[WORD_W*bank_pass+:WORD_W];
      assign bank_active_word = bank_active[WORD_W*bank_pass+:WORD_W];
    end else begin : g_single
      assign bank_cfg_word = bank_viewed;
      assign bank_shadow_word = bank_shadow;
      assign bank_active_word = bank_active;
    end
  endgenerate

  // word that a shadow load writes into the addressed pass
  assign bank_load_word = csr_cfg_copy ? bank_active_word : bank_word_next;

  always @* begin
    for (pass = 0; pass < PASSES; pass = pass + 1) begin
      bank_shadow_next[WORD_W*pass+:WORD_W] =
          (PASSES == 1 || pass[PASS_W-1:0] == bank_pass) ?
          bank_word_next : bank_shadow[WORD_W*pass+:WORD_W];
    end
  end

  // shadow load, from a register write or the program copy
  assign bank_access = (csr_cfg_wr | csr_cfg_rd) & csr_cfg_sel;
  assign bank_shadow_en = csr_cfg_copy | (csr_cfg_wr & csr_cfg_sel & ~bank_view & bank_field);
  assign bank_shadow_load = csr_cfg_copy ? bank_active : bank_shadow_next;
  assign bank_cfg_en = csr_cfg_copy | bank_access | bank_hit;

  always @(posedge gclk_cfg or negedge rst_n) begin
    if (!rst_n) begin
      bank0_q <= {PASSES{RESET_WORD}};
      bank1_q <= {PASSES{RESET_WORD}};
    end else if (bank_shadow_en) begin
      if (prs_epoch) begin
        bank0_q <= bank_shadow_load;
      end else begin
        bank1_q <= bank_shadow_load;
      end
    end
  end

  // answer registers
  always @(posedge gclk_cfg or negedge rst_n) begin
    if (!rst_n) begin
      bank_hit   <= 1'b0;
      bank_rdata <= 32'd0;
    end else begin
      bank_hit   <= bank_access & bank_known;
      bank_rdata <= (csr_cfg_rd & csr_cfg_sel & bank_known) ? bank_value : 32'd0;
    end
  end

endmodule
