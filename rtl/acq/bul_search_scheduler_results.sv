// Search scheduler result records

module bul_search_scheduler_results
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,
    input logic enable_i,

    input  pass_desc_t [RingDepth-1:0] ring_i,
    output logic       [ RingPtrW-1:0] result_ptr_o,

    input logic signed  [   HzW-1:0] step_hz_i,
    input logic         [CmdIdW-1:0] command_id_i,
    input logic         [  GenW-1:0] generation_i,
    input logic         [   MsW-1:0] time_tag_i,
    input power_scale_t              power_scale_i,

    input  logic            nca_result_valid_i,
    output logic            nca_result_ready_o,
    input  nca_bin_result_t nca_result_i,

    output logic        record_valid_o,
    output bin_record_t record_o,
    input  logic        record_accept_i
);

  `include "bul_assert.svh"

  logic [RingPtrW-1:0] ptr_q;
  logic [FineCountW-1:0] hyp_q;
  logic [CoarseW-1:0] coarse_q;
  logic [BinSlotW-1:0] slot_q;
  // Only the slot, Doppler and job fields of the descriptor are used here
  /* verilator lint_off UNUSEDSIGNAL */
  pass_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic detected;
  logic group_end;
  logic pass_end;
  logic signed [HzW-1:0] doppler;
  logic signed [HzW-1:0] step_hz_q;
  logic signed [HzW-1:0] first_hz_q;
  logic signed [HzW-1:0] hyp_hz_q;
  logic signed [HzW-1:0] bin_hz_q;

  logic record_valid_q;
  bin_record_t record_q;

  assign desc = ring_i[ptr_q[RingIndexW-1:0]];
  assign take = nca_result_valid_i && nca_result_ready_o;
  assign nca_result_ready_o = !record_valid_q && enable_i && !clear_i;
  assign detected = {8'd0, nca_result_i.peaks[0].power} > nca_result_i.threshold;
  assign group_end = (coarse_q + 1'b1) == desc.coarse_count;
  assign pass_end = group_end && ((hyp_q + 1'b1) == desc.fine_count);
  assign doppler = first_hz_q + bin_hz_q;

  // Copy the fine step and the pass Doppler near their adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_hz_q  <= '0;
      first_hz_q <= '0;
    end else begin
      step_hz_q  <= step_hz_i;
      first_hz_q <= desc.doppler_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      hyp_q <= '0;
      coarse_q <= '0;
      slot_q <= '0;
      hyp_hz_q <= '0;
      bin_hz_q <= '0;
      record_valid_q <= 1'b0;
      record_q <= '0;
    end else if (clear_i || start_i) begin
      ptr_q <= '0;
      hyp_q <= '0;
      coarse_q <= '0;
      slot_q <= '0;
      hyp_hz_q <= '0;
      bin_hz_q <= '0;

      // Keep a record that may already be on the port
      if (record_accept_i) begin
        record_valid_q <= 1'b0;
      end
    end else begin
      if (record_accept_i) begin
        record_valid_q <= 1'b0;
      end

      if (take) begin
        // Form the record of the bin
        record_valid_q <= 1'b1;
        record_q <= '0;
        record_q.job_end <= pass_end && desc.job_last;
        record_q.command_end <= pass_end && desc.command_last;
        record_q.verify <= desc.verify;
        record_q.record.header.flags <= ResultOk;
        record_q.record.header.record_type <= RecordResult;
        record_q.record.header.generation <= nca_result_i.generation;
        record_q.record.command_id <= command_id_i;
        record_q.record.prn <= desc.prn;
        record_q.record.bin_slot <= 8'(nca_result_i.bin_slot);
        record_q.record.detected <= detected;
        record_q.record.saturated <= nca_result_i.saturated;
        record_q.record.power_scale <= nca_result_i.power_scale;
        record_q.record.time_tag_ms <= time_tag_i;
        record_q.record.doppler_hz <= doppler;
        record_q.record.floor <= nca_result_i.floor;
        record_q.record.threshold <= nca_result_i.threshold;
        for (int p = 0; p < 4; p++) begin
          record_q.record.peaks[p].peak <= nca_result_i.peaks[p];
        end

        // Step the slot cursor
        if (!group_end) begin
          coarse_q <= coarse_q + 1'b1;
          slot_q   <= slot_q + 1'b1;
          bin_hz_q <= bin_hz_q + CoarseHz;
        end else if (!pass_end) begin
          coarse_q <= '0;
          hyp_q <= hyp_q + 1'b1;
          slot_q <= slot_q + 1'b1;
          hyp_hz_q <= hyp_hz_q + step_hz_q;
          bin_hz_q <= hyp_hz_q + step_hz_q;
        end else begin
          coarse_q <= '0;
          hyp_q <= '0;
          slot_q <= '0;
          hyp_hz_q <= '0;
          bin_hz_q <= '0;
          ptr_q <= ptr_q + 1'b1;
        end
      end
    end
  end

  assign result_ptr_o = ptr_q;
  assign record_valid_o = record_valid_q;
  assign record_o = record_q;

  // The copy lags a pointer step by a clock, and a take never follows a take directly
  `BUL_ASSERT(ResultsPassDoppler, !take || first_hz_q == desc.doppler_first, clk_i, rst_ni)
  `BUL_ASSERT(ResultsSlotOrder, !take || nca_result_i.bin_slot == slot_q, clk_i, rst_ni)
  `BUL_ASSERT(ResultsAcceptValid, !record_accept_i || record_valid_q, clk_i, rst_ni)
  // The pass tag that came back with the bin result is the command's
  `BUL_ASSERT(ResultsTagGeneration, !take || nca_result_i.generation == generation_i, clk_i, rst_ni)
  `BUL_ASSERT(ResultsTagScale, !take || nca_result_i.power_scale == power_scale_i, clk_i, rst_ni)

endmodule
