interface kmap_axil_if (
    input logic clk
);
  logic        rst_n;
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  int unsigned cycle = 0;
  logic        aw_fire_q = 1'b0;
  logic        w_fire_q = 1'b0;
  logic        b_fire_q = 1'b0;
  logic        ar_fire_q = 1'b0;
  logic        r_fire_q = 1'b0;
  logic [ 1:0] bresp_q;
  logic [ 1:0] rresp_q;
  logic [31:0] rdata_q;
  logic        irq_q;

  // cycles in which a write address and a read address are both presented
  int unsigned both_valid_cycles = 0;

  // service order from the handshakes
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned ready_count = 0;
  int unsigned write_rank = 0;
  int unsigned read_rank = 0;
  bit          last_served_read = 1'b0;
  int unsigned tie_write_first = 0;
  int unsigned tie_read_first = 0;
  logic        aw_fire;
  logic        w_fire;
  logic        write_ready;
  logic        read_ready;

  // A write becomes ready with the later of its address and data handshakes,
  // which may come in either order.
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign write_ready = rst_n && (aw_fire && w_fire && aw_count == w_count || aw_fire && aw_count < w_count ||
                                 w_fire && w_count < aw_count);
  assign read_ready = rst_n && arvalid && arready;

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    aw_fire_q <= awvalid && awready;
    w_fire_q  <= wvalid && wready;
    b_fire_q  <= bvalid && bready;
    ar_fire_q <= arvalid && arready;
    r_fire_q  <= rvalid && rready;
    bresp_q   <= bresp;
    rresp_q   <= rresp;
    rdata_q   <= rdata;
    irq_q     <= irq;
    if (rst_n && awvalid && arvalid) both_valid_cycles <= both_valid_cycles + 1;
  end

  // Accesses are ranked in the order in which they become ready. Of a write
  // and a read ready together, the kind not served last goes first, and the
  // read after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count         <= 0;
      w_count          <= 0;
      last_served_read <= 1'b0;
    end else begin
      aw_count <= aw_count + aw_fire;
      w_count  <= w_count + w_fire;
      if (write_ready && read_ready) begin
        ready_count <= ready_count + 2;
        if (last_served_read) begin
          write_rank      <= ready_count + 1;
          read_rank       <= ready_count + 2;
          tie_write_first <= tie_write_first + 1;
        end else begin
          read_rank      <= ready_count + 1;
          write_rank     <= ready_count + 2;
          tie_read_first <= tie_read_first + 1;
        end
      end else if (write_ready) begin
        ready_count      <= ready_count + 1;
        write_rank       <= ready_count + 1;
        last_served_read <= 1'b0;
      end else if (read_ready) begin
        ready_count      <= ready_count + 1;
        read_rank        <= ready_count + 1;
        last_served_read <= 1'b1;
      end
    end
  end
endinterface
