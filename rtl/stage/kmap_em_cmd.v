module kmap_em_cmd (
    clk,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    csr_tbl_req,
    csr_tbl_tgt,
    csr_tbl_op,
    csr_tbl_stage,
    csr_tbl_unit,
    csr_tbl_wdata,
    em_rmw_role_act,
    em_word,
    em_word_fixed,
    em_word_sbe,
    em_word_dbe,
    em_sweep_done,
    em_sweep_next,
    em_sweep_addr_next,
    em_port_cmd_gclk,
    em_cmd_mine,
    em_cmd_go,
    em_cmd_wr,
    em_cmd_raw,
    em_cmd_unit,
    em_cmd_word,
    em_word_cmd,
    em_tbl_ack,
    em_tbl_rdata,
    em_tbl_sbe,
    em_tbl_dbe
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  `include "kmap_em_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire csr_tbl_req;
  input wire [2:0] csr_tbl_tgt;
  input wire [1:0] csr_tbl_op;
  input wire [2:0] csr_tbl_stage;
  input wire [UNIT_W-1:0] csr_tbl_unit;
  input wire [MU_W-1:0] csr_tbl_wdata;
  input wire [N_UNIT-1:0] em_rmw_role_act;
  input wire [MU_W-1:0] em_word;
  input wire [MU_DATA_W-1:0] em_word_fixed;
  input wire em_word_sbe;
  input wire em_word_dbe;
  output reg em_sweep_done;
  output wire em_sweep_next;
  output wire [MU_AW-1:0] em_sweep_addr_next;
  output wire em_port_cmd_gclk;
  output wire em_cmd_mine;
  output wire em_cmd_go;
  output wire em_cmd_wr;
  output wire em_cmd_raw;
  output wire [N_UNIT-1:0] em_cmd_unit;
  output wire [MU_W-1:0] em_cmd_word;
  output wire em_word_cmd;
  output reg em_tbl_ack;
  output wire [STAGING_W-1:0] em_tbl_rdata;
  output reg em_tbl_sbe;
  output reg em_tbl_dbe;

  // initialization sweep
  reg [MU_AW-1:0] em_sweep_addr;
  reg em_sweep_armed;
  wire em_sweep_on;

  // the sweep starts in the first cycle after reset, so no macro is enabled in reset
  assign em_sweep_on = em_sweep_armed & ~em_sweep_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_sweep_armed <= 1'b0;
      em_sweep_addr  <= {MU_AW{1'b0}};
      em_sweep_done  <= 1'b0;
    end else begin
      em_sweep_armed <= 1'b1;
      if (em_sweep_on && !slot_hold) begin
        em_sweep_addr <= em_sweep_addr + 1'b1;
        em_sweep_done <= &em_sweep_addr;
      end
    end
  end

  // command acceptance
  reg em_cmd_pend;
  wire em_cmd_blocked;
  wire [MU_CHK_W-1:0] em_cmd_chk;

  assign em_cmd_mine = csr_tbl_req && csr_tbl_tgt == TGT_MEM && csr_tbl_stage == stg_id;
  assign em_cmd_go = em_cmd_pend & slot_phase & ~slot_hold & em_sweep_done;
  assign em_cmd_wr = csr_tbl_op == OP_WRITE || csr_tbl_op == OP_WRITE_RAW;
  assign em_cmd_raw = csr_tbl_op == OP_READ_RAW || csr_tbl_op == OP_WRITE_RAW;
  assign em_cmd_unit = {{(N_UNIT - 1) {1'b0}}, 1'b1} << csr_tbl_unit;
  assign em_cmd_blocked = |(em_cmd_unit & em_rmw_role_act);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_cmd_pend <= 1'b0;
    end else if (em_cmd_mine) begin
      em_cmd_pend <= 1'b1;
    end else if (em_cmd_go) begin
      em_cmd_pend <= 1'b0;
    end
  end

  // next sweep state and the shared gate of the unit command copies
  wire em_port_cmd_en;

  assign em_sweep_next = ~em_sweep_done & ~(em_sweep_on & ~slot_hold & (&em_sweep_addr));
  assign em_sweep_addr_next = (em_sweep_on & ~slot_hold) ? em_sweep_addr + 1'b1 : em_sweep_addr;
  assign em_port_cmd_en = em_cmd_mine | em_cmd_go | ~rst_n;

  kmap_icg u_port_cmd_icg (
      .clk        (clk),
      .icg_en     (em_port_cmd_en),
      .icg_test_en(1'b0),
      .icg_gclk   (em_port_cmd_gclk)
  );

  kmap_secded_enc #(
      .DATA_W(MU_DATA_W),
      .CHK_W (MU_CHK_W)
  ) u_enc (
      .secded_data(csr_tbl_wdata[MU_DATA_W-1:0]),
      .secded_chk (em_cmd_chk)
  );

  assign em_cmd_word = em_cmd_raw ? csr_tbl_wdata[MU_W-1:0] :
      {em_cmd_chk, csr_tbl_wdata[MU_DATA_W-1:0]};

  // command read and answer
  reg em_cmd_rd_c1;
  reg em_cmd_rd_c2;
  reg [MU_W-1:0] em_tbl_word;
  wire em_cmd_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_cmd_rd_c1 <= 1'b0;
      em_cmd_rd_c2 <= 1'b0;
    end else if (!slot_hold) begin
      em_cmd_rd_c1 <= em_cmd_go & ~em_cmd_wr;
      em_cmd_rd_c2 <= em_cmd_rd_c1;
    end
  end

  assign em_word_cmd = slot_phase & em_cmd_rd_c2 & ~em_cmd_blocked;
  assign em_cmd_done = slot_phase & em_cmd_rd_c2 & ~slot_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_tbl_ack <= 1'b0;
      em_tbl_sbe <= 1'b0;
      em_tbl_dbe <= 1'b0;
    end else begin
      em_tbl_ack <= (em_cmd_go & em_cmd_wr) | em_cmd_done;
      em_tbl_sbe <= em_cmd_done & em_word_cmd & ~em_cmd_raw & em_word_sbe;
      em_tbl_dbe <= em_cmd_done & em_word_cmd & ~em_cmd_raw & em_word_dbe;
    end
  end

  // The answer word is clocked only to take a read and, with the acknowledge,
  // to return to zero. It is zero in every other cycle, as the stage ORs the
  // answers of its units.
  wire em_ans_en;
  wire em_ans_gclk;

  assign em_ans_en = em_cmd_done | em_tbl_ack | ~rst_n;

  kmap_icg u_ans_icg (
      .clk        (clk),
      .icg_en     (em_ans_en),
      .icg_test_en(1'b0),
      .icg_gclk   (em_ans_gclk)
  );

  always @(posedge em_ans_gclk or negedge rst_n) begin
    if (!rst_n) begin
      em_tbl_word <= {MU_W{1'b0}};
    end else begin
      if (!em_cmd_done || em_cmd_blocked) begin
        em_tbl_word <= {MU_W{1'b0}};
      end else if (em_cmd_raw) begin
        em_tbl_word <= em_word;
      end else begin
        em_tbl_word <= {{MU_CHK_W{1'b0}}, em_word_fixed};
      end
    end
  end

  assign em_tbl_rdata = {{(STAGING_W - MU_W) {1'b0}}, em_tbl_word};

endmodule
