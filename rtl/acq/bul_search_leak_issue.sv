// Search check phase: code, replica and leakage frames

module bul_search_leak_issue
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         clear_i,
    input logic         start_i,
    input check_state_e state_i,

    // Candidate and source
    input logic        [ PrnW-1:0] prn_i,
    input logic        [CellW-1:0] code_cell_i,
    input logic        [ PrnW-1:0] source_prn_i,
    input logic        [     20:0] replica_phase_i,
    input logic signed [      5:0] rotate_i,
    input logic                    odd_forwards_i,

    // Frames in flight and the measurement
    input logic       frames_room_i,
    input logic       leaks_room_i,
    input logic [1:0] spectrum_full_i,
    input logic       code_full_i,
    input logic       measuring_i,
    input logic       measure_done_i,

    // Datapath operation
    output logic   op_valid_o,
    input  logic   dp_op_ready_i,
    output dp_op_t op_o,
    output logic   op_accept_o,

    // Progress of the frames
    output logic frame_free_o,
    output logic replica_free_o,
    output logic pending_o,
    output logic leak_last_o,
    output logic code_issued_o,
    output logic code_next_o,
    output logic spectrum_bank_o
);

  `include "bul_assert.svh"

  localparam int unsigned LeakStepW = 3;
  localparam logic [LeakStepW-1:0] LastLeakStep = 3'd4;
  localparam logic [CellW-1:0] LeakSideCells = CellW'(2);

  logic op_valid_q;
  dp_op_t op_q;
  logic op_accept;
  logic code_issued_q;
  logic code_next_q;
  logic code_bank_q;
  logic spectrum_bank_q;

  // Source whose leakage frames are still to be issued
  logic previous_valid_q;
  logic previous_bank_q;
  logic signed [5:0] previous_rotate_q;
  logic [LeakStepW-1:0] leak_step_q;
  logic [CellW-1:0] leak_cell;
  logic leak_free;

  // Leakage frame d = leak_step - 2 reads the output at cell c + d
  assign leak_cell = code_cell_i + CellW'(leak_step_q) - LeakSideCells;
  assign op_accept = op_valid_q && dp_op_ready_i && !measuring_i;
  assign frame_free_o = !op_valid_q && frames_room_i;
  assign replica_free_o = frame_free_o && leaks_room_i;
  assign leak_free = frame_free_o && spectrum_full_i[previous_bank_q] && code_full_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_q <= '0;
      code_issued_q <= 1'b0;
      code_next_q <= 1'b0;
      code_bank_q <= 1'b0;
      spectrum_bank_q <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_bank_q <= 1'b0;
      previous_rotate_q <= '0;
      leak_step_q <= '0;
    end else if (clear_i) begin
      op_valid_q <= 1'b0;
      previous_valid_q <= 1'b0;
      leak_step_q <= '0;
    end else begin
      if (op_accept) begin
        op_valid_q <= 1'b0;
      end

      case (state_i)
        CheckIdle: begin
          if (start_i) begin
            code_next_q <= 1'b0;
            spectrum_bank_q <= 1'b0;
          end
        end

        CheckCandidateLogs: begin
          code_issued_q <= 1'b0;
          previous_valid_q <= 1'b0;
        end

        CheckMeasure: begin
          if (measure_done_i) begin
            // Keep the candidate's code bank for its leakage frames. A measurement after
            // the candidate's code frame used the other bank and leaves the alternation.
            if (!code_issued_q) begin
              code_next_q <= !code_next_q;
            end
            spectrum_bank_q <= spectrum_bank_q ^ odd_forwards_i;
          end
        end

        // Code frame of the candidate before its first leakage pass
        CheckIssueCode: begin
          if (frame_free_o) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpCode;
            op_q.prn <= prn_i;
            op_q.code_bank <= code_next_q;
            code_bank_q <= code_next_q;
            code_next_q <= !code_next_q;
            code_issued_q <= 1'b1;
          end
        end

        CheckIssueReplica: begin
          if (replica_free_o) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpReplica;
            op_q.prn <= source_prn_i;
            op_q.replica_phase <= replica_phase_i;
            op_q.spectrum_bank <= spectrum_bank_q;
            spectrum_bank_q <= !spectrum_bank_q;
          end
        end

        // Five leakage frames of the source before, then note this source as the pending one
        CheckIssueLeak: begin
          if (!previous_valid_q) begin
            previous_valid_q  <= 1'b1;
            previous_bank_q   <= !spectrum_bank_q;
            previous_rotate_q <= rotate_i;
          end else if (leak_free) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpLeak;
            op_q.prn <= prn_i;
            op_q.spectrum_bank <= previous_bank_q;
            op_q.code_bank <= code_bank_q;
            op_q.rotate_bins <= previous_rotate_q;
            op_q.cell_offset <= -leak_cell;
            if (leak_step_q == LastLeakStep) begin
              leak_step_q <= '0;
              previous_bank_q <= !spectrum_bank_q;
              previous_rotate_q <= rotate_i;
            end else begin
              leak_step_q <= leak_step_q + 1'b1;
            end
          end
        end

        // Leakage frames of the last source
        CheckFlush: begin
          if (previous_valid_q && leak_free) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpLeak;
            op_q.prn <= prn_i;
            op_q.spectrum_bank <= previous_bank_q;
            op_q.code_bank <= code_bank_q;
            op_q.rotate_bins <= previous_rotate_q;
            op_q.cell_offset <= -leak_cell;
            if (leak_step_q == LastLeakStep) begin
              leak_step_q <= '0;
              previous_valid_q <= 1'b0;
            end else begin
              leak_step_q <= leak_step_q + 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_q;
  assign op_accept_o = op_accept;
  assign pending_o = previous_valid_q;
  assign leak_last_o = leak_free && (leak_step_q == LastLeakStep);
  assign code_issued_o = code_issued_q;
  assign code_next_o = code_next_q;
  assign spectrum_bank_o = spectrum_bank_q;

  `BUL_ASSERT(CheckOpStable, (op_valid_q && !op_accept && !clear_i) |=> (op_valid_q && $stable
                             (op_q)), clk_i, rst_ni)
  `BUL_ASSERT(
      CheckLeakOrder,
      !(op_valid_q && op_q.kind == DpOpLeak) || (spectrum_full_i[op_q.spectrum_bank] && code_full_i),
      clk_i, rst_ni)
  `BUL_ASSERT(CheckRotateRange, !(op_valid_q && op_q.kind == DpOpLeak) || ($signed
              (op_q.rotate_bins) >= -16 && $signed(op_q.rotate_bins) <= 15), clk_i, rst_ni)
  `BUL_ASSERT(CheckMeasureKeepsCode,
              !(measuring_i && code_issued_q) || (code_next_q != code_bank_q), clk_i, rst_ni)

endmodule
