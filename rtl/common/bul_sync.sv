// Two-flop synchronizer

module bul_sync #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {2{ResetValue}};
    end else begin
      stage_q <= {stage_q[0], d_i};
    end
  end

  assign q_o = stage_q[1];

endmodule
