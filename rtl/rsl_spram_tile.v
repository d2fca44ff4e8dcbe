// RAM macro selector

module rsl_spram_tile #(
    parameter MACRO  = 0,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  generate
    case (MACRO)
      0: begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      1: begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      2: begin : g_256x128
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      3: begin : g_256x64
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      4: begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      5: begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      6: begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      7: begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      8: begin : g_512x8
        fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      default:
      begin : g_bad_macro
        $error("rsl_spram_tile: no macro number %0d", MACRO);
      end
    endcase
  endgenerate

endmodule
