// Two-port SRAM wrapper, one write port and one read port

module bul_sram_2p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

`ifdef BUL_SYNTH

  // Port A writes and port B reads, BIST ports tied off
  if (Width == 32 && (Depth == 1024 || Depth == 512 || Depth == 256)) begin : gen_x32
    if (Depth == 1024) begin : gen_1024
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (wr_en_i),
          .A_WEN      (wr_en_i),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr_i),
          .A_DIN      (wr_data_i),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({Width{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk_i),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (rd_en_i),
          .B_ADDR     (rd_addr_i),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data_o),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end else if (Depth == 512) begin : gen_512
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (wr_en_i),
          .A_WEN      (wr_en_i),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr_i),
          .A_DIN      (wr_data_i),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({Width{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk_i),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (rd_en_i),
          .B_ADDR     (rd_addr_i),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data_o),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end else begin : gen_256
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (wr_en_i),
          .A_WEN      (wr_en_i),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr_i),
          .A_DIN      (wr_data_i),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({Width{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk_i),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (rd_en_i),
          .B_ADDR     (rd_addr_i),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data_o),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end
  end else begin : gen_unsupported
    $error("bul_sram_2p: no SG13G2 macro for this size");
  end

`else

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rd_data_q;

  // Behavioral model: read data after one clock, old data on a same-address collision
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

`endif

endmodule
