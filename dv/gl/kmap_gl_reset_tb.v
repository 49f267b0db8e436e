`timescale 1ns / 1ps

module kmap_gl_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer OPEN_LIMIT = 640;
  localparam integer OPEN_CYCLES = 8;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;
  integer open_cycle;

  wire s_axis_tready;
  wire s_axis_egr_tready;
  wire m_axis_tvalid;
  wire [511:0] m_axis_tdata;
  wire [63:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [127:0] m_axis_tuser;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;

  // inputs idle and known, every flop of the netlist starts at x
  kmap_top u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (1'b0),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (512'd0),
      .s_axis_tkeep     (64'd0),
      .s_axis_tlast     (1'b0),
      .s_axis_tuser     (88'd0),
      .s_axis_egr_tvalid(1'b0),
      .s_axis_egr_tready(s_axis_egr_tready),
      .s_axis_egr_tdata (512'd0),
      .s_axis_egr_tkeep (64'd0),
      .s_axis_egr_tlast (1'b0),
      .s_axis_egr_tuser (192'd0),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (1'b1),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (16'd0),
      .s_axil_awprot    (3'd0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (32'd0),
      .s_axil_wstrb     (4'd0),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (16'd0),
      .s_axil_arprot    (3'd0),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b1),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq)
  );

  wire [12:0] control = {
    s_axis_tready,
    s_axis_egr_tready,
    m_axis_tvalid,
    irq,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp
  };

  // 96 MHz
  initial begin
    clk = 1'b0;
    forever #5.208 clk = ~clk;
  end

  // Control outputs are sampled before every rising edge from the second
  // cycle of reset on. No header or request is sent, so no valid may rise.
  // The inputs open only after the memory sweep, which writes all 512 words
  // of every memory unit, so the run goes on until an input has opened and
  // for OPEN_CYCLES after.
  initial begin
    errors = 0;
    open_cycle = -1;
    rst_n = 1'b0;
    cycle = 0;
    while (cycle < RESET_CYCLES + OPEN_LIMIT && (open_cycle < 0 || cycle < open_cycle + OPEN_CYCLES)) begin
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      @(negedge clk);
      if (cycle >= 1) begin
        if (^control === 1'bx) begin
          errors = errors + 1;
          $display("gl_reset: cycle %0d rst_n %b unknown control output %b", cycle, rst_n, control);
        end else if (m_axis_tvalid || s_axil_bvalid || s_axil_rvalid ||
                     (!rst_n && (s_axis_tready || s_axis_egr_tready || irq))) begin
          errors = errors + 1;
          $display("gl_reset: cycle %0d rst_n %b control output high %b", cycle, rst_n, control);
        end
        if (open_cycle < 0 && (s_axis_tready === 1'b1 || s_axis_egr_tready === 1'b1))
          open_cycle = cycle;
      end
      @(posedge clk);
      cycle = cycle + 1;
    end

    if (open_cycle < 0) begin
      errors = errors + 1;
      $display("gl_reset: no input open within %0d cycles after reset", OPEN_LIMIT);
    end
    if (errors == 0)
      $display(
          "gl_reset: PASS, %0d cycles of reset, inputs open in cycle %0d, %0d cycles in all",
          RESET_CYCLES,
          open_cycle,
          cycle
      );
    else $display("gl_reset: FAIL, %0d cycles with an unknown or wrong control output", errors);
    $finish;
  end

endmodule
