// Search check phase: leakage frames in flight and the largest leakage

module bul_search_leak_results
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
#(
    parameter int unsigned SourceW = 6,
    parameter int unsigned SignedLogW = LogW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic candidate_start_i,

    // Frames of the check, and the source of each replica frame
    input logic                         op_accept_i,
    input dp_op_kind_e                  op_kind_i,
    input logic                         op_spectrum_bank_i,
    input logic signed [SignedLogW-1:0] source_log_i,
    input logic        [   SourceW-1:0] source_id_i,
    input logic        [      NcaW-1:0] source_power_i,
    input logic        [   AssignW-1:0] source_assign_i,
    input logic                         dp_done_valid_i,
    // Only the kind and the spectrum bank of a completion are used
    /* verilator lint_off UNUSEDSIGNAL */
    input dp_done_t                     dp_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [      NcaW-1:0] leak_power_i,

    output logic [1:0] spectrum_full_o,
    output logic       code_full_o,
    output logic       frames_room_o,
    output logic       leaks_room_o,
    output logic       idle_o,

    // Largest predicted leakage of the candidate
    output logic                         any_o,
    output logic        [           5:0] sources_o,
    output logic signed [SignedLogW-1:0] max_log_o,
    output logic        [   SourceW-1:0] max_id_o,
    output logic        [      NcaW-1:0] max_power_o,
    output logic        [   AssignW-1:0] max_assign_o
);

  `include "bul_assert.svh"

  localparam int unsigned OutW = 3;
  localparam int unsigned MaxFramesOut = 4;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = 2;
  localparam int unsigned LeakStepW = 3;
  localparam logic [LeakStepW-1:0] LastLeakStep = 3'd4;
  localparam logic [LogW-1:0] LogReplicaPeak = 14'd5632;

  logic [1:0] spectrum_full_q;
  logic code_full_q;
  logic [OutW-1:0] frames_out_q;
  logic [SignedLogW-1:0] fifo_log_q[FifoDepth];
  logic [SourceW-1:0] fifo_id_q[FifoDepth];
  logic [NcaW-1:0] fifo_power_q[FifoDepth];
  logic [AssignW-1:0] fifo_assign_q[FifoDepth];
  logic [FifoPtrW-1:0] fifo_head_q;
  logic [FifoPtrW-1:0] fifo_tail_q;
  logic [FifoPtrW:0] leaks_out_q;
  logic [LeakStepW-1:0] leak_count_q;
  logic [NcaW-1:0] leak_best_q;
  logic leak_seen_q;
  logic leak_ready_q;
  logic signed [SignedLogW-1:0] leak_log_q;
  logic [NcaW-1:0] leak_power_q;
  logic [SignedLogW-1:0] leak_source_log_q;
  logic [SourceW-1:0] leak_source_id_q;
  logic [NcaW-1:0] leak_source_power_q;
  logic [AssignW-1:0] leak_source_assign_q;
  logic any_q;
  logic [5:0] sources_q;
  logic signed [SignedLogW-1:0] max_log_q;
  logic [SourceW-1:0] max_id_q;
  logic [NcaW-1:0] max_power_q;
  logic [AssignW-1:0] max_assign_q;

  logic replica_issued;
  logic leak_done;
  logic leak_last;
  logic [NcaW-1:0] leak_best;

  assign replica_issued = op_accept_i && (op_kind_i == DpOpReplica);
  assign leak_done = dp_done_valid_i && (dp_done_i.kind == DpOpLeak);

  // Count a source's leakage results and keep the largest
  assign leak_last = leak_done && (leak_count_q == LastLeakStep);
  assign leak_best = (leak_count_q == '0 || leak_power_i > leak_best_q) ? leak_power_i :
      leak_best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spectrum_full_q <= '0;
      code_full_q <= 1'b0;
      frames_out_q <= '0;
      fifo_head_q <= '0;
      fifo_tail_q <= '0;
      leaks_out_q <= '0;
      leak_seen_q <= 1'b0;
      leak_ready_q <= 1'b0;
      leak_count_q <= '0;
      leak_best_q <= '0;
      leak_log_q <= '0;
      leak_power_q <= '0;
      leak_source_log_q <= '0;
      leak_source_id_q <= '0;
      leak_source_power_q <= '0;
      leak_source_assign_q <= '0;
      for (int i = 0; i < FifoDepth; i++) begin
        fifo_log_q[i] <= '0;
        fifo_id_q[i] <= '0;
        fifo_power_q[i] <= '0;
        fifo_assign_q[i] <= '0;
      end
    end else if (clear_i) begin
      spectrum_full_q <= '0;
      code_full_q <= 1'b0;
      frames_out_q <= '0;
      fifo_head_q <= '0;
      fifo_tail_q <= '0;
      leaks_out_q <= '0;
      leak_seen_q <= 1'b0;
      leak_ready_q <= 1'b0;
      leak_count_q <= '0;
    end else begin
      // Count frames from issue to done
      frames_out_q <= frames_out_q + OutW'(op_accept_i) - OutW'(dp_done_valid_i);

      // Mark the banks that the issued and finished frames fill
      if (replica_issued) begin
        spectrum_full_q[op_spectrum_bank_i] <= 1'b0;
      end
      if (op_accept_i && op_kind_i == DpOpCode) begin
        code_full_q <= 1'b0;
      end
      if (dp_done_valid_i && dp_done_i.kind == DpOpReplica) begin
        spectrum_full_q[dp_done_i.spectrum_bank] <= 1'b1;
      end
      if (dp_done_valid_i && dp_done_i.kind == DpOpCode) begin
        code_full_q <= 1'b1;
      end

      // Queue the source of each replica for its leakage result
      if (replica_issued) begin
        fifo_log_q[fifo_tail_q] <= source_log_i;
        fifo_id_q[fifo_tail_q] <= source_id_i;
        fifo_power_q[fifo_tail_q] <= source_power_i;
        fifo_assign_q[fifo_tail_q] <= source_assign_i;
        fifo_tail_q <= fifo_tail_q + 1'b1;
      end
      leaks_out_q <= leaks_out_q + (FifoPtrW + 1)'(replica_issued) - (FifoPtrW + 1)'(leak_last);

      // Keep the largest of a source's five leakage powers
      if (leak_done) begin
        leak_count_q <= leak_last ? '0 : leak_count_q + 1'b1;
        leak_best_q  <= leak_best;
      end

      // Take the leakage power with its source, then update the largest leakage
      leak_seen_q <= leak_last;
      if (leak_last) begin
        leak_power_q <= leak_best;
        leak_source_log_q <= fifo_log_q[fifo_head_q];
        leak_source_id_q <= fifo_id_q[fifo_head_q];
        leak_source_power_q <= fifo_power_q[fifo_head_q];
        leak_source_assign_q <= fifo_assign_q[fifo_head_q];
        fifo_head_q <= fifo_head_q + 1'b1;
      end
      leak_ready_q <= leak_seen_q;
      leak_log_q <= leak_source_log_q + SignedLogW'({1'b0, log2_fixed(
          32'(leak_power_q)
      )}) - SignedLogW'({1'b0, LogReplicaPeak});
    end
  end

  // Largest leakage of the candidate, restarted with every candidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q <= 1'b0;
      sources_q <= '0;
      max_log_q <= '0;
      max_id_q <= '0;
      max_power_q <= '0;
      max_assign_q <= '0;
    end else if (candidate_start_i) begin
      any_q <= 1'b0;
      sources_q <= '0;
      max_log_q <= '0;
      max_id_q <= '0;
      max_power_q <= '0;
      max_assign_q <= '0;
    end else if (leak_ready_q && !clear_i) begin
      sources_q <= sources_q + 1'b1;
      if (!any_q || leak_log_q > max_log_q) begin
        max_log_q <= leak_log_q;
        max_id_q <= leak_source_id_q;
        max_power_q <= leak_source_power_q;
        max_assign_q <= leak_source_assign_q;
      end
      any_q <= 1'b1;
    end
  end

  assign spectrum_full_o = spectrum_full_q;
  assign code_full_o = code_full_q;
  assign frames_room_o = (frames_out_q < OutW'(MaxFramesOut));
  assign leaks_room_o = (leaks_out_q < (FifoPtrW + 1)'(FifoDepth - 1));
  assign idle_o = (frames_out_q == '0) && (leaks_out_q == '0) && !leak_seen_q && !leak_ready_q;
  assign any_o = any_q;
  assign sources_o = sources_q;
  assign max_log_o = max_log_q;
  assign max_id_o = max_id_q;
  assign max_power_o = max_power_q;
  assign max_assign_o = max_assign_q;

  `BUL_ASSERT(LeakFramesBound, frames_out_q <= OutW'(MaxFramesOut), clk_i, rst_ni)
  `BUL_ASSERT(LeakDoneExpected, !dp_done_valid_i || frames_out_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(LeakCount, leak_count_q <= LastLeakStep, clk_i, rst_ni)
  `BUL_ASSERT(LeakResultExpected, !leak_done || leaks_out_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(LeakFifoBound, leaks_out_q <= (FifoPtrW + 1)'(FifoDepth), clk_i, rst_ni)

endmodule
