// Clock-enable monitor

package tb_power_pkg;

  localparam int MAX_REGIONS = 64;
  localparam int IDLE_LIMIT = 64;

  // Regions of the bound monitor, zero while none is bound
  int regions = 0;

  // Last cycle of block activity at the ports
  longint unsigned last_activity = 0;

  // Cycle at which the count of the last register read stood
  longint unsigned read_stood = 0;

  // Last enable of each region
  longint unsigned last_enable[MAX_REGIONS];

  // Enables since the record was started
  longint unsigned record_start = 0;
  longint unsigned enabled_cycles[MAX_REGIONS];
  longint unsigned first_enable[MAX_REGIONS];
  longint unsigned late_cycles[MAX_REGIONS];
  longint unsigned first_late[MAX_REGIONS];
  longint unsigned late_activity[MAX_REGIONS];

  function automatic void start_record(longint unsigned cycle);
    record_start = cycle;
    for (int r = 0; r < MAX_REGIONS; r++) begin
      enabled_cycles[r] = 0;
      first_enable[r]   = 0;
      late_cycles[r]    = 0;
      first_late[r]     = 0;
      late_activity[r]  = 0;
    end
  endfunction

endpackage

module tb_power_mon #(
    parameter int NUM_REGIONS = 25
) (
    input logic                              clk,
    input logic                              rst,
    input longint unsigned                   cycle,
    input logic            [NUM_REGIONS-1:0] gate_en,
    input logic            [            7:0] handshake,
    input logic                              register_read,
    input logic                              irq
);

  logic irq_last = 1'b0;

  initial tb_power_pkg::regions = NUM_REGIONS;

  // Reset, a handshake on a master channel or a register write, or a rising interrupt. Register
  // reads are left out, because they start no work and the ACTIVITY reads of a window would
  // otherwise count as activity inside it.
  wire activity = rst || |handshake || (irq && !irq_last);

  always @(posedge clk) begin
    irq_last <= irq;
    if (activity) tb_power_pkg::last_activity = cycle;
    if (register_read) tb_power_pkg::read_stood = cycle + 1;

    // Record every enable, and every one past the 64th idle cycle
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (gate_en[r]) begin
        if (tb_power_pkg::enabled_cycles[r] == 0) tb_power_pkg::first_enable[r] = cycle;
        tb_power_pkg::enabled_cycles[r]++;
        tb_power_pkg::last_enable[r] = cycle;
        if (cycle > tb_power_pkg::last_activity + tb_power_pkg::IDLE_LIMIT) begin
          if (tb_power_pkg::late_cycles[r] == 0) begin
            tb_power_pkg::first_late[r]    = cycle;
            tb_power_pkg::late_activity[r] = tb_power_pkg::last_activity;
          end
          tb_power_pkg::late_cycles[r]++;
        end
      end
    end
  end

endmodule

// Bind into the testbench top. The path to the power controller's enables is kept here only.
bind tb_rsl_venc tb_power_mon #(
    .NUM_REGIONS(10 + 2 * NUM_COUNTERS + (NUM_LANES == 3 ? 1 : 0))
) u_power_mon (
    .clk(clk),
    .rst(ctl.rst),
    .cycle(ctl.cycle),
    .gate_en(dut.u_pwr.gate_en),
    .handshake({
      arvalid && arready,
      rvalid && rready,
      awvalid && awready,
      wvalid && wready,
      bvalid && bready,
      axil.awvalid && axil.awready,
      axil.wvalid && axil.wready,
      axil.bvalid && axil.bready
    }),
    .register_read(axil.arvalid && axil.arready),
    .irq(irq)
);
