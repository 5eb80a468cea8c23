// Time base latch request checks

module bul_time_base_latch_check
  import bul_pkg::*;
#(
    parameter int unsigned StrobeBound = 12
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   latch_request_i,
    input logic                   dfe_valid_i,
    input logic                   meas_epoch_i,
    input logic [EpochCountW-1:0] epoch_number_i,
    input logic [EpochCountW-1:0] status_epoch_number_i,
    input logic                   epoch_event_i
);

  localparam int unsigned AgeW = $clog2(StrobeBound + 2);

  // Follow the oldest latch request that no strobe has served yet
  logic served;
  logic pending_q;
  logic [AgeW-1:0] age_q;
  logic served_q;
  logic [EpochCountW-1:0] served_number_q;

  assign served = pending_q && dfe_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      age_q <= '0;
      served_q <= 1'b0;
      served_number_q <= '0;
    end else begin
      if (pending_q && !served) begin
        age_q <= (age_q == '1) ? age_q : age_q + 1'b1;
      end else if (latch_request_i) begin
        pending_q <= 1'b1;
        age_q <= AgeW'(1);
      end else begin
        pending_q <= 1'b0;
        age_q <= '0;
      end
      served_q <= served;
      served_number_q <= epoch_number_i;
    end
  end

`ifdef FORMAL
  // Check each property as an immediate assertion for the proof
  always_comb begin
    if (rst_ni) begin
      if (served) assert (meas_epoch_i);
      if (served_q) assert (epoch_event_i && status_epoch_number_i == served_number_q + 1'b1);
      if (pending_q) assert (age_q <= AgeW'(StrobeBound));
    end
  end
`else
  // Check each property as a concurrent assertion in simulation
  LatchServedByNextStrobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) served |-> meas_epoch_i)
  else $error("a strobe after a latch request made no epoch");

  LatchEpochCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      served |=> epoch_event_i && status_epoch_number_i == $past(
      epoch_number_i
  ) + 1'b1)
  else $error("the epoch of a latch request was not counted");

  LatchWithinBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> age_q <= AgeW'(StrobeBound))
  else $error("a latch request waited more than %0d clocks", StrobeBound);
`endif

endmodule
