// AXI read memory for fetch tests

module tb_fetch_mem #(
    parameter int AXI_DATA_W = 256,
    parameter int SEED = 1
) (
    input logic clk,
    input logic rst,

    // Picture bounds that every beat must stay within, alpha as plane 3
    input int          pic_height,
    input int          planes,
    input int          plane_width [4],
    input logic [39:0] plane_base  [4],
    input int          plane_stride[4],

    // Behaviour
    input int         latency,
    input int         ar_ready_percent,
    input int         r_valid_percent,
    input logic       ar_block,
    input int         inject_burst,
    input logic       inject_alpha,
    input int         inject_beat,
    input logic [1:0] inject_resp,
    input logic       clear_counts,

    // Results
    output int bursts_accepted,
    output int alpha_bursts,
    output int beats_delivered,
    output int errors,
    output int outstanding,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [          39:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arid,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic [           3:0] rid
);

  import tb_fetch_pkg::*;

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_SAMPLES = AXI_DATA_W / 16;
  localparam int MAX_OUTSTANDING = 16;
  localparam logic [39:0] PLANE_REACH = 40'h00_8000_0000;

  typedef struct {
    logic [39:0] addr;
    int          len;
    longint      due;
    int          error_beat;
  } burst_t;

  burst_t bursts        [$];
  longint cycle;
  int     beat_in_burst;
  bit     beats_read    [logic [39:0]];

  function automatic logic [AXI_DATA_W-1:0] beat_at(logic [39:0] addr);
    logic [AXI_DATA_W-1:0] beat;
    for (int i = 0; i < BEAT_SAMPLES; i++) begin
      beat[i*16+:16] = container_at(addr + 40'(2 * i), SEED);
    end
    return beat;
  endfunction

  // Find the plane that holds an address, -1 for none
  function automatic int plane_of(logic [39:0] addr);
    for (int p = 0; p < planes; p++) begin
      if (addr >= plane_base[p] && addr < plane_base[p] + PLANE_REACH) return p;
    end
    return -1;
  endfunction

  // Check that a beat lies in a picture line, up to the last beat with samples
  function automatic bit beat_in_picture(logic [39:0] addr);
    for (int p = 0; p < planes; p++) begin
      if (addr >= plane_base[p] && addr < plane_base[p] + PLANE_REACH) begin
        longint offset = longint'(addr - plane_base[p]);
        longint line = offset / plane_stride[p];
        longint column = offset % plane_stride[p];
        longint line_beats = (2 * plane_width[p] + BEAT_BYTES - 1) / BEAT_BYTES;
        return (line < pic_height) && (column < line_beats * BEAT_BYTES) &&
            (column % BEAT_BYTES == 0);
      end
    end
    return 1'b0;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 8) $display("  memory: %s (cycle %0d)", message, cycle);
  endtask

  assign outstanding = bursts.size();

  always @(posedge clk) begin
    cycle <= rst ? 0 : cycle + 1;
    if (clear_counts) begin
      bursts_accepted = 0;
      alpha_bursts = 0;
      beats_delivered = 0;
      errors = 0;
      beats_read.delete();
    end
    if (rst) begin
      bursts.delete();
      beat_in_burst = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rresp   <= 2'b00;
      rid     <= 4'd0;
    end else begin
      // Accept an address and check its burst
      if (arvalid && arready) begin
        burst_t burst;
        int page_end;
        burst.addr = araddr;
        burst.len = int'(arlen);
        burst.due = cycle + latency;
        burst.error_beat = -1;
        if ((inject_alpha ? alpha_bursts : bursts_accepted) == inject_burst &&
            (!inject_alpha || plane_of(
                araddr
            ) == 3)) begin
          burst.error_beat = (inject_beat <= int'(arlen)) ? inject_beat : int'(arlen);
        end
        if (arsize != 3'($clog2(BEAT_BYTES))) fail($sformatf("ARSIZE %0d", arsize));
        if (arburst != 2'b01) fail("ARBURST not INCR");
        if (arid != 4'd0) fail("ARID not 0");
        if (arcache != 4'b0011 || arprot != 3'b000) fail("ARCACHE or ARPROT");
        if (arlen > 8'd15) fail($sformatf("ARLEN %0d", arlen));
        page_end = int'(araddr[11:0]) + (int'(arlen) + 1) * BEAT_BYTES;
        if (page_end > 4096) fail($sformatf("burst at %h crosses 4 KB", araddr));
        for (int i = 0; i <= int'(arlen); i++) begin
          logic [39:0] beat_addr;
          beat_addr = araddr + 40'(i * BEAT_BYTES);
          if (!beat_in_picture(beat_addr)) begin
            fail($sformatf("beat %0d of burst at %h is outside the picture", i, araddr));
            break;
          end
          if (beats_read.exists(beat_addr)) begin
            fail($sformatf("beat at %h read twice", beat_addr));
          end
          beats_read[beat_addr] = 1'b1;
        end
        bursts.push_back(burst);
        if (plane_of(araddr) == 3) alpha_bursts++;
        bursts_accepted++;
        if (bursts.size() > MAX_OUTSTANDING) fail("more than 16 bursts outstanding");
      end
      arready <= !ar_block && ($urandom_range(99) < ar_ready_percent);

      // Retire a beat
      if (rvalid && rready) begin
        beats_delivered++;
        beat_in_burst++;
        if (beat_in_burst > bursts[0].len) begin
          void'(bursts.pop_front());
          beat_in_burst = 0;
        end
      end

      // Offer the next beat once due, holding one not yet taken
      if (!(rvalid && !rready)) begin
        if (bursts.size() != 0 && bursts[0].due <= cycle && $urandom_range(
                99
            ) < r_valid_percent) begin
          rvalid <= 1'b1;
          rdata  <= beat_at(bursts[0].addr + 40'(beat_in_burst * BEAT_BYTES));
          rlast  <= (beat_in_burst == bursts[0].len);
          rresp  <= (beat_in_burst == bursts[0].error_beat) ? inject_resp : 2'b00;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

endmodule
