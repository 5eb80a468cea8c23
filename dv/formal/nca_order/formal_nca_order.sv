// Accumulator read-modify-write order proof

module formal_nca_order
  import bul_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               abort_i,
    input logic               pass_valid_i,
    input nca_pass_t          pass_i,
    input logic               in_valid_i,
    input nca_sample_t        in_sample_i,
    input logic               result_ready_i,
    input logic        [31:0] any_data_i
);

  localparam int unsigned NumSlots = 2;
  localparam logic [NcaW-1:0] PowerMax = '1;

  logic pass_ready;
  logic result_valid;
  nca_bin_result_t result;
  logic pass_done;
  logic idle;

  bul_nca u_nca (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .pass_valid_i  (pass_valid_i),
      .pass_ready_o  (pass_ready),
      .pass_i        (pass_i),
      .in_valid_i    (in_valid_i),
      .in_sample_i   (in_sample_i),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready_i),
      .result_o      (result),
      .pass_done_o   (pass_done),
      .idle_o        (idle)
  );

  // Start in reset and stay out of it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Give pairs whose kept samples lie in different banks, as the FFT's
  // bit-reversed order puts the two samples of a pair 1,024 cells apart. The
  // accepted samples and their cells, blocks, powers and windows are cut
  // points of the proof script, so passes, bins and windows of any shape and
  // any boundary between passes are covered.
  always_comb begin
    if (rst_ni && u_nca.input_accept && u_nca.pair_phase_q) begin
      assume (!(u_nca.sample_d.keep && u_nca.even_q.keep &&
                u_nca.sample_d.addr[CellW-1] == u_nca.even_q.addr[CellW-1]));
    end
  end

  // Watch one cell, any of the 2,048
  logic [CellW-1:0] watch_cell_q;

  always_ff @(posedge clk_i) begin
    watch_cell_q <= watch_cell_q;
  end

  // Follow the value of the watched cell in arrival order. It starts as the
  // word in the bank and takes every value computed for the cell.
  logic [NcaW-1:0] cell_q;
  logic [NumSlots-1:0] hit;
  logic [NumSlots-1:0][NcaW-1:0] expected_old;
  logic [NumSlots-1:0][NcaW-1:0] expected_new;
  logic [NcaW:0] sum;

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      hit[k] = u_nca.s3_valid_q && u_nca.s3_q[k].keep && u_nca.s3_q[k].addr == watch_cell_q;
    end
    for (int k = 0; k < NumSlots; k++) begin
      expected_old[k] = (k == 1 && hit[0]) ? expected_new[0] : cell_q;
      sum = {1'b0, expected_old[k]} + {1'b0, u_nca.s3_q[k].power};
      if (u_nca.s3_q[k].first_block) begin
        expected_new[k] = u_nca.s3_q[k].power;
      end else if (sum[NcaW]) begin
        expected_new[k] = PowerMax;
      end else begin
        expected_new[k] = sum[NcaW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      cell_q <= NcaW'(watch_cell_q[CellW-1] ? u_nca.gen_bank[1].u_ram.word_q :
                                              u_nca.gen_bank[0].u_ram.word_q);
    end else if (hit[1]) begin
      cell_q <= expected_new[1];
    end else if (hit[0]) begin
      cell_q <= expected_new[0];
    end
  end

  // Check that every kept sample of the cell adds to the value before it
  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < NumSlots; k++) begin
        if (hit[k]) begin
          assert (u_nca.new_value[k] == expected_new[k]);
        end
      end
    end
  end

endmodule
