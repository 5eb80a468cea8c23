// Host measurement record packer

`include "bul_assert.svh"

module bul_host_meas_packer
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [   NumLanes-1:0] meas_valid_i,
    input meas_entry_t  [   NumLanes-1:0] meas_entry_i,
    input chan_status_t [NumChannels-1:0] chan_status_i,

    output logic                rec_valid_o,
    input  logic                rec_ready_i,
    output meas_record_t        rec_o,
    output logic         [31:0] epochs_dropped_o
);

  localparam int unsigned CountW = $clog2(SlotsPerLane + 1);

  // Entry fields that differ between channels, the epoch number and sample
  // count are the same for every entry of an epoch and are stored once
  typedef struct packed {
    logic active;
    logic [ChanW-1:0] channel;
    logic [PrnW-1:0] prn;
    logic [GenW-1:0] generation;
    logic [AssignW-1:0] assignment;
    logic [ChipW-1:0] code_chip;
    logic [9:0] code_frac_1024;
    logic [EpochCountW-1:0] code_epochs;
    logic signed [41:0] carrier_phase_1024;
    logic signed [NcoW-1:0] carrier_freq;
    logic [NcoW-1:0] code_rate;
    chan_status_t status;
  } stored_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stored_entry_t store(meas_entry_t entry, chan_status_t status);
    stored_entry_t stored;
    stored.active             = entry.active;
    stored.channel            = entry.channel;
    stored.prn                = entry.prn;
    stored.generation         = entry.generation;
    stored.assignment         = entry.assignment;
    stored.code_chip          = entry.code_chip;
    stored.code_frac_1024     = entry.code_frac_1024;
    stored.code_epochs        = entry.code_epochs;
    stored.carrier_phase_1024 = entry.carrier_phase_1024;
    stored.carrier_freq       = entry.carrier_freq;
    stored.code_rate          = entry.code_rate;
    stored.status             = status;
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One buffer per lane keeps each array under the flop limit
  stored_entry_t [SlotsPerLane-1:0]             lane0_q;
  stored_entry_t [SlotsPerLane-1:0]             lane1_q;

  logic          [    NumLanes-1:0][CountW-1:0] count_q;
  logic          [    NumLanes-1:0][CountW-1:0] count_d;
  logic                                         open_q;
  logic                                         drop_q;
  logic                                         walk_q;
  logic          [ NumChannels-1:0]             select_q;
  logic                                         load_q;
  logic                                         held_q;
  stored_entry_t                                current_q;
  logic          [            31:0]             epochs_dropped_q;
  logic                                         epoch_dropped_q;
  logic          [ EpochCountW-1:0]             epoch_number_q;
  logic          [SampleCountW-1:0]             sample_count_q;
  logic          [ EpochCountW-1:0]             first_epoch_number;
  logic          [SampleCountW-1:0]             first_sample_count;

  logic                                         opening;
  logic                                         dropping;
  logic                                         closing;
  logic                                         release_entry;
  stored_entry_t                                selected;

  // Open an epoch at its first entry, drop it while the last one is offered
  assign opening  = |meas_valid_i && !open_q;
  assign dropping = open_q ? drop_q : walk_q;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      count_d[l] = count_q[l] + CountW'(meas_valid_i[l]);
    end
  end

  assign closing = (open_q || opening) && count_d[0] == CountW'(SlotsPerLane) &&
      count_d[1] == CountW'(SlotsPerLane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q          <= '0;
      open_q           <= 1'b0;
      drop_q           <= 1'b0;
      walk_q           <= 1'b0;
      select_q         <= '0;
      load_q           <= 1'b0;
      held_q           <= 1'b0;
      epochs_dropped_q <= '0;
      epoch_dropped_q  <= 1'b0;
    end else begin
      // Count a dropped epoch one clock later, so the entry valids only reach a
      // flop, and add the last one back at the output
      epoch_dropped_q  <= opening && walk_q;
      epochs_dropped_q <= epochs_dropped_o;
      if (opening) begin
        open_q <= 1'b1;
        drop_q <= walk_q;
      end
      count_q <= count_d;
      if (closing) begin
        open_q  <= 1'b0;
        count_q <= '0;
        if (!dropping) begin
          walk_q   <= 1'b1;
          select_q <= NumChannels'(1);
          load_q   <= 1'b1;
        end
      end

      // Walk the buffer one entry per two clocks, load then offer
      if (load_q) begin
        load_q   <= 1'b0;
        held_q   <= 1'b1;
        select_q <= select_q << 1;
      end
      if (release_entry) begin
        held_q <= 1'b0;
        if (select_q == '0) begin
          walk_q <= 1'b0;
        end else begin
          load_q <= 1'b1;
        end
      end
    end
  end

  // Store entries with the channel status of their clock
  assign first_epoch_number = meas_valid_i[0] ? meas_entry_i[0].epoch_number :
      meas_entry_i[1].epoch_number;
  assign first_sample_count = meas_valid_i[0] ? meas_entry_i[0].sample_count :
      meas_entry_i[1].sample_count;

  always_ff @(posedge clk_i) begin
    if (opening && !dropping) begin
      epoch_number_q <= first_epoch_number;
      sample_count_q <= first_sample_count;
    end
    if (meas_valid_i[0] && !dropping) begin
      lane0_q[count_q[0]] <= store(meas_entry_i[0], chan_status_i[meas_entry_i[0].channel]);
    end
    if (meas_valid_i[1] && !dropping) begin
      lane1_q[count_q[1]] <= store(meas_entry_i[1], chan_status_i[meas_entry_i[1].channel]);
    end
  end

  // Select the walked entry one-hot and register it. The record is offered
  // from the register, so the ring writer never sees the select.
  always_comb begin
    selected = '0;
    for (int unsigned e = 0; e < SlotsPerLane; e++) begin
      if (select_q[e]) begin
        selected = selected | lane0_q[e];
      end
      if (select_q[SlotsPerLane+e]) begin
        selected = selected | lane1_q[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_q) begin
      current_q <= selected;
    end
  end

  // Form the record of the current entry
  always_comb begin
    rec_o                    = '0;
    rec_o.header.generation  = current_q.generation;
    rec_o.header.record_type = RecordMeasurement;
    rec_o.epoch_number       = epoch_number_q;
    rec_o.channel            = 8'(current_q.channel);
    rec_o.prn                = 8'(current_q.prn);
    rec_o.assignment         = current_q.assignment;
    rec_o.mode               = current_q.status.mode;
    rec_o.pll_lock           = current_q.status.pll_lock;
    rec_o.fll_lock           = current_q.status.fll_lock;
    rec_o.sample_count       = sample_count_q;
    rec_o.code_phase_1024    = {current_q.code_chip, current_q.code_frac_1024};
    rec_o.code_epochs        = current_q.code_epochs;
    rec_o.carrier_phase_1024 = 64'(current_q.carrier_phase_1024);
    rec_o.carrier_freq       = current_q.carrier_freq;
    rec_o.code_rate          = current_q.code_rate;
    rec_o.cn0                = current_q.status.cn0;
  end

  assign rec_valid_o      = held_q && current_q.active;
  assign release_entry    = held_q && (!current_q.active || rec_ready_i);
  assign epochs_dropped_o = epochs_dropped_q + 32'(epoch_dropped_q);

  for (genvar l = 0; l < NumLanes; l++) begin : gen_checks
    `BUL_ASSERT(TwelvePerLane, meas_valid_i[l] |-> count_q[l] < CountW'(SlotsPerLane), clk_i,
                rst_ni)
    `BUL_ASSERT(SameEpochNumber,
                meas_valid_i[l] && open_q && !drop_q |->
                meas_entry_i[l].epoch_number == epoch_number_q &&
                meas_entry_i[l].sample_count == sample_count_q,
                clk_i, rst_ni)
    `BUL_ASSERT(EntryChannelInRange,
                meas_valid_i[l] |-> meas_entry_i[l].channel < ChanW'(NumChannels), clk_i, rst_ni)
  end
  `BUL_ASSERT(SelectOneHot, $onehot0(select_q), clk_i, rst_ni)
  `BUL_ASSERT(LoadOrHold, !(load_q && held_q), clk_i, rst_ni)
  `BUL_ASSERT(WalkBusy, (load_q || held_q) |-> walk_q, clk_i, rst_ni)

endmodule
