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

    // bank state and the prepared tag of an inverse head
    input logic [NumLanes-1:0][NumBanks-1:0][MagW-1:0] sum_max_i,
    input logic head_product_bank_i,
    input logic [3:0] head_mag_bits_i,
    input logic signed [FftExpW-1:0] head_exponent_i,
    input logic [EpochW-1:0] epoch_i,

    // sum store read port
    output logic                feed_req_o,
    output logic                feed_lane_o,
    output logic                feed_bank_o,
    output logic [SumAddrW-1:0] feed_addr_o,
    input  logic [    MemW-1:0] feed_rdata_i,

    // product store read port
    output logic                      product_read_o,
    output logic                      product_bank_o,
    output logic      [FftIndexW-1:0] product_index_o,
    input  fft_cplx_t                 product_data_i,
    output logic                      product_half_read_o,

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

  localparam int unsigned Stages = 8;
  localparam logic [FftIndexW-1:0] LastIndex = '1;
  localparam logic [FftIndexW-1:0] HalfIndex = FftIndexW'(1024);
  localparam logic signed [FftW-1:0] ReplicaOne = 16'sd1;

  typedef struct packed {
    dp_op_kind_e kind;
    logic first;
    logic odd;
    logic chip;
    fft_tag_t tag;
  } stage_t;

  // Sequencer
  logic feeding_q;
  logic [FftIndexW-1:0] index_q;
  dp_op_kind_e kind_q;
  logic lane_q;
  logic sum_bank_q;
  logic product_bank_q;
  fft_tag_t tag_q;
  logic [SeqW-1:0] seq_q;
  logic load;
  logic replica_ready;
  logic frame_end;

  // Tag of the head operation
  logic [BitsW-1:0] sum_bits;
  fft_tag_t head_tag;

  // Pipeline
  logic chip;
  logic [Stages-1:1] valid_q;
  stage_t [Stages:1] stage_q;
  fft_cplx_t plain_f2;
  fft_cplx_t plain_q[Stages:3];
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

  // Unused operation fields
  logic unused_fields;
  assign unused_fields = ^{head_op_i, sum_bits[BitsW-1]};

  // Work out the frame tag before the frame starts
  assign sum_bits = bit_count(sum_max_i[head_op_i.sum_lane][head_op_i.sum_bank]);

  always_comb begin
    head_tag = '0;
    head_tag.user = {epoch_i, {(16 - EpochW - SeqW) {1'b0}}, seq_q};
    case (head_op_i.kind)
      DpOpCode: begin
        head_tag.mag_bits = 4'd1;
      end
      DpOpForward: begin
        head_tag.mag_bits = sum_bits[3:0];
      end
      default: begin
        head_tag.inverse  = 1'b1;
        head_tag.mag_bits = head_mag_bits_i;
        head_tag.exponent = head_exponent_i;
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
      product_bank_q <= 1'b0;
      tag_q <= '0;
      seq_q <= '0;
    end else if (load) begin
      feeding_q <= 1'b1;
      index_q <= '0;
      kind_q <= head_op_i.kind;
      lane_q <= head_op_i.sum_lane;
      sum_bank_q <= head_op_i.sum_bank;
      product_bank_q <= head_product_bank_i;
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
  assign product_read_o = feeding_q && kind_q == DpOpInverse;
  assign product_bank_o = product_bank_q;
  assign product_index_o = index_q;

  // The first macro of the product bank has been read in full
  assign product_half_read_o = product_read_o && index_q == HalfIndex;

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
    case (stage_q[2].kind)
      DpOpForward: begin
        plain_f2.re = sum_half;
        plain_f2.im = sum_half_other;
      end
      DpOpInverse: begin
        plain_f2 = product_data_i;
      end
      default: begin
        plain_f2.re = stage_q[2].chip ? -ReplicaOne : ReplicaOne;
        plain_f2.im = '0;
      end
    endcase
  end

  // Stages 3 to 7: delay to the FFT input register
  always_ff @(posedge clk_i) begin
    plain_q[3] <= plain_f2;
    for (int s = 4; s <= Stages; s++) begin
      plain_q[s] <= plain_q[s-1];
    end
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

  assign fft_in_data_o = plain_q[Stages];
  assign fft_in_tag_o  = stage_q[Stages].tag;

  `BUL_ASSERT(LoadOnlyAtBoundary, !load || !feeding_q || frame_end, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(FftValidKnown, fft_in_valid_o, clk_i, rst_ni)

endmodule
