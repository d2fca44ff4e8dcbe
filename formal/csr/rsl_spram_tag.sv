// Queue RAM keeping only the descriptor tag

// The proof needs the tag field of word 1 of each queue entry and nothing else, so
// this model stores that field alone and returns a free value in every other bit.
module rsl_spram #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int TAG_LSB = 106;
  localparam int TAG_W = 16;
  localparam int ENTRIES = DEPTH / 8;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam logic [2:0] TAG_WORD = 3'd1;

  logic [TAG_W-1:0] tag_mem       [ENTRIES];
  logic [TAG_W-1:0] tag_rdata_reg;
  logic             tag_read_reg;
  logic [WIDTH-1:0] free_rdata;
  logic [TAG_W-1:0] free_tag;

  // Read old word, then write, for the tag word only
  always_ff @(posedge clk) begin
    if (ce) begin
      tag_rdata_reg <= tag_mem[addr[ENTRY_W+2:3]];
      tag_read_reg  <= (addr[2:0] == TAG_WORD);
      if (we && addr[2:0] == TAG_WORD) begin
        tag_mem[addr[ENTRY_W+2:3]] <= wdata[TAG_LSB+:TAG_W];
      end
    end
  end

  always_comb begin
    rdata = free_rdata;
    rdata[TAG_LSB+:TAG_W] = tag_read_reg ? tag_rdata_reg : free_tag;
  end

endmodule
