// Host bank commit and apply properties

module formal_host_banks
  import bul_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          next_wr_i,
    input logic        [  AxilAddrW-1:0] next_wr_addr_i,
    input logic        [  AxilDataW-1:0] next_wr_data_i,
    input logic        [            3:0] next_wr_strb_i,
    input logic        [  AxilAddrW-1:0] reg_rd_addr_i,
    input bank_apply_t [   NumLanes-1:0] bank_apply_i,
    input logic                          search_take_i,
    input logic                          search_active_i,
    input logic                          handoff_valid_i,
    input handoff_t                      handoff_i,
    input logic        [NumChannels-1:0] pool_busy_i,
    input logic        [      ChanW-1:0] watch_i
);

  localparam logic [AxilAddrW-1:0] AddrCommit = 16'h0008;

  logic wr_hit;
  logic [AxilDataW-1:0] rd_data;
  logic rd_hit;
  chan_cfg_t [NumChannels-1:0] chan_pending;
  logic [NumChannels-1:0][GenW-1:0] chan_pending_generation;
  logic [NumChannels-1:0] chan_pending_valid;
  chan_cfg_t [NumChannels-1:0] chan_active;
  search_cfg_t search_cfg;
  assist_entry_t [NumPrns-1:0] assist;
  logic [GenW-1:0] search_generation;
  logic handoff_ready;
  logic commit_refused;

  // Hold each write for a clock after the slave takes it, as the slave does
  logic reg_wr;
  logic [AxilAddrW-1:0] reg_wr_addr;
  logic [AxilDataW-1:0] reg_wr_data;
  logic [3:0] reg_wr_strb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_wr      <= 1'b0;
      reg_wr_addr <= '0;
      reg_wr_data <= '0;
      reg_wr_strb <= '0;
    end else begin
      reg_wr      <= next_wr_i;
      reg_wr_addr <= next_wr_addr_i;
      reg_wr_data <= next_wr_data_i;
      reg_wr_strb <= next_wr_strb_i;
    end
  end

  bul_host_banks u_banks (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .reg_wr_i                 (reg_wr),
      .reg_wr_addr_i            (reg_wr_addr),
      .reg_wr_data_i            (reg_wr_data),
      .reg_wr_strb_i            (reg_wr_strb),
      .aw_load_i                (next_wr_i),
      .aw_addr_i                (next_wr_addr_i),
      .w_load_i                 (next_wr_i),
      .w_data_i                 (next_wr_data_i),
      .w_strb_i                 (next_wr_strb_i),
      .wr_hit_o                 (wr_hit),
      .rd_start_i               (1'b0),
      .hit_addr_i               (reg_rd_addr_i),
      .rd_data_o                (rd_data),
      .rd_hit_o                 (rd_hit),
      .chan_pending_o           (chan_pending),
      .chan_pending_generation_o(chan_pending_generation),
      .chan_pending_valid_o     (chan_pending_valid),
      .chan_active_o            (chan_active),
      .bank_apply_i             (bank_apply_i),
      .search_cfg_o             (search_cfg),
      .assist_o                 (assist),
      .search_generation_o      (search_generation),
      .search_take_i            (search_take_i),
      .search_active_i          (search_active_i),
      .handoff_valid_i          (handoff_valid_i),
      .handoff_ready_o          (handoff_ready),
      .handoff_i                (handoff_i),
      .pool_busy_i              (pool_busy_i),
      .commit_refused_o         (commit_refused)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Watch one channel, chosen freely and held
  logic [ChanW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_comb begin
    assume (watch_i < ChanW'(NumChannels));
    if (started_q) begin
      assume (watch_i == watch_q);
    end
  end

  // Apply only a pending bank of the own lane with the generation read
  always_comb begin
    if (rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (bank_apply_i[l].valid) begin
          assume (bank_apply_i[l].channel < ChanW'(NumChannels));
          assume ((bank_apply_i[l].channel >= ChanW'(SlotsPerLane)) == (l == 1));
          assume (chan_pending_valid[bank_apply_i[l].channel]);
          assume (bank_apply_i[l].generation == chan_pending_generation[bank_apply_i[l].channel]);
        end
      end
      if (handoff_valid_i) begin
        assume (handoff_i.channel < ChanW'(NumChannels));
      end
    end
  end

  // Decode the events of the watched channel
  logic commit;
  logic commit_taken;
  logic handoff_here;
  logic apply_here;
  logic [GenW-1:0] last_generation;

  assign commit = reg_wr && reg_wr_addr == AddrCommit;
  assign handoff_here = handoff_valid_i && handoff_ready && handoff_i.channel == watch_i;
  assign commit_taken = commit && u_banks.dirty_q[watch_i] && !pool_busy_i[watch_i] &&
      !handoff_here;
  assign apply_here = (bank_apply_i[0].valid && bank_apply_i[0].channel == watch_i) ||
      (bank_apply_i[1].valid && bank_apply_i[1].channel == watch_i);
  assign last_generation = u_banks.last_gen_q;

  // Remember the previous clock
  logic past_valid_q;
  logic past_pending_q;
  logic [GenW-1:0] past_generation_q;
  chan_cfg_t past_bank_q;
  logic past_commit_q;
  logic [GenW-1:0] past_commit_generation_q;
  logic past_handoff_q;
  logic [GenW-1:0] past_last_generation_q;
  logic past_apply_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni && started_q;
    past_pending_q <= chan_pending_valid[watch_i];
    past_generation_q <= chan_pending_generation[watch_i];
    past_bank_q <= chan_pending[watch_i];
    past_commit_q <= commit_taken;
    past_commit_generation_q <= reg_wr_data[GenW-1:0];
    past_handoff_q <= handoff_here;
    past_last_generation_q <= last_generation;
    past_apply_q <= apply_here;
  end

  // Check that a pending generation is applied or replaced, never dropped
  logic pending;
  logic [GenW-1:0] generation;

  assign pending = chan_pending_valid[watch_i];
  assign generation = chan_pending_generation[watch_i];

  always_comb begin
    if (rst_ni && past_valid_q) begin
      if (past_pending_q && !pending) begin
        assert (past_apply_q);
        assert (u_banks.active_gen_q[watch_i] == past_generation_q);
        assert (chan_active[watch_i] == past_bank_q);
      end
      if (past_pending_q && pending && generation != past_generation_q) begin
        assert (past_commit_q || past_handoff_q);
      end
      if (past_pending_q && pending && !past_commit_q && !past_handoff_q) begin
        assert (generation == past_generation_q);
        assert (chan_pending[watch_i] == past_bank_q);
      end
      if (past_commit_q) begin
        assert (pending && generation == past_commit_generation_q);
      end
      if (past_handoff_q) begin
        assert (pending && generation == past_last_generation_q && chan_pending[watch_i].handoff);
      end
      if (past_apply_q && (past_commit_q || past_handoff_q)) begin
        assert (chan_active[watch_i] == past_bank_q);
      end
    end
  end

endmodule
