module kmap_pnr_mu (
    clk,
    gclk_match,
    rst_n,
    slot_hold,
    slot_hold_next,
    em_sweep_done,
    em_sweep_next,
    em_sweep_addr_next,
    em_cmd_mine,
    em_cmd_go,
    em_cmd_wr,
    em_cmd_word,
    csr_tbl_unit,
    csr_tbl_index,
    em_rmw_role_act,
    seq_xapply_c2,
    em_ways_c2,
    em_way_addr_c2,
    em_ad_unit_c6,
    seq_ad_ptr_c6,
    rmw_men,
    rmw_addr,
    rmw_wdata,
    em_rmw_bind,
    em_rmw_req,
    em_rmw_wr,
    em_men,
    em_wen,
    em_rd_q,
    em_word_q
);

  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N_WAY = 4;
  localparam integer UNIT_W = 3;
  localparam [UNIT_W-1:0] UNIT = 3'd0;

  input wire clk;
  input wire gclk_match;
  input wire rst_n;
  input wire slot_hold;
  input wire slot_hold_next;
  input wire em_sweep_done;
  input wire em_sweep_next;
  input wire [MU_AW-1:0] em_sweep_addr_next;
  input wire em_cmd_mine;
  input wire em_cmd_go;
  input wire em_cmd_wr;
  input wire [MU_W-1:0] em_cmd_word;
  input wire [UNIT_W-1:0] csr_tbl_unit;
  input wire [MU_AW-1:0] csr_tbl_index;
  input wire em_rmw_role_act;
  input wire seq_xapply_c2;
  input wire [N_WAY-1:0] em_ways_c2;
  input wire [N_WAY*MU_AW-1:0] em_way_addr_c2;
  input wire em_ad_unit_c6;
  input wire [MU_AW-1:0] seq_ad_ptr_c6;
  input wire [N_RMW-1:0] rmw_men;
  input wire [N_RMW*MU_AW-1:0] rmw_addr;
  input wire [N_RMW*MU_W-1:0] rmw_wdata;
  input wire [N_RMW-1:0] em_rmw_bind;
  input wire em_rmw_req;
  input wire em_rmw_wr;
  output reg em_men;
  output reg em_wen;
  output reg em_rd_q;
  output wire [MU_W-1:0] em_word_q;

  // shared gates of kmap_em
  wire em_sweep_gclk;
  wire em_port_cmd_gclk;

  kmap_icg u_sweep_icg (
      .clk        (clk),
      .icg_en     (~em_sweep_done),
      .icg_test_en(1'b0),
      .icg_gclk   (em_sweep_gclk)
  );

  kmap_icg u_port_cmd_icg (
      .clk        (clk),
      .icg_en     (em_cmd_mine | em_cmd_go | ~rst_n),
      .icg_test_en(1'b0),
      .icg_gclk   (em_port_cmd_gclk)
  );

  // port registers of one unit
  reg hold;
  reg phase;
  reg sweep;
  reg [MU_AW-1:0] sweep_addr;
  reg cmd;
  reg cmd_wr;
  reg [MU_AW-1:0] index;
  wire go;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold  <= 1'b0;
      phase <= 1'b0;
    end else begin
      hold <= slot_hold_next;
      if (!hold) begin
        phase <= ~phase;
      end
    end
  end

  (* keep *)
  always @(posedge em_sweep_gclk or negedge rst_n) begin
    if (!rst_n) begin
      sweep      <= 1'b0;
      sweep_addr <= {MU_AW{1'b0}};
    end else begin
      sweep      <= em_sweep_next;
      sweep_addr <= em_sweep_addr_next;
    end
  end

  (* keep *)
  always @(posedge em_port_cmd_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= 1'b0;
    end else if (em_cmd_mine) begin
      cmd <= csr_tbl_unit == UNIT;
    end else if (em_cmd_go) begin
      cmd <= 1'b0;
    end
  end

  (* keep *)
  always @(posedge em_port_cmd_gclk) begin
    if (em_cmd_mine) begin
      cmd_wr <= em_cmd_wr;
      index  <= csr_tbl_index;
    end
  end

  assign go = cmd & phase & ~hold & em_sweep_done & ~em_rmw_role_act;

  // port select
  reg [MU_AW-1:0] em_addr;
  reg [MU_W-1:0] em_wdata;
  reg [MU_AW-1:0] em_way_addr;
  integer way;
  integer client;

  always @* begin
    em_way_addr = {MU_AW{1'b0}};
    for (way = 0; way < N_WAY; way = way + 1) begin
      if (em_ways_c2[way]) begin
        em_way_addr = em_way_addr_c2[MU_AW*way+:MU_AW];
      end
    end

    em_men = ~hold & (sweep | go | (~phase & ((seq_xapply_c2 & (|em_ways_c2)) | em_ad_unit_c6)) |
        em_rmw_req);
    em_wen = sweep | (go & cmd_wr) | em_rmw_wr;
    em_wdata = sweep ? {MU_W{1'b0}} : em_cmd_word;
    if (sweep) begin
      em_addr = sweep_addr;
    end else if (phase) begin
      em_addr = index;
    end else if (em_ad_unit_c6) begin
      em_addr = seq_ad_ptr_c6;
    end else begin
      em_addr = em_way_addr;
    end
    for (client = 0; client < N_RMW; client = client + 1) begin
      if (!sweep && rmw_men[client] && em_rmw_bind[client]) begin
        em_addr  = rmw_addr[MU_AW*client+:MU_AW];
        em_wdata = rmw_wdata[MU_W*client+:MU_W];
      end
    end
  end

  wire [MU_W-1:0] em_rdata;

  kmap_sram_sp #(
      .DEPTH(MU_DEPTH),
      .WIDTH(MU_W)
  ) u_sram (
      .clk       (clk),
      .sram_men  (em_men),
      .sram_wen  (em_wen),
      .sram_addr (em_addr),
      .sram_wdata(em_wdata),
      .sram_rdata(em_rdata)
  );

  // read data register
  wire em_word_gclk;
  reg [MU_W-1:0] word;

  always @(posedge gclk_match or negedge rst_n) begin
    if (!rst_n) begin
      em_rd_q <= 1'b0;
    end else if (!slot_hold) begin
      em_rd_q <= em_men & ~em_wen;
    end
  end

  kmap_icg u_word_icg (
      .clk        (clk),
      .icg_en     (em_rd_q & ~slot_hold),
      .icg_test_en(1'b0),
      .icg_gclk   (em_word_gclk)
  );

  always @(posedge em_word_gclk) begin
    word <= em_rdata;
  end

  assign em_word_q = word;

endmodule
