// RAM wrapper model for the bank proofs

// The proofs read this module in place of the macro mapping. A read returns
// any value, so the control properties hold whatever the rows contain.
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

  (* anyseq *) logic [Width-1:0] any_data;

  assign rdata_o = any_data;

endmodule
