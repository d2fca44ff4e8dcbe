// Single-port RAM stimulus

module tb_spram_case #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int SEED  = 1
) (
    input  logic clk,
    input  logic rst,
    output int   errors,
    output int   reads
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORDS32 = (WIDTH + 31) / 32;

  logic                     ce;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;
  logic        [ WIDTH-1:0] model          [DEPTH];
  logic                     known          [DEPTH];
  logic        [ WIDTH-1:0] expected;
  logic                     expected_known;
  int unsigned              rng;

  rsl_spram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] word;
    for (int i = 0; i < WORDS32; i++) begin
      word[i*32+:32] = next_random();
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    rng = SEED;
    errors = 0;
    reads = 0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected = '0;
    expected_known = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      known[i] = 1'b0;
    end
  end

  // Drive, model and check
  always @(posedge clk) begin
    int unsigned choice;

    // Read data is the old word and holds while ce is low
    if (expected_known) begin
      reads++;
      if (rdata !== expected) begin
        $display("%m: rdata %h, expected %h", rdata, expected);
        errors++;
      end
    end

    if (ce) begin
      expected <= model[addr];
      expected_known <= known[addr];
      if (we) begin
        model[addr] <= wdata;
        known[addr] <= 1'b1;
      end
    end

    choice = next_random() % 100;
    ce <= !rst && choice < 80;
    we <= choice < 40;
    addr <= ADDR_W'(next_random() % DEPTH);
    wdata <= random_word();
  end

endmodule
