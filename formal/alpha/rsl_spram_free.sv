// Group buffer RAM without contents

// Ownership does not depend on the words, so this model stores nothing and
// returns a free value on every read.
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

  logic             unused;
  logic [WIDTH-1:0] free_rdata;

  assign unused = clk ^ ce ^ we ^ (^addr) ^ (^wdata);
  assign rdata  = free_rdata;

endmodule
