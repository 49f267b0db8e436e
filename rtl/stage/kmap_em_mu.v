module kmap_em_mu (
    clk,
    gclk_match,
    gclk_sweep,
    gclk_cmd,
    rst_n,
    slot_hold,
    slot_hold_next,
    em_sweep_done,
    em_sweep_next,
    em_sweep_addr_next,
    em_cmd_mine,
    em_cmd_go,
    em_cmd_wr,
    em_cmd_sel,
    em_cmd_index,
    em_cmd_word,
    em_rmw_role_act,
    seq_xapply_c2,
    em_ways_c2,
    em_way_addr_c2,
    em_ad_unit_c6,
    em_ad_addr_c6,
    rmw_men,
    rmw_addr,
    rmw_wdata,
    em_rmw_bind,
    em_rmw_req,
    em_rmw_wr,
    mu_men,
    mu_wen,
    mu_rd_q,
    mu_word_q
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N_WAY = 4;

  input wire clk;
  input wire gclk_match;
  input wire gclk_sweep;
  input wire gclk_cmd;
  input wire rst_n;
  input wire slot_hold;
  input wire slot_hold_next;
  input wire em_sweep_done;
  input wire em_sweep_next;
  input wire [MU_AW-1:0] em_sweep_addr_next;
  input wire em_cmd_mine;
  input wire em_cmd_go;
  input wire em_cmd_wr;
  input wire em_cmd_sel;
  input wire [MU_AW-1:0] em_cmd_index;
  input wire [MU_W-1:0] em_cmd_word;
  input wire em_rmw_role_act;
  input wire seq_xapply_c2;
  input wire [N_WAY-1:0] em_ways_c2;
  input wire [N_WAY*MU_AW-1:0] em_way_addr_c2;
  input wire em_ad_unit_c6;
  input wire [MU_AW-1:0] em_ad_addr_c6;
  input wire [N_RMW-1:0] rmw_men;
  input wire [N_RMW*MU_AW-1:0] rmw_addr;
  input wire [N_RMW*MU_W-1:0] rmw_wdata;
  input wire [N_RMW-1:0] em_rmw_bind;
  input wire em_rmw_req;
  input wire em_rmw_wr;
  output reg mu_men;
  output reg mu_wen;
  output reg mu_rd_q;
  output wire [MU_W-1:0] mu_word_q;

  // Copies of the hold, phase, sweep and command registers of kmap_em, so that
  // each flop drives the enables and address of this unit's three macros only.
  // The keep attribute stops synthesis from merging the copies of the units.
  wire mu_hold;
  wire mu_phase;
  reg mu_sweep;
  reg [MU_AW-1:0] mu_sweep_addr;
  reg mu_cmd;
  reg mu_cmd_wr;
  reg [MU_AW-1:0] mu_index;
  wire mu_go;

  kmap_slot u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(slot_hold_next),
      .slot_hold     (mu_hold),
      .slot_phase    (mu_phase)
  );

  (* keep *)
  always @(posedge gclk_sweep or negedge rst_n) begin
    if (!rst_n) begin
      mu_sweep      <= 1'b0;
      mu_sweep_addr <= {MU_AW{1'b0}};
    end else begin
      mu_sweep      <= em_sweep_next;
      mu_sweep_addr <= em_sweep_addr_next;
    end
  end

  (* keep *)
  always @(posedge gclk_cmd or negedge rst_n) begin
    if (!rst_n) begin
      mu_cmd <= 1'b0;
    end else if (em_cmd_mine) begin
      mu_cmd <= em_cmd_sel;
    end else if (em_cmd_go) begin
      mu_cmd <= 1'b0;
    end
  end

  (* keep *)
  always @(posedge gclk_cmd) begin
    if (em_cmd_mine) begin
      mu_cmd_wr <= em_cmd_wr;
      mu_index  <= em_cmd_index;
    end
  end

  assign mu_go = mu_cmd & mu_phase & ~mu_hold & em_sweep_done & ~em_rmw_role_act;

  // port select
  reg [MU_AW-1:0] mu_addr;
  reg [MU_W-1:0] mu_wdata;
  reg [MU_AW-1:0] mu_way_addr;
  wire [MU_W-1:0] mu_rdata;
  integer way;
  integer client;

  always @* begin
    mu_way_addr = {MU_AW{1'b0}};
    for (way = 0; way < N_WAY; way = way + 1) begin
      if (em_ways_c2[way]) begin
        mu_way_addr = em_way_addr_c2[MU_AW*way+:MU_AW];
      end
    end

    // the action data select already holds seq_ad_rd_c6
    mu_men = ~mu_hold & (mu_sweep | mu_go | (~mu_phase & ((seq_xapply_c2 & (|em_ways_c2)) |
        em_ad_unit_c6)) | em_rmw_req);
    mu_wen = mu_sweep | (mu_go & mu_cmd_wr) | em_rmw_wr;
    mu_wdata = mu_sweep ? {MU_W{1'b0}} : em_cmd_word;
    if (mu_sweep) begin
      mu_addr = mu_sweep_addr;
    end else if (mu_phase) begin
      mu_addr = mu_index;
    end else if (em_ad_unit_c6) begin
      mu_addr = em_ad_addr_c6;
    end else begin
      mu_addr = mu_way_addr;
    end
    for (client = 0; client < N_RMW; client = client + 1) begin
      if (!mu_sweep && rmw_men[client] && em_rmw_bind[client]) begin
        mu_addr  = rmw_addr[MU_AW*client+:MU_AW];
        mu_wdata = rmw_wdata[MU_W*client+:MU_W];
      end
    end
  end

  kmap_sram_sp #(
      .DEPTH(MU_DEPTH),
      .WIDTH(MU_W)
  ) u_sram (
      .clk       (clk),
      .sram_men  (mu_men),
      .sram_wen  (mu_wen),
      .sram_addr (mu_addr),
      .sram_wdata(mu_wdata),
      .sram_rdata(mu_rdata)
  );

  // read data registered before any logic, behind a gate opened by the
  // registered read
  wire mu_word_en;
  wire mu_word_gclk;
  reg [MU_W-1:0] mu_word;

  always @(posedge gclk_match or negedge rst_n) begin
    if (!rst_n) begin
      mu_rd_q <= 1'b0;
    end else if (!slot_hold) begin
      mu_rd_q <= mu_men & ~mu_wen;
    end
  end

  assign mu_word_en = mu_rd_q & ~slot_hold;

  kmap_icg u_word_icg (
      .clk        (clk),
      .icg_en     (mu_word_en),
      .icg_test_en(1'b0),
      .icg_gclk   (mu_word_gclk)
  );

  always @(posedge mu_word_gclk) begin
    mu_word <= mu_rdata;
  end

  assign mu_word_q = mu_word;

endmodule
