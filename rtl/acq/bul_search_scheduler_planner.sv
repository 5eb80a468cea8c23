// Search scheduler grid and pass planner

module bul_search_scheduler_planner
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                        start_i,
    input  logic                        clear_i,
    input  logic                        assisted_i,
    input  logic          [NumPrns-1:0] prn_set_i,
    input  logic          [        3:0] fine_steps_i,
    input  logic          [       15:0] fine_step_hz_i,
    input  logic          [       15:0] cold_range_hz_i,
    output logic                        assist_read_o,
    output logic          [   PrnW-1:0] assist_prn_o,
    // The enable bit is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  assist_entry_t               assist_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  databit_plan_t [NumPrns-1:0] databit_plan_i,

    // Verification jobs around the candidates that passed the check
    input logic                                 verify_i,
    input logic        [NumPrns-1:0]            verify_set_i,
    input logic signed [NumPrns-1:0][  HzW-1:0] verify_doppler_i,
    input logic        [NumPrns-1:0][CellW-1:0] verify_cell_i,
    input logic        [       15:0]            verify_step_hz_i,
    input logic        [        3:0]            verify_steps_i,

    input  logic        [ RingPtrW-1:0] result_ptr_i,
    output pass_desc_t  [RingDepth-1:0] ring_o,
    output logic        [ RingPtrW-1:0] write_ptr_o,
    output logic signed [      HzW-1:0] fine_step_hz_o,
    output logic        [     NcoW-1:0] fine_step_word_o,
    output logic                        done_o
);

  `include "bul_assert.svh"

  typedef enum logic [3:0] {
    PlanIdle,
    PlanPick,
    PlanRead,
    PlanTarget,
    PlanCoarse,
    PlanQuotient,
    PlanShape,
    PlanSelect,
    PlanVerify,
    PlanBase,
    PlanEmit,
    PlanDone
  } plan_state_e;

  localparam int unsigned VerifyHalfCells = 32;
  localparam logic [3:0] VerifyCellsLog2 = 4'd6;

  localparam int unsigned TargetW = 18;
  localparam int unsigned ScaleW = 20;
  localparam int unsigned SliceW = 7;
  localparam int unsigned PartialW = ScaleW + SliceW + 1;
  localparam int unsigned PairW = ScaleW + 2 * SliceW + 1;
  localparam int unsigned WordSumW = 48;
  localparam int unsigned ScaleStep = 0;
  localparam int unsigned ScaleBase = 1;
  localparam logic signed [SliceW:0] WordPerHzSlice[4] = '{
      (SliceW + 1)'(FineWordPerHz[6:0]),
      (SliceW + 1)'(FineWordPerHz[13:7]),
      (SliceW + 1)'(FineWordPerHz[20:14]),
      (SliceW + 1)'(FineWordPerHz[27:21])
  };
  localparam int unsigned BaseWait = 4;
  localparam int unsigned SpreadW = 20;

  plan_state_e state_q, state_d;
  logic assisted_q;
  logic verify_q;
  logic signed [HzW-1:0] verify_span_hz_q;
  logic [FineCountW-1:0] verify_fine;
  logic [NumPrns-1:0] remaining_q, remaining_d;
  logic [PrnW-1:0] prn_q, prn_d;
  logic [PrnW-1:0] lowest_prn;
  logic [NumPrns-1:0] lowest_select;
  logic [NumPrns-1:0] pick_select_q;
  databit_plan_t databit_plan;
  databit_plan_t databit_plan_q;
  logic signed [HzW-1:0] verify_doppler_q;
  logic [CellW-1:0] verify_cell_q;
  logic signed [15:0] doppler_center_q;
  logic [CellW-1:0] code_center_q;
  logic [CellW-1:0] code_half_width_q;
  logic signed [HzW-1:0] verify_doppler;
  logic [CellW-1:0] verify_cell;
  logic signed [15:0] doppler_center;
  logic [CellW-1:0] code_center;
  logic [CellW-1:0] code_half_width;

  logic [TargetW-1:0] target_q, target_d;
  logic [TargetW-1:0] count_acc_q, count_acc_d;
  logic [CoarseW-1:0] count_q, count_d;
  logic [CoarseW-1:0] count_limit;
  logic [CoarseW-1:0] coarse_total_q, coarse_total_d;
  logic [CoarseW-1:0] coarse_half_q, coarse_half_d;
  logic [3:0] cells_log2_q, cells_log2_d;
  logic [CellW-1:0] window_start_q, window_start_d;
  logic [CoarseW-1:0] bins_per_pass_q, bins_per_pass_d;
  logic [CoarseW:0] quotient_acc_q, quotient_acc_d;
  logic [CoarseW-1:0] quotient_q, quotient_d;
  logic [FineCountW-1:0] fine_total;
  logic [FineCountW-1:0] fine_per_pass_q, fine_per_pass_d;
  logic [CoarseW-1:0] coarse_per_pass_q, coarse_per_pass_d;
  logic signed [HzW-1:0] step_hz;
  logic [15:0] step_hz_q;
  logic [2:0] base_wait_q, base_wait_d;
  logic [1:0] base_bit;
  logic signed [HzW-1:0] group_step_hz_q;
  logic [NcoW-1:0] group_step_word_q;
  logic signed [ScaleW-1:0] base_hz_q;
  logic signed [ScaleW-1:0] scale_in[2];
  logic signed [PartialW-1:0] partial_q[2][4];
  logic signed [PairW-1:0] pair_q[2][2];
  logic signed [WordSumW-1:0] word_sum[2];
  logic [NcoW-1:0] word_q[2];
  logic signed [HzW-1:0] d0_q, d0_d;
  logic signed [HzW-1:0] center_hz_q;
  logic [SpreadW-1:0] fine_spread_hz_q;
  logic [FineCountW-1:0] fine_less_q;
  logic signed [HzW-1:0] edge_hz_q;
  logic signed [HzW-1:0] half_span_hz_q;
  logic [NcoW-1:0] step_word;
  logic [NcoW-1:0] base_word;
  logic [NcoW-1:0] word_group_q, word_group_d;
  logic signed [HzW-1:0] doppler_group_q, doppler_group_d;
  logic signed [HzW-1:0] fine_group_hz_q, fine_group_hz_d;
  logic [NcoW-1:0] fine_group_word_q, fine_group_word_d;
  logic [FineCountW-1:0] fine_index_q, fine_index_d;
  logic [CoarseW:0] coarse_index_q, coarse_index_d;

  pass_desc_t [RingDepth-1:0] ring_q;
  logic [RingPtrW-1:0] write_ptr_q;
  logic ring_full;
  logic emit;
  pass_desc_t desc;
  pass_desc_t desc_q;
  logic desc_fresh_q;

  logic [FineCountW-1:0] fine_left;
  logic [CoarseW:0] coarse_left;
  logic [FineCountW-1:0] fine_count;
  logic [CoarseW-1:0] coarse_count;
  logic fine_group_last;
  logic coarse_group_last;
  logic signed [HzW-1:0] doppler_first;
  logic signed [HzW-1:0] fine_base_hz;
  logic [CellW:0] double_half_width;
  logic [FineCountW-1:0] fine_fit;
  logic signed [CoarseW:0] rotate_last;

  // Pick the lowest remaining PRN
  always_comb begin
    lowest_prn = '0;
    for (int unsigned p = NumPrns; p > 0; p--) begin
      if (remaining_q[p-1]) begin
        lowest_prn = PrnW'(p - 1);
      end
    end
  end

  // Select the entries of the picked PRN through a registered one-hot pick.
  // A binary PRN select would drive every bit of every entry mux.
  assign lowest_select = remaining_q & (~remaining_q + 1'b1);

  always_comb begin
    databit_plan = '0;
    verify_doppler = '0;
    verify_cell = '0;
    for (int unsigned p = 0; p < NumPrns; p++) begin
      databit_plan = databit_plan |
          (databit_plan_i[p] & {$bits(databit_plan_t) {pick_select_q[p]}});
      verify_doppler = verify_doppler | (verify_doppler_i[p] & {HzW{pick_select_q[p]}});
      verify_cell = verify_cell | (verify_cell_i[p] & {CellW{pick_select_q[p]}});
    end
  end

  // Register the picked PRN's entries a clock after the one-hot pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      databit_plan_q <= '0;
      verify_doppler_q <= '0;
      verify_cell_q <= '0;
    end else begin
      databit_plan_q <= databit_plan;
      verify_doppler_q <= verify_doppler;
      verify_cell_q <= verify_cell;
    end
  end

  // Hold the picked entry for the grid steps after the Doppler window is read
  assign doppler_center = doppler_center_q;
  assign code_center = code_center_q;
  assign code_half_width = code_half_width_q;
  assign verify_fine = FineCountW'({verify_steps_i, 1'b1});
  assign fine_total = verify_q ? verify_fine :
      (fine_steps_i == '0) ? FineCountW'(1) : FineCountW'(fine_steps_i);
  assign step_hz = HzW'(signed'({1'b0, step_hz_q}));
  assign count_limit = assisted_q ? MaxCoarse : MaxColdHalfCoarse;
  assign double_half_width = {code_half_width, 1'b0};

  // Round the fine NCO words over three clocks
  assign fine_base_hz = d0_q + CoarseHz * hz_count(coarse_half_q);
  assign scale_in[ScaleStep] = ScaleW'(step_hz);
  assign scale_in[ScaleBase] = base_hz_q;

  // Multiply by four 7-bit slices of the constant, add the slices back in two clocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_hz_q <= '0;
      base_hz_q <= '0;
      for (int unsigned w = 0; w < 2; w++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          partial_q[w][k] <= '0;
        end
        pair_q[w][0] <= '0;
        pair_q[w][1] <= '0;
        word_q[w] <= '0;
      end
    end else begin
      if (start_i && (state_q == PlanIdle || state_q == PlanDone)) begin
        step_hz_q <= verify_i ? verify_step_hz_i : fine_step_hz_i;
      end
      base_hz_q <= ScaleW'(fine_base_hz);
      for (int unsigned w = 0; w < 2; w++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          partial_q[w][k] <= scale_in[w] * WordPerHzSlice[k];
        end
        for (int unsigned h = 0; h < 2; h++) begin
          pair_q[w][h] <= (PairW'(partial_q[w][2*h+1]) <<< SliceW) + PairW'(partial_q[w][2*h]);
        end
        word_q[w] <= $unsigned(NcoW'(word_sum[w] >>> 16));
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < 2; w++) begin
      word_sum[w] = (WordSumW'(pair_q[w][1]) <<< (2 * SliceW)) + WordSumW'(pair_q[w][0]) +
          WordSumW'(RoundShift16);
    end
  end

  assign step_word = word_q[ScaleStep];
  assign base_word = word_q[ScaleBase];

  // Prepare the terms of the low Doppler edge while the grid is counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_select_q <= '0;
      doppler_center_q <= '0;
      code_center_q <= '0;
      code_half_width_q <= '0;
      group_step_hz_q <= '0;
      group_step_word_q <= '0;
      center_hz_q <= '0;
      fine_spread_hz_q <= '0;
      fine_less_q <= '0;
      edge_hz_q <= '0;
      half_span_hz_q <= '0;
    end else begin
      if (state_q == PlanPick) begin
        pick_select_q <= lowest_select;
      end
      if (state_q == PlanTarget) begin
        doppler_center_q <= assist_entry_i.doppler_center_hz;
        code_center_q <= assist_entry_i.code_center;
        code_half_width_q <= assist_entry_i.code_half_width;
      end

      // Double the group steps on every wait clock, from one fine step
      if (state_q == PlanBase) begin
        group_step_hz_q   <= group_step_hz_q <<< 1;
        group_step_word_q <= group_step_word_q << 1;
      end else begin
        group_step_hz_q   <= step_hz;
        group_step_word_q <= step_word;
      end

      // Form the fine spread (F - 1) s
      fine_less_q <= fine_total - 1'b1;
      fine_spread_hz_q <= step_hz_q * SpreadW'(fine_less_q);

      // Centre the fine bins on each coarse index and the coarse indices on c
      if (state_q == PlanCoarse) begin
        center_hz_q <= assisted_q ? HzW'(doppler_center) : 32'sd0;
      end
      if (state_q == PlanQuotient) begin
        edge_hz_q <= center_hz_q - $signed(HzW'(fine_spread_hz_q >> 1));
        half_span_hz_q <= HalfCoarseHz * hz_count(coarse_total_q - 1'b1);
      end
    end
  end

  // Multiply the group steps by the fine groups one bit per wait clock
  assign base_bit = 2'(3'(BaseWait) - base_wait_q);

  // Shape the pass at the group cursor
  assign fine_left = fine_total - fine_index_q;
  assign coarse_left = (CoarseW + 1)'(coarse_total_q) - coarse_index_q;
  assign fine_count = (fine_left < fine_per_pass_q) ? fine_left : fine_per_pass_q;
  assign coarse_count = (coarse_left < (CoarseW + 1)'(coarse_per_pass_q)) ?
      CoarseW'(coarse_left) : coarse_per_pass_q;
  assign fine_group_last = (fine_left <= fine_per_pass_q);
  assign coarse_group_last = (coarse_left <= (CoarseW + 1)'(coarse_per_pass_q));
  assign doppler_first = doppler_group_q + CoarseHz * hz_count(coarse_index_q[CoarseW-1:0]);

  always_comb begin
    desc = '0;
    desc.bits = databit_plan_q;
    desc.verify = verify_q;
    desc.prn = prn_q;
    desc.job_first = (fine_index_q == '0) && (coarse_index_q == '0);
    desc.job_last = fine_group_last && coarse_group_last;
    desc.command_last = desc.job_last && (remaining_q == '0);
    desc.cells_log2 = cells_log2_q;
    desc.window_start = window_start_q;
    desc.fine_count = fine_count;
    desc.coarse_count = coarse_count;
    desc.num_bins = (BinSlotW + 1)'({1'b0, fine_count} * coarse_count);
    desc.rotate_first = $signed(coarse_half_q - coarse_index_q[CoarseW-1:0]);
    desc.doppler_first = doppler_first;
    desc.doppler_sum_first = doppler_first + CoarseHz * hz_count((coarse_count - 6'd1) >> 1);
    desc.fine_word_first = word_group_q;
  end

  assign rotate_last = $signed(
      {desc_q.rotate_first[CoarseW-1], desc_q.rotate_first}
  ) - $signed(
      {1'b0, desc_q.coarse_count}
  ) + 7'sd1;

  assign ring_full = ((write_ptr_q - result_ptr_i) == RingPtrW'(RingDepth));
  assign emit = (state_q == PlanEmit) && desc_fresh_q && !ring_full && !clear_i;

  // Register the pass one clock before it is written. The register is fresh
  // after a clock in the emit state without a write, so at most every other
  // clock writes a pass.
  always_ff @(posedge clk_i) begin
    desc_q <= desc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_fresh_q <= 1'b0;
    end else begin
      desc_fresh_q <= (state_q == PlanEmit) && !emit && !clear_i;
    end
  end

  // Fit fine groups into the pass, even when split
  always_comb begin
    fine_fit = (quotient_q < CoarseW'(fine_total)) ? FineCountW'(quotient_q) : fine_total;
    if (fine_fit < fine_total && fine_fit >= 5'd2) begin
      fine_fit[0] = 1'b0;
    end
  end

  always_comb begin
    state_d = state_q;
    remaining_d = remaining_q;
    prn_d = prn_q;
    target_d = target_q;
    count_acc_d = count_acc_q;
    count_d = count_q;
    coarse_total_d = coarse_total_q;
    coarse_half_d = coarse_half_q;
    cells_log2_d = cells_log2_q;
    window_start_d = window_start_q;
    bins_per_pass_d = bins_per_pass_q;
    quotient_acc_d = quotient_acc_q;
    quotient_d = quotient_q;
    fine_per_pass_d = fine_per_pass_q;
    coarse_per_pass_d = coarse_per_pass_q;
    d0_d = d0_q;
    base_wait_d = base_wait_q;
    word_group_d = word_group_q;
    doppler_group_d = doppler_group_q;
    fine_group_hz_d = fine_group_hz_q;
    fine_group_word_d = fine_group_word_q;
    fine_index_d = fine_index_q;
    coarse_index_d = coarse_index_q;

    case (state_q)
      PlanIdle: begin
        if (start_i) begin
          remaining_d = verify_i ? verify_set_i : prn_set_i;
          state_d = PlanPick;
        end
      end

      // Start a job on the lowest remaining PRN
      PlanPick: begin
        if (remaining_q == '0) begin
          state_d = PlanDone;
        end else begin
          prn_d = lowest_prn;
          remaining_d = remaining_q & ~(32'd1 << lowest_prn);
          state_d = verify_q ? PlanSelect : PlanRead;
        end
      end

      // Wait for the assistance entry that the pick reads
      PlanRead: begin
        state_d = PlanTarget;
      end

      // Take the Doppler window of the picked PRN two clocks after the pick
      PlanTarget: begin
        target_d = assisted_q ? TargetW'({assist_entry_i.doppler_half_width_hz, 1'b0}) :
            TargetW'(cold_range_hz_i);
        count_acc_d = '0;
        count_d = '0;
        state_d = PlanCoarse;
      end

      // Count the 1 kHz coarse cells of the Doppler window
      PlanCoarse: begin
        if (count_acc_q < target_q && count_q < count_limit) begin
          count_acc_d = count_acc_q + 18'd1000;
          count_d = count_q + 1'b1;
        end else begin
          coarse_total_d = assisted_q ? count_q : CoarseW'({count_q, 1'b0});
          if (coarse_total_d == '0) begin
            coarse_total_d = CoarseW'(1);
          end
          coarse_half_d = (coarse_total_d - 1'b1) >> 1;
          if (!assisted_q) begin
            cells_log2_d   = 4'd11;
            window_start_d = '0;
          end else begin
            cells_log2_d = 4'd11;
            for (int unsigned l = 10; l >= 6; l--) begin
              if (double_half_width <= (CellW + 1)'(32'd1 << l)) begin
                cells_log2_d = 4'(l);
              end
            end
            window_start_d = code_center - CellW'(12'd1 << (cells_log2_d - 4'd1));
          end
          bins_per_pass_d = (cells_log2_d <= 4'd6) ? MaxCoarse : (6'd1 << (4'd11 - cells_log2_d));
          quotient_acc_d = (CoarseW + 1)'(coarse_total_d);
          quotient_d = '0;
          state_d = PlanQuotient;
        end
      end

      // Divide the pass bins by the coarse count
      PlanQuotient: begin
        if (quotient_acc_q <= (CoarseW + 1)'(bins_per_pass_q)) begin
          quotient_acc_d = quotient_acc_q + (CoarseW + 1)'(coarse_total_q);
          quotient_d = quotient_q + 1'b1;
        end else begin
          state_d = PlanShape;
        end
      end

      // Choose the pass shape and the low Doppler edge
      PlanShape: begin
        if (quotient_q != '0) begin
          coarse_per_pass_d = coarse_total_q;
          fine_per_pass_d   = fine_fit;
        end else begin
          coarse_per_pass_d = bins_per_pass_q;
          fine_per_pass_d   = FineCountW'(1);
        end
        d0_d = edge_hz_q - half_span_hz_q;
        fine_group_hz_d = '0;
        fine_group_word_d = '0;
        base_wait_d = 3'(BaseWait);
        state_d = PlanBase;
      end

      // Wait for the candidate's registered entries
      PlanSelect: begin
        state_d = PlanVerify;
      end

      // One pass of 2V + 1 fine hypotheses and one coarse shift around the candidate
      PlanVerify: begin
        coarse_total_d = CoarseW'(1);
        coarse_half_d = '0;
        cells_log2_d = VerifyCellsLog2;
        window_start_d = verify_cell_q - CellW'(VerifyHalfCells);
        coarse_per_pass_d = CoarseW'(1);
        fine_per_pass_d = verify_fine;
        d0_d = verify_doppler_q - verify_span_hz_q;
        fine_group_hz_d = '0;
        fine_group_word_d = '0;
        base_wait_d = 3'(BaseWait);
        state_d = PlanBase;
      end

      // Wait for the base fine word, then clear the group cursor
      PlanBase: begin
        if (base_wait_q != '0) begin
          base_wait_d = base_wait_q - 1'b1;
          if (fine_per_pass_q[{1'b0, base_bit}] && !verify_q) begin
            fine_group_hz_d   = fine_group_hz_q + group_step_hz_q;
            fine_group_word_d = fine_group_word_q + group_step_word_q;
          end
        end else begin
          word_group_d = base_word;
          doppler_group_d = d0_q;
          fine_index_d = '0;
          coarse_index_d = '0;
          state_d = PlanEmit;
        end
      end

      // Write one pass every other clock while the ring has room
      PlanEmit: begin
        if (emit) begin
          if (!coarse_group_last) begin
            coarse_index_d = coarse_index_q + (CoarseW + 1)'(coarse_per_pass_q);
          end else begin
            coarse_index_d = '0;
            fine_index_d = fine_index_q + fine_per_pass_q;
            doppler_group_d = doppler_group_q + fine_group_hz_q;
            word_group_d = word_group_q + fine_group_word_q;
            if (fine_group_last) begin
              state_d = PlanPick;
            end
          end
        end
      end

      // Plan the verification jobs after the search jobs
      PlanDone: begin
        if (start_i) begin
          remaining_d = verify_i ? verify_set_i : prn_set_i;
          state_d = PlanPick;
        end
      end

      default: begin
        state_d = PlanIdle;
      end
    endcase

    if (clear_i) begin
      state_d = PlanIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PlanIdle;
      assisted_q <= 1'b0;
      verify_q <= 1'b0;
      verify_span_hz_q <= '0;
      remaining_q <= '0;
      prn_q <= '0;
      target_q <= '0;
      count_acc_q <= '0;
      count_q <= '0;
      coarse_total_q <= CoarseW'(1);
      coarse_half_q <= '0;
      cells_log2_q <= 4'd11;
      window_start_q <= '0;
      bins_per_pass_q <= CoarseW'(1);
      quotient_acc_q <= '0;
      quotient_q <= '0;
      fine_per_pass_q <= FineCountW'(1);
      coarse_per_pass_q <= CoarseW'(1);
      d0_q <= '0;
      base_wait_q <= '0;
      word_group_q <= '0;
      doppler_group_q <= '0;
      fine_group_hz_q <= '0;
      fine_group_word_q <= '0;
      fine_index_q <= '0;
      coarse_index_q <= '0;
      write_ptr_q <= '0;
    end else begin
      state_q <= state_d;
      if (start_i && (state_q == PlanIdle || state_q == PlanDone)) begin
        assisted_q <= assisted_i;
        verify_q   <= verify_i;
      end
      verify_span_hz_q <= HzW'(verify_step_hz_i * 20'(verify_steps_i));
      remaining_q <= remaining_d;
      prn_q <= prn_d;
      target_q <= target_d;
      count_acc_q <= count_acc_d;
      count_q <= count_d;
      coarse_total_q <= coarse_total_d;
      coarse_half_q <= coarse_half_d;
      cells_log2_q <= cells_log2_d;
      window_start_q <= window_start_d;
      bins_per_pass_q <= bins_per_pass_d;
      quotient_acc_q <= quotient_acc_d;
      quotient_q <= quotient_d;
      fine_per_pass_q <= fine_per_pass_d;
      coarse_per_pass_q <= coarse_per_pass_d;
      d0_q <= d0_d;
      base_wait_q <= base_wait_d;
      word_group_q <= word_group_d;
      doppler_group_q <= doppler_group_d;
      fine_group_hz_q <= fine_group_hz_d;
      fine_group_word_q <= fine_group_word_d;
      fine_index_q <= fine_index_d;
      coarse_index_q <= coarse_index_d;
      if (clear_i || (start_i && (state_q == PlanIdle || state_q == PlanDone))) begin
        write_ptr_q <= '0;
      end else if (emit) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end
  end

  // Store emitted passes
  always_ff @(posedge clk_i) begin
    if (emit) begin
      ring_q[write_ptr_q[RingIndexW-1:0]] <= desc_q;
    end
  end

  // Read the picked PRN's assistance entry in the clock of the pick
  assign assist_read_o = (state_q == PlanPick) && (remaining_q != '0) && !verify_q && !clear_i;
  assign assist_prn_o = lowest_prn;

  assign ring_o = ring_q;
  assign write_ptr_o = write_ptr_q;
  assign fine_step_hz_o = step_hz;
  assign fine_step_word_o = step_word;
  assign done_o = (state_q == PlanDone);

  `BUL_ASSERT(PlannerBaseRange, state_q != PlanBase || fine_base_hz == HzW'(ScaleW'(fine_base_hz)),
              clk_i, rst_ni)
  `BUL_ASSERT(PlannerGroupBits, state_q != PlanBase || verify_q || fine_per_pass_q < 5'd16, clk_i,
              rst_ni)
  `BUL_ASSERT(PlannerRingNoOverflow, !emit || !ring_full, clk_i, rst_ni)
  `BUL_ASSERT(PlannerBinsFit,
              !emit || (desc_q.num_bins != '0 && desc_q.num_bins <= {1'b0, MaxCoarse}), clk_i,
              rst_ni)
  `BUL_ASSERT(PlannerRotateRange,
              !emit || (desc_q.rotate_first <= 6'sd15 && (rotate_last >= -7'sd16)), clk_i, rst_ni)
  `BUL_ASSERT(PlannerFreshPass, !emit || desc_q == desc, clk_i, rst_ni)

endmodule
