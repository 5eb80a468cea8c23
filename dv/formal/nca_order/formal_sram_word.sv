// RAM wrapper model for the accumulator order proof

// The proof reads this module in place of the macro mapping. It stores the
// one word that the harness watches, and a read of any other word returns a
// value the solver chooses freely in every clock.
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

  logic [AddrW-1:0] watch_word;
  logic [Width-1:0] any_data;
  logic [Width-1:0] word_q;
  logic [Width-1:0] rdata_q;

  // Store writes to the watched word and register every read, as the macro does
  always_ff @(posedge clk_i) begin
    if (req_i && we_i && addr_i == watch_word) begin
      word_q <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= (addr_i == watch_word) ? word_q : any_data;
    end
  end

  assign watch_word = AddrW'(formal_nca_order.watch_cell_q);
  assign any_data = Width'(formal_nca_order.any_data_i);
  assign rdata_o = rdata_q;

endmodule
