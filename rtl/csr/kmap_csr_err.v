module kmap_csr_err #(
    parameter integer STAGES = 8
) (
    clk,
    rst_n,
    stg_err_sbe,
    stg_err_dbe,
    stg_err_loc,
    csr_sbe_clr,
    csr_dbe_clr,
    csr_log_clr,
    csr_err_sbe,
    csr_err_dbe,
    csr_err_log,
    csr_sbe_event,
    csr_dbe_event
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer STAGE_W = 3;
  localparam integer ERR_COUNT_W = 32;
  localparam integer SUM_W = ERR_SBE_W + $clog2(N_STAGE);
  localparam integer DBE_NUM_W = 6;
  localparam integer ERR_ADDR_W = ERR_LOC_W - ERR_MEM_W;
  localparam integer LOG_W = LOG_MEM_LO + ERR_LOC_W;

  input wire clk;
  input wire rst_n;
  input wire [STAGES*ERR_SBE_W-1:0] stg_err_sbe;
  input wire [STAGES*ERR_DBE_W-1:0] stg_err_dbe;
  input wire [STAGES*ERR_LOC_W-1:0] stg_err_loc;
  input wire csr_sbe_clr;
  input wire csr_dbe_clr;
  input wire csr_log_clr;
  output reg [ERR_COUNT_W-1:0] csr_err_sbe;
  output reg [ERR_COUNT_W-1:0] csr_err_dbe;
  output reg [LOG_W-1:0] csr_err_log;
  output reg csr_sbe_event;
  output reg csr_dbe_event;

  reg [N_STAGE*ERR_SBE_W-1:0] csr_sbe_in;
  reg [N_STAGE*ERR_DBE_W-1:0] csr_dbe_in;
  reg [N_STAGE-1:0] csr_dbe_any;
  reg [N_STAGE*ERR_LOC_W-1:0] csr_loc_in;

  reg [SUM_W-1:0] csr_sbe_tree[1:2*N_STAGE-1];
  reg [SUM_W-1:0] csr_sbe_sum;
  reg [DBE_NUM_W-1:0] csr_dbe_num;
  reg [STAGE_W-1:0] csr_dbe_first;
  reg [ERR_LOC_W-1:0] csr_dbe_loc;
  wire csr_dbe_multi;

  reg [SUM_W-1:0] csr_sbe_add;
  reg [DBE_NUM_W-1:0] csr_dbe_add;
  reg csr_event_multi;
  reg [STAGE_W-1:0] csr_event_stage;
  reg [ERR_LOC_W-1:0] csr_event_loc;

  wire [ERR_COUNT_W:0] csr_sbe_total;
  wire [ERR_COUNT_W:0] csr_dbe_total;
  wire [LOG_W-1:0] csr_event_log;

  integer node;
  integer stage;

  // stage reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sbe_in <= {(N_STAGE * ERR_SBE_W) {1'b0}};
      csr_dbe_in <= {(N_STAGE * ERR_DBE_W) {1'b0}};
      csr_loc_in <= {(N_STAGE * ERR_LOC_W) {1'b0}};
    end else begin
      csr_sbe_in <= {(N_STAGE * ERR_SBE_W) {1'b0}};
      csr_dbe_in <= {(N_STAGE * ERR_DBE_W) {1'b0}};
      csr_loc_in <= {(N_STAGE * ERR_LOC_W) {1'b0}};
      csr_sbe_in[STAGES*ERR_SBE_W-1:0] <= stg_err_sbe;
      csr_dbe_in[STAGES*ERR_DBE_W-1:0] <= stg_err_dbe;
      csr_loc_in[STAGES*ERR_LOC_W-1:0] <= stg_err_loc;
    end
  end

  // corrected error sum
  always @* begin
    for (node = 0; node < N_STAGE; node = node + 1) begin
      csr_sbe_tree[N_STAGE+node] = {
        {(SUM_W - ERR_SBE_W) {1'b0}}, csr_sbe_in[node*ERR_SBE_W+:ERR_SBE_W]
      };
    end
    for (node = N_STAGE - 1; node > 0; node = node - 1) begin
      csr_sbe_tree[node] = csr_sbe_tree[2*node] + csr_sbe_tree[2*node+1];
    end
    csr_sbe_sum = csr_sbe_tree[1];
  end

  // uncorrectable errors
  always @* begin
    csr_dbe_num   = {DBE_NUM_W{1'b0}};
    csr_dbe_first = {STAGE_W{1'b0}};
    csr_dbe_loc   = {ERR_LOC_W{1'b0}};
    for (stage = 0; stage < N_STAGE; stage = stage + 1) begin
      csr_dbe_any[stage] = |csr_dbe_in[stage*ERR_DBE_W+:ERR_DBE_W];
      csr_dbe_num = csr_dbe_num +
          {{(DBE_NUM_W - ERR_DBE_W) {1'b0}}, csr_dbe_in[stage*ERR_DBE_W+:ERR_DBE_W]};
    end
    for (stage = N_STAGE - 1; stage >= 0; stage = stage - 1) begin
      if (csr_dbe_any[stage]) begin
        csr_dbe_first = stage[STAGE_W-1:0];
        csr_dbe_loc   = csr_loc_in[stage*ERR_LOC_W+:ERR_LOC_W];
      end
    end
  end

  // every lookup after the logged one overflows, two in one stage included
  assign csr_dbe_multi = |csr_dbe_num[DBE_NUM_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sbe_add <= {SUM_W{1'b0}};
      csr_dbe_add <= {DBE_NUM_W{1'b0}};
      csr_sbe_event <= 1'b0;
      csr_dbe_event <= 1'b0;
      csr_event_multi <= 1'b0;
      csr_event_stage <= {STAGE_W{1'b0}};
      csr_event_loc <= {ERR_LOC_W{1'b0}};
    end else begin
      csr_sbe_add <= csr_sbe_sum;
      csr_dbe_add <= csr_dbe_num;
      csr_sbe_event <= |csr_sbe_in;
      csr_dbe_event <= |csr_dbe_in;
      csr_event_multi <= csr_dbe_multi;
      csr_event_stage <= csr_dbe_first;
      csr_event_loc <= csr_dbe_loc;
    end
  end

  // saturating counters, a clear keeps the errors of its own cycle
  assign csr_sbe_total = {1'b0, csr_err_sbe} + {{(ERR_COUNT_W + 1 - SUM_W) {1'b0}}, csr_sbe_add};
  assign csr_dbe_total = {1'b0, csr_err_dbe} +
      {{(ERR_COUNT_W + 1 - DBE_NUM_W) {1'b0}}, csr_dbe_add};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_sbe <= {ERR_COUNT_W{1'b0}};
      csr_err_dbe <= {ERR_COUNT_W{1'b0}};
    end else begin
      if (csr_sbe_clr) begin
        csr_err_sbe <= {{(ERR_COUNT_W - SUM_W) {1'b0}}, csr_sbe_add};
      end else if (csr_sbe_total[ERR_COUNT_W]) begin
        csr_err_sbe <= {ERR_COUNT_W{1'b1}};
      end else begin
        csr_err_sbe <= csr_sbe_total[ERR_COUNT_W-1:0];
      end
      if (csr_dbe_clr) begin
        csr_err_dbe <= {{(ERR_COUNT_W - DBE_NUM_W) {1'b0}}, csr_dbe_add};
      end else if (csr_dbe_total[ERR_COUNT_W]) begin
        csr_err_dbe <= {ERR_COUNT_W{1'b1}};
      end else begin
        csr_err_dbe <= csr_dbe_total[ERR_COUNT_W-1:0];
      end
    end
  end

  // first uncorrectable error since the last clear
  // the log holds the memory number below the word address, the reverse of the stage report
  assign csr_event_log = {
    csr_event_loc[ERR_ADDR_W-1:0],
    csr_event_loc[ERR_LOC_W-1:ERR_ADDR_W],
    csr_event_stage,
    csr_event_multi,
    csr_dbe_event
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_log <= {LOG_W{1'b0}};
    end else if (csr_log_clr || !csr_err_log[LOG_VALID]) begin
      csr_err_log <= csr_dbe_event ? csr_event_log : {LOG_W{1'b0}};
    end else if (csr_dbe_event) begin
      csr_err_log[LOG_OVERFLOW] <= 1'b1;
    end
  end

endmodule
