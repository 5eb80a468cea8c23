// Accumulator read-modify-write order checks

module bul_nca_order_check
  import bul_pkg::*;
#(
    parameter int unsigned NumSlots = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    // Pair at the add stage, slot 0 the earlier sample
    input logic                           valid_i,
    input logic [NumSlots-1:0]            keep_i,
    input logic [NumSlots-1:0]            first_block_i,
    input logic [NumSlots-1:0][CellW-1:0] addr_i,
    input logic [NumSlots-1:0][ NcaW-1:0] power_i,
    input logic [NumSlots-1:0][ NcaW-1:0] new_value_i
);

  localparam int unsigned Cells = 2 ** CellW;
  localparam logic [NcaW-1:0] PowerMax = '1;

  // Keep every cell's value in arrival order, known from its first-block write
  logic [NcaW-1:0] cell_q[Cells];
  logic [Cells-1:0] known_q;
  logic [NumSlots-1:0] kept;
  logic [NumSlots-1:0] old_known;
  logic [NumSlots-1:0][NcaW-1:0] expected_old;
  logic [NumSlots-1:0][NcaW-1:0] expected_new;

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      logic [NcaW:0] sum;
      kept[k] = valid_i && keep_i[k];
      expected_old[k] = cell_q[addr_i[k]];
      old_known[k] = known_q[addr_i[k]];
      for (int j = 0; j < k; j++) begin
        if (kept[j] && addr_i[j] == addr_i[k]) begin
          expected_old[k] = expected_new[j];
          old_known[k] = 1'b1;
        end
      end
      sum = {1'b0, expected_old[k]} + {1'b0, power_i[k]};
      if (first_block_i[k]) begin
        expected_new[k] = power_i[k];
      end else if (sum[NcaW]) begin
        expected_new[k] = PowerMax;
      end else begin
        expected_new[k] = sum[NcaW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      for (int k = 0; k < NumSlots; k++) begin
        if (kept[k]) begin
          cell_q[addr_i[k]]  <= expected_new[k];
          known_q[addr_i[k]] <= old_known[k] || first_block_i[k];
        end
      end
    end
  end

  // Check each kept sample against the value before it
  for (genvar k = 0; k < NumSlots; k++) begin : gen_slot
    ReadAfterEarlierWrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        kept[k] && (old_known[k] || first_block_i[k]) |-> new_value_i[k] == expected_new[k])
    else $error("cell %0d computed %0d, %0d expected", addr_i[k], new_value_i[k], expected_new[k]);
  end

endmodule
