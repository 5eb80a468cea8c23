// AXI4 memory slave for the host interface testbench

module tb_host_if_axi_mem
  import bul_pkg::*;
(
    input logic clk_i,
    input logic drop_partial_i,

    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [         7:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    output logic [  AxiIdW-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,
    input  logic [  AxiIdW-1:0] arid_i,
    input  logic [AxiAddrW-1:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic                arvalid_i,
    output logic                arready_o,
    output logic [  AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  typedef struct {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    int                  beats;
  } burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
    longint            due;
  } resp_t;

  logic [AxiDataW-1:0] mem[logic [AxiAddrW-1:0]];
  burst_t aw_queue[$];
  logic [AxiDataW-1:0] w_queue[$];
  logic w_last_queue[$];
  resp_t b_queue[$];
  burst_t ar_queue[$];
  int b_errors[16];
  int b_error_skip[16];
  int r_errors[16];
  int ready_percent = 70;
  int max_latency = 12;
  int min_latency = 1;
  longint cycle = 0;
  int r_beat = 0;
  longint r_due = 0;
  logic [1:0] r_burst_resp = 2'b00;
  logic r_active = 1'b0;
  int writes_done[16];
  int protocol_errors = 0;

  function automatic logic [AxiDataW-1:0] read_word(logic [AxiAddrW-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return '0;
  endfunction

  function automatic void write_word(logic [AxiAddrW-1:0] addr, logic [AxiDataW-1:0] data);
    mem[addr] = data;
  endfunction

  // Check a burst against the rules the manager must keep
  function automatic void check_burst(logic [AxiAddrW-1:0] addr, int beats, logic [2:0] size,
                                      logic [1:0] burst);
    if (beats > 16 || size != 3'd3 || burst != 2'b01 || addr[2:0] != 3'd0 ||
        (addr[11:0] + beats * 8) > 4096) begin
      $display("TEST FAILED: bad burst addr %h beats %0d size %0d burst %0d", addr, beats, size,
               burst);
      protocol_errors++;
    end
  endfunction

  // Sample handshakes at the clock edge
  always @(posedge clk_i) begin
    cycle++;
    if (drop_partial_i) begin
      // Drop write bursts whose data the reset cut off, keep responses
      aw_queue.delete();
      w_queue.delete();
      w_last_queue.delete();
    end else begin
      if (awvalid_i && awready_o) begin
        check_burst(awaddr_i, int'(awlen_i) + 1, awsize_i, awburst_i);
        aw_queue.push_back('{id: awid_i, addr: awaddr_i, beats: int'(awlen_i) + 1});
      end
      if (wvalid_i && wready_o) begin
        if (wstrb_i != 8'hFF) begin
          $display("TEST FAILED: partial write strobe %h", wstrb_i);
          protocol_errors++;
        end
        w_queue.push_back(wdata_i);
        w_last_queue.push_back(wlast_i);
      end
      // Complete a write burst once all its beats are in
      if (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        burst_t b;
        logic [1:0] resp;
        b = aw_queue.pop_front();
        for (int k = 0; k < b.beats; k++) begin
          logic [AxiDataW-1:0] data;
          logic last;
          data = w_queue.pop_front();
          last = w_last_queue.pop_front();
          if (last != (k == b.beats - 1)) begin
            $display("TEST FAILED: wlast wrong on beat %0d of %0d", k, b.beats);
            protocol_errors++;
          end
          write_word(b.addr + AxiAddrW'(8 * k), data);
        end
        resp = 2'b00;
        if (b_error_skip[b.id] > 0) begin
          b_error_skip[b.id]--;
        end else if (b_errors[b.id] > 0) begin
          b_errors[b.id]--;
          resp = 2'b10;
        end
        writes_done[b.id]++;
        b_queue.push_back('{id: b.id, resp: resp,
                          due: cycle + $urandom_range(min_latency, max_latency)});
      end
      if (arvalid_i && arready_o) begin
        check_burst(araddr_i, int'(arlen_i) + 1, 3'd3, 2'b01);
        ar_queue.push_back('{id: arid_i, addr: araddr_i, beats: int'(arlen_i) + 1});
      end
      if (rvalid_o && rready_i) begin
        r_beat++;
        if (r_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          r_active = 1'b0;
          r_beat   = 0;
        end
      end
    end
    if (bvalid_o && bready_i) begin
      void'(b_queue.pop_front());
    end
  end

  // Drive ready and response signals between edges
  always @(negedge clk_i) begin
    awready_o <= ($urandom_range(0, 99) < ready_percent);
    wready_o  <= ($urandom_range(0, 99) < ready_percent);
    arready_o <= ($urandom_range(0, 99) < ready_percent);
    if (b_queue.size() > 0 && b_queue[0].due <= cycle) begin
      bvalid_o <= 1'b1;
      bid_o    <= b_queue[0].id;
      bresp_o  <= b_queue[0].resp;
    end else begin
      bvalid_o <= 1'b0;
      bid_o    <= '0;
      bresp_o  <= '0;
    end
    if (ar_queue.size() > 0 && !r_active) begin
      r_active = 1'b1;
      r_due = cycle + $urandom_range(min_latency, max_latency);
      r_burst_resp = 2'b00;
      if (r_errors[ar_queue[0].id] > 0) begin
        r_errors[ar_queue[0].id]--;
        r_burst_resp = 2'b10;
      end
    end
    if (r_active && r_due <= cycle && (rvalid_o && !rready_i || $urandom_range(
            0, 99
        ) < ready_percent)) begin
      rvalid_o <= 1'b1;
      rid_o    <= ar_queue[0].id;
      rdata_o  <= read_word(ar_queue[0].addr + AxiAddrW'(8 * r_beat));
      rresp_o  <= (r_beat == 2) ? r_burst_resp : 2'b00;
      rlast_o  <= r_beat == ar_queue[0].beats - 1;
    end else begin
      rvalid_o <= 1'b0;
      rlast_o  <= 1'b0;
    end
  end

  initial begin
    awready_o = 1'b0;
    wready_o  = 1'b0;
    arready_o = 1'b0;
    bvalid_o  = 1'b0;
    bid_o     = '0;
    bresp_o   = '0;
    rvalid_o  = 1'b0;
    rid_o     = '0;
    rdata_o   = '0;
    rresp_o   = '0;
    rlast_o   = 1'b0;
    for (int i = 0; i < 16; i++) begin
      b_errors[i] = 0;
      b_error_skip[i] = 0;
      r_errors[i] = 0;
      writes_done[i] = 0;
    end
  end

endmodule
