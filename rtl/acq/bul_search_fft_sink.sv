// FFT output routing to the stores and the power unit

module bul_search_fft_sink
  import bul_pkg::*;
#(
    localparam int unsigned NumBanks = 2,
    localparam int unsigned BitsW = 5,
    localparam int unsigned SeqW = 4,
    localparam int unsigned EpochW = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic [EpochW-1:0] epoch_i,

    // frame records, pushed when a frame starts
    input logic              push_i,
    input dp_op_t            push_op_i,
    input logic   [SeqW-1:0] push_seq_i,

    input logic                      fft_out_valid_i,
    input logic                      fft_out_first_i,
    input logic                      fft_out_last_i,
    input logic      [FftIndexW-1:0] fft_out_index_i,
    input fft_cplx_t                 fft_out_data_i,
    input fft_tag_t                  fft_out_tag_i,

    output logic                      spectrum_write_o,
    output logic                      spectrum_bank_o,
    output logic      [FftIndexW-1:0] spectrum_index_o,
    output fft_cplx_t                 spectrum_data_o,
    output logic                      code_write_o,
    output logic                      code_bank_o,
    output logic      [FftIndexW-1:0] code_index_o,
    output fft_cplx_t                 code_data_o,

    output logic        [NumBanks-1:0][  BitsW-1:0] spectrum_bits_o,
    output logic signed [NumBanks-1:0][FftExpW-1:0] spectrum_exponent_o,
    output logic        [NumBanks-1:0][  BitsW-1:0] code_bits_o,
    output logic signed [NumBanks-1:0][FftExpW-1:0] code_exponent_o,

    output logic                        power_valid_o,
    output fft_cplx_t                   power_data_o,
    output logic signed [  FftExpW-1:0] power_exponent_o,
    output logic        [FftIndexW-1:0] power_index_o,
    output logic                        power_last_o,
    output dp_op_t                      power_op_o,

    output logic     done_valid_o,
    output dp_done_t done_o,
    output logic     pending_o
);

  `include "bul_assert.svh"

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = 2;
  localparam int unsigned MagW = 16;

  typedef struct packed {
    dp_op_t op;
    logic [SeqW-1:0] seq;
  } record_t;

  record_t [Depth-1:0] record_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [PtrW:0] count_q;
  record_t head;
  logic pop;

  logic current;
  logic out_valid_q;
  logic out_first_q;
  logic out_last_q;
  logic [FftIndexW-1:0] out_index_q;
  fft_cplx_t out_data_q;
  fft_tag_t out_tag_q;
  fft_cplx_t stored;
  logic [MagW-1:0] frame_mask_q;
  logic [MagW-1:0] frame_mask;
  logic [MagW-1:0] sample_mask;

  function automatic logic [MagW-1:0] magnitude(input logic signed [FftW-1:0] value);
    return value[FftW-1] ? MagW'(-(MagW + 1)'(value)) : MagW'(value);
  endfunction

  function automatic logic [BitsW-1:0] bit_count(input logic [MagW-1:0] value);
    logic [BitsW-1:0] count;
    count = '0;
    for (int i = 0; i < MagW; i++) begin
      if (value[i]) begin
        count = BitsW'(i + 1);
      end
    end
    return count;
  endfunction

  // Unused tag fields
  logic unused_fields;
  assign unused_fields = ^{out_tag_q.inverse, out_tag_q.mag_bits};

  // Frame records in FFT order
  assign head = record_q[head_q];
  assign pop = out_valid_q && out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (abort_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      record_q[tail_q] <= '{op: push_op_i, seq: push_seq_i};
    end
  end

  assign pending_o = count_q != '0;

  // Register the FFT output, frames fed before an abort carry an old epoch
  assign current   = fft_out_valid_i && fft_out_tag_i.user[15-:EpochW] == epoch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (abort_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= current;
    end
  end

  always_ff @(posedge clk_i) begin
    out_first_q <= fft_out_first_i;
    out_last_q  <= fft_out_last_i;
    out_index_q <= fft_out_index_i;
    out_data_q  <= fft_out_data_i;
    out_tag_q   <= fft_out_tag_i;
  end

  // Store code frames conjugated
  always_comb begin
    stored = out_data_q;
    if (head.op.kind == DpOpCode) begin
      stored.im = -out_data_q.im;
    end
  end

  assign spectrum_write_o = out_valid_q &&
      (head.op.kind == DpOpForward || head.op.kind == DpOpReplica);
  assign spectrum_bank_o = head.op.spectrum_bank;
  assign spectrum_index_o = out_index_q;
  assign spectrum_data_o = stored;
  assign code_write_o = out_valid_q && head.op.kind == DpOpCode;
  assign code_bank_o = head.op.code_bank;
  assign code_index_o = out_index_q;
  assign code_data_o = stored;

  // Collect the magnitude bits of the frame
  // The magnitudes are ORed rather than compared, because only the bit count of the largest is
  // kept and the OR has the same bit count. Conjugation never changes a magnitude, so the
  // output register is used directly.
  assign sample_mask = magnitude(out_data_q.re) | magnitude(out_data_q.im);
  assign frame_mask = out_first_q ? sample_mask : sample_mask | frame_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_mask_q <= '0;
    end else if (out_valid_q) begin
      frame_mask_q <= frame_mask;
    end
  end

  // Keep the exponent and bit count of each bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spectrum_bits_o <= '0;
      spectrum_exponent_o <= '0;
      code_bits_o <= '0;
      code_exponent_o <= '0;
      done_valid_o <= 1'b0;
      done_o <= '0;
    end else begin
      done_valid_o <= 1'b0;
      if (pop && head.op.kind != DpOpInverse && head.op.kind != DpOpLeak && !abort_i) begin
        if (head.op.kind == DpOpForward || head.op.kind == DpOpReplica) begin
          spectrum_bits_o[head.op.spectrum_bank] <= bit_count(frame_mask);
          spectrum_exponent_o[head.op.spectrum_bank] <= out_tag_q.exponent;
        end else begin
          code_bits_o[head.op.code_bank] <= bit_count(frame_mask);
          code_exponent_o[head.op.code_bank] <= out_tag_q.exponent;
        end
        done_valid_o <= 1'b1;
        done_o <= '{
            kind: head.op.kind,
            sum_bank: head.op.sum_bank,
            spectrum_bank: head.op.spectrum_bank,
            code_bank: head.op.code_bank
        };
      end
    end
  end

  // Inverse frames go to the power unit
  assign power_valid_o = out_valid_q && (head.op.kind == DpOpInverse || head.op.kind == DpOpLeak);
  assign power_data_o = out_data_q;
  assign power_exponent_o = out_tag_q.exponent;
  assign power_index_o = out_index_q;
  assign power_last_o = out_last_q;
  assign power_op_o = head.op;

  `BUL_ASSERT(RecordNoOverflow, !(push_i && !pop && count_q == (PtrW + 1)'(Depth)), clk_i, rst_ni)
  `BUL_ASSERT(OutputHasRecord, !out_valid_q || count_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(RecordMatchesFrame,
              !(out_valid_q && out_first_q) || out_tag_q.user[SeqW-1:0] == head.seq, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(DoneKnown, done_valid_o, clk_i, rst_ni)

endmodule
