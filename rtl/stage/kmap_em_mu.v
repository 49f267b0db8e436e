module kmap_em_mu (
    clk,
    gclk_match,
    gclk_cmd,
    rst_n,
    slot_hold,
    slot_hold_next,
    em_sweep_next,
    em_sweep_addr_next,
    em_cmd_mine,
    em_cmd_go,
    em_cmd_wr,
    em_cmd_sel,
    em_cmd_index,
    em_cmd_word,
    em_rmw_role_act,
    em_ways_next,
    em_way_addr_next,
    em_ad_unit_next,
    em_ad_addr_next,
    rmw_men_next,
    rmw_addr_next,
    rmw_wdata,
    em_rmw_bind_next,
    em_rmw_req_next,
    em_rmw_wr_next,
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
  input wire gclk_cmd;
  input wire rst_n;
  input wire slot_hold;
  input wire slot_hold_next;
  input wire em_sweep_next;
  input wire [MU_AW-1:0] em_sweep_addr_next;
  input wire em_cmd_mine;
  input wire em_cmd_go;
  input wire em_cmd_wr;
  input wire em_cmd_sel;
  input wire [MU_AW-1:0] em_cmd_index;
  input wire [MU_W-1:0] em_cmd_word;
  input wire em_rmw_role_act;
  input wire [N_WAY-1:0] em_ways_next;
  input wire [N_WAY*MU_AW-1:0] em_way_addr_next;
  input wire em_ad_unit_next;
  input wire [MU_AW-1:0] em_ad_addr_next;
  input wire [N_RMW-1:0] rmw_men_next;
  input wire [N_RMW*MU_AW-1:0] rmw_addr_next;
  input wire [N_RMW*MU_W-1:0] rmw_wdata;
  input wire [N_RMW-1:0] em_rmw_bind_next;
  input wire em_rmw_req_next;
  input wire em_rmw_wr_next;
  output wire mu_men;
  output wire mu_wen;
  output reg mu_rd_q;
  output wire [MU_W-1:0] mu_word_q;

  // Copies of the slot and command registers of kmap_em. The keep attribute
  // stops synthesis from merging the copies of the units.
  wire mu_hold;
  wire mu_phase;
  reg mu_cmd;
  reg mu_cmd_wr;
  reg [MU_AW-1:0] mu_index;

  kmap_slot u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(slot_hold_next),
      .slot_hold     (mu_hold),
      .slot_phase    (mu_phase)
  );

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

  // Port select of the next cycle, from the next values of every source. The
  // role is taken one cycle early, which is safe because the active program
  // never changes while a command is pending.
  wire mu_phase_next;
  wire mu_cmd_next;
  wire mu_cmd_wr_next;
  wire [MU_AW-1:0] mu_index_next;
  wire mu_go_next;
  wire mu_access_next;
  wire mu_wen_next;
  reg [MU_AW-1:0] mu_addr_next;
  reg [MU_AW-1:0] mu_way_addr_next;
  reg [N_RMW-1:0] mu_client_next;
  integer way;
  integer client;

  assign mu_phase_next = mu_hold ? mu_phase : ~mu_phase;
  assign mu_cmd_next = em_cmd_mine ? em_cmd_sel : mu_cmd & ~em_cmd_go;
  assign mu_cmd_wr_next = em_cmd_mine ? em_cmd_wr : mu_cmd_wr;
  assign mu_index_next = em_cmd_mine ? em_cmd_index : mu_index;
  assign mu_go_next = mu_cmd_next & mu_phase_next & ~em_sweep_next & ~em_rmw_role_act;

  assign mu_access_next = em_sweep_next | mu_go_next |
      (~mu_phase_next & ((|em_ways_next) | em_ad_unit_next)) | em_rmw_req_next;
  assign mu_wen_next = em_sweep_next | (mu_go_next & mu_cmd_wr_next) | em_rmw_wr_next;

  always @* begin
    mu_way_addr_next = {MU_AW{1'b0}};
    for (way = 0; way < N_WAY; way = way + 1) begin
      if (em_ways_next[way]) begin
        mu_way_addr_next = em_way_addr_next[MU_AW*way+:MU_AW];
      end
    end

    if (em_sweep_next) begin
      mu_addr_next = em_sweep_addr_next;
    end else if (mu_phase_next) begin
      mu_addr_next = mu_index_next;
    end else if (em_ad_unit_next) begin
      mu_addr_next = em_ad_addr_next;
    end else begin
      mu_addr_next = mu_way_addr_next;
    end
    mu_client_next = {N_RMW{1'b0}};
    for (client = 0; client < N_RMW; client = client + 1) begin
      if (!em_sweep_next && rmw_men_next[client] && em_rmw_bind_next[client]) begin
        mu_addr_next = rmw_addr_next[MU_AW*client+:MU_AW];
        mu_client_next = {N_RMW{1'b0}};
        mu_client_next[client] = 1'b1;
      end
    end
  end

  // Port registers, one set per unit beside its three macros. An access that
  // meets a hold waits in them, and the wrapper takes the hold at its clock
  // gate. The write data stays a select, of registered sources by registered
  // selects, because each data bit drives one macro pin.
  wire mu_port_gclk;
  reg mu_port_men;
  reg mu_port_wen;
  reg [MU_AW-1:0] mu_addr;
  reg mu_data_cmd;
  reg [N_RMW-1:0] mu_data_client;
  reg [MU_W-1:0] mu_wdata;
  integer data_client;
  wire [MU_W-1:0] mu_rdata;

  kmap_icg u_port_icg (
      .clk        (clk),
      .icg_en     (mu_access_next | mu_port_men),
      .icg_test_en(1'b0),
      .icg_gclk   (mu_port_gclk)
  );

  (* keep *)
  always @(posedge mu_port_gclk or negedge rst_n) begin
    if (!rst_n) begin
      mu_port_men    <= 1'b0;
      mu_port_wen    <= 1'b0;
      mu_addr        <= {MU_AW{1'b0}};
      mu_data_cmd    <= 1'b0;
      mu_data_client <= {N_RMW{1'b0}};
    end else begin
      mu_port_men <= mu_access_next;
      mu_port_wen <= mu_wen_next;
      if (mu_access_next) begin
        mu_addr        <= mu_addr_next;
        mu_data_cmd    <= ~em_sweep_next & ~(|mu_client_next);
        mu_data_client <= mu_client_next;
      end
    end
  end

  always @* begin
    mu_wdata = {MU_W{mu_data_cmd}} & em_cmd_word;
    for (data_client = 0; data_client < N_RMW; data_client = data_client + 1) begin
      mu_wdata = mu_wdata |
          ({MU_W{mu_data_client[data_client]}} & rmw_wdata[MU_W*data_client+:MU_W]);
    end
  end

  assign mu_men = mu_port_men & ~mu_hold;
  assign mu_wen = mu_port_wen;

  kmap_sram_sp #(
      .DEPTH(MU_DEPTH),
      .WIDTH(MU_W)
  ) u_sram (
      .clk       (clk),
      .sram_men  (mu_port_men),
      .sram_hold (mu_hold),
      .sram_wen  (mu_port_wen),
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
