// Channel latch of the capture regions

module bul_search_leak_latch
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Engine clear, which drops a read of the check phase
    input logic clear_i,

    // Latch request when a region becomes valid, and the live sample count that shows
    // whether the DFE still strobes
    input  logic [NumRegions-1:0] capture_done_i,
    output logic                  latch_request_o,
    input  logic [           7:0] sample_count_i,

    // Entries of the measurement epoch
    input logic         [   NumLanes-1:0] meas_valid_i,
    input meas_entry_t  [   NumLanes-1:0] meas_entry_i,
    input chan_status_t [NumChannels-1:0] chan_status_i,

    // Entry reads for the check phase
    input  logic                       read_valid_i,
    input  logic         [RegionW-1:0] read_region_i,
    input  logic         [  ChanW-1:0] read_channel_i,
    output logic                       read_done_o,
    output latch_entry_t               read_data_o,
    output logic                       read_missing_o
);

  `include "bul_assert.svh"

  typedef enum logic [2:0] {
    LatchIdle,
    LatchWait,
    LatchCapture,
    LatchCopy,
    LatchRead
  } latch_state_e;

  localparam int unsigned EntryBits = $bits(latch_entry_t);
  localparam int unsigned PackedBits = TableWords * AxiDataW;
  localparam int unsigned WordW = 2;
  localparam int unsigned StepW = 4;
  localparam int unsigned WaitLimit = 1024;
  localparam int unsigned WaitCountW = 10;
  localparam int unsigned StrobeToEntry = 4;

  latch_state_e state_q;
  logic [NumRegions-1:0] pending_q;
  logic [NumRegions-1:0] latched_q;
  logic [RegionW-1:0] region_q;
  logic [RegionW-1:0] next_region;
  logic [StepW-1:0] step_q;
  logic [ChanW-1:0] channel_q;
  logic [WordW-1:0] word_q;
  logic request_q;
  latch_entry_t [NumLanes-1:0][SlotsPerLane-1:0] staging_q;
  logic [NumLanes-1:0] shift_in;
  logic [NumLanes-1:0] rotate;
  logic copy_lane;
  logic [RegionW-1:0] read_region_q;
  logic [ChanW-1:0] read_channel_q;
  logic [WordW:0] read_step_q;
  logic [PackedBits-1:0] read_packed_q;
  logic read_done_q;
  logic read_request_q;
  logic [WaitCountW-1:0] wait_clocks_q;
  logic [2:0] strobe_clocks_q;
  logic strobe_seen_q;
  logic [7:0] sample_prev_q;
  logic [NumRegions-1:0] missing_q;

  logic ram_req;
  logic ram_we;
  logic [TableAddrW-1:0] ram_addr;
  logic [AxiDataW-1:0] ram_wdata;
  logic [AxiDataW-1:0] ram_rdata;
  logic [PackedBits-1:0] write_packed;

  // Serve the lowest pending region first
  always_comb begin
    next_region = '0;
    for (int r = NumRegions - 1; r >= 0; r--) begin
      if (pending_q[r]) begin
        next_region = RegionW'(r);
      end
    end
  end

  // Convert one lane entry, of which the check needs only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic latch_entry_t convert(meas_entry_t entry, logic [15:0] cn0);
    latch_entry_t value;
    value.active = entry.active;
    value.prn = entry.prn;
    value.assignment = entry.assignment;
    value.sample_low = entry.sample_count[31:0];
    value.code_phase = {entry.code_chip, entry.code_frac_1024};
    value.carrier_freq = entry.carrier_freq;
    value.code_rate = entry.code_rate;
    value.cn0 = cn0;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Shift each lane's entries in as they arrive, and rotate them out to the store
  assign copy_lane = (channel_q >= ChanW'(SlotsPerLane));
  assign write_packed = PackedBits'(staging_q[copy_lane][0]);

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      shift_in[l] = meas_valid_i[l] && ((state_q == LatchCapture) ||
                                        (state_q == LatchWait && meas_entry_i[0].channel == '0));
      rotate[l] = (state_q == LatchCopy) && (copy_lane == l[0]) &&
          (word_q == WordW'(TableWords - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (shift_in[l]) begin
        staging_q[l] <= {
          convert(meas_entry_i[l], chan_status_i[meas_entry_i[l].channel].cn0),
          staging_q[l][SlotsPerLane-1:1]
        };
      end else if (rotate[l]) begin
        staging_q[l] <= {staging_q[l][0], staging_q[l][SlotsPerLane-1:1]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LatchIdle;
      pending_q <= '0;
      latched_q <= '0;
      region_q <= '0;
      step_q <= '0;
      channel_q <= '0;
      word_q <= '0;
      request_q <= 1'b0;
      read_region_q <= '0;
      read_channel_q <= '0;
      read_step_q <= '0;
      read_packed_q <= '0;
      read_done_q <= 1'b0;
      read_request_q <= 1'b0;
      wait_clocks_q <= '0;
      strobe_clocks_q <= '0;
      strobe_seen_q <= 1'b0;
      sample_prev_q <= '0;
      missing_q <= '0;
    end else begin
      request_q   <= 1'b0;
      read_done_q <= 1'b0;
      pending_q   <= pending_q | capture_done_i;

      // Hold a read request until no latch waits or runs
      if (read_valid_i && !clear_i) begin
        read_request_q <= 1'b1;
        read_region_q  <= read_region_i;
        read_channel_q <= read_channel_i;
      end else if (clear_i) begin
        read_request_q <= 1'b0;
      end

      // Watch for a DFE strobe that can serve the request, one strobed at least a clock
      // after it, whose count is seen from the third clock of the wait on
      sample_prev_q <= sample_count_i;
      if (state_q != LatchWait) begin
        wait_clocks_q   <= '0;
        strobe_seen_q   <= 1'b0;
        strobe_clocks_q <= '0;
      end else begin
        wait_clocks_q <= wait_clocks_q + 1'b1;
        if (strobe_seen_q) begin
          strobe_clocks_q <= strobe_clocks_q + 1'b1;
        end else if (sample_count_i != sample_prev_q && wait_clocks_q >= WaitCountW'(2)) begin
          strobe_seen_q <= 1'b1;
        end
      end

      case (state_q)
        // Serve every pending latch before a read, so a read never sees a stale region
        LatchIdle: begin
          if (pending_q != '0) begin
            region_q  <= next_region;
            request_q <= 1'b1;
            state_q   <= LatchWait;
          end else if (read_request_q && !clear_i) begin
            read_request_q <= 1'b0;
            read_step_q <= '0;
            state_q <= LatchRead;
          end
        end

        // Take the first epoch whose slot 0 entry follows the request. Without a DFE
        // sample for WaitLimit clocks the front end has stopped and no epoch can come, so
        // give the latch up and leave the region's entries inactive.
        LatchWait: begin
          if (meas_valid_i[0] && meas_entry_i[0].channel == '0) begin
            step_q  <= StepW'(1);
            state_q <= LatchCapture;
          end else if (!strobe_seen_q && wait_clocks_q == WaitCountW'(WaitLimit - 1)) begin
            pending_q[region_q] <= capture_done_i[region_q];
            missing_q[region_q] <= 1'b1;
            latched_q[region_q] <= 1'b0;
            state_q <= LatchIdle;
          end
        end

        LatchCapture: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(SlotsPerLane - 1)) begin
            channel_q <= '0;
            word_q <= '0;
            pending_q[region_q] <= capture_done_i[region_q];
            state_q <= LatchCopy;
          end
        end

        // Write the 24 entries of the region, three words each
        LatchCopy: begin
          if (word_q == WordW'(TableWords - 1)) begin
            word_q <= '0;
            channel_q <= channel_q + 1'b1;
            if (channel_q == ChanW'(NumChannels - 1)) begin
              latched_q[region_q] <= 1'b1;
              missing_q[region_q] <= 1'b0;
              state_q <= LatchIdle;
            end
          end else begin
            word_q <= word_q + 1'b1;
          end
        end

        // Drop a read on the engine clear without its done pulse
        LatchRead: begin
          read_step_q <= read_step_q + 1'b1;
          if (clear_i) begin
            state_q <= LatchIdle;
          end else if (read_step_q == (WordW + 1)'(TableWords)) begin
            read_done_q <= 1'b1;
            state_q <= LatchIdle;
          end
          if (read_step_q != '0) begin
            read_packed_q <= {ram_rdata, read_packed_q[PackedBits-1:AxiDataW]};
          end
        end

        default: begin
          state_q <= LatchIdle;
        end
      endcase
    end
  end

  // Address {region, channel, word}
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    if (state_q == LatchCopy) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = TableAddrW'({region_q, channel_q, word_q});
      ram_wdata = write_packed[word_q*AxiDataW+:AxiDataW];
    end else if (state_q == LatchRead && read_step_q < (WordW + 1)'(TableWords)) begin
      ram_req  = 1'b1;
      ram_addr = TableAddrW'({read_region_q, read_channel_q, read_step_q[WordW-1:0]});
    end
  end

  bul_sram_1p #(
      .Depth(1024),
      .Width(AxiDataW)
  ) u_store (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // A region that was never latched reads as inactive channels
  always_comb begin
    read_data_o = latch_entry_t'(read_packed_q[EntryBits-1:0]);
    if (!latched_q[read_region_q]) begin
      read_data_o = '0;
    end
  end

  assign read_done_o = read_done_q;
  assign read_missing_o = missing_q[read_region_i];
  assign latch_request_o = request_q;

  `BUL_ASSERT(
      LatchLaneOrder,
      !(state_q == LatchCapture && meas_valid_i[0]) || meas_entry_i[0].channel == ChanW'(step_q),
      clk_i, rst_ni)
  `BUL_ASSERT(LatchOneRead, !read_valid_i || (!read_request_q && state_q != LatchRead), clk_i,
              rst_ni)
  `BUL_ASSERT(LatchEntryAfterStrobe, state_q != LatchWait || strobe_clocks_q < 3'(StrobeToEntry),
              clk_i, rst_ni)
  `BUL_ASSERT(LatchReadAfterLatches, (state_q == LatchRead && $past(state_q)
                                     == LatchIdle) |-> $past(pending_q) == '0, clk_i, rst_ni)
  `BUL_ASSERT(LatchSecondLane,
              !(meas_valid_i[1]) || meas_entry_i[1].channel >= ChanW'(SlotsPerLane), clk_i, rst_ni)

endmodule
