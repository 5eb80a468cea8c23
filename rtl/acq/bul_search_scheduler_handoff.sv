// Search scheduler handoff to tracking

module bul_search_scheduler_handoff
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    input  logic       detection_valid_i,
    output logic       detection_ready_o,
    input  detection_t detection_i,

    input logic [NumChannels-1:0] pool_i,
    input logic [        MsW-1:0] time_tag_i,
    input logic [        MsW-1:0] ms_count_i,

    output logic     handoff_valid_o,
    input  logic     handoff_ready_i,
    output handoff_t handoff_o,
    output logic     idle_o
);

  `include "bul_assert.svh"

  typedef enum logic [3:0] {
    HandoffIdle,
    HandoffProducts,
    HandoffPairs,
    HandoffScale,
    HandoffPhase,
    HandoffMultiply,
    HandoffSum,
    HandoffReduce,
    HandoffPresent
  } handoff_state_e;

  localparam int unsigned DopplerW = 17;
  localparam int unsigned PhaseW = 64;
  localparam int unsigned PositionW = 28;  // (2,047 x 16 + 15) x 1,023 + 8,176 fits
  localparam int unsigned RateW = 30;
  localparam int unsigned MultiplyW = 6;
  localparam logic [PhaseW-1:0] CodePeriod = 64'd1023 << 32;
  localparam logic [31:0] ChipBias = 32'd1023 << 20;
  localparam int unsigned SliceW = 9;
  localparam int unsigned PartialW = DopplerW + SliceW + 1;
  localparam int unsigned PairW = DopplerW + 2 * SliceW + 1;
  localparam int unsigned CarrierSumW = 48;
  localparam int unsigned RateSumW = 56;
  localparam int unsigned ScaleCarrier = 0;
  localparam int unsigned ScaleRate = 1;
  localparam logic signed [SliceW:0] ScaleSlice[2][3] = '{
      '{
          (SliceW + 1)'(CarrierPerHz[8:0]),
          (SliceW + 1)'(CarrierPerHz[17:9]),
          (SliceW + 1)'(CarrierPerHz[26:18])
      },
      '{
          (SliceW + 1)'(CodeRatePerHz[8:0]),
          (SliceW + 1)'(CodeRatePerHz[17:9]),
          (SliceW + 1)'(CodeRatePerHz[26:18])
      }
  };

  handoff_state_e state_q;
  logic [NumChannels-1:0] used_q;
  logic [NumChannels-1:0] free;
  logic [ChanW-1:0] channel;

  logic [ChanW-1:0] channel_q;
  logic [PrnW-1:0] prn_q;
  logic signed [DopplerW-1:0] doppler_q;
  logic [CellW-1:0] cell_q;
  logic signed [FracStepW-1:0] frac_step_q;
  logic signed [PhaseW-1:0] epoch_position;
  logic signed [PositionW-1:0] epoch_position_q;
  logic signed [PhaseW-1:0] epoch_wide;
  logic epoch_negative_q;
  logic [PhaseW-1:0] epoch_folded_q;
  logic [MsW-1:0] start_ms_q;
  logic [MsW-1:0] delta_ms_q;
  logic [MsW/2:0] delta_low_q;
  logic signed [NcoW-1:0] carrier_q;
  logic signed [NcoW-1:0] rate_offset_q;
  logic signed [RateW-1:0] rate_per_ms_q;
  logic [PhaseW-1:0] epoch_phase_q;
  logic [PhaseW-1:0] phase_q;
  logic [MsW-1:0] multiplier_q;
  logic signed [PhaseW-1:0] multiplicand_q;
  logic signed [PhaseW-1:0] product_q;
  logic [MultiplyW-1:0] steps_q;
  logic [ChipW-1:0] chip_q;
  logic [NcoW-1:0] frac_q;
  logic [StartSampleW-1:0] start_sample_q;
  logic [StartSampleW/2:0] sample_low_q;
  logic [StartSampleW-1:0] sample_major;
  logic [StartSampleW-1:0] sample_minor;

  logic signed [PartialW-1:0] partial_q[2][3];
  logic signed [PairW-1:0] pair_q[2];
  logic signed [PartialW-1:0] top_q[2];
  logic signed [CarrierSumW-1:0] carrier_sum;
  logic signed [RateSumW-1:0] rate_sum;
  logic [PhaseW-1:0] epoch_delay;
  logic [PhaseW-1:0] epoch_folded;
  logic signed [PhaseW-1:0] phase_sum;
  logic [31:0] chips_biased;
  logic [11:0] digit_sum;
  logic [ChipW:0] chip_folded;

  // Pick the lowest unused channel of the pool
  assign free = pool_i & ~used_q;
  always_comb begin
    channel = '0;
    for (int unsigned c = NumChannels; c > 0; c--) begin
      if (free[c-1]) begin
        channel = ChanW'(c - 1);
      end
    end
  end

  assign detection_ready_o = (state_q == HandoffIdle) && !clear_i;

  // Scale the Doppler for the carrier and code NCOs from partial products
  assign carrier_sum = (CarrierSumW'(top_q[ScaleCarrier]) <<< (2 * SliceW)) +
      CarrierSumW'(pair_q[ScaleCarrier]) + CarrierSumW'(RoundShift16);
  assign rate_sum = (RateSumW'(top_q[ScaleRate]) <<< (2 * SliceW)) +
      RateSumW'(pair_q[ScaleRate]) + RateSumW'(RoundShift24);

  // Split 16,368 into 2^14 - 2^4 for the start sample
  assign sample_major = StartSampleW'(start_ms_q) << 14;
  assign sample_minor = StartSampleW'(start_ms_q) << 4;

  // Place the code epoch of cell c plus sixteenths at the first DFE sample of the ms
  assign epoch_position = ((signed'(PhaseW'(cell_q)) <<< 4) + PhaseW'(frac_step_q)) *
      64'sd1023 + 64'sd8176;
  assign epoch_wide = {{(PhaseW - PositionW) {epoch_position_q[PositionW-1]}}, epoch_position_q};
  assign epoch_delay = $unsigned(epoch_wide <<< 17);
  assign epoch_folded = (epoch_delay >= CodePeriod) ? epoch_delay - CodePeriod : epoch_delay;

  // Reduce whole chips modulo 1023 by folding 10-bit digits
  assign phase_sum = signed'(epoch_phase_q) + product_q;
  assign chips_biased = phase_q[63:32] + ChipBias;
  assign digit_sum = 12'(chips_biased[9:0]) + 12'(chips_biased[19:10]) +
      12'(chips_biased[29:20]) + 12'(chips_biased[31:30]);
  always_comb begin
    chip_folded = (ChipW + 1)'(digit_sum[9:0]) + (ChipW + 1)'(digit_sum[11:10]);
    if (chip_folded >= (ChipW + 1)'(CaChips)) begin
      chip_folded = chip_folded - (ChipW + 1)'(CaChips);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HandoffIdle;
      used_q <= '0;
      channel_q <= '0;
      prn_q <= '0;
      doppler_q <= '0;
      cell_q <= '0;
      frac_step_q <= '0;
      start_ms_q <= '0;
      delta_ms_q <= '0;
      delta_low_q <= '0;
      carrier_q <= '0;
      rate_offset_q <= '0;
      for (int unsigned w = 0; w < 2; w++) begin
        for (int unsigned k = 0; k < 3; k++) begin
          partial_q[w][k] <= '0;
        end
        pair_q[w] <= '0;
        top_q[w]  <= '0;
      end
      rate_per_ms_q <= '0;
      epoch_phase_q <= '0;
      epoch_position_q <= '0;
      epoch_negative_q <= 1'b0;
      epoch_folded_q <= '0;
      phase_q <= '0;
      multiplier_q <= '0;
      multiplicand_q <= '0;
      product_q <= '0;
      steps_q <= '0;
      chip_q <= '0;
      frac_q <= '0;
      start_sample_q <= '0;
      sample_low_q <= '0;
    end else if (start_i) begin
      state_q <= HandoffIdle;
      used_q  <= '0;
    end else if (clear_i && !(state_q == HandoffPresent && handoff_ready_i)) begin
      // Withdraw an untaken handoff, so an abort never waits on the host interface
      state_q <= HandoffIdle;
    end else begin
      case (state_q)
        // Latch a detection when a pool channel is free
        HandoffIdle: begin
          if (detection_valid_i && detection_ready_o && free != '0) begin
            used_q[channel] <= 1'b1;
            channel_q <= channel;
            prn_q <= detection_i.prn;
            doppler_q <= DopplerW'(detection_i.doppler_hz);
            cell_q <= detection_i.code_cell;
            frac_step_q <= detection_i.code_frac;
            start_ms_q <= ms_count_i + HandoffMarginMs;
            state_q <= HandoffProducts;
          end
        end

        HandoffProducts: begin
          for (int unsigned w = 0; w < 2; w++) begin
            for (int unsigned k = 0; k < 3; k++) begin
              partial_q[w][k] <= doppler_q * ScaleSlice[w][k];
            end
          end
          delta_low_q <= {1'b0, start_ms_q[MsW/2-1:0]} - {1'b0, time_tag_i[MsW/2-1:0]};
          epoch_position_q <= PositionW'(epoch_position);
          sample_low_q <= {1'b0, sample_major[StartSampleW/2-1:0]} -
              {1'b0, sample_minor[StartSampleW/2-1:0]};
          state_q <= HandoffPairs;
        end

        // Place the epoch over two clocks: fold it into one code period, then count back
        HandoffPairs: begin
          epoch_negative_q <= (epoch_wide < 0);
          epoch_folded_q   <= (epoch_wide < 0) ? $unsigned(-(epoch_wide <<< 17)) : epoch_folded;
          for (int unsigned w = 0; w < 2; w++) begin
            pair_q[w] <= (PairW'(partial_q[w][1]) <<< SliceW) + PairW'(partial_q[w][0]);
            top_q[w]  <= partial_q[w][2];
          end
          start_sample_q <= {
            sample_major[StartSampleW-1:StartSampleW/2] - sample_minor[StartSampleW-1:StartSampleW/2] -
                (StartSampleW / 2)'(sample_low_q[StartSampleW/2]),
            sample_low_q[StartSampleW/2-1:0]
          };
          delta_ms_q <= {
            start_ms_q[MsW-1:MsW/2] - time_tag_i[MsW-1:MsW/2] - (MsW / 2)'(delta_low_q[MsW/2]),
            delta_low_q[MsW/2-1:0]
          };
          state_q <= HandoffScale;
        end

        HandoffScale: begin
          if (epoch_negative_q) begin
            epoch_phase_q <= epoch_folded_q;
          end else begin
            epoch_phase_q <= (epoch_folded_q == '0) ? '0 : CodePeriod - epoch_folded_q;
          end
          carrier_q <= NcoW'(carrier_sum >>> 16);
          rate_offset_q <= NcoW'(rate_sum >>> 24);
          state_q <= HandoffPhase;
        end

        HandoffPhase: begin
          rate_per_ms_q <= RateW'((rate_offset_q <<< 13) - (rate_offset_q <<< 3));
          state_q <= HandoffMultiply;
          product_q <= '0;
          steps_q <= '0;
          multiplier_q <= delta_ms_q;
        end

        // Multiply the elapsed ms by the code advance per ms, one bit a clock
        HandoffMultiply: begin
          if (steps_q == '0) begin
            multiplicand_q <= PhaseW'(rate_per_ms_q);
            steps_q <= steps_q + 1'b1;
          end else begin
            if (multiplier_q[0]) begin
              product_q <= product_q + multiplicand_q;
            end
            multiplier_q <= multiplier_q >> 1;
            multiplicand_q <= multiplicand_q <<< 1;
            steps_q <= steps_q + 1'b1;
            if (steps_q == MultiplyW'(MsW)) begin
              state_q <= HandoffSum;
            end
          end
        end

        HandoffSum: begin
          phase_q <= $unsigned(phase_sum);
          state_q <= HandoffReduce;
        end

        HandoffReduce: begin
          chip_q  <= chip_folded[ChipW-1:0];
          frac_q  <= phase_q[31:0];
          state_q <= HandoffPresent;
        end

        HandoffPresent: begin
          if (handoff_ready_i) begin
            state_q <= HandoffIdle;
          end
        end

        default: begin
          state_q <= HandoffIdle;
        end
      endcase
    end
  end

  assign handoff_valid_o = (state_q == HandoffPresent);
  assign handoff_o = '{
          channel: channel_q,
          prn: prn_q,
          start_sample: start_sample_q,
          carrier_freq: carrier_q,
          code_rate: CodeRateNominal + $unsigned(rate_offset_q),
          code_chip: chip_q,
          code_frac: frac_q
      };
  assign idle_o = (state_q == HandoffIdle);

  `BUL_ASSERT(HandoffStable,
              (handoff_valid_o && !handoff_ready_i && !clear_i) |=> (handoff_valid_o && $stable
              (handoff_o)), clk_i, rst_ni)
  `BUL_ASSERT(HandoffChipRange, !handoff_valid_o || handoff_o.code_chip < ChipW'(CaChips), clk_i,
              rst_ni)
  `BUL_ASSERT(HandoffWithdrawn, clear_i |=> !handoff_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(HandoffPoolChannel, !handoff_valid_o || pool_i[handoff_o.channel], clk_i, rst_ni)
  `BUL_ASSERT(HandoffPositionFits, (state_q != HandoffPairs) || (epoch_wide == epoch_position),
              clk_i, rst_ni)

endmodule
