// FFT frame feed for code, forward and inverse frames

module bul_search_frame_feed
  import bul_pkg::*;
#(
    localparam int unsigned NumBanks = 2,
    localparam int unsigned SumAddrW = 10,
    localparam int unsigned MemW = 64,
    localparam int unsigned MagW = 16,
    localparam int unsigned BitsW = 5,
    localparam int unsigned SeqW = 4,
    localparam int unsigned EpochW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // frame queue head
    input  logic   head_valid_i,
    input  dp_op_t head_op_i,
    input  logic   hold_i,
    output logic   pop_o,

    // frame record for the output side
    output logic [SeqW-1:0] start_seq_o,

    // bank state
    input logic [NumLanes-1:0][NumBanks-1:0][MagW-1:0] sum_max_i,
    input logic [NumBanks-1:0][BitsW-1:0] spectrum_bits_i,
    input logic signed [NumBanks-1:0][FftExpW-1:0] spectrum_exponent_i,
    input logic [NumBanks-1:0][BitsW-1:0] code_bits_i,
    input logic signed [NumBanks-1:0][FftExpW-1:0] code_exponent_i,
    input logic [EpochW-1:0] epoch_i,

    // sum store read port
    output logic                feed_req_o,
    output logic                feed_lane_o,
    output logic                feed_bank_o,
    output logic [SumAddrW-1:0] feed_addr_o,
    input  logic [    MemW-1:0] feed_rdata_i,

    // spectrum and code store read ports
    output logic                      spectrum_read_o,
    output logic                      spectrum_bank_o,
    output logic      [FftIndexW-1:0] spectrum_index_o,
    input  fft_cplx_t                 spectrum_data_i,
    output logic                      code_read_o,
    output logic                      code_bank_o,
    output logic      [FftIndexW-1:0] code_index_o,
    input  fft_cplx_t                 code_data_i,

    // sum bank read finished by a forward frame
    output logic forward_fed_o,
    output logic forward_fed_bank_o,
    output logic busy_o,

    output logic      fft_in_valid_o,
    output logic      fft_in_first_o,
    output fft_cplx_t fft_in_data_o,
    output fft_tag_t  fft_in_tag_o
);

  `include "bul_assert.svh"

  localparam int unsigned ProductW = 2 * FftW;
  localparam int unsigned WideW = ProductW + 1;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned HalfW = FftW / 2;
  localparam int unsigned PartialW = FftW + HalfW + 1;
  localparam int unsigned Stages = 8;
  localparam logic [FftIndexW-1:0] LastIndex = '1;
  localparam logic signed [FftW-1:0] ReplicaOne = 16'sd1;
  localparam logic signed [FftW-1:0] FftMax = 16'sd32767;
  localparam logic [BitsW-1:0] InverseBitsLimit = 5'd13;

  typedef struct packed {
    dp_op_kind_e kind;
    logic first;
    logic odd;
    logic chip;
    logic [ShiftW-1:0] shift;
    fft_tag_t tag;
  } stage_t;

  typedef struct packed {
    logic signed [PartialW-1:0] high;
    logic signed [PartialW-1:0] low;
  } partial_t;

  // Sequencer
  logic feeding_q;
  logic [FftIndexW-1:0] index_q;
  dp_op_kind_e kind_q;
  logic lane_q;
  logic sum_bank_q;
  logic spectrum_bank_q;
  logic code_bank_q;
  logic signed [5:0] rotate_q;
  logic [ShiftW-1:0] shift_q;
  fft_tag_t tag_q;
  logic [SeqW-1:0] seq_q;
  logic load;
  logic replica_ready;
  logic frame_end;

  // Tag of the head operation
  logic [BitsW-1:0] sum_bits;
  logic [BitsW-1:0] product_bits;
  logic [ShiftW-1:0] product_shift;
  fft_tag_t head_tag;
  logic [ShiftW-1:0] head_shift;

  // Pipeline
  logic chip;
  logic [Stages-1:1] valid_q;
  stage_t [Stages:1] stage_q;
  fft_cplx_t plain_q3;
  fft_cplx_t plain_q4;
  fft_cplx_t plain_q5;
  fft_cplx_t plain_q6;
  fft_cplx_t plain_q7;
  partial_t rr_partial_q;
  partial_t ii_partial_q;
  partial_t ri_partial_q;
  partial_t ir_partial_q;
  fft_cplx_t spectrum_q3;
  fft_cplx_t code_q3;
  logic signed [ProductW-1:0] rr_q;
  logic signed [ProductW-1:0] ii_q;
  logic signed [ProductW-1:0] ri_q;
  logic signed [ProductW-1:0] ir_q;
  logic signed [WideW-1:0] product_re_q;
  logic signed [WideW-1:0] product_im_q;
  logic signed [WideW-1:0] rounded_re_q;
  logic signed [WideW-1:0] rounded_im_q;
  fft_cplx_t plain_f2;
  logic [FftW-1:0] sum_half;
  logic [FftW-1:0] sum_half_other;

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

  // Split b as high * 2^8 + low with a signed high and an unsigned low byte
  function automatic partial_t partial_products(input logic signed [FftW-1:0] a,
                                                input logic signed [FftW-1:0] b);
    logic signed [HalfW-1:0] high;
    logic signed [  HalfW:0] low;
    high = b[FftW-1:HalfW];
    low  = {1'b0, b[HalfW-1:0]};
    return '{high: PartialW'(a * high), low: PartialW'(a * low)};
  endfunction

  function automatic logic signed [ProductW-1:0] join_partials(input partial_t partial);
    return (ProductW'(partial.high) <<< HalfW) + ProductW'(partial.low);
  endfunction

  function automatic logic signed [WideW-1:0] round_shift(input logic signed [WideW-1:0] value,
                                                          input logic [ShiftW-1:0] shift);
    logic signed [WideW:0] biased;
    if (shift == '0) begin
      return value;
    end
    biased = (WideW + 1)'(value) + ((WideW + 1)'(1) <<< (shift - 1'b1));
    return WideW'(biased >>> shift);
  endfunction

  function automatic logic signed [FftW-1:0] limit(input logic signed [WideW-1:0] value);
    if (value > WideW'(FftMax)) begin
      return FftMax;
    end else if (value < -WideW'(FftMax)) begin
      return -FftMax;
    end
    return value[FftW-1:0];
  endfunction

  // Unused operation fields
  logic unused_fields;
  assign unused_fields = ^{head_op_i, sum_bits[BitsW-1]};

  // Work out the frame tag before the frame starts
  assign sum_bits = bit_count(sum_max_i[head_op_i.sum_lane][head_op_i.sum_bank]);
  assign product_bits = spectrum_bits_i[head_op_i.spectrum_bank] +
      code_bits_i[head_op_i.code_bank] + 1'b1;
  assign product_shift = product_bits > InverseBitsLimit ?
      ShiftW'(product_bits - InverseBitsLimit) : '0;

  always_comb begin
    head_tag = '0;
    head_shift = '0;
    head_tag.user = {epoch_i, {(16 - EpochW - SeqW) {1'b0}}, seq_q};
    case (head_op_i.kind)
      DpOpCode: begin
        head_tag.mag_bits = 4'd1;
      end
      DpOpForward: begin
        head_tag.mag_bits = sum_bits[3:0];
      end
      default: begin
        head_tag.inverse = 1'b1;
        head_tag.mag_bits = product_bits > InverseBitsLimit ? 4'd13 : 4'(product_bits);
        head_tag.exponent = spectrum_exponent_i[head_op_i.spectrum_bank] +
            code_exponent_i[head_op_i.code_bank] + FftExpW'(product_shift);
        head_shift = product_shift;
      end
    endcase
  end

  // Start the next frame in the clock after the last sample of the previous one
  assign frame_end = feeding_q && index_q == LastIndex;
  assign load = head_valid_i && !hold_i && (!feeding_q || frame_end) && replica_ready;
  assign pop_o = load;
  assign start_seq_o = seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feeding_q <= 1'b0;
      index_q <= '0;
      kind_q <= DpOpCode;
      lane_q <= 1'b0;
      sum_bank_q <= 1'b0;
      spectrum_bank_q <= 1'b0;
      code_bank_q <= 1'b0;
      rotate_q <= '0;
      shift_q <= '0;
      tag_q <= '0;
      seq_q <= '0;
    end else if (load) begin
      feeding_q <= 1'b1;
      index_q <= '0;
      kind_q <= head_op_i.kind;
      lane_q <= head_op_i.sum_lane;
      sum_bank_q <= head_op_i.sum_bank;
      spectrum_bank_q <= head_op_i.spectrum_bank;
      code_bank_q <= head_op_i.code_bank;
      rotate_q <= head_op_i.rotate_bins;
      shift_q <= head_shift;
      tag_q <= head_tag;
      seq_q <= seq_q + 1'b1;
    end else if (feeding_q) begin
      index_q <= index_q + 1'b1;
      if (frame_end) begin
        feeding_q <= 1'b0;
      end
    end
  end

  assign busy_o = feeding_q;
  assign forward_fed_o = frame_end && kind_q == DpOpForward;
  assign forward_fed_bank_o = sum_bank_q;

  // Issue the memory reads of sample index_q
  assign feed_req_o = feeding_q && kind_q == DpOpForward && !index_q[0];
  assign feed_lane_o = lane_q;
  assign feed_bank_o = sum_bank_q;
  assign feed_addr_o = index_q[FftIndexW-1:1];
  assign spectrum_read_o = feeding_q && kind_q == DpOpInverse;
  assign spectrum_bank_o = spectrum_bank_q;
  assign spectrum_index_o = index_q - FftIndexW'(rotate_q);
  assign code_read_o = feeding_q && kind_q == DpOpInverse;
  assign code_bank_o = code_bank_q;
  assign code_index_o = index_q;

  bul_search_replica u_replica (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .prepare_i(head_valid_i && head_op_i.kind == DpOpCode),
      .phase_i  (head_op_i.replica_phase),
      .flush_i  (hold_i),
      .ready_o  (replica_ready),
      .start_i  (load),
      .prn_i    (head_op_i.prn),
      .step_i   (feeding_q),
      .chip_o   (chip)
  );

  // Carry the control through eight stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:1], feeding_q};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[1] <= '{
        kind: kind_q,
        first: index_q == '0,
        odd: index_q[0],
        chip: chip,
        shift: shift_q,
        tag: tag_q
    };
    for (int s = 2; s <= Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  // Stage 2: registered memory data
  assign sum_half = stage_q[2].odd ? feed_rdata_i[47:32] : feed_rdata_i[15:0];
  assign sum_half_other = stage_q[2].odd ? feed_rdata_i[63:48] : feed_rdata_i[31:16];

  always_comb begin
    if (stage_q[2].kind == DpOpForward) begin
      plain_f2.re = sum_half;
      plain_f2.im = sum_half_other;
    end else begin
      plain_f2.re = stage_q[2].chip ? -ReplicaOne : ReplicaOne;
      plain_f2.im = '0;
    end
  end

  // Stage 3: register the bank-selected operands
  always_ff @(posedge clk_i) begin
    plain_q3 <= plain_f2;
    spectrum_q3 <= spectrum_data_i;
    code_q3 <= code_data_i;
  end

  // Stage 4: eight partial products
  always_ff @(posedge clk_i) begin
    plain_q4 <= plain_q3;
    rr_partial_q <= partial_products(spectrum_q3.re, code_q3.re);
    ii_partial_q <= partial_products(spectrum_q3.im, code_q3.im);
    ri_partial_q <= partial_products(spectrum_q3.re, code_q3.im);
    ir_partial_q <= partial_products(spectrum_q3.im, code_q3.re);
  end

  // Stage 5: four products
  always_ff @(posedge clk_i) begin
    plain_q5 <= plain_q4;
    rr_q <= join_partials(rr_partial_q);
    ii_q <= join_partials(ii_partial_q);
    ri_q <= join_partials(ri_partial_q);
    ir_q <= join_partials(ir_partial_q);
  end

  // Stage 6: sums
  always_ff @(posedge clk_i) begin
    plain_q6 <= plain_q5;
    product_re_q <= WideW'(rr_q) - WideW'(ii_q);
    product_im_q <= WideW'(ri_q) + WideW'(ir_q);
  end

  // Stage 7: round by the frame shift
  always_ff @(posedge clk_i) begin
    plain_q7 <= plain_q6;
    rounded_re_q <= round_shift(product_re_q, stage_q[6].shift);
    rounded_im_q <= round_shift(product_im_q, stage_q[6].shift);
  end

  // Stage 8: FFT input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fft_in_valid_o <= 1'b0;
      fft_in_first_o <= 1'b0;
    end else begin
      fft_in_valid_o <= valid_q[7];
      fft_in_first_o <= valid_q[7] && stage_q[7].first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[7].kind == DpOpInverse) begin
      fft_in_data_o.re <= limit(rounded_re_q);
      fft_in_data_o.im <= limit(rounded_im_q);
    end else begin
      fft_in_data_o <= plain_q7;
    end
    fft_in_tag_o <= stage_q[7].tag;
  end

  `BUL_ASSERT(LoadOnlyAtBoundary, !load || !feeding_q || frame_end, clk_i, rst_ni)
  `BUL_ASSERT(
      InverseWithinBound,
      !(valid_q[7] && stage_q[7].kind == DpOpInverse) || (rounded_re_q <= WideW'(8192) && rounded_re_q >= -WideW'(8192) && rounded_im_q <= WideW'(8192) && rounded_im_q >= -WideW'(8192)),
      clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(FftValidKnown, fft_in_valid_o, clk_i, rst_ni)

endmodule
