// Activity dump for power estimation

module tb_vcd;

  string path;

  // Dump from time zero when +vcd=FILE is given. The traced scopes are chosen when the
  // testbench is built, by a Verilator configuration file.
  initial begin
    if ($value$plusargs("vcd=%s", path)) begin
      $display("tb_vcd: dumping activity to %s", path);
      $dumpfile(path);
      $dumpvars(0);
    end
  end

endmodule

bind tb_rsl_venc tb_vcd u_vcd ();
