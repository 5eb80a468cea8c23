// Correlator lane replica, accumulators and dump registers

module bul_corr_lane_accum
  import bul_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    parameter int unsigned NumTaps = 5,
    parameter int unsigned TapPhaseW = 6,
    parameter int unsigned WipeW = 7,
    parameter int unsigned WindowChips = 4,
    parameter int unsigned WeightFracW = 7
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Pass results at the decision stage
    input  logic                                          valid_i,
    input  logic        [       SlotW-1:0]                slot_i,
    input  logic                                          fresh_i,
    input  logic                                          close_i,
    input  logic        [        PrnW-1:0]                prn_i,
    input  logic        [        GenW-1:0]                generation_i,
    input  logic        [     AssignW-1:0]                assignment_i,
    input  logic        [             4:0]                length_ms_i,
    input  logic                                          partial_i,
    input  logic                                          superseded_i,
    input  logic        [ EpochCountW-1:0]                epoch_count_i,
    input  logic        [             4:0]                epoch_phase_i,
    input  logic        [SampleCountW-1:0]                close_sample_i,
    input  logic signed [       WipeW-1:0]                wipe_i_i,
    input  logic signed [       WipeW-1:0]                wipe_q_i,
    input  logic        [     NumTaps-1:0][TapPhaseW-1:0] tap_phase_i,
    input  logic        [ WeightFracW-1:0]                weight_frac_i,
    // Code window, one clock after the decision stage
    input  logic        [ WindowChips-1:0]                window_i,
    // Dump registers
    output logic                                          dump_push_valid_o,
    output logic        [       SlotW-1:0]                dump_push_slot_o,
    input  logic        [       SlotW-1:0]                dump_read_slot_i,
    output dump_t                                         dump_read_o
);

  `include "bul_assert.svh"

  localparam int unsigned FracBits = 8;
  localparam int unsigned AccW = CorrW + FracBits;
  localparam int unsigned ReplicaW = FracBits + 2;
  localparam int unsigned ProductW = WipeW + ReplicaW - 1;
  localparam int signed FullWeight = 2 ** FracBits;
  localparam int unsigned SubChipW = 4;
  localparam int unsigned EdgeSubChip = 14;
  localparam logic signed [AccW-1:0] AccMax = $signed({1'b0, {(AccW - 1) {1'b1}}});
  localparam logic signed [AccW-1:0] AccMin = $signed({1'b1, {(AccW - 1) {1'b0}}});

  // Tap order in the arrays
  localparam int unsigned TapVeryEarly = 0;
  localparam int unsigned TapEarly = 1;
  localparam int unsigned TapPrompt = 2;
  localparam int unsigned TapLate = 3;
  localparam int unsigned TapVeryLate = 4;

  typedef struct packed {
    logic [PrnW-1:0] prn;
    logic [GenW-1:0] generation;
    logic [AssignW-1:0] assignment;
    logic [4:0] length_ms;
    logic partial;
    logic superseded;
    logic [EpochCountW-1:0] epoch_count;
    logic [4:0] epoch_phase;
    logic [SampleCountW-1:0] close_sample;
  } dump_meta_t;

  typedef struct packed {
    logic valid;
    logic [SlotW-1:0] slot;
    logic fresh;
    logic close;
    dump_meta_t meta;
  } pass_t;

  // Replica stage
  pass_t replica_pass_q;
  logic signed [WipeW-1:0] replica_wipe_i_q;
  logic signed [WipeW-1:0] replica_wipe_q_q;
  logic [NumTaps-1:0][TapPhaseW-1:0] replica_tap_phase_q;
  logic [WeightFracW-1:0] replica_weight_frac_q;
  logic signed [ReplicaW-1:0] replica_d[NumTaps];

  // Product stage
  pass_t product_pass_q;
  logic signed [WipeW-1:0] product_wipe_i_q;
  logic signed [WipeW-1:0] product_wipe_q_q;
  logic signed [ReplicaW-1:0] product_replica_q[NumTaps];
  logic signed [ProductW-1:0] product_i_d[NumTaps];
  logic signed [ProductW-1:0] product_q_d[NumTaps];

  // Accumulate stage
  pass_t accum_pass_q;
  logic signed [ProductW-1:0] accum_product_i_q[NumTaps];
  logic signed [ProductW-1:0] accum_product_q_q[NumTaps];
  logic signed [AccW-1:0] accum_sum_i_d[NumTaps];
  logic signed [AccW-1:0] accum_sum_q_d[NumTaps];

  // One-hot slot copies at the accumulate stage
  logic [SlotsPerLane-1:0] select_i_q[NumTaps];
  logic [SlotsPerLane-1:0] select_q_q[NumTaps];

  // Slot arrays
  logic signed [AccW-1:0] acc_i_q[SlotsPerLane][NumTaps];
  logic signed [AccW-1:0] acc_q_q[SlotsPerLane][NumTaps];
  corr_t [NumTaps-1:0] dump_sums_q[SlotsPerLane];
  dump_meta_t dump_meta_q[SlotsPerLane];
  logic [SlotsPerLane-1:0] unread_q;

  // Register the pass at the decision stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replica_pass_q <= '0;
      replica_wipe_i_q <= '0;
      replica_wipe_q_q <= '0;
      replica_tap_phase_q <= '0;
      replica_weight_frac_q <= '0;
    end else begin
      replica_pass_q.valid <= valid_i;
      replica_pass_q.slot <= slot_i;
      replica_pass_q.fresh <= fresh_i;
      replica_pass_q.close <= close_i;
      replica_pass_q.meta <= '{
          prn: prn_i,
          generation: generation_i,
          assignment: assignment_i,
          length_ms: length_ms_i,
          partial: partial_i,
          superseded: superseded_i,
          epoch_count: epoch_count_i,
          epoch_phase: epoch_phase_i,
          close_sample: close_sample_i
      };
      replica_wipe_i_q <= wipe_i_i;
      replica_wipe_q_q <= wipe_q_i;
      replica_tap_phase_q <= tap_phase_i;
      replica_weight_frac_q <= weight_frac_i;
    end
  end

  // Build the soft replica of each tap
  always_comb begin
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      logic signed [TapPhaseW-1:0] phase;
      logic [1:0] first_chip;
      logic chip_a;
      logic chip_b;
      logic [SubChipW-1:0] sub_chip;
      logic [FracBits-1:0] weight;
      logic signed [ReplicaW-1:0] edge_value;
      logic signed [ReplicaW-1:0] flat_value;

      phase = $signed(replica_tap_phase_q[tap]);
      sub_chip = phase[SubChipW-1:0];
      if (phase < 0) begin
        first_chip = 2'd0;
      end else if (phase < TapPhaseW'(2 ** SubChipW)) begin
        first_chip = 2'd1;
      end else begin
        first_chip = 2'd2;
      end
      chip_a = window_i[first_chip];
      chip_b = window_i[first_chip+2'd1];
      weight = {sub_chip[0], replica_weight_frac_q};

      // Chip value 0 is +1 and 1 is -1
      flat_value = chip_a ? -ReplicaW'(FullWeight) : ReplicaW'(FullWeight);
      edge_value = ReplicaW'(FullWeight) - $signed(ReplicaW'({weight, 1'b0}));
      if (chip_a) begin
        edge_value = -edge_value;
      end

      if (sub_chip >= SubChipW'(EdgeSubChip) && chip_a != chip_b) begin
        replica_d[tap] = edge_value;
      end else begin
        replica_d[tap] = flat_value;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_pass_q <= '0;
      product_wipe_i_q <= '0;
      product_wipe_q_q <= '0;
      product_replica_q <= '{default: '0};
    end else begin
      product_pass_q <= replica_pass_q;
      product_wipe_i_q <= replica_wipe_i_q;
      product_wipe_q_q <= replica_wipe_q_q;
      product_replica_q <= replica_d;
    end
  end

  // Multiply the wiped sample by each replica
  always_comb begin
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      logic signed [ProductW-1:0] wide_wipe_i;
      logic signed [ProductW-1:0] wide_wipe_q;
      logic signed [ProductW-1:0] wide_replica;
      wide_wipe_i = ProductW'(product_wipe_i_q);
      wide_wipe_q = ProductW'(product_wipe_q_q);
      wide_replica = ProductW'(product_replica_q[tap]);
      product_i_d[tap] = wide_wipe_i * wide_replica;
      product_q_d[tap] = wide_wipe_q * wide_replica;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accum_pass_q <= '0;
      accum_product_i_q <= '{default: '0};
      accum_product_q_q <= '{default: '0};
    end else begin
      accum_pass_q <= product_pass_q;
      accum_product_i_q <= product_i_d;
      accum_product_q_q <= product_q_d;
    end
  end

  // Add with saturation
  function automatic logic signed [AccW-1:0] saturate_add(
      input logic signed [AccW-1:0] acc, input logic signed [ProductW-1:0] product);
    logic signed [AccW:0] sum;
    sum = (AccW + 1)'(acc) + (AccW + 1)'(product);
    if (sum[AccW] != sum[AccW-1]) begin
      return sum[AccW] ? AccMin : AccMax;
    end
    return $signed(sum[AccW-1:0]);
  endfunction

  // Keep a one-hot copy of the slot per tap and component, which splits the
  // fanout of the accumulator multiplexers and write enables. In idle passes
  // copy k holds the slot k places further on, so that every bit of every
  // copy is a different function and synthesis does not merge the copies.
  // Every write is also gated by the pass valid.
  function automatic logic [SlotsPerLane-1:0] slot_select(logic [SlotW-1:0] slot, bit valid,
                                                          logic [SlotW-1:0] copy);
    logic [SlotW:0] idle_slot;
    idle_slot = {1'b0, slot} + {1'b0, copy};
    if (idle_slot >= (SlotW + 1)'(SlotsPerLane)) begin
      idle_slot = idle_slot - (SlotW + 1)'(SlotsPerLane);
    end
    return valid ? SlotsPerLane'(1) << slot : SlotsPerLane'(1) << idle_slot;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tap = 0; tap < NumTaps; tap++) begin
        select_i_q[tap] <= '0;
        select_q_q[tap] <= '0;
      end
    end else begin
      for (int unsigned tap = 0; tap < NumTaps; tap++) begin
        select_i_q[tap] <= slot_select(
            product_pass_q.slot, product_pass_q.valid, SlotW'(2 * tap + 1)
        );
        select_q_q[tap] <= slot_select(
            product_pass_q.slot, product_pass_q.valid, SlotW'(2 * tap + 2)
        );
      end
    end
  end

  // Accumulate the slot, from zero on a restart
  always_comb begin
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      logic signed [AccW-1:0] base_i;
      logic signed [AccW-1:0] base_q;
      base_i = '0;
      base_q = '0;
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        base_i |= acc_i_q[slot][tap] & {AccW{select_i_q[tap][slot]}};
        base_q |= acc_q_q[slot][tap] & {AccW{select_q_q[tap][slot]}};
      end
      if (accum_pass_q.fresh) begin
        base_i = '0;
        base_q = '0;
      end
      accum_sum_i_d[tap] = saturate_add(base_i, accum_product_i_q[tap]);
      accum_sum_q_d[tap] = saturate_add(base_q, accum_product_q_q[tap]);
    end
  end

  // Write the accumulators and close dumps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        acc_i_q[slot] <= '{default: '0};
        acc_q_q[slot] <= '{default: '0};
        dump_sums_q[slot] <= '0;
        dump_meta_q[slot] <= '0;
      end
    end else if (accum_pass_q.valid) begin
      if (accum_pass_q.close) begin
        dump_meta_q[accum_pass_q.slot] <= accum_pass_q.meta;
      end
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        for (int unsigned tap = 0; tap < NumTaps; tap++) begin
          if (select_i_q[tap][slot]) begin
            acc_i_q[slot][tap] <= accum_pass_q.close ? '0 : accum_sum_i_d[tap];
            if (accum_pass_q.close) begin
              dump_sums_q[slot][tap].i <= $signed(accum_sum_i_d[tap][AccW-1:FracBits]);
            end
          end
          if (select_q_q[tap][slot]) begin
            acc_q_q[slot][tap] <= accum_pass_q.close ? '0 : accum_sum_q_d[tap];
            if (accum_pass_q.close) begin
              dump_sums_q[slot][tap].q <= $signed(accum_sum_q_d[tap][AccW-1:FracBits]);
            end
          end
        end
      end
    end
  end

  // Push the slot of a closed dump
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_push_valid_o <= 1'b0;
      dump_push_slot_o  <= '0;
    end else begin
      dump_push_valid_o <= accum_pass_q.valid && accum_pass_q.close;
      dump_push_slot_o  <= (accum_pass_q.valid && accum_pass_q.close) ? accum_pass_q.slot : '0;
    end
  end

  // Select a dump register for the reader and register it, so that the read
  // port starts and ends at flops
  dump_t dump_read_d;

  always_comb begin
    dump_read_d = '0;
    if (dump_read_slot_i < SlotW'(SlotsPerLane)) begin
      dump_read_d.channel = ChanW'(LaneIndex * SlotsPerLane) + ChanW'(dump_read_slot_i);
      dump_read_d.prn = dump_meta_q[dump_read_slot_i].prn;
      dump_read_d.generation = dump_meta_q[dump_read_slot_i].generation;
      dump_read_d.assignment = dump_meta_q[dump_read_slot_i].assignment;
      dump_read_d.length_ms = dump_meta_q[dump_read_slot_i].length_ms;
      dump_read_d.partial = dump_meta_q[dump_read_slot_i].partial;
      dump_read_d.superseded = dump_meta_q[dump_read_slot_i].superseded;
      dump_read_d.epoch_count = dump_meta_q[dump_read_slot_i].epoch_count;
      dump_read_d.epoch_phase = dump_meta_q[dump_read_slot_i].epoch_phase;
      dump_read_d.close_sample = dump_meta_q[dump_read_slot_i].close_sample;
      dump_read_d.very_early = dump_sums_q[dump_read_slot_i][TapVeryEarly];
      dump_read_d.early = dump_sums_q[dump_read_slot_i][TapEarly];
      dump_read_d.prompt = dump_sums_q[dump_read_slot_i][TapPrompt];
      dump_read_d.late = dump_sums_q[dump_read_slot_i][TapLate];
      dump_read_d.very_late = dump_sums_q[dump_read_slot_i][TapVeryLate];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_read_o <= '0;
    end else begin
      dump_read_o <= dump_read_d;
    end
  end

  // Track dumps that the reader has not selected yet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        if (dump_push_valid_o && dump_push_slot_o == SlotW'(slot)) begin
          unread_q[slot] <= dump_read_slot_i != SlotW'(slot);
        end else if (dump_read_slot_i == SlotW'(slot)) begin
          unread_q[slot] <= 1'b0;
        end
      end
    end
  end

  logic close_unread;
  assign close_unread = accum_pass_q.valid && accum_pass_q.close &&
                        unread_q[accum_pass_q.slot] && dump_read_slot_i != accum_pass_q.slot;

  `BUL_ASSERT(DumpReadBeforeOverwrite, !close_unread, clk_i, rst_ni)
  for (genvar tap = 0; tap < NumTaps; tap++) begin : gen_slot_copies
    `BUL_ASSERT(SlotCopiesAgree,
                accum_pass_q.valid |-> select_i_q[tap] == SlotsPerLane'(1) << accum_pass_q.slot &&
                select_q_q[tap] == SlotsPerLane'(1) << accum_pass_q.slot,
                clk_i, rst_ni)
  end
  `BUL_ASSERT(PushSlotInRange, dump_push_valid_o |-> dump_push_slot_o < SlotW'(SlotsPerLane),
              clk_i, rst_ni)
  `BUL_ASSERT(AccumSlotInRange, accum_pass_q.valid |-> accum_pass_q.slot < SlotW'(SlotsPerLane),
              clk_i, rst_ni)
  `BUL_ASSERT(FreshNeverCloses,
              !(replica_pass_q.valid && replica_pass_q.fresh && replica_pass_q.close), clk_i,
              rst_ni)
  `BUL_ASSERT_KNOWN(PushValidKnown, dump_push_valid_o, clk_i, rst_ni)

endmodule
