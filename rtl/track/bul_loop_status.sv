// Channel status that follows the NCO words

module bul_loop_status
  import bul_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            stage_i,
    input  logic         [       ChanW-1:0] stage_channel_i,
    input  chan_status_t                    stage_status_i,
    input  logic         [StartSampleW-1:0] stage_sample_i,
    input  logic                            dfe_valid_i,
    input  logic         [StartSampleW-1:0] sample_count_i,
    output chan_status_t [ NumChannels-1:0] status_o
);

  `include "bul_assert.svh"

  localparam int unsigned StrobeDelay = 3;
  localparam int unsigned HalfW = StartSampleW / 2;

  chan_status_t [NumChannels-1:0] shown_q;
  chan_status_t [NumChannels-1:0] staged_q;
  logic [NumChannels-1:0][StartSampleW-1:0] staged_sample_q;
  logic [NumChannels-1:0] staged_valid_q;
  logic [NumChannels-1:0] due_q;
  logic [NumChannels-1:0][HalfW-1:0] low_q;
  logic [NumChannels-1:0] borrow_q;
  logic [NumChannels-1:0] low_valid_q;
  logic [StrobeDelay-1:0] strobe_q;
  logic [StartSampleW-1:0] sample_q;

  // Delay the sample strobe, so that the shown status changes in the clock
  // before the lanes' first measurement entry of that sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
      sample_q <= '0;
    end else begin
      strobe_q <= {strobe_q[StrobeDelay-2:0], dfe_valid_i};
      if (dfe_valid_i) begin
        sample_q <= sample_count_i;
      end
    end
  end

  // Show a staged status from the first sample after its apply sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        shown_q[c]  <= '{mode: TrackFll, default: '0};
        staged_q[c] <= '{mode: TrackFll, default: '0};
      end
      staged_sample_q <= '0;
      staged_valid_q <= '0;
      due_q <= '0;
      low_q <= '0;
      borrow_q <= '0;
      low_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        logic [  HalfW:0] low;
        logic [HalfW-1:0] high;

        // Subtract the low half, then the high half with its borrow, then
        // show. A status staged after the low half was taken waits for the
        // next sample, because its low half is not valid.
        low = {1'b0, sample_q[HalfW-1:0]} - {1'b0, staged_sample_q[c][HalfW-1:0]};
        low_q[c] <= low[HalfW-1:0];
        borrow_q[c] <= low[HalfW];
        low_valid_q[c] <= strobe_q[0] && staged_valid_q[c];
        high = sample_q[StartSampleW-1:HalfW] - staged_sample_q[c][StartSampleW-1:HalfW] -
            HalfW'(borrow_q[c]);
        due_q[c] <= strobe_q[1] && low_valid_q[c] && staged_valid_q[c] && !high[HalfW-1] &&
            (high != '0 || low_q[c] != '0);
        if (strobe_q[StrobeDelay-1] && due_q[c]) begin
          shown_q[c] <= staged_q[c];
          staged_valid_q[c] <= 1'b0;
        end
        if (stage_i && stage_channel_i == ChanW'(c)) begin
          staged_q[c] <= stage_status_i;
          staged_sample_q[c] <= stage_sample_i;
          staged_valid_q[c] <= 1'b1;
        end
      end
    end
  end

  assign status_o = shown_q;

  `BUL_ASSERT(StatusDueOnlyStaged, (due_q & ~staged_valid_q) == '0, clk_i, rst_ni)
  `BUL_ASSERT(StatusStagedOnce, stage_i |-> !staged_valid_q[stage_channel_i], clk_i, rst_ni)
  `BUL_ASSERT(StatusChannelInRange, stage_i |-> stage_channel_i < ChanW'(NumChannels), clk_i,
              rst_ni)

endmodule
