// Correlator lane interval checks

module bul_corr_lane_interval_check
  import bul_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [      SlotW-1:0] slot_i,
    input logic                   dfe_valid_i,
    // Decision stage of a pass
    input logic                   decide_valid_i,
    input logic [      SlotW-1:0] decide_slot_i,
    input logic                   decide_running_i,
    input logic                   decide_run_i,
    input logic                   decide_restart_i,
    input logic                   decide_take_i,
    input logic                   decide_close_i,
    input logic                   decide_epoch_i,
    input logic                   decide_first_seen_i,
    input logic [            4:0] decide_epoch_phase_i,
    input logic [            4:0] decide_length_i,
    input logic [EpochCountW-1:0] decide_epoch_count_i,
    // State of the checked slot
    input logic                   running_i,
    input logic [EpochCountW-1:0] epochs_i,
    input logic [            4:0] interval_epochs_i,
    input logic                   bit_sync_i,
    input logic [            4:0] bit_edge_i,
    input logic                   realign_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned MaxInterval = 21;

  // Keep the strobes of the last clocks, the newest in bit 0
  logic [SlotsPerLane+2:0] strobe_history_q;
  logic pass_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_history_q <= '0;
    end else begin
      strobe_history_q <= {strobe_history_q[SlotsPerLane+1:0], dfe_valid_i};
    end
  end

  assign pass_due = strobe_history_q[2+slot_i];

  // Follow the passes of the checked slot at the decision stage
  logic watched;
  logic [CountW-1:0] base_epochs;
  logic [EpochCountW-1:0] base_dumped;
  logic [CountW-1:0] interval_epochs;
  logic open_q;
  logic [CountW-1:0] open_epochs_q;
  logic [EpochCountW-1:0] dumped_epochs_q;

  assign watched = decide_valid_i && decide_slot_i == slot_i;
  assign base_epochs = decide_restart_i ? '0 : open_epochs_q;
  assign base_dumped = decide_restart_i ? '0 : dumped_epochs_q;
  assign interval_epochs = base_epochs + CountW'(decide_epoch_i);

  // Count the epochs of the open interval and of the dumps closed so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_epochs_q <= '0;
      dumped_epochs_q <= '0;
    end else if (watched && decide_run_i) begin
      open_q <= !decide_close_i;
      open_epochs_q <= decide_close_i ? '0 : interval_epochs;
      dumped_epochs_q <= decide_close_i ? base_dumped + EpochCountW'(interval_epochs) : base_dumped;
    end
  end

`ifdef FORMAL
  // Check each property as an immediate assertion for the proof
  always_comb begin
    if (rst_ni) begin
      assert (watched == pass_due);
      if (watched && decide_restart_i) assert (!open_q);
      if (open_q) assert (running_i);
      if (watched && decide_running_i && decide_take_i) assert (decide_close_i);
      if (watched && decide_running_i && decide_epoch_i && decide_first_seen_i && realign_i)
        assert (decide_close_i);
      if (watched && decide_running_i && decide_epoch_i && decide_first_seen_i && bit_sync_i &&
          decide_epoch_phase_i == bit_edge_i)
        assert (decide_close_i);
      if (watched && decide_close_i) assert (CountW'(decide_length_i) == interval_epochs);
      if (watched && decide_close_i)
        assert (decide_epoch_count_i == base_dumped + EpochCountW'(interval_epochs));
      if (running_i) assert (epochs_i == dumped_epochs_q + EpochCountW'(open_epochs_q));
      if (running_i) assert (CountW'(interval_epochs_i) == open_epochs_q);
      assert (open_epochs_q < CountW'(MaxInterval));
    end
  end
`else
  // Check each property as a concurrent assertion in simulation
  PassPerSample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_due |-> watched)
  else $error("slot %0d has no pass for a DFE sample", slot_i);

  PassOnlyForSample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched |-> pass_due)
  else $error("slot %0d has a pass without a DFE sample", slot_i);

  RestartFindsNothingOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched && decide_restart_i |-> !open_q)
  else $error("slot %0d restarted with samples not yet dumped", slot_i);

  OpenOnlyWhileRunning :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> running_i)
  else $error("slot %0d left Running with samples not yet dumped", slot_i);

  TakeClosesInterval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched && decide_running_i && decide_take_i |-> decide_close_i)
  else $error("slot %0d took a bank without closing its interval", slot_i);

  RealignClosesNextEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched && decide_running_i && decide_epoch_i && decide_first_seen_i && realign_i
      |-> decide_close_i)
  else $error("slot %0d kept its interval open past the realigning epoch", slot_i);

  BitEdgeClosesInterval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched && decide_running_i && decide_epoch_i && decide_first_seen_i && bit_sync_i &&
      decide_epoch_phase_i == bit_edge_i |-> decide_close_i)
  else $error("slot %0d kept its interval open over a bit edge", slot_i);

  LengthCountsEpochs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched && decide_close_i |-> CountW'(decide_length_i) == interval_epochs)
  else
    $error("slot %0d dump length %0d against %0d epochs", slot_i, decide_length_i, interval_epochs);

  EpochCountAddsUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched && decide_close_i |-> decide_epoch_count_i == base_dumped + EpochCountW'(interval_epochs))
  else $error("slot %0d dump epoch count is not the sum of its dump lengths", slot_i);

  EpochsInOneDump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_i |-> epochs_i == dumped_epochs_q + EpochCountW'(open_epochs_q))
  else $error("slot %0d epochs are not split exactly among its dumps", slot_i);

  IntervalCountsOpenEpochs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_i |-> CountW'(interval_epochs_i) == open_epochs_q)
  else
    $error(
        "slot %0d interval count %0d against %0d open epochs",
        slot_i,
        interval_epochs_i,
        open_epochs_q
    );

  IntervalBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_epochs_q < CountW'(MaxInterval))
  else $error("slot %0d interval of %0d epochs is still open", slot_i, open_epochs_q);

`endif

endmodule
