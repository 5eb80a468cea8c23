// Frame operation queue with the product stage

module bul_search_frame_queue
  import bul_pkg::*;
#(
    localparam int unsigned NumBanks = 2,
    localparam int unsigned BitsW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic hold_i,

    // operations in issue order
    input  logic   push_i,
    input  dp_op_t push_op_i,
    output logic   full_o,
    output logic   empty_o,

    // head towards the feed
    output logic                      head_valid_o,
    output dp_op_t                    head_op_o,
    input  logic                      pop_i,
    output logic                      head_product_bank_o,
    output logic        [        3:0] head_mag_bits_o,
    output logic signed [FftExpW-1:0] head_exponent_o,
    output logic                      busy_o,

    // bank state
    input logic [NumBanks-1:0][BitsW-1:0] spectrum_bits_i,
    input logic signed [NumBanks-1:0][FftExpW-1:0] spectrum_exponent_i,
    input logic [NumBanks-1:0][BitsW-1:0] code_bits_i,
    input logic signed [NumBanks-1:0][FftExpW-1:0] code_exponent_i,

    // spectrum and code store read ports
    output logic                      spectrum_read_o,
    output logic                      spectrum_bank_o,
    output logic      [FftIndexW-1:0] spectrum_index_o,
    input  fft_cplx_t                 spectrum_data_i,
    output logic                      code_read_o,
    output logic                      code_bank_o,
    output logic      [FftIndexW-1:0] code_index_o,
    input  fft_cplx_t                 code_data_i,

    // product store read port of the feed
    input  logic                      product_read_i,
    input  logic                      product_bank_i,
    input  logic      [FftIndexW-1:0] product_index_i,
    output fft_cplx_t                 product_data_o,
    input  logic                      product_half_read_i
);

  `include "bul_assert.svh"

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = 2;

  // Queue, entry head_q is the next frame to feed
  dp_op_t [Depth-1:0] queue_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [PtrW:0] count_q;

  // Product stage, one frame ahead of the feed in queue order
  logic [PtrW-1:0] prep_ptr_q;
  logic [PtrW:0] prep_count_q;
  logic [Depth-1:0] entry_ready_q;
  logic [Depth-1:0] entry_bank_q;
  logic [Depth-1:0][3:0] entry_mag_bits_q;
  logic signed [Depth-1:0][FftExpW-1:0] entry_exponent_q;
  logic [PtrW-1:0] prep_entry_q;
  logic product_bank_next_q;
  logic [NumBanks-1:0] product_claimed_q;
  // The product stage reads only the bank and rotation fields of its operation
  /* verilator lint_off UNUSEDSIGNAL */
  dp_op_t prep_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic prep_inverse;
  logic prep_pass;
  logic prep_start;
  logic prep_busy;
  logic prep_done;
  logic [3:0] prep_mag_bits;
  logic signed [FftExpW-1:0] prep_exponent;
  logic product_write;
  logic product_write_bank;
  logic [FftIndexW-1:0] product_write_index;
  fft_cplx_t product_write_data;

  // Keep the operations in issue order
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
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      queue_q[tail_q] <= push_op_i;
    end
  end

  assign full_o = count_q == (PtrW + 1)'(Depth);
  assign empty_o = count_q == '0;

  // Offer the head once the product stage has passed it, at once for a frame
  // without products
  assign head_op_o = queue_q[head_q];
  assign head_valid_o = !hold_i && (count_q != prep_count_q ? entry_ready_q[head_q] :
      prep_count_q != '0 && !prep_inverse);
  assign head_product_bank_o = entry_bank_q[head_q];
  assign head_mag_bits_o = entry_mag_bits_q[head_q];
  assign head_exponent_o = entry_exponent_q[head_q];

  // Form the products of Inverse and Leak frames in queue order. A frame may
  // start on a product bank whose previous frame the feed has read past its
  // first macro, because the stage writes several clocks behind its reads.
  assign prep_op = queue_q[prep_ptr_q];
  assign prep_inverse = prep_op.kind == DpOpInverse || prep_op.kind == DpOpLeak;
  assign prep_start = prep_count_q != '0 && prep_inverse && !prep_busy &&
      !product_claimed_q[product_bank_next_q] && !hold_i && !abort_i;
  assign prep_pass = prep_count_q != '0 && (!prep_inverse || prep_start) && !hold_i && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_ptr_q <= '0;
      prep_count_q <= '0;
      prep_entry_q <= '0;
      entry_ready_q <= '0;
      product_bank_next_q <= 1'b0;
      product_claimed_q <= '0;
    end else if (abort_i) begin
      prep_ptr_q <= '0;
      prep_count_q <= '0;
      entry_ready_q <= '0;
      product_bank_next_q <= 1'b0;
      product_claimed_q <= '0;
    end else begin
      if (prep_pass) begin
        prep_ptr_q <= prep_ptr_q + 1'b1;
        entry_ready_q[prep_ptr_q] <= !prep_inverse;
      end
      prep_count_q <= prep_count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(prep_pass);
      if (prep_start) begin
        prep_entry_q <= prep_ptr_q;
        product_bank_next_q <= !product_bank_next_q;
      end
      if (prep_done) begin
        entry_ready_q[prep_entry_q] <= 1'b1;
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (prep_start && product_bank_next_q == b[0]) begin
          product_claimed_q[b] <= 1'b1;
        end else if (product_half_read_i && product_bank_i == b[0]) begin
          product_claimed_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_start) begin
      entry_bank_q[prep_ptr_q] <= product_bank_next_q;
    end
    if (prep_done) begin
      entry_mag_bits_q[prep_entry_q] <= prep_mag_bits;
      entry_exponent_q[prep_entry_q] <= prep_exponent;
    end
  end

  bul_search_product_stage u_product (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (abort_i),
      .start_i              (prep_start),
      .start_spectrum_bank_i(prep_op.spectrum_bank),
      .start_code_bank_i    (prep_op.code_bank),
      .start_rotate_i       (prep_op.rotate_bins),
      .start_product_bank_i (product_bank_next_q),
      .busy_o               (prep_busy),
      .done_o               (prep_done),
      .done_mag_bits_o      (prep_mag_bits),
      .done_exponent_o      (prep_exponent),
      .spectrum_bits_i      (spectrum_bits_i),
      .spectrum_exponent_i  (spectrum_exponent_i),
      .code_bits_i          (code_bits_i),
      .code_exponent_i      (code_exponent_i),
      .spectrum_read_o      (spectrum_read_o),
      .spectrum_bank_o      (spectrum_bank_o),
      .spectrum_index_o     (spectrum_index_o),
      .spectrum_data_i      (spectrum_data_i),
      .code_read_o          (code_read_o),
      .code_bank_o          (code_bank_o),
      .code_index_o         (code_index_o),
      .code_data_i          (code_data_i),
      .product_write_o      (product_write),
      .product_bank_o       (product_write_bank),
      .product_index_o      (product_write_index),
      .product_data_o       (product_write_data)
  );

  bul_search_spectrum_store u_product_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (product_write),
      .write_bank_i (product_write_bank),
      .write_index_i(product_write_index),
      .write_data_i (product_write_data),
      .read_i       (product_read_i),
      .read_bank_i  (product_bank_i),
      .read_index_i (product_index_i),
      .read_data_o  (product_data_o)
  );

  assign busy_o = prep_busy;

  `BUL_ASSERT(PushNotFull, !push_i || !full_o, clk_i, rst_ni)
  `BUL_ASSERT(PopWhenReady, !pop_i || head_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(ProductsBehindTail, prep_count_q <= count_q, clk_i, rst_ni)
  `BUL_ASSERT(ClaimedBankRead, !product_half_read_i || product_claimed_q[product_bank_i], clk_i,
              rst_ni)
  `BUL_ASSERT_KNOWN(HeadValidKnown, head_valid_o, clk_i, rst_ni)

endmodule
