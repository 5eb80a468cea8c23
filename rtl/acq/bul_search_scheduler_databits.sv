// Search scheduler data-bit reads and block coverage

module bul_search_scheduler_databits
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    // Phase: its PRNs, span start and blocks
    input logic [NumPrns-1:0] set_i,
    input logic [    MsW-1:0] time_tag_i,
    input logic [       15:0] span_ms_i,

    // Active data-bit table
    output logic                      databit_read_o,
    output logic           [PrnW-1:0] databit_prn_o,
    input  databit_entry_t            databit_entry_i,

    output databit_plan_t [NumPrns-1:0] plan_o,
    output logic          [NumPrns-1:0] covered_o,
    output logic                        done_o
);

  `include "bul_assert.svh"

  localparam int unsigned Stages = 8;
  localparam int unsigned OffsetW = 14;
  localparam int unsigned QuotientW = 10;
  localparam logic signed [MsW-1:0] NearestMs = 32'sd4095;
  localparam logic signed [MsW-1:0] FarthestMs = -32'sd4096;
  localparam logic [OffsetW-1:0] OffsetMs = 14'd4100;  // 205 bits of 20 ms
  localparam logic signed [QuotientW-1:0] OffsetBits = 10'sd205;
  localparam logic [OffsetW-1:0] BitReciprocal = 14'd3277;  // ceil(2^16 / 20)
  localparam logic [CellW:0] SamplesPerMs = 12'd2048;
  localparam logic [9:0] SpanLimit = 10'd1023;

  logic [NumPrns-1:0] remaining_q;
  logic walking_q;
  logic [PrnW-1:0] lowest_prn;
  logic read;

  // Read pipeline: PRN tags until the entry arrives, then the arithmetic
  logic [Stages-1:0] valid_q;
  logic [PrnW-1:0] prn_q[Stages];

  // Entry terms
  databit_entry_t entry_q;
  logic usable_q;
  logic [OffsetW-1:0] offset_q;
  logic [CellW-1:0] edge_sample_q[2];
  logic [BitCountW-1:0] count_q[2];
  logic [31:0] signs_q[2];
  logic [OffsetW-1:0] offset_r_q;
  logic usable_r_q;
  logic [29:0] product_q;
  logic [QuotientW-1:0] quotient;
  logic [4:0] rest;
  databit_plan_t start_q;
  logic [9:0] span_end;
  logic [9:0] span_end_q;
  logic signed [BitIndexW-1:0] last_bit_q;
  logic signed [BitIndexW-1:0] first_index_q[2];
  logic [BitCountW-1:0] cover_count_q[2];

  databit_plan_t [NumPrns-1:0] plan_q;
  logic [NumPrns-1:0] covered_q;

  // Pick the lowest PRN still to read
  always_comb begin
    lowest_prn = '0;
    for (int unsigned p = NumPrns; p > 0; p--) begin
      if (remaining_q[p-1]) begin
        lowest_prn = PrnW'(p - 1);
      end
    end
  end

  assign read = walking_q && (remaining_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      walking_q <= 1'b0;
      valid_q <= '0;
      for (int unsigned s = 0; s < Stages; s++) begin
        prn_q[s] <= '0;
      end
    end else if (clear_i) begin
      remaining_q <= '0;
      walking_q <= 1'b0;
      valid_q <= '0;
    end else begin
      // Follow the PRN set until a walk starts, so that the start only sets one flop
      if (!walking_q) begin
        remaining_q <= set_i;
      end else if (read) begin
        remaining_q <= remaining_q & ~(32'd1 << lowest_prn);
      end
      if (start_i) begin
        walking_q <= 1'b1;
      end
      if (walking_q && remaining_q == '0 && valid_q == '0) begin
        walking_q <= 1'b0;
      end

      // Tag each read with its PRN through the stages
      valid_q  <= {valid_q[Stages-2:0], read};
      prn_q[0] <= lowest_prn;
      for (int unsigned s = 1; s < Stages; s++) begin
        prn_q[s] <= prn_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit and position of the span's first sample
  // ---------------------------------------------------------------------------

  // Split T - edge_ms into 20 q + r, offset to a positive value for the reciprocal
  assign quotient = QuotientW'(product_q >> 16);
  assign rest = 5'(offset_r_q - OffsetW'(quotient) * OffsetW'(MsPerBit));

  // Blocks end in bit j + floor((ms + span - 1) / 20) for u = 0 ms and sample
  assign span_end = (span_ms_i > 16'(SpanLimit - 10'd20)) ? SpanLimit :
      10'(start_q.ms) + 10'(span_ms_i) - 10'(start_q.sample == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usable_q <= 1'b0;
      offset_q <= '0;
      offset_r_q <= '0;
      product_q <= '0;
      start_q <= '0;
      usable_r_q <= 1'b0;
      for (int unsigned s = 0; s < 2; s++) begin
        edge_sample_q[s] <= '0;
        count_q[s] <= '0;
        signs_q[s] <= '0;
      end
      entry_q <= '0;
      plan_q <= '0;
      covered_q <= '0;
      span_end_q <= '0;
      last_bit_q <= '0;
      for (int unsigned s = 0; s < 2; s++) begin
        first_index_q[s] <= '0;
        cover_count_q[s] <= '0;
      end
    end else begin
      // Register the entry two clocks after its read, before any arithmetic
      entry_q <= databit_entry_i;

      // Place the entry against the span's time tag
      begin
        logic signed [MsW-1:0] delta;
        logic [BitCountW-1:0] count;
        delta = $signed(time_tag_i - entry_q.edge_ms);
        count = (entry_q.bit_count > MaxBits) ? MaxBits : entry_q.bit_count;
        usable_q <= (delta <= NearestMs) && (delta >= FarthestMs) && (count != '0);
        offset_q <= OffsetW'(delta) + OffsetMs;
        edge_sample_q[0] <= entry_q.edge_sample;
        count_q[0] <= count;
        signs_q[0] <= entry_q.signs & ~({32{1'b1}} << count);
      end

      // Multiply by the reciprocal of 20
      product_q <= 30'(offset_q) * 30'(BitReciprocal);
      offset_r_q <= offset_q;
      usable_r_q <= usable_q;
      edge_sample_q[1] <= edge_sample_q[0];
      count_q[1] <= count_q[0];
      signs_q[1] <= signs_q[0];

      // Place the span's first sample in its bit, borrowing a bit for an edge inside ms 0
      start_q.count <= usable_r_q ? count_q[1] : '0;
      start_q.signs <= signs_q[1];
      if (edge_sample_q[1] == '0) begin
        start_q.index <= $signed(quotient) - OffsetBits;
        start_q.ms <= rest;
        start_q.sample <= '0;
      end else if (rest != '0) begin
        start_q.index <= $signed(quotient) - OffsetBits;
        start_q.ms <= rest - 1'b1;
        start_q.sample <= CellW'(SamplesPerMs - (CellW + 1)'(edge_sample_q[1]));
      end else begin
        start_q.index <= $signed(quotient) - OffsetBits - 1'b1;
        start_q.ms <= MsPerBit - 1'b1;
        start_q.sample <= CellW'(SamplesPerMs - (CellW + 1)'(edge_sample_q[1]));
      end

      // Store the PRN's plan, find the bit of the span's last sample, then
      // whether every block of the phase is covered
      if (valid_q[5]) begin
        plan_q[prn_q[5]] <= start_q;
        span_end_q <= span_end;
        first_index_q[0] <= start_q.index;
        cover_count_q[0] <= start_q.count;
      end
      if (valid_q[6]) begin
        last_bit_q <= first_index_q[0] + BitIndexW'(per_bit(span_end_q));
        first_index_q[1] <= first_index_q[0];
        cover_count_q[1] <= cover_count_q[0];
      end
      if (valid_q[7]) begin
        covered_q[prn_q[7]] <= (cover_count_q[1] != '0) && (first_index_q[1] >= 0) &&
            (last_bit_q < $signed({4'd0, cover_count_q[1]}));
      end
    end
  end

  assign databit_read_o = read;
  assign databit_prn_o = lowest_prn;
  assign plan_o = plan_q;
  assign covered_o = covered_q;
  assign done_o = !walking_q && !start_i;

  `BUL_ASSERT(DatabitsStartIdle, !start_i || !walking_q, clk_i, rst_ni)
  `BUL_ASSERT(DatabitsOneReadPerPrn, !read || remaining_q[lowest_prn], clk_i, rst_ni)
  `BUL_ASSERT(DatabitsRestRange, !valid_q[4] || rest < MsPerBit, clk_i, rst_ni)
  `BUL_ASSERT(DatabitsStartRange, !valid_q[5] || (start_q.ms < MsPerBit), clk_i, rst_ni)

endmodule
