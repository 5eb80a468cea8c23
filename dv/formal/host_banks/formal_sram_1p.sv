// RAM wrapper model for the bank proofs

// The proof reads this module in place of the macro mapping. It stores the
// four rows of the group that the harness watches, and a read of any other row
// returns a value the solver chooses freely in every clock, so a property of
// the watched rows holds whatever the other rows contain. The harness drives
// both through the names below.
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

  logic [AddrW-3:0] watch_group;
  logic [Width-1:0] any_data;
  logic [3:0][Width-1:0] rows_q;
  logic [Width-1:0] rdata_q;

  // Store writes to the group and register every read, as the macro does
  always_ff @(posedge clk_i) begin
    if (req_i && we_i && addr_i[AddrW-1:2] == watch_group) begin
      rows_q[addr_i[1:0]] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= (addr_i[AddrW-1:2] == watch_group) ? rows_q[addr_i[1:0]] : any_data;
    end
  end

  assign watch_group = (AddrW - 2)'(formal_host_banks.watch_slot);
  assign any_data = Width'(formal_host_banks.any_data_i);
  assign rdata_o = rdata_q;

endmodule
