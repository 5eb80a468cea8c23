// AXI4-Lite register driver

class bul_axil_driver;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;

  virtual bul_axil_if vif;
  bul_dv_rng rng;
  int max_delay = 3;  // random clocks before each valid and ready
  int errors = 0;
  int writes = 0;
  int reads = 0;
  bit quiet = 1;
  semaphore bus;
  int cut_by_reset = 0;  // accesses ended by a reset, not checked

  function new(virtual bul_axil_if vif, bit [63:0] seed);
    this.vif = vif;
    rng = new(seed);
    bus = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awprot  <= '0;
    vif.arprot  <= '0;
    vif.awaddr  <= '0;
    vif.araddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
  endfunction

  local task automatic delay();
    repeat (rng.range(0, max_delay)) @(posedge vif.clk);
  endtask

  local task automatic send_address(bit [15:0] address);
    delay();
    vif.awaddr  <= address;
    vif.awprot  <= 3'(rng.next32());
    vif.awvalid <= 1'b1;
    do @(negedge vif.clk); while (!vif.awready && vif.rst_n);
    @(posedge vif.clk);
    vif.awvalid <= 1'b0;
    vif.awaddr  <= 16'(rng.next32());
  endtask

  local task automatic send_data(bit [31:0] data, bit [3:0] strobe);
    delay();
    vif.wdata  <= data;
    vif.wstrb  <= strobe;
    vif.wvalid <= 1'b1;
    do @(negedge vif.clk); while (!vif.wready && vif.rst_n);
    @(posedge vif.clk);
    vif.wvalid <= 1'b0;
    vif.wdata  <= rng.next32();
  endtask

  // Write one register and check the response
  task automatic write(bit [15:0] address, bit [31:0] data, bit [1:0] expect_resp = RespOkay,
                       bit [3:0] strobe = 4'hF);
    bit [1:0] resp;
    bus.get(1);
    fork
      send_address(address);
      send_data(data, strobe);
    join
    delay();
    vif.bready <= 1'b1;
    do @(negedge vif.clk); while (!vif.bvalid && vif.rst_n);
    resp = vif.bresp;
    @(posedge vif.clk);
    vif.bready <= 1'b0;
    bus.put(1);
    writes++;
    if (!vif.rst_n) begin
      cut_by_reset++;
      idle();
      return;
    end
    if (!quiet) $display("axil: write %04h = %08h resp %0d", address, data, resp);
    if (resp !== expect_resp) begin
      errors++;
      $display("ERROR axil: write %04h got response %0d, expected %0d", address, resp, expect_resp);
    end
  endtask

  // Read one register and check the response
  task automatic read(bit [15:0] address, output bit [31:0] data,
                      input bit [1:0] expect_resp = RespOkay);
    bit [1:0] resp;
    bus.get(1);
    delay();
    vif.araddr  <= address;
    vif.arprot  <= 3'(rng.next32());
    vif.arvalid <= 1'b1;
    do @(negedge vif.clk); while (!vif.arready && vif.rst_n);
    @(posedge vif.clk);
    vif.arvalid <= 1'b0;
    delay();
    vif.rready <= 1'b1;
    do @(negedge vif.clk); while (!vif.rvalid && vif.rst_n);
    data = vif.rdata;
    resp = vif.rresp;
    @(posedge vif.clk);
    vif.rready <= 1'b0;
    bus.put(1);
    reads++;
    if (!vif.rst_n) begin
      cut_by_reset++;
      idle();
      data = '0;
      return;
    end
    if (!quiet) $display("axil: read %04h = %08h resp %0d", address, data, resp);
    if (resp !== expect_resp) begin
      errors++;
      $display("ERROR axil: read %04h got response %0d, expected %0d", address, resp, expect_resp);
    end
  endtask

  // Read a register and compare it with an expected value under a mask
  task automatic expect_read(bit [15:0] address, bit [31:0] expected, bit [31:0] mask = '1,
                             string what = "");
    bit [31:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $display("ERROR axil: %s register %04h reads %08h, expected %08h (mask %08h)", what, address,
               data, expected, mask);
    end
  endtask
endclass
