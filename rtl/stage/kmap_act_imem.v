module kmap_act_imem (
    clk,
    gclk_imem,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    prs_epoch,
    csr_cfg_copy,
    csr_tbl_req,
    csr_tbl_tgt,
    csr_tbl_op,
    csr_tbl_view,
    csr_tbl_stage,
    csr_tbl_index,
    csr_tbl_wdata,
    act_tbl_ack,
    act_tbl_rdata,
    act_tbl_sbe,
    act_tbl_dbe,
    act_sweep_done,
    act_copy_busy,
    seq_hit_c5,
    seq_instr_c5,
    seq_epoch_c5,
    seq_ins_rd_c6,
    seq_instr_c6,
    seq_epoch_c6,
    imem_word_c9,
    imem_dbe_c9,
    act_err_sbe,
    act_err_dbe,
    act_err_loc,
    act_mem_en,
    imem_bank_en
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer INS_AW = IMEM_AW - 1;

  // three macros to a group, each group with its own port registers
  localparam integer GROUP_W = 192;
  localparam integer N_GROUP = (IMEM_W + GROUP_W - 1) / GROUP_W;

  // read source
  localparam [1:0] RD_PKT = 2'd0;
  localparam [1:0] RD_CMD = 2'd1;
  localparam [1:0] RD_RAW = 2'd2;
  localparam [1:0] RD_COPY = 2'd3;

  input wire clk;
  input wire gclk_imem;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire prs_epoch;
  input wire csr_cfg_copy;
  input wire csr_tbl_req;
  input wire [CMD_TGT_W-1:0] csr_tbl_tgt;
  input wire [CMD_OP_W-1:0] csr_tbl_op;
  input wire csr_tbl_view;
  input wire [2:0] csr_tbl_stage;
  // verilator lint_off UNUSEDSIGNAL
  // low index and staging bits
  input wire [CMD_INDEX_W-1:0] csr_tbl_index;
  input wire [STAGING_W-1:0] csr_tbl_wdata;
  // verilator lint_on UNUSEDSIGNAL
  output reg act_tbl_ack;
  output wire [STAGING_W-1:0] act_tbl_rdata;
  output wire act_tbl_sbe;
  output wire act_tbl_dbe;
  output reg act_sweep_done;
  output reg act_copy_busy;
  input wire seq_hit_c5;
  input wire [INS_AW-1:0] seq_instr_c5;
  input wire seq_epoch_c5;
  input wire seq_ins_rd_c6;
  input wire [INS_AW-1:0] seq_instr_c6;
  input wire seq_epoch_c6;
  output wire [INS_W-1:0] imem_word_c9;
  output wire imem_dbe_c9;
  output reg act_err_sbe;
  output reg act_err_dbe;
  output reg [ERR_LOC_W-1:0] act_err_loc;
  output wire act_mem_en;
  output wire imem_bank_en;

  // command capture
  reg  imem_cmd_pend;
  reg  imem_ack_rd;
  wire imem_cmd_mine;
  wire imem_cmd_wr;
  wire imem_cmd_bank;

  assign imem_cmd_mine = csr_tbl_req & (csr_tbl_tgt == TGT_INSTR) & (csr_tbl_stage == stg_id);
  assign imem_cmd_wr   = (csr_tbl_op == OP_WRITE) | (csr_tbl_op == OP_WRITE_RAW);
  assign imem_cmd_bank = csr_tbl_view ? prs_epoch : ~prs_epoch;

  // port arbitration
  reg [IMEM_AW-1:0] imem_sweep_addr;
  reg imem_sweep_armed;
  reg [INS_AW-1:0] imem_copy_index;
  reg imem_copy_write;
  wire imem_sweep_go;
  wire imem_pkt_go;
  wire imem_copy_go;
  wire imem_cmd_go;
  wire imem_men;
  wire imem_wen;
  reg [1:0] imem_rd_src;

  // the sweep starts in the first cycle after reset, so no macro is enabled in reset
  assign imem_sweep_go = imem_sweep_armed & ~act_sweep_done & ~slot_hold;
  assign imem_pkt_go = act_sweep_done & seq_ins_rd_c6 & ~slot_phase & ~slot_hold;
  assign imem_copy_go = act_sweep_done & act_copy_busy & slot_phase & ~slot_hold;
  assign imem_cmd_go = act_sweep_done & imem_cmd_pend & ~act_copy_busy & slot_phase & ~slot_hold;

  assign imem_men = imem_sweep_go | imem_pkt_go | imem_copy_go | imem_cmd_go;
  assign imem_wen = imem_sweep_go | (imem_copy_go & imem_copy_write) | (imem_cmd_go & imem_cmd_wr);
  assign act_mem_en = imem_men;

  always @* begin
    imem_rd_src = (csr_tbl_op == OP_READ_RAW) ? RD_RAW : RD_CMD;
    if (imem_pkt_go) begin
      imem_rd_src = RD_PKT;
    end else if (imem_copy_go) begin
      imem_rd_src = RD_COPY;
    end
  end

  // next state
  reg act_sweep_done_next;
  reg [IMEM_AW-1:0] imem_sweep_addr_next;
  reg act_copy_busy_next;
  reg [INS_AW-1:0] imem_copy_index_next;
  reg imem_copy_write_next;
  reg imem_cmd_pend_next;

  always @* begin
    act_sweep_done_next  = act_sweep_done;
    imem_sweep_addr_next = imem_sweep_addr;
    if (imem_sweep_go) begin
      imem_sweep_addr_next = imem_sweep_addr + 1'b1;
      if (&imem_sweep_addr) begin
        act_sweep_done_next = 1'b1;
      end
    end

    act_copy_busy_next   = act_copy_busy;
    imem_copy_index_next = imem_copy_index;
    imem_copy_write_next = imem_copy_write;
    if (csr_cfg_copy) begin
      act_copy_busy_next   = 1'b1;
      imem_copy_index_next = {INS_AW{1'b0}};
      imem_copy_write_next = 1'b0;
    end else if (imem_copy_go) begin
      imem_copy_write_next = ~imem_copy_write;
      if (imem_copy_write) begin
        imem_copy_index_next = imem_copy_index + 1'b1;
        if (&imem_copy_index) begin
          act_copy_busy_next = 1'b0;
        end
      end
    end

    imem_cmd_pend_next = imem_cmd_pend;
    if (imem_cmd_mine) begin
      imem_cmd_pend_next = 1'b1;
    end else if (imem_cmd_go) begin
      imem_cmd_pend_next = 1'b0;
    end
  end

  // sweep, copy and command state
  always @(posedge gclk_imem or negedge rst_n) begin
    if (!rst_n) begin
      act_sweep_done <= 1'b0;
      imem_sweep_armed <= 1'b0;
      imem_sweep_addr <= {IMEM_AW{1'b0}};
      act_copy_busy <= 1'b0;
      imem_copy_index <= {INS_AW{1'b0}};
      imem_copy_write <= 1'b0;
      imem_cmd_pend <= 1'b0;
    end else begin
      imem_sweep_armed <= 1'b1;
      act_sweep_done <= act_sweep_done_next;
      imem_sweep_addr <= imem_sweep_addr_next;
      act_copy_busy <= act_copy_busy_next;
      imem_copy_index <= imem_copy_index_next;
      imem_copy_write <= imem_copy_write_next;
      imem_cmd_pend <= imem_cmd_pend_next;
    end
  end

  // Port select of the next cycle if it is not held. The packet read takes
  // the request that seq registers at the end of this slot. The epoch and the
  // command fields are taken one cycle early, which is safe because neither
  // changes while a command is pending or the copy runs.
  wire imem_phase_next;
  wire imem_slot_end;
  wire imem_ins_rd_next;
  wire [IMEM_AW-1:0] imem_pkt_addr_next;
  wire imem_sweep_go_next;
  wire imem_pkt_go_next;
  wire imem_copy_go_next;
  wire imem_cmd_go_next;
  wire imem_access_next;
  wire imem_wen_next;
  reg [IMEM_AW-1:0] imem_addr_next;
  reg [IMEM_W-1:0] imem_wdata_next;
  wire [IMEM_W-1:0] imem_raw_next;
  wire [IMEM_W-1:0] imem_rdata;
  reg [IMEM_W-1:0] imem_raw_q;
  reg imem_rd_q;

  assign imem_phase_next = slot_hold ? slot_phase : ~slot_phase;
  assign imem_slot_end = slot_phase & ~slot_hold;
  assign imem_ins_rd_next = imem_slot_end ? seq_hit_c5 : seq_ins_rd_c6;
  assign imem_pkt_addr_next = (imem_slot_end & seq_hit_c5) ? {seq_epoch_c5, seq_instr_c5} :
      {seq_epoch_c6, seq_instr_c6};

  assign imem_sweep_go_next = ~act_sweep_done_next;
  assign imem_pkt_go_next = act_sweep_done_next & imem_ins_rd_next & ~imem_phase_next;
  assign imem_copy_go_next = act_sweep_done_next & act_copy_busy_next & imem_phase_next;
  assign imem_cmd_go_next = act_sweep_done_next & imem_cmd_pend_next & ~act_copy_busy_next &
      imem_phase_next;

  assign imem_access_next = imem_sweep_go_next | imem_pkt_go_next | imem_copy_go_next |
      imem_cmd_go_next;
  assign imem_wen_next = imem_sweep_go_next | (imem_copy_go_next & imem_copy_write_next) |
      (imem_cmd_go_next & imem_cmd_wr);

  // the copy writes the raw word that lands at the end of this cycle
  assign imem_raw_next = (imem_rd_q & ~slot_hold) ? imem_rdata : imem_raw_q;

  // write data encode
  wire [INS_CHK_W-1:0] imem_wr_chk;

  kmap_secded_enc #(
      .DATA_W(INS_W),
      .CHK_W (INS_CHK_W)
  ) u_enc (
      .secded_data(csr_tbl_wdata[INS_W-1:0]),
      .secded_chk (imem_wr_chk)
  );

  always @* begin
    imem_addr_next  = {imem_cmd_bank, csr_tbl_index[INS_AW-1:0]};
    imem_wdata_next = csr_tbl_wdata[IMEM_W-1:0];
    if (imem_sweep_go_next) begin
      imem_addr_next  = imem_sweep_addr_next;
      imem_wdata_next = {IMEM_W{1'b0}};
    end else if (imem_pkt_go_next) begin
      imem_addr_next = imem_pkt_addr_next;
    end else if (imem_copy_go_next) begin
      // the copy moves stored bits, so a double-bit error stays one
      imem_addr_next  = {prs_epoch ^ imem_copy_write_next, imem_copy_index_next};
      imem_wdata_next = imem_raw_next;
    end else if (csr_tbl_op == OP_WRITE) begin
      imem_wdata_next = {imem_wr_chk, csr_tbl_wdata[INS_W-1:0]};
    end
  end

  // Macro groups. Every group keeps its own copy of the port registers, so a
  // flop drives the pins of three macros only. The keep attribute stops
  // synthesis from merging the copies. An access that meets a hold waits in
  // them, and the wrapper takes the hold at its clock gate.
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  wire [N_GROUP-1:0] imem_group_men;
  wire [N_GROUP-1:0] imem_group_wen;
  wire [N_GROUP*IMEM_AW-1:0] imem_group_addr;
  wire [IMEM_W-1:0] imem_group_wdata;
  // verilator lint_on UNUSEDSIGNAL

  genvar group;
  generate
    for (group = 0; group < N_GROUP; group = group + 1) begin : g_group
      localparam integer LO = group * GROUP_W;
      localparam integer WIDTH = (IMEM_W - LO < GROUP_W) ? IMEM_W - LO : GROUP_W;

      reg men;
      reg wen;
      reg [IMEM_AW-1:0] addr;
      reg [WIDTH-1:0] wdata;

      (* keep *)
      always @(posedge gclk_imem or negedge rst_n) begin
        if (!rst_n) begin
          men  <= 1'b0;
          wen  <= 1'b0;
          addr <= {IMEM_AW{1'b0}};
        end else begin
          men <= imem_access_next;
          wen <= imem_wen_next;
          if (imem_access_next) begin
            addr <= imem_addr_next;
          end
        end
      end

      (* keep *)
      always @(posedge gclk_imem) begin
        if (imem_access_next && imem_wen_next) begin
          wdata <= imem_wdata_next[LO+:WIDTH];
        end
      end

      kmap_sram_sp #(
          .DEPTH(IMEM_DEPTH),
          .WIDTH(WIDTH)
      ) u_sram (
          .clk       (clk),
          .sram_men  (men),
          .sram_hold (slot_hold),
          .sram_wen  (wen),
          .sram_addr (addr),
          .sram_wdata(wdata),
          .sram_rdata(imem_rdata[LO+:WIDTH])
      );

      assign imem_group_men[group] = men;
      assign imem_group_wen[group] = wen;
      assign imem_group_addr[IMEM_AW*group+:IMEM_AW] = addr;
      assign imem_group_wdata[LO+:WIDTH] = wdata;
    end
  endgenerate

  // read pipeline
  reg [1:0] imem_rd_src_q;
  reg [IMEM_AW-1:0] imem_rd_addr_q;
  reg imem_raw_vld;
  reg [1:0] imem_raw_src;
  reg [IMEM_AW-1:0] imem_raw_addr;

  always @(posedge gclk_imem or negedge rst_n) begin
    if (!rst_n) begin
      imem_rd_q <= 1'b0;
      imem_rd_src_q <= RD_PKT;
      imem_rd_addr_q <= {IMEM_AW{1'b0}};
      imem_raw_vld <= 1'b0;
      imem_raw_src <= RD_PKT;
      imem_raw_addr <= {IMEM_AW{1'b0}};
    end else if (!slot_hold) begin
      imem_rd_q <= imem_men & ~imem_wen;
      if (imem_men && !imem_wen) begin
        imem_rd_src_q  <= imem_rd_src;
        imem_rd_addr_q <= imem_group_addr[IMEM_AW-1:0];
      end
      imem_raw_vld <= imem_rd_q;
      if (imem_rd_q) begin
        imem_raw_src  <= imem_rd_src_q;
        imem_raw_addr <= imem_rd_addr_q;
      end
    end
  end

  // raw and decoded word gates
  wire imem_raw_gclk;
  wire imem_word_gclk;

  kmap_icg u_raw_icg (
      .clk        (clk),
      .icg_en     (imem_rd_q & ~slot_hold),
      .icg_test_en(1'b0),
      .icg_gclk   (imem_raw_gclk)
  );

  always @(posedge imem_raw_gclk) begin
    imem_raw_q <= imem_rdata;
  end

  wire [INS_W-1:0] imem_fixed;
  wire imem_sbe;
  wire imem_dbe;
  wire imem_counted;
  wire imem_to_word;

  kmap_secded_dec #(
      .DATA_W(INS_W),
      .CHK_W (INS_CHK_W)
  ) u_dec (
      .secded_data (imem_raw_q[INS_W-1:0]),
      .secded_chk  (imem_raw_q[IMEM_W-1:INS_W]),
      .secded_fixed(imem_fixed),
      .secded_sbe  (imem_sbe),
      .secded_dbe  (imem_dbe)
  );

  assign imem_counted = imem_raw_vld & ((imem_raw_src == RD_PKT) | (imem_raw_src == RD_CMD));
  assign imem_to_word = imem_raw_vld & (imem_raw_src != RD_COPY);

  // Packet words are decoded in even cycles and command words in odd ones,
  // so one word register serves both: a packet's word is used in cycle 9
  // before a command can replace it.
  reg [IMEM_W-1:0] imem_word_q;
  reg imem_sbe_q;
  reg imem_dbe_q;

  kmap_icg u_word_icg (
      .clk        (clk),
      .icg_en     (imem_to_word & ~slot_hold),
      .icg_test_en(1'b0),
      .icg_gclk   (imem_word_gclk)
  );

  always @(posedge imem_word_gclk) begin
    imem_word_q <= (imem_raw_src == RD_RAW) ? imem_raw_q : {{INS_CHK_W{1'b0}}, imem_fixed};
  end

  always @(posedge gclk_imem or negedge rst_n) begin
    if (!rst_n) begin
      imem_sbe_q  <= 1'b0;
      imem_dbe_q  <= 1'b0;
      imem_ack_rd <= 1'b0;
      act_tbl_ack <= 1'b0;
      act_err_sbe <= 1'b0;
      act_err_dbe <= 1'b0;
      act_err_loc <= {ERR_LOC_W{1'b0}};
    end else begin
      if (!slot_hold && imem_to_word) begin
        imem_sbe_q <= imem_counted & imem_sbe;
        imem_dbe_q <= imem_counted & imem_dbe;
      end
      imem_ack_rd <= ~slot_hold & imem_to_word & (imem_raw_src != RD_PKT);
      act_tbl_ack <= ~slot_hold & ((imem_to_word & (imem_raw_src != RD_PKT)) |
          (imem_cmd_go & imem_cmd_wr));
      act_err_sbe <= ~slot_hold & imem_counted & imem_sbe;
      act_err_dbe <= ~slot_hold & imem_counted & imem_dbe;
      if (!slot_hold && imem_counted) begin
        act_err_loc <= {ERR_MEM_IMEM, {(ERR_LOC_W - ERR_MEM_W - IMEM_AW) {1'b0}}, imem_raw_addr};
      end
    end
  end

  assign act_tbl_rdata = imem_ack_rd ? {{(STAGING_W - IMEM_W) {1'b0}}, imem_word_q} :
      {STAGING_W{1'b0}};
  assign act_tbl_sbe = imem_ack_rd & imem_sbe_q;
  assign act_tbl_dbe = imem_ack_rd & imem_dbe_q;

  // clock bank enable
  assign imem_bank_en = ~act_sweep_done | csr_cfg_copy | act_copy_busy | imem_cmd_mine | imem_men |
      imem_access_next |
      (~slot_hold & (imem_rd_q | imem_raw_vld)) | imem_ack_rd | act_tbl_ack | act_err_sbe |
      act_err_dbe;

  assign imem_word_c9 = imem_word_q[INS_W-1:0];
  assign imem_dbe_c9 = imem_dbe_q;

endmodule
