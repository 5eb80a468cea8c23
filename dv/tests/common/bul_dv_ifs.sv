// Testbench interfaces

interface bul_fe_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  logic       rst_n;
  logic       fe_valid;
  logic [2:0] fe_sample;
  logic [5:0] fe_gain;
  logic       time_mark;
  logic       pps;
  logic       irq;
endinterface

interface bul_axil_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  logic        rst_n;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface

interface bul_axi_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  logic        rst_n;
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic [ 3:0] arcache;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;
endinterface
