// AXI4-Lite master port of the testbench

interface tb_axil_if (
    input logic clk,
    input logic rst
);

  logic               awvalid;
  logic               awready;
  logic        [11:0] awaddr;
  logic        [ 2:0] awprot;
  logic               wvalid;
  logic               wready;
  logic        [31:0] wdata;
  logic        [ 3:0] wstrb;
  logic               bvalid;
  logic               bready;
  logic        [ 1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic        [11:0] araddr;
  logic        [ 2:0] arprot;
  logic               rvalid;
  logic               rready;
  logic        [31:0] rdata;
  logic        [ 1:0] rresp;

  // Requests, posted by the driver between clock edges
  int unsigned        write_posted;
  int unsigned        read_posted;
  logic        [11:0] write_addr;
  logic        [31:0] write_data;
  logic        [ 3:0] write_strb;
  int unsigned        aw_delay;
  int unsigned        w_delay;
  logic        [11:0] read_addr;
  int unsigned        ready_percent;
  bit                 b_hold;

  // Progress, kept on the clock
  int unsigned        aw_done;
  int unsigned        w_done;
  int unsigned        b_done;
  int unsigned        ar_done;
  int unsigned        r_done;
  int unsigned        aw_age;
  int unsigned        w_age;
  int unsigned        dropped;
  logic        [ 1:0] last_bresp;
  logic        [31:0] last_rdata;
  logic        [ 1:0] last_rresp;
  logic               bready_reg;
  logic               rready_reg;

  // Valid follows a posted request at once, so a request posted as reset
  // falls is presented in the first cycle after reset.
  assign awvalid = !rst && write_posted != aw_done && aw_age >= aw_delay;
  assign wvalid  = !rst && write_posted != w_done && w_age >= w_delay;
  assign arvalid = !rst && read_posted != ar_done;
  assign awaddr  = write_addr;
  assign awprot  = 3'b000;
  assign wdata   = write_data;
  assign wstrb   = write_strb;
  assign araddr  = read_addr;
  assign arprot  = 3'b000;
  assign bready  = bready_reg;
  assign rready  = rready_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      if (write_posted != b_done || read_posted != r_done) begin
        dropped <= dropped + 1;
      end
      aw_done    <= write_posted;
      w_done     <= write_posted;
      b_done     <= write_posted;
      ar_done    <= read_posted;
      r_done     <= read_posted;
      aw_age     <= 0;
      w_age      <= 0;
      bready_reg <= 1'b0;
      rready_reg <= 1'b0;
    end else begin
      // Count wait cycles towards the requested skew
      if (write_posted != aw_done && !awvalid) aw_age <= aw_age + 1;
      if (write_posted != w_done && !wvalid) w_age <= w_age + 1;

      // Retire handshakes
      if (awvalid && awready) begin
        aw_done <= aw_done + 1;
        aw_age  <= 0;
      end
      if (wvalid && wready) begin
        w_done <= w_done + 1;
        w_age  <= 0;
      end
      if (arvalid && arready) ar_done <= ar_done + 1;
      if (bvalid && bready) begin
        b_done     <= b_done + 1;
        last_bresp <= bresp;
      end
      if (rvalid && rready) begin
        r_done     <= r_done + 1;
        last_rdata <= rdata;
        last_rresp <= rresp;
      end

      // Draw response backpressure
      bready_reg <= !b_hold && ($urandom % 100) < ready_percent;
      rready_reg <= ($urandom % 100) < ready_percent;
    end
  end

endinterface
