module kmap_sram_sp #(
    parameter integer DEPTH = 512,
    parameter integer WIDTH = 192
) (
    input  wire                     clk,
    input  wire                     sram_men,
    input  wire                     sram_hold,
    input  wire                     sram_wen,
    input  wire [$clog2(DEPTH)-1:0] sram_addr,
    input  wire [        WIDTH-1:0] sram_wdata,
    output wire [        WIDTH-1:0] sram_rdata
);

  localparam integer MACRO_W = 64;
  localparam integer N_SLICE = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer PAD_W = N_SLICE * MACRO_W;

  wire sram_gclk;
  wire [PAD_W-1:0] sram_wdata_pad;
  // the padding above WIDTH is never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] sram_rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, sram_wdata};
  assign sram_rdata = sram_rdata_pad[WIDTH-1:0];

  // only the 512x64 and 64x64 macros are wrapped, so any other depth stops
  // elaboration on a module that does not exist
  generate
    if (DEPTH != 512 && DEPTH != 64) begin : g_depth_unsupported
      kmap_sram_sp_depth_unsupported u_stop ();
    end
  endgenerate

  // The hold is applied at the clock gate only, so a pending access can wait
  // on the port pins through held cycles without an edge.
  kmap_icg u_icg (
      .clk        (clk),
      .icg_en     (sram_men & ~sram_hold),
      .icg_test_en(1'b0),
      .icg_gclk   (sram_gclk)
  );

`ifdef SYNTHESIS

  localparam integer ADDR_W = $clog2(DEPTH);
  // the macro datasheet recommends tying the internal timing select high
  localparam [0:0] MACRO_DELAY_SEL = 1'b1;

  // macro slices
  genvar slice;
  generate
    for (slice = 0; slice < N_SLICE; slice = slice + 1) begin : g_slice
      if (DEPTH == 512) begin : g_512
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (sram_gclk),
            .A_MEN      (sram_men),
            .A_WEN      (sram_wen),
            .A_REN      (~sram_wen),
            .A_ADDR     (sram_addr),
            .A_DIN      (sram_wdata_pad[slice*MACRO_W+:MACRO_W]),
            .A_DLY      (MACRO_DELAY_SEL),
            .A_DOUT     (sram_rdata_pad[slice*MACRO_W+:MACRO_W]),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({MACRO_W{1'b0}}),
            .A_BIST_BM  ({MACRO_W{1'b0}})
        );
      end else if (DEPTH == 64) begin : g_64
        RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
            .A_CLK      (sram_gclk),
            .A_MEN      (sram_men),
            .A_WEN      (sram_wen),
            .A_REN      (~sram_wen),
            .A_ADDR     (sram_addr),
            .A_DIN      (sram_wdata_pad[slice*MACRO_W+:MACRO_W]),
            .A_DLY      (MACRO_DELAY_SEL),
            .A_DOUT     (sram_rdata_pad[slice*MACRO_W+:MACRO_W]),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({MACRO_W{1'b0}}),
            .A_BIST_BM  ({MACRO_W{1'b0}})
        );
      end
    end
  endgenerate

`else

  // behavioural model
  reg [PAD_W-1:0] sram_array[0:DEPTH-1];
  reg [PAD_W-1:0] sram_dout;

  always @(posedge sram_gclk) begin
    if (sram_men) begin
      if (sram_wen) begin
        sram_array[sram_addr] <= sram_wdata_pad;
      end else begin
        sram_dout <= sram_array[sram_addr];
      end
    end
  end

  assign sram_rdata_pad = sram_dout;

`endif

endmodule
