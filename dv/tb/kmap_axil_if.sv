interface kmap_axil_if (
    input logic clk
);
  logic               rst_n;
  logic               awvalid;
  logic               awready;
  logic        [15:0] awaddr;
  logic               wvalid;
  logic               wready;
  logic        [31:0] wdata;
  logic        [ 3:0] wstrb;
  logic               bvalid;
  logic               bready;
  logic        [ 1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic        [15:0] araddr;
  logic               rvalid;
  logic               rready;
  logic        [31:0] rdata;
  logic        [ 1:0] rresp;
  logic               irq;

  int unsigned        cycle = 0;
  logic               aw_fire_q = 1'b0;
  logic               w_fire_q = 1'b0;
  logic               b_fire_q = 1'b0;
  logic               ar_fire_q = 1'b0;
  logic               r_fire_q = 1'b0;
  logic        [ 1:0] bresp_q;
  logic        [ 1:0] rresp_q;
  logic        [31:0] rdata_q;
  logic               irq_q;

  // cycles in which a write address and a read address are both presented
  int unsigned        both_valid_cycles = 0;

  // service order from the handshakes
  int unsigned        aw_count = 0;
  int unsigned        w_count = 0;
  int unsigned        ready_count = 0;
  int unsigned        write_rank = 0;
  int unsigned        read_rank = 0;
  bit                 last_served_read = 1'b0;
  int unsigned        tie_write_first = 0;
  int unsigned        tie_read_first = 0;
  logic               aw_fire;
  logic               w_fire;
  logic               write_ready;
  logic               read_ready;

  // Accesses that have arrived and wait, responses owed, and the rank of every
  // served access by kind, in service order (a ring of RANKS).
  localparam int RANKS = 1024;
  int unsigned write_wait = 0;
  int unsigned read_wait = 0;
  int unsigned write_owed = 0;
  int unsigned read_owed = 0;
  int unsigned max_write_wait = 0;
  int unsigned max_read_wait = 0;
  int unsigned writes_served = 0;
  int unsigned reads_served = 0;
  int unsigned write_rank_of          [RANKS];
  int unsigned read_rank_of           [RANKS];
  int unsigned owed_write_waits = 0;
  int unsigned owed_read_waits = 0;
  int unsigned freed_write_serves = 0;
  int unsigned freed_read_serves = 0;
  bit          write_blocked = 1'b0;
  bit          read_blocked = 1'b0;
  logic        write_freeing;
  logic        read_freeing;
  logic        write_eligible;
  logic        read_eligible;
  logic        serve_write;
  logic        serve_read;

  // A write arrives with the later of its address and data handshakes, which
  // may come in either order.
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign write_ready = rst_n && (aw_fire && w_fire && aw_count == w_count || aw_fire && aw_count < w_count ||
                                 w_fire && w_count < aw_count);
  assign read_ready = rst_n && arvalid && arready;

  // A response stops being owed in the cycle of its handshake, as an access
  // arrives in the cycle of its own, so an access that waits for the limit can
  // be served in that cycle. Of a write and a read ready together, the kind not
  // served last goes first, and the read after reset.
  assign write_freeing = bvalid && bready;
  assign read_freeing = rvalid && rready;
  assign write_eligible = rst_n && (write_wait != 0 || write_ready) && write_owed < 4 + write_freeing;
  assign read_eligible = rst_n && (read_wait != 0 || read_ready) && read_owed < 4 + read_freeing;
  assign serve_write = write_eligible && (!read_eligible || last_served_read);
  assign serve_read = read_eligible && !serve_write;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count         <= 0;
      w_count          <= 0;
      last_served_read <= 1'b0;
      write_wait       <= 0;
      read_wait        <= 0;
      write_owed       <= 0;
      read_owed        <= 0;
      write_blocked    <= 1'b0;
      read_blocked     <= 1'b0;
    end else begin
      aw_count   <= aw_count + aw_fire;
      w_count    <= w_count + w_fire;
      write_wait <= write_wait + write_ready - serve_write;
      read_wait  <= read_wait + read_ready - serve_read;
      write_owed <= write_owed + serve_write - write_freeing;
      read_owed  <= read_owed + serve_read - read_freeing;
      if (write_wait + write_ready - serve_write > max_write_wait)
        max_write_wait <= write_wait + write_ready - serve_write;
      if (read_wait + read_ready - serve_read > max_read_wait)
        max_read_wait <= read_wait + read_ready - serve_read;
      write_blocked <= (write_wait != 0 || write_ready) && !write_eligible;
      read_blocked  <= (read_wait != 0 || read_ready) && !read_eligible;
      if ((write_wait != 0 || write_ready) && !write_eligible)
        owed_write_waits <= owed_write_waits + 1;
      if ((read_wait != 0 || read_ready) && !read_eligible) owed_read_waits <= owed_read_waits + 1;
      if (write_eligible && read_eligible) begin
        if (serve_write) tie_write_first <= tie_write_first + 1;
        else tie_read_first <= tie_read_first + 1;
      end
      if (serve_write) begin
        ready_count                        <= ready_count + 1;
        write_rank                         <= ready_count + 1;
        write_rank_of[writes_served%RANKS] <= ready_count + 1;
        writes_served                      <= writes_served + 1;
        last_served_read                   <= 1'b0;
        if (write_blocked) freed_write_serves <= freed_write_serves + 1;
      end
      if (serve_read) begin
        ready_count                      <= ready_count + 1;
        read_rank                        <= ready_count + 1;
        read_rank_of[reads_served%RANKS] <= ready_count + 1;
        reads_served                     <= reads_served + 1;
        last_served_read                 <= 1'b1;
        if (read_blocked) freed_read_serves <= freed_read_serves + 1;
      end
    end
  end
endinterface
