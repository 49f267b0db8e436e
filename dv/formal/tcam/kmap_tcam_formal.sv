module kmap_tcam_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_hold,
    input logic         flip,
    input logic [  2:0] stg_id,
    input logic         csr_cfg_sel,
    input logic         csr_cfg_wr,
    input logic         csr_cfg_rd,
    input logic [ 13:0] csr_cfg_addr,
    input logic [ 31:0] csr_cfg_wdata,
    input logic         csr_cfg_copy,
    input logic         cmd_start,
    input logic         cmd_release,
    input logic [  2:0] cmd_tgt,
    input logic [  1:0] cmd_op,
    input logic         cmd_view,
    input logic [  2:0] cmd_stage,
    input logic [  2:0] cmd_unit,
    input logic [ 11:0] cmd_index,
    input logic [767:0] cmd_wdata,
    input logic [  3:0] kx_tkey_c0,
    input logic [127:0] kx_xkey_c1,
    input logic         seq_tapply_c1,
    input logic         seq_tepoch_c1
);

  localparam int DEPTH = 2;
  localparam int KEY_W = 4;
  localparam int N_ENT = 2 * DEPTH;
  localparam int RES_W = 53;
  localparam int ST_W = 4 * KEY_W + 1 + RES_W;
  localparam int ST_HVAL_LO = 2 * KEY_W;
  localparam int ST_HMASK_LO = 3 * KEY_W;
  localparam int ST_VALID = 4 * KEY_W;
  localparam int ST_RES_LO = ST_VALID + 1;
  localparam logic [2:0] TGT_TERN = 3'd2;
  localparam logic [8:0] WORD_CTRL = 9'h100;

  // slot phase and epoch as kmap_slot and the parser drive them
  logic slot_phase;
  logic prs_epoch;
  logic busy;
  logic foreign;
  logic step_odd;
  logic step_even;

  assign step_odd  = slot_phase && !slot_hold;
  assign step_even = !slot_phase && !slot_hold;

  // command fields held from the request to the acknowledge
  logic            csr_tbl_req;
  logic [     2:0] held_tgt;
  logic [     1:0] held_op;
  logic [     2:0] held_stage;
  logic [    11:0] held_index;
  logic [ST_W-1:0] held_data;
  logic [     2:0] csr_tbl_tgt;
  logic [     1:0] csr_tbl_op;
  logic [     2:0] csr_tbl_stage;
  logic [    11:0] csr_tbl_index;
  logic [   767:0] csr_tbl_wdata;

  assign csr_tbl_req = cmd_start && !busy;
  assign csr_tbl_tgt = busy ? held_tgt : cmd_tgt;
  assign csr_tbl_op = busy ? held_op : cmd_op;
  assign csr_tbl_stage = busy ? held_stage : cmd_stage;
  assign csr_tbl_index = busy ? held_index : cmd_index;
  assign csr_tbl_wdata = {cmd_wdata[767:ST_W], busy ? held_data : cmd_wdata[ST_W-1:0]};

  logic [31:0] tc_cfg_rdata;
  logic tc_cfg_hit;
  logic tc_tbl_ack;
  logic [767:0] tc_tbl_rdata;
  logic tc_tbl_sbe;
  logic tc_tbl_dbe;
  logic tc_hit_c5;
  logic [4:0] tc_instr_c5;
  logic [47:0] tc_ext_c5;
  logic [1:0] tc_mem_en;
  logic tc_wr_go;
  logic tc_key_en;
  logic tc_ent_en;
  // verilator lint_off UNUSEDSIGNAL
  logic tc_cfg_en;
  logic [7:0] tc_bkt_c5;
  // verilator lint_on UNUSEDSIGNAL

  kmap_tcam #(
      .DEPTH(DEPTH),
      .KEY_W(KEY_W)
  ) u_tc (
      .clk(clk),
      .gclk_key(clk),
      // The entries take the free clock here. The gate only removes edges in
      // which no entry is written, which the unit test checks.
      .gclk_cfg(clk),
      .rst_n(rst_n),
      .slot_phase(slot_phase),
      .slot_hold(slot_hold),
      .prs_epoch(prs_epoch),
      .stg_id(stg_id),
      .csr_cfg_sel(csr_cfg_sel),
      .csr_cfg_wr(csr_cfg_wr),
      .csr_cfg_rd(csr_cfg_rd),
      .csr_cfg_addr(csr_cfg_addr),
      .csr_cfg_wdata(csr_cfg_wdata),
      .csr_cfg_copy(csr_cfg_copy),
      .tc_cfg_rdata(tc_cfg_rdata),
      .tc_cfg_hit(tc_cfg_hit),
      .tc_cfg_en(tc_cfg_en),
      .csr_tbl_req(csr_tbl_req),
      .csr_tbl_tgt(csr_tbl_tgt),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_view(cmd_view),
      .csr_tbl_stage(csr_tbl_stage),
      .csr_tbl_unit(cmd_unit),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .tc_tbl_ack(tc_tbl_ack),
      .tc_tbl_rdata(tc_tbl_rdata),
      .tc_tbl_sbe(tc_tbl_sbe),
      .tc_tbl_dbe(tc_tbl_dbe),
      .kx_tkey_c0(kx_tkey_c0),
      .kx_xkey_c1(kx_xkey_c1),
      .seq_tapply_c1(seq_tapply_c1),
      .seq_tepoch_c1(seq_tepoch_c1),
      .tc_hit_c5(tc_hit_c5),
      .tc_instr_c5(tc_instr_c5),
      .tc_ext_c5(tc_ext_c5),
      .kx_hash0_c2(32'd0),
      .kx_hash1_c2(32'd0),
      .tc_bkt_c5(tc_bkt_c5),
      .tc_mem_en(tc_mem_en),
      .tc_wr_go(tc_wr_go),
      .tc_key_en(tc_key_en),
      .tc_ent_en(tc_ent_en)
  );

  always_ff @(posedge clk) begin
    if (csr_tbl_req) begin
      held_tgt   <= cmd_tgt;
      held_op    <= cmd_op;
      held_stage <= cmd_stage;
      held_index <= cmd_index;
      held_data  <= cmd_wdata[ST_W-1:0];
    end
  end

  // the table as the specification describes it, written at the end of the
  // first odd cycle after the request that is not held
  logic [KEY_W-1:0] ref_value[N_ENT];
  logic [KEY_W-1:0] ref_mask[N_ENT];
  logic ref_valid[N_ENT];
  logic [RES_W-1:0] ref_res[N_ENT];
  logic ref_chain[2];
  logic pend;
  logic mine;
  logic go;
  logic write;
  logic chain_now;
  logic [1:0] low;
  logic [1:0] high;

  assign mine = csr_tbl_req && csr_tbl_tgt == TGT_TERN && csr_tbl_stage == stg_id;
  assign go = pend && step_odd;
  assign write = csr_tbl_op[0];
  assign chain_now = prs_epoch ? ref_chain[1] : ref_chain[0];
  assign low = chain_now ? {1'b0, csr_tbl_index[0]} : csr_tbl_index[1:0];
  assign high = {1'b1, csr_tbl_index[0]};

  function automatic logic [RES_W:0] lookup(logic [KEY_W-1:0] tkey, logic [KEY_W-1:0] xkey,
                                            logic chain);
    for (int e = 0; e < N_ENT; e++) begin
      if (ref_valid[e] && ((tkey ^ ref_value[e]) & ref_mask[e]) == '0 && (e < DEPTH || !chain) &&
          (!chain || ((xkey ^ ref_value[(e+DEPTH)%N_ENT]) & ref_mask[(e+DEPTH)%N_ENT]) == '0)) begin
        return {1'b1, ref_res[e]};
      end
    end
    return '0;
  endfunction

  // a lookup from cycle 1 to its result in cycle 4
  logic look;
  logic look_chain;
  logic [KEY_W-1:0] look_tkey;
  logic [KEY_W-1:0] look_xkey;
  logic ref_hit_q;
  logic [RES_W-1:0] ref_res_q;
  logic result_due;
  logic ack_due;
  logic [ST_W-1:0] rdata_due;
  logic [ST_W-1:0] rdata_now;

  assign rdata_now = {
    ref_res[low],
    ref_valid[low],
    chain_now ? ref_mask[high] : 4'd0,
    chain_now ? ref_value[high] : 4'd0,
    ref_mask[low],
    ref_value[low]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= 1'b0;
      prs_epoch <= 1'b0;
      busy <= 1'b0;
      foreign <= 1'b0;
      pend <= 1'b0;
      ref_chain[0] <= 1'b0;
      ref_chain[1] <= 1'b0;
      for (int e = 0; e < N_ENT; e++) begin
        ref_value[e] <= '0;
        ref_mask[e]  <= '0;
        ref_valid[e] <= 1'b0;
        ref_res[e]   <= '0;
      end
      look <= 1'b0;
      result_due <= 1'b0;
      ack_due <= 1'b0;
      rdata_due <= '0;
      ref_hit_q <= 1'b0;
      ref_res_q <= '0;
      look_chain <= 1'b0;
      look_tkey <= '0;
      look_xkey <= '0;
    end else begin
      if (!slot_hold) slot_phase <= !slot_phase;

      // epochs flip only between commands
      if (flip && !busy) prs_epoch <= !prs_epoch;

      // a command for another target or stage ends without an acknowledge
      if (csr_tbl_req) begin
        busy <= 1'b1;
        foreign <= !mine;
      end else if (tc_tbl_ack || (foreign && cmd_release)) begin
        busy <= 1'b0;
      end

      // program banks
      if (csr_cfg_copy) begin
        ref_chain[!prs_epoch] <= ref_chain[prs_epoch];
      end else if (csr_cfg_wr && csr_cfg_sel && !csr_cfg_addr[9] && csr_cfg_addr[8:0] == WORD_CTRL) begin
        ref_chain[!prs_epoch] <= csr_cfg_wdata[0];
      end

      if (mine) pend <= 1'b1;
      else if (go) pend <= 1'b0;

      ack_due   <= go;
      rdata_due <= go && !write ? rdata_now : '0;
      if (go && write) begin
        ref_value[low] <= csr_tbl_wdata[KEY_W-1:0];
        ref_mask[low]  <= csr_tbl_wdata[2*KEY_W-1:KEY_W];
        ref_valid[low] <= csr_tbl_wdata[ST_VALID];
        ref_res[low]   <= csr_tbl_wdata[ST_RES_LO+:RES_W];
        if (chain_now) begin
          ref_value[high] <= csr_tbl_wdata[ST_HVAL_LO+:KEY_W];
          ref_mask[high]  <= csr_tbl_wdata[ST_HMASK_LO+:KEY_W];
          ref_valid[high] <= csr_tbl_wdata[ST_VALID];
          ref_res[high]   <= csr_tbl_wdata[ST_RES_LO+:RES_W];
        end
      end

      // lookup: key in cycle 1, the whole table in cycle 2, result out of cycle 3
      if (step_odd) begin
        look <= seq_tapply_c1;
        if (seq_tapply_c1) begin
          look_chain <= seq_tepoch_c1 ? ref_chain[1] : ref_chain[0];
          look_tkey  <= kx_tkey_c0;
          look_xkey  <= kx_xkey_c1[KEY_W-1:0];
        end
      end
      if (step_even && look) begin
        {ref_hit_q, ref_res_q} <= lookup(look_tkey, look_xkey, look_chain);
      end
      if (!slot_hold) result_due <= step_odd && look;
    end
  end

  // the first cycle is in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_comb begin
    if (rst_n) begin
      // the result of a lookup is the table as it stood in one cycle
      if (result_due) begin
        assert (tc_hit_c5 == ref_hit_q);
        assert (!ref_hit_q || {tc_ext_c5, tc_instr_c5} == ref_res_q);
      end

      // writes only between slots, reads return the same table
      assert (tc_wr_go == (go && write));
      assert (!tc_wr_go || step_odd);
      assert (tc_tbl_ack == ack_due);
      assert (tc_tbl_rdata == {{(768 - ST_W) {1'b0}}, rdata_due});
      assert (tc_mem_en == {2{step_even && look}});
    end
  end

endmodule
