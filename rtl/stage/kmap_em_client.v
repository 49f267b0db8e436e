module kmap_em_client (
    gclk_match,
    rst_n,
    slot_hold,
    rmw_men,
    rmw_wen,
    rmw_epoch,
    rmw_men_next,
    rmw_wen_next,
    rmw_epoch_next,
    em_rmw_units_b0,
    em_rmw_units_b1,
    em_word_q,
    em_rmw_bind,
    em_rmw_bind_next,
    em_rmw_req_next,
    em_rmw_wr_next,
    em_rmw_word
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  `include "kmap_em_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire gclk_match;
  input wire rst_n;
  input wire slot_hold;
  input wire [N_RMW-1:0] rmw_men;
  input wire [N_RMW-1:0] rmw_wen;
  input wire [N_RMW-1:0] rmw_epoch;
  input wire [N_RMW-1:0] rmw_men_next;
  input wire [N_RMW-1:0] rmw_wen_next;
  input wire [N_RMW-1:0] rmw_epoch_next;
  input wire [N_RMW*N_UNIT-1:0] em_rmw_units_b0;
  input wire [N_RMW*N_UNIT-1:0] em_rmw_units_b1;
  input wire [N_UNIT*MU_W-1:0] em_word_q;
  output reg [N_RMW*N_UNIT-1:0] em_rmw_bind;
  output reg [N_RMW*N_UNIT-1:0] em_rmw_bind_next;
  output reg [N_UNIT-1:0] em_rmw_req_next;
  output reg [N_UNIT-1:0] em_rmw_wr_next;
  output reg [N_RMW*MU_W-1:0] em_rmw_word;

  // client accesses, each to its unit in the bank of the access
  integer bind_client;

  always @* begin
    em_rmw_req_next = {N_UNIT{1'b0}};
    em_rmw_wr_next  = {N_UNIT{1'b0}};
    for (bind_client = 0; bind_client < N_RMW; bind_client = bind_client + 1) begin
      em_rmw_bind[N_UNIT*bind_client+:N_UNIT] = rmw_epoch[bind_client] ?
          em_rmw_units_b1[N_UNIT*bind_client+:N_UNIT] :
          em_rmw_units_b0[N_UNIT*bind_client+:N_UNIT];
      em_rmw_bind_next[N_UNIT*bind_client+:N_UNIT] = rmw_epoch_next[bind_client] ?
          em_rmw_units_b1[N_UNIT*bind_client+:N_UNIT] :
          em_rmw_units_b0[N_UNIT*bind_client+:N_UNIT];
      em_rmw_req_next = em_rmw_req_next |
          (em_rmw_bind_next[N_UNIT*bind_client+:N_UNIT] & {N_UNIT{rmw_men_next[bind_client]}});
      em_rmw_wr_next = em_rmw_wr_next | (em_rmw_bind_next[N_UNIT*bind_client+:N_UNIT] &
          {N_UNIT{rmw_men_next[bind_client] & rmw_wen_next[bind_client]}});
    end
  end

  // a client word stays in its unit register until the client reads again
  reg [N_RMW*N_UNIT-1:0] em_rmw_sel_q;
  integer sel_client;
  integer word_client;
  integer word_unit;

  always @(posedge gclk_match or negedge rst_n) begin
    if (!rst_n) begin
      em_rmw_sel_q <= {(N_RMW * N_UNIT) {1'b0}};
    end else if (!slot_hold) begin
      for (sel_client = 0; sel_client < N_RMW; sel_client = sel_client + 1) begin
        if (rmw_men[sel_client] && !rmw_wen[sel_client]) begin
          em_rmw_sel_q[N_UNIT*sel_client+:N_UNIT] <= em_rmw_bind[N_UNIT*sel_client+:N_UNIT];
        end
      end
    end
  end

  always @* begin
    for (word_client = 0; word_client < N_RMW; word_client = word_client + 1) begin
      em_rmw_word[MU_W*word_client+:MU_W] = {MU_W{1'b0}};
      for (word_unit = 0; word_unit < N_UNIT; word_unit = word_unit + 1) begin
        em_rmw_word[MU_W*word_client+:MU_W] = em_rmw_word[MU_W*word_client+:MU_W] |
            ({MU_W{em_rmw_sel_q[N_UNIT*word_client+word_unit]}} &
            em_word_q[MU_W*word_unit+:MU_W]);
      end
    end
  end

endmodule
