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
  localparam int unsigned IndexW = $clog2(NumChannels);

  typedef struct packed {
    meas_entry_t  entry;
    chan_status_t status;
  } stored_entry_t;

  // One buffer per lane keeps each array under the flop limit
  stored_entry_t [SlotsPerLane-1:0]             lane0_q;
  stored_entry_t [SlotsPerLane-1:0]             lane1_q;

  logic          [    NumLanes-1:0][CountW-1:0] count_q;
  logic          [    NumLanes-1:0][CountW-1:0] count_d;
  logic                                         open_q;
  logic                                         drop_q;
  logic                                         walk_q;
  logic          [      IndexW-1:0]             index_q;
  logic          [            31:0]             epochs_dropped_q;

  logic                                         opening;
  logic                                         dropping;
  logic                                         closing;
  logic                                         advance;
  stored_entry_t                                current;
  logic          [      IndexW-1:0]             index;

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
      index_q          <= '0;
      epochs_dropped_q <= '0;
    end else begin
      if (opening) begin
        open_q <= 1'b1;
        drop_q <= walk_q;
        if (walk_q) begin
          epochs_dropped_q <= epochs_dropped_q + 32'd1;
        end
      end
      count_q <= count_d;
      if (closing) begin
        open_q  <= 1'b0;
        count_q <= '0;
        if (!dropping) begin
          walk_q  <= 1'b1;
          index_q <= '0;
        end
      end

      // Walk the buffer one entry per clock
      if (advance) begin
        index_q <= index_q + IndexW'(1'b1);
        if (index_q == IndexW'(NumChannels - 1)) begin
          walk_q <= 1'b0;
        end
      end
    end
  end

  // Store entries with the channel status of their clock
  always_ff @(posedge clk_i) begin
    if (meas_valid_i[0] && !dropping) begin
      lane0_q[count_q[0]] <= '{
          entry: meas_entry_i[0],
          status: chan_status_i[meas_entry_i[0].channel]
      };
    end
    if (meas_valid_i[1] && !dropping) begin
      lane1_q[count_q[1]] <= '{
          entry: meas_entry_i[1],
          status: chan_status_i[meas_entry_i[1].channel]
      };
    end
  end

  // Form the record of the current entry
  always_comb begin
    // Qualify the index by the walk so that its fanout is buffered
    index = walk_q ? index_q : '0;
    if (index < IndexW'(SlotsPerLane)) begin
      current = lane0_q[index];
    end else begin
      current = lane1_q[index-IndexW'(SlotsPerLane)];
    end

    rec_o                    = '0;
    rec_o.header.generation  = current.entry.generation;
    rec_o.header.record_type = RecordMeasurement;
    rec_o.epoch_number       = current.entry.epoch_number;
    rec_o.channel            = 8'(current.entry.channel);
    rec_o.prn                = 8'(current.entry.prn);
    rec_o.assignment         = current.entry.assignment;
    rec_o.mode               = current.status.mode;
    rec_o.pll_lock           = current.status.pll_lock;
    rec_o.fll_lock           = current.status.fll_lock;
    rec_o.sample_count       = current.entry.sample_count;
    rec_o.code_phase_1024    = {current.entry.code_chip, current.entry.code_frac_1024};
    rec_o.code_epochs        = current.entry.code_epochs;
    rec_o.carrier_phase_1024 = 64'(current.entry.carrier_phase_1024);
    rec_o.carrier_freq       = current.entry.carrier_freq;
    rec_o.code_rate          = current.entry.code_rate;
    rec_o.cn0                = current.status.cn0;
  end

  assign rec_valid_o      = walk_q && current.entry.active;
  assign advance          = walk_q && (!current.entry.active || rec_ready_i);
  assign epochs_dropped_o = epochs_dropped_q;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_checks
    `BUL_ASSERT(TwelvePerLane, meas_valid_i[l] |-> count_q[l] < CountW'(SlotsPerLane), clk_i,
                rst_ni)
    `BUL_ASSERT(EntryChannelInRange,
                meas_valid_i[l] |-> meas_entry_i[l].channel < ChanW'(NumChannels), clk_i, rst_ni)
  end
  `BUL_ASSERT(WalkIndexInRange, walk_q |-> index_q < IndexW'(NumChannels), clk_i, rst_ni)

endmodule
