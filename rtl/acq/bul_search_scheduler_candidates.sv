// Search scheduler candidate table

module bul_search_scheduler_candidates
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       clear_i,
    input logic       start_i,
    input logic [2:0] max_candidates_i,

    // Search records of the running job
    input  logic        offer_valid_i,
    output logic        offer_ready_o,
    input  bin_record_t offer_i,

    // Candidate reads for the check and verification phases
    input  logic                                     read_valid_i,
    input  logic       [   PrnW-1:0]                 read_prn_i,
    input  logic       [  RankW-1:0]                 read_rank_i,
    output logic                                     read_done_o,
    output candidate_t                               read_data_o,
    output logic       [NumPrns-1:0][RankCountW-1:0] counts_o,
    output logic                                     idle_o
);

  `include "bul_assert.svh"

  typedef enum logic [2:0] {
    TableIdle,
    TablePeaks,
    TableWrite,
    TableRead
  } table_state_e;

  localparam int unsigned PeakW = 2;
  localparam int unsigned WordW = 2;
  localparam int unsigned EntryBits = $bits(candidate_t);
  localparam int unsigned PackedBits = TableWords * AxiDataW;

  table_state_e state_q;
  logic [NumPrns-1:0][RankCountW-1:0] counts_q;
  candidate_t [MaxRanks-1:0] list_q;
  logic [MaxRanks-1:0] list_valid_q;
  // Only the record and the job end of an offered bin are used
  /* verilator lint_off UNUSEDSIGNAL */
  bin_record_t bin_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PeakW-1:0] peak_q;
  logic [RankW-1:0] write_rank_q;
  logic [WordW-1:0] word_q;
  logic [RankCountW-1:0] keep;
  logic [PrnW-1:0] read_prn_q;
  logic [RankW-1:0] read_rank_q;
  logic [WordW:0] read_step_q;
  logic [PackedBits-1:0] read_packed_q;
  logic read_done_q;
  logic read_request_q;

  // Offered peak and its place in the list
  candidate_t offered;
  logic above;
  logic [MaxRanks-1:0] near;
  logic dominated;
  // The fifth entry of the merged list falls off
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t [MaxRanks:0] merged;
  logic [MaxRanks:0] merged_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RankCountW-1:0] list_count;
  logic judged_q;
  logic keep_q;
  candidate_t offered_q;
  logic [MaxRanks-1:0] near_q;
  logic [MaxRanks-1:0] weaker_q;
  logic [RankCountW-1:0] limit;

  // RAM port
  logic ram_req;
  logic ram_we;
  logic [TableAddrW-1:0] ram_addr;
  logic [AxiDataW-1:0] ram_wdata;
  logic [AxiDataW-1:0] ram_rdata;
  logic [PackedBits-1:0] write_packed;

  // Clamp the candidate count to 1 to 4
  always_comb begin
    if (max_candidates_i == '0) begin
      limit = RankCountW'(1);
    end else if (max_candidates_i > RankCountW'(MaxRanks)) begin
      limit = RankCountW'(MaxRanks);
    end else begin
      limit = max_candidates_i;
    end
  end

  // Build the offered peak from the held bin
  always_comb begin
    offered = '0;
    offered.power = bin_q.record.peaks[peak_q].peak.power;
    offered.code_cell = bin_q.record.peaks[peak_q].peak.code_cell;
    offered.bin_slot = BinSlotW'(bin_q.record.bin_slot);
    offered.doppler_hz = bin_q.record.doppler_hz;
    offered.floor = bin_q.record.floor;
    offered.threshold = bin_q.record.threshold;
    offered.saturated = bin_q.record.saturated;
  end

  assign above = {8'd0, offered.power} > offered.threshold;

  // Find the entries near the offered peak
  always_comb begin
    near = '0;
    dominated = 1'b0;
    for (int unsigned i = 0; i < MaxRanks; i++) begin
      logic [CellW-1:0] distance;
      distance = list_q[i].code_cell - offered.code_cell;
      near[i] = list_valid_q[i] && (distance <= CellW'(NearCells) ||
                                    distance >= CellW'(FftPoints - NearCells));
      if (near[i] && list_q[i].power >= offered.power) begin
        dominated = 1'b1;
      end
    end
  end

  // Drop the near entries and insert the peak below every entry of equal power
  always_comb begin
    logic placed;
    int unsigned slot;
    merged = '0;
    merged_valid = '0;
    placed = 1'b0;
    slot = 0;
    for (int unsigned i = 0; i < MaxRanks; i++) begin
      if (list_valid_q[i] && !near_q[i]) begin
        if (!placed && weaker_q[i]) begin
          merged[slot] = offered_q;
          merged_valid[slot] = 1'b1;
          slot = slot + 1;
          placed = 1'b1;
        end
        merged[slot] = list_q[i];
        merged_valid[slot] = 1'b1;
        slot = slot + 1;
      end
    end
    if (!placed) begin
      merged[slot] = offered_q;
      merged_valid[slot] = 1'b1;
    end
  end

  always_comb begin
    list_count = '0;
    for (int unsigned i = 0; i < MaxRanks; i++) begin
      list_count = list_count + RankCountW'(list_valid_q[i]);
    end
    keep = (list_count < limit) ? list_count : limit;
  end

  assign offer_ready_o = (state_q == TableIdle) && !clear_i;
  assign write_packed  = PackedBits'(list_q[write_rank_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TableIdle;
      counts_q <= '0;
      list_q <= '0;
      list_valid_q <= '0;
      bin_q <= '0;
      peak_q <= '0;
      judged_q <= 1'b0;
      keep_q <= 1'b0;
      offered_q <= '0;
      near_q <= '0;
      weaker_q <= '0;
      write_rank_q <= '0;
      word_q <= '0;
      read_prn_q <= '0;
      read_rank_q <= '0;
      read_step_q <= '0;
      read_packed_q <= '0;
      read_done_q <= 1'b0;
      read_request_q <= 1'b0;
    end else if (clear_i || start_i) begin
      read_request_q <= 1'b0;
      state_q <= TableIdle;
      counts_q <= '0;
      list_valid_q <= '0;
      read_done_q <= 1'b0;
      read_request_q <= 1'b0;
    end else begin
      read_done_q <= 1'b0;

      // Hold a read request until the table is idle
      if (read_valid_i) begin
        read_request_q <= 1'b1;
        read_prn_q <= read_prn_i;
        read_rank_q <= read_rank_i;
      end

      case (state_q)
        TableIdle: begin
          if (offer_valid_i) begin
            bin_q <= offer_i;
            peak_q <= '0;
            judged_q <= 1'b0;
            state_q <= TablePeaks;
          end else if (read_request_q) begin
            read_request_q <= 1'b0;
            read_step_q <= '0;
            state_q <= TableRead;
          end
        end

        // Offer one peak per clock, strongest first
        // Judge one peak against the list, then merge it in the next clock
        TablePeaks: begin
          judged_q <= !judged_q;
          if (!judged_q) begin
            offered_q <= offered;
            keep_q <= above && !dominated;
            near_q <= near;
            for (int unsigned i = 0; i < MaxRanks; i++) begin
              weaker_q[i] <= list_q[i].power < offered.power;
            end
          end else begin
            if (keep_q) begin
              list_q <= merged[MaxRanks-1:0];
              list_valid_q <= merged_valid[MaxRanks-1:0];
            end
            peak_q <= peak_q + 1'b1;
          end
          if (judged_q && peak_q == PeakW'(MaxRanks - 1)) begin
            if (bin_q.job_end) begin
              write_rank_q <= '0;
              word_q <= '0;
              state_q <= TableWrite;
            end else begin
              state_q <= TableIdle;
            end
          end
        end

        // Store the kept entries of the finished job, three words each
        TableWrite: begin
          if (RankCountW'(write_rank_q) >= keep) begin
            counts_q[bin_q.record.prn] <= keep;
            list_valid_q <= '0;
            state_q <= TableIdle;
          end else if (word_q == WordW'(TableWords - 1)) begin
            word_q <= '0;
            write_rank_q <= write_rank_q + 1'b1;
            if (write_rank_q == RankW'(MaxRanks - 1)) begin
              counts_q[bin_q.record.prn] <= keep;
              list_valid_q <= '0;
              state_q <= TableIdle;
            end
          end else begin
            word_q <= word_q + 1'b1;
          end
        end

        // Read three words, the data of each arriving a clock after its request
        TableRead: begin
          read_step_q <= read_step_q + 1'b1;
          if (read_step_q != '0) begin
            read_packed_q <= {ram_rdata, read_packed_q[PackedBits-1:AxiDataW]};
          end
          if (read_step_q == (WordW + 1)'(TableWords)) begin
            read_done_q <= 1'b1;
            state_q <= TableIdle;
          end
        end

        default: begin
          state_q <= TableIdle;
        end
      endcase
    end
  end

  // Address {PRN, rank, word}
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    if (state_q == TableWrite && RankCountW'(write_rank_q) < keep) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = TableAddrW'({bin_q.record.prn, write_rank_q, word_q});
      ram_wdata = write_packed[word_q*AxiDataW+:AxiDataW];
    end else if (state_q == TableRead && read_step_q < (WordW + 1)'(TableWords)) begin
      ram_req  = 1'b1;
      ram_addr = TableAddrW'({read_prn_q, read_rank_q, read_step_q[WordW-1:0]});
    end
  end

  bul_sram_1p #(
      .Depth(1024),
      .Width(AxiDataW)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign read_done_o = read_done_q;
  assign read_data_o = candidate_t'(read_packed_q[EntryBits-1:0]);
  assign counts_o = counts_q;
  assign idle_o = (state_q == TableIdle);

  `BUL_ASSERT(CandidatesSorted, !list_valid_q[1] || list_q[0].power >= list_q[1].power, clk_i,
              rst_ni)
  `BUL_ASSERT(
      CandidatesPacked,
      (list_valid_q == 4'b0000) || (list_valid_q == 4'b0001) || (list_valid_q == 4'b0011) || (list_valid_q == 4'b0111) || (list_valid_q == 4'b1111),
      clk_i, rst_ni)
  `BUL_ASSERT(CandidatesOneRead, !read_valid_i || (!read_request_q && state_q != TableRead), clk_i,
              rst_ni)

endmodule
