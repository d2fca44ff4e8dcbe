// AXI4 write memory of the testbench

module tb_axi_wr_mem #(
    parameter int DATA_W = 256
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic     [        39:0] awaddr,
    input  logic     [         7:0] awlen,
    input  logic     [         2:0] awsize,
    input  logic     [         1:0] awburst,
    input  logic     [         3:0] awid,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic     [  DATA_W-1:0] wdata,
    input  logic     [DATA_W/8-1:0] wstrb,
    input  logic                    wlast,
    output logic                    bvalid,
    input  logic                    bready,
    output logic     [         1:0] bresp,
    output logic     [         3:0] bid,
           tb_ctl_if                ctl
);

  import tb_pkg::*;

  localparam int BYTES = DATA_W / 8;
  localparam int W_QUEUE_MAX = 64;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    logic [3:0]  id;
    int unsigned number;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
    logic [3:0]      id;
  } response_t;

  burst_t              bursts    [$];
  beat_t               beats     [$];
  response_t           responses [$];
  int unsigned         beat;
  int unsigned         accepted;
  int unsigned         written;
  int unsigned         answered;
  int unsigned         outside;
  int unsigned         errors;
  logic        [255:0] line;
  logic        [ 31:0] strobes;
  logic        [ 39:0] beat_addr;
  beat_t               next_beat;
  bit                  trace;

  initial trace = $test$plusargs("trace_axi");

  always @(posedge clk) begin
    if (rst) begin
      // Drop every burst and response in flight
      bursts.delete();
      beats.delete();
      responses.delete();
      beat = 0;
      accepted = 0;
      written = 0;
      answered = 0;
      outside = 0;
      errors = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= RESP_OKAY;
      bid <= '0;
      ctl.aw_count <= 0;
      ctl.w_beats <= 0;
      ctl.b_count <= 0;
      ctl.wr_outside <= 0;
      ctl.protocol_errors <= 0;
    end else begin
      // Take addresses and beats
      if (trace && awvalid && awready) begin
        $display("[%0d] AW 0x%010h len %0d", ctl.cycle, awaddr, awlen);
      end
      if (trace && wvalid && wready) begin
        $display("[%0d] W  strb %h last %0d", ctl.cycle, wstrb, wlast);
      end
      if (trace && bvalid && bready) $display("[%0d] B  %0d", ctl.cycle, bresp);
      if (awvalid && awready) begin
        bursts.push_back('{awaddr, int'(awlen) + 1, awid, accepted});
        accepted = accepted + 1;
      end
      if (wvalid && wready) begin
        beats.push_back('{wdata, wstrb, wlast});
        written = written + 1;
      end
      if (bvalid && bready) answered = answered + 1;

      // Commit beats to memory in burst order
      while (bursts.size() != 0 && beats.size() != 0) begin
        next_beat = beats.pop_front();
        beat_addr = (bursts[0].addr & ~40'(BYTES - 1)) + 40'(beat * BYTES);
        line = '0;
        line[DATA_W-1:0] = next_beat.data;
        strobes = '0;
        strobes[BYTES-1:0] = next_beat.strb;
        outside = outside + int'(tb_mem_write(beat_addr, BYTES, line, strobes));
        if (next_beat.last != (beat + 1 == bursts[0].beats)) begin
          errors = errors + 1;
          $display("tb: WLAST %0d on beat %0d of a %0d-beat burst at 0x%010h", next_beat.last,
                   beat, bursts[0].beats, bursts[0].addr);
        end
        if (beat + 1 == bursts[0].beats) begin
          responses.push_back(
              '{ctl.cycle + ctl.b_latency,
              int'(bursts[0].number) == ctl.wr_error_burst ? ctl.wr_error_resp : RESP_OKAY,
              bursts[0].id});
          void'(bursts.pop_front());
          beat = 0;
        end else begin
          beat = beat + 1;
        end
      end

      // Answer in order
      if (!bvalid || bready) begin
        if (responses.size() != 0 && responses[0].due <= ctl.cycle) begin
          bvalid <= 1'b1;
          bresp  <= responses[0].resp;
          bid    <= responses[0].id;
          void'(responses.pop_front());
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Draw backpressure
      awready <= !ctl.aw_hold && ($urandom % 100) < ctl.aw_ready_percent;
      wready <= !ctl.w_hold && beats.size() < W_QUEUE_MAX && ($urandom % 100) < ctl.w_ready_percent;

      ctl.aw_count <= accepted;
      ctl.w_beats <= written;
      ctl.b_count <= answered;
      ctl.wr_outside <= outside;
      ctl.protocol_errors <= errors;
    end
  end

endmodule
