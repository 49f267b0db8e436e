`timescale 1ns / 1ps

module tb_top;
  import kmap_tb_pkg::*;
  import kmap_pcap_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // 96 MHz
  always #5.208 clk = ~clk;

  kmap_axis_if in_if (clk);
  kmap_axis_if egr_if (clk);
  kmap_axis_if out_if (clk);
  kmap_axil_if axil_if (clk);
  kmap_obs_if obs_if (clk);

  assign in_if.rst_n   = rst_n;
  assign egr_if.rst_n  = rst_n;
  assign out_if.rst_n  = rst_n;
  assign axil_if.rst_n = rst_n;
  assign obs_if.rst_n  = rst_n;

  kmap_top #(
      .STAGES(STAGES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (in_if.tvalid),
      .s_axis_tready    (in_if.tready),
      .s_axis_tdata     (in_if.tdata),
      .s_axis_tkeep     (in_if.tkeep),
      .s_axis_tlast     (in_if.tlast),
      .s_axis_tuser     (in_if.tuser[87:0]),
      .s_axis_egr_tvalid(egr_if.tvalid),
      .s_axis_egr_tready(egr_if.tready),
      .s_axis_egr_tdata (egr_if.tdata),
      .s_axis_egr_tkeep (egr_if.tkeep),
      .s_axis_egr_tlast (egr_if.tlast),
      .s_axis_egr_tuser (egr_if.tuser[EGR_TUSER_W-1:0]),
      .m_axis_tvalid    (out_if.tvalid),
      .m_axis_tready    (out_if.tready),
      .m_axis_tdata     (out_if.tdata),
      .m_axis_tkeep     (out_if.tkeep),
      .m_axis_tlast     (out_if.tlast),
      .m_axis_tuser     (out_if.tuser[DSC_W-1:0]),
      .s_axil_awvalid   (axil_if.awvalid),
      .s_axil_awready   (axil_if.awready),
      .s_axil_awaddr    (axil_if.awaddr),
      .s_axil_awprot    (3'b000),
      .s_axil_wvalid    (axil_if.wvalid),
      .s_axil_wready    (axil_if.wready),
      .s_axil_wdata     (axil_if.wdata),
      .s_axil_wstrb     (axil_if.wstrb),
      .s_axil_bvalid    (axil_if.bvalid),
      .s_axil_bready    (axil_if.bready),
      .s_axil_bresp     (axil_if.bresp),
      .s_axil_arvalid   (axil_if.arvalid),
      .s_axil_arready   (axil_if.arready),
      .s_axil_araddr    (axil_if.araddr),
      .s_axil_arprot    (3'b000),
      .s_axil_rvalid    (axil_if.rvalid),
      .s_axil_rready    (axil_if.rready),
      .s_axil_rdata     (axil_if.rdata),
      .s_axil_rresp     (axil_if.rresp),
      .irq              (axil_if.irq)
  );

  // memory enables, ordered command placement and activity counter gates of every built stage
`ifdef KMAP_GL
  // The stage netlist keeps none of these nets, and the slot register of the
  // top runs in step with the stages' own.
  for (genvar s = 0; s < N_STAGE; s++) begin : g_obs
    assign obs_if.mem_en[s] = '0;
    assign obs_if.ord_go[s] = 1'b0;
    assign obs_if.tc_wr[s] = 1'b0;
    assign obs_if.count_gate[s] = '0;
  end
  assign obs_if.hold  = u_dut.u_slot.slot_hold;
  assign obs_if.phase = u_dut.u_slot.slot_phase;
`elsif KMAP_HIER
  // The stage is a block of its own, whose nets the stage probes store
  // through the DPI (kmap_stage_probe.sv), and the slot register of the top
  // runs in step with the stages' own.
  for (genvar s = 0; s < N_STAGE; s++) begin : g_obs
    assign obs_if.mem_en[s] = '0;
    assign obs_if.ord_go[s] = 1'b0;
    assign obs_if.tc_wr[s] = 1'b0;
    assign obs_if.count_gate[s] = '0;
  end
  assign obs_if.hold  = u_dut.u_slot.slot_hold;
  assign obs_if.phase = u_dut.u_slot.slot_phase;
`else
  for (genvar s = 0; s < N_STAGE; s++) begin : g_obs
    if (s < STAGES) begin : g_built
      assign obs_if.mem_en[s] = u_dut.g_stage[s].u_stage.stg_mem_en;
      assign obs_if.ord_go[s] = u_dut.g_stage[s].u_stage.stg_ord_go;
      assign obs_if.tc_wr[s] = u_dut.g_stage[s].u_stage.stg_tc_wr;
      assign obs_if.count_gate[s] = {
        u_dut.g_stage[s].u_stage.u_pwr.pwr_event_en, u_dut.g_stage[s].u_stage.u_pwr.pwr_counter_en
      };
    end else begin : g_absent
      assign obs_if.mem_en[s] = '0;
      assign obs_if.ord_go[s] = 1'b0;
      assign obs_if.tc_wr[s] = 1'b0;
      assign obs_if.count_gate[s] = '0;
    end
  end
  assign obs_if.hold  = u_dut.g_stage[0].u_stage.slot_hold;
  assign obs_if.phase = u_dut.g_stage[0].u_stage.slot_phase;
`endif

`ifdef KMAP_ZONAL_TABLES
  `include "zonal_tables.svh"
`else
  localparam int ZN_L2_N = 4;
  localparam logic [47:0] ZN_L2_MAC[ZN_L2_N] = '{
      48'h020000000101,
      48'h020000000102,
      48'h020000000201,
      48'hffffffffffff
  };
  localparam logic [11:0] ZN_L2_VID[ZN_L2_N] = '{12'h000, 12'h000, 12'h064, 12'h000};
  localparam logic [15:0] ZN_L2_PORTMAP[ZN_L2_N] = '{16'h0004, 16'h0008, 16'h0001, 16'h03fe};
  localparam logic [3:0] ZN_L2_QUEUE[ZN_L2_N] = '{4'h1, 4'h2, 4'h4, 4'h0};
  localparam int ZN_PUSH_N = 2;
  localparam logic [7:0] ZN_PUSH_PORT[ZN_PUSH_N] = '{8'h00, 8'h01};
  localparam logic [11:0] ZN_PUSH_VID[ZN_PUSH_N] = '{12'h064, 12'h0c8};
  localparam int ZN_POP_N = 1;
  localparam logic [7:0] ZN_POP_PORT[ZN_POP_N] = '{8'h08};
  localparam int ZN_L3_N = 2;
  localparam logic [31:0] ZN_L3_DIP[ZN_L3_N] = '{32'h0a010001, 32'h0a020001};
  localparam logic [47:0] ZN_L3_DMAC[ZN_L3_N] = '{48'h020000000a01, 48'h020000000b01};
  localparam logic [47:0] ZN_L3_SMAC[ZN_L3_N] = '{48'h02000000ff01, 48'h02000000ff02};
  localparam logic [15:0] ZN_L3_PORTMAP[ZN_L3_N] = '{16'h0001, 16'h0100};
  localparam int ZN_ACL_N = 2;
  localparam logic [31:0] ZN_ACL_SIP[ZN_ACL_N] = '{32'h0a090001, 32'h0a090002};
  localparam logic [31:0] ZN_ACL_DIP[ZN_ACL_N] = '{32'h0a010001, 32'h0a020001};
  localparam logic [7:0] ZN_ACL_PROTO[ZN_ACL_N] = '{8'h06, 8'h11};
  localparam logic [15:0] ZN_ACL_SPORT[ZN_ACL_N] = '{16'h9c40, 16'h14e9};
  localparam logic [15:0] ZN_ACL_DPORT[ZN_ACL_N] = '{16'h0016, 16'h14e9};
  localparam int ZN_FW_HASH_SEL = 0;
  localparam logic [31:0] ZN_FW_SEED = 32'h12340003;
  localparam int ZN_FW_I_ACL = 0;
  localparam int ZN_FW_I_DENY = 1;
  localparam int ZN_FW_I_OPEN = 2;
  localparam int ZN_FW_I_CHECK = 3;
  localparam int ZN_ACL_COUNT_BASE = 16;
  localparam int ZN_OUTSIDE_PORT = 9;
  localparam logic [7:0] ZN_RSN_ACL = 8'h20;
  localparam logic [7:0] ZN_RSN_DENY = 8'h21;
  localparam logic [7:0] ZN_RSN_STATE = 8'h22;
  localparam logic [7:0] ZN_RSN_POLICE = 8'h23;
  localparam int ZN_FW_N = 2;
  localparam logic [7:0] ZN_FW_PORT[ZN_FW_N] = '{8'h00, 8'h09};
  localparam logic [7:0] ZN_FW_PORT_MASK[ZN_FW_N] = '{8'hf8, 8'hff};
  localparam logic [7:0] ZN_FW_PROTO[ZN_FW_N] = '{8'h06, 8'h06};
  localparam logic [7:0] ZN_FW_PROTO_MASK[ZN_FW_N] = '{8'hff, 8'hff};
  localparam logic [7:0] ZN_FW_FLAGS[ZN_FW_N] = '{8'h02, 8'h00};
  localparam logic [7:0] ZN_FW_FLAGS_MASK[ZN_FW_N] = '{8'h12, 8'h00};
  localparam logic [31:0] ZN_FW_SIP[ZN_FW_N] = '{32'h0, 32'h0};
  localparam logic [31:0] ZN_FW_SIP_MASK[ZN_FW_N] = '{32'h0, 32'h0};
  localparam logic [15:0] ZN_FW_DPORT[ZN_FW_N] = '{16'h0, 16'h0};
  localparam logic [15:0] ZN_FW_DPORT_MASK[ZN_FW_N] = '{16'h0, 16'h0};
  localparam logic [4:0] ZN_FW_INSTR[ZN_FW_N] = '{5'h02, 5'h03};
  localparam int ZN_MTR_CIR_M = 1638;
  localparam int ZN_MTR_PIR_M = 3277;
  localparam int ZN_MTR_X = 9;
  localparam int ZN_MTR_CBS = 3000;
  localparam int ZN_MTR_PBS = 6000;
`endif

  string test_name;
  int unsigned max_cycles;
  int unsigned stall_cycles;
  bit stop_first_error;
  int unsigned cyc = 0;
  int unsigned stall = 0;
  bit test_done = 0;

  `include "kmap_bench.svh"

kmap_bench bench;

  // watchdogs
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc == max_cycles && !test_done) begin
      $display("TEST %s FAIL watchdog after %0d cycles, %0d in, %0d out", test_name, cyc,
               bench.sb.n_in, bench.sb.n_out);
      $finish;
    end
  end

  // A header owed to the output appears within the pipeline latency of
  // m_axis_tready being high, so only cycles with the output ready count.
  always @(posedge clk) begin
    if (bench == null || !rst_n || bench.sb.pend.size() == 0 || (out_if.tvalid && out_if.tready))
      stall <= 0;
    else if (out_if.tready) stall <= stall + 1;
    if (stall == stall_cycles && !test_done) begin
      $display(
          "TEST %s FAIL stall watchdog, %0d ready cycles with no output beat and %0d headers owed, cycle %0d",
          test_name, stall, bench.sb.pend.size(), cyc);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (stop_first_error && kmap_log::n_err != 0 && !test_done) begin
      $display("TEST %s FAIL stopped at the first error, cycle %0d", test_name, cyc);
      $finish;
    end
  end

  // Assertions are off in time zero, where the initial edges of a random start
  // reach the checkers before the reset has cleared the reset synchronizer.
  initial begin
    $assertoff;
    #1 $asserton;
  end

  // reset falls after the first time step
  initial #1 rst_n = 1'b0;

  initial begin
    km_init(STAGES);
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 4000;
    stop_first_error = $test$plusargs("stop_first_error");
    void'($value$plusargs("errors_shown=%d", kmap_log::n_shown));
    bench = new(in_if, out_if, axil_if, obs_if);
    bench.attach_egress(egr_if);
    bench.bus.idle_bus();
    bench.src.idle_bus();
    bench.esrc.idle_bus();
    out_if.tready = 1'b0;
    fork
      bench.bus.collect();
      bench.src.run();
      bench.esrc.run();
      bench.sink.run();
      bench.sb.run();
    join_none
    case (test_name)
      "smoke": bench.t_smoke();
      "regs": bench.t_regs();
      "zonal": bench.t_zonal();
      "alu": bench.t_alu();
      "random": bench.t_random();
      "latency": bench.t_latency();
      "gap": bench.t_gap();
      "reset": bench.t_reset();
      "commit": bench.t_commit();
      "cuckoo": bench.t_cuckoo();
      "errors": bench.t_errors();
      "err_pair": bench.t_err_pair();
      "throughput": bench.t_throughput();
      "throughput_all": bench.t_throughput_all();
      "pwr_idle": bench.t_pwr_idle();
      "zonal_load10": bench.t_zonal_load("zonal_load10", 10);
      "zonal_load100": bench.t_zonal_load("zonal_load100", 1);
      default: begin
        bit found;
        bench.feature_test(test_name, found);
        if (!found) bench.egress_test(test_name, found);
        if (!found) bench.sel_test(test_name, found);
        if (!found) kmap_log::error($sformatf("unknown test %s", test_name));
      end
    endcase
    bench.finish_test();
  end

endmodule
