// AXI4-Lite driver

typedef enum int {
  ACCESS_OK,
  ACCESS_TIMEOUT,
  ACCESS_DROPPED,
  ACCESS_SLAVE_ERROR
} access_status_e;

typedef enum int {
  ORDER_RANDOM,
  ORDER_TOGETHER,
  ORDER_AW_FIRST,
  ORDER_W_FIRST
} write_order_e;

class tb_axil_driver;

  virtual tb_axil_if vif;
  int unsigned       timeout_cycles;
  write_order_e      order;

  function new(virtual tb_axil_if vif);
    this.vif          = vif;
    timeout_cycles    = 1000;
    order             = ORDER_TOGETHER;
    vif.write_posted  = 0;
    vif.read_posted   = 0;
    vif.write_addr    = '0;
    vif.write_data    = '0;
    vif.write_strb    = 4'hF;
    vif.read_addr     = '0;
    vif.aw_delay      = 0;
    vif.w_delay       = 0;
    vif.ready_percent = 100;
    vif.b_hold        = 0;
  endfunction

  // Post a write between clock edges; it shows on the port at once
  function void post_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
    write_order_e o = order;
    if (o == ORDER_RANDOM) o = write_order_e'($urandom_range(ORDER_TOGETHER, ORDER_W_FIRST));
    vif.aw_delay   = (o == ORDER_W_FIRST) ? $urandom_range(1, 3) : 0;
    vif.w_delay    = (o == ORDER_AW_FIRST) ? $urandom_range(1, 3) : 0;
    vif.write_addr = addr;
    vif.write_data = data;
    vif.write_strb = strobe;
    vif.write_posted++;
  endfunction

  // Keep BREADY low while hold is set
  function void hold_responses(bit hold);
    vif.b_hold = hold;
  endfunction

  // Post a write once the AW and W of every earlier write have been taken, without waiting
  // for their responses
  task post_write_behind(input bit [11:0] addr, input bit [31:0] data,
                         output access_status_e status);
    int unsigned cycles = 0;
    @(negedge vif.clk);
    while (vif.aw_done != vif.write_posted || vif.w_done != vif.write_posted) begin
      if (cycles == timeout_cycles) begin
        status = ACCESS_TIMEOUT;
        return;
      end
      @(negedge vif.clk);
      cycles++;
    end
    post_write(addr, data);
    status = ACCESS_OK;
  endtask

  function void post_read(bit [11:0] addr);
    vif.read_addr = addr;
    vif.read_posted++;
  endfunction

  task wait_write(output access_status_e status);
    int unsigned cycles = 0;
    int unsigned dropped = vif.dropped;
    while (vif.b_done != vif.write_posted) begin
      @(negedge vif.clk);
      cycles++;
      if (cycles > timeout_cycles) begin
        status = ACCESS_TIMEOUT;
        return;
      end
    end
    if (vif.dropped != dropped) status = ACCESS_DROPPED;
    else if (vif.last_bresp != 2'b00) status = ACCESS_SLAVE_ERROR;
    else status = ACCESS_OK;
  endtask

  task wait_read(output bit [31:0] data, output access_status_e status);
    int unsigned cycles = 0;
    int unsigned dropped = vif.dropped;
    while (vif.r_done != vif.read_posted) begin
      @(negedge vif.clk);
      cycles++;
      if (cycles > timeout_cycles) begin
        data   = '0;
        status = ACCESS_TIMEOUT;
        return;
      end
    end
    data = vif.last_rdata;
    if (vif.dropped != dropped) status = ACCESS_DROPPED;
    else if (vif.last_rresp != 2'b00) status = ACCESS_SLAVE_ERROR;
    else status = ACCESS_OK;
  endtask

  task write(input bit [11:0] addr, input bit [31:0] data, output access_status_e status,
             input bit [3:0] strobe = 4'hF);
    @(negedge vif.clk);
    post_write(addr, data, strobe);
    wait_write(status);
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data, output access_status_e status);
    @(negedge vif.clk);
    post_read(addr);
    wait_read(data, status);
  endtask

endclass
