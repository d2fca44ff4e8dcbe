// AXI4 read memory of the testbench

module tb_axi_rd_mem #(
    parameter int DATA_W = 256
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic     [      39:0] araddr,
    input  logic     [       7:0] arlen,
    input  logic     [       2:0] arsize,
    input  logic     [       1:0] arburst,
    input  logic     [       3:0] arid,
    output logic                  rvalid,
    input  logic                  rready,
    output logic     [DATA_W-1:0] rdata,
    output logic     [       1:0] rresp,
    output logic                  rlast,
    output logic     [       3:0] rid,
           tb_ctl_if              ctl
);

  import tb_pkg::*;

  localparam int BYTES = DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct {
    logic [39:0]     addr;
    int unsigned     beats;
    logic [3:0]      id;
    longint unsigned due;
    int unsigned     number;
  } burst_t;

  burst_t              bursts    [$];
  int unsigned         beat;
  int unsigned         accepted;
  int unsigned         completed;
  logic        [255:0] line;
  logic        [ 39:0] beat_addr;
  bit                  trace;

  initial trace = $test$plusargs("trace_axi");

  always @(posedge clk) begin
    if (rst) begin
      // Drop every burst in flight
      bursts.delete();
      beat = 0;
      accepted = 0;
      completed = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= RESP_OKAY;
      rid <= '0;
      rdata <= '0;
      ctl.ar_count <= 0;
      ctl.r_beats <= 0;
      ctl.r_bursts <= 0;
      ctl.rd_outstanding <= 0;
    end else begin
      // Take a burst
      if (trace && arvalid && arready) begin
        $display("[%0d] AR 0x%010h len %0d", ctl.cycle, araddr, arlen);
      end
      if (arvalid && arready) begin
        bursts.push_back('{araddr, int'(arlen) + 1, arid, ctl.cycle + ctl.rd_latency, accepted});
        accepted = accepted + 1;
      end

      // Retire a beat
      if (rvalid && rready && rlast) completed = completed + 1;
      if (rvalid && rready) ctl.r_beats <= ctl.r_beats + 1;

      // Present the next beat
      if (!rvalid || rready) begin
        if (bursts.size() != 0 && bursts[0].due <= ctl.cycle &&
            ($urandom % 100) >= ctl.rd_gap_percent) begin
          beat_addr = (bursts[0].addr & ~40'(BYTES - 1)) + 40'(beat * BYTES);
          tb_mem_read(beat_addr, BYTES, line);
          rvalid <= 1'b1;
          rdata  <= line[DATA_W-1:0];
          rid    <= bursts[0].id;
          rlast  <= beat + 1 == bursts[0].beats;
          if (int'(bursts[0].number) == ctl.rd_error_burst &&
              (beat == ctl.rd_error_beat ||
               (beat + 1 == bursts[0].beats && ctl.rd_error_beat >= bursts[0].beats))) begin
            rresp <= ctl.rd_error_resp;
            if (trace)
              $display(
                  "[%0d] R  error %0d on beat %0d of burst %0d",
                  ctl.cycle,
                  ctl.rd_error_resp,
                  beat,
                  bursts[0].number
              );
          end else begin
            rresp <= RESP_OKAY;
          end
          if (beat + 1 == bursts[0].beats) begin
            void'(bursts.pop_front());
            beat = 0;
          end else begin
            beat = beat + 1;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end

      arready <= !ctl.ar_hold && ($urandom % 100) < ctl.ar_ready_percent;
      ctl.ar_count <= accepted;
      ctl.r_bursts <= completed;
      ctl.rd_outstanding <= accepted - completed;
    end
  end

endmodule
