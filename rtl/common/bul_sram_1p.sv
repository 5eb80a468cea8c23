// Single-port SRAM wrapper

module bul_sram_1p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef BUL_SYNTH

  // Map to an IHP SG13G2 macro, BIST port tied off and A_DLY tied high
  if (Depth == 1024 && Width == 64) begin : gen_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 1024 && Width == 32) begin : gen_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 256 && Width == 64) begin : gen_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 64 && Width == 64) begin : gen_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i & we_i),
        .A_REN      (req_i & ~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : gen_unsupported
    $error("bul_sram_1p: no SG13G2 macro for this size");
  end

`else

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // Behavioral model: one access per clock, read data after one clock
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // Testbench backdoor of the behavioural model, for Verilator runs only. It is
  // hidden from Yosys and slang, so neither synthesis nor elaboration sees it.
  // A test calls these through the instance path to load or read the array in
  // zero time, and must not call them while a port access to the same word is
  // in flight.
`ifdef VERILATOR
  function automatic void backdoor_write(logic [AddrW-1:0] address, logic [Width-1:0] data);
    mem_q[address] = data;
  endfunction

  function automatic logic [Width-1:0] backdoor_read(logic [AddrW-1:0] address);
    return mem_q[address];
  endfunction
`endif

`endif

endmodule
