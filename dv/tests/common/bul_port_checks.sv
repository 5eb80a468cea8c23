// Port protocol assertions

module bul_port_checks (
    input logic clk,
    input logic rst_n,
    bul_axil_if axil_if,
    bul_axi_if axi_if,
    bul_fe_if fe_if
);
  timeunit 1ns; timeprecision 1ps;

  logic rst_n_q;
  logic [2:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_q   <= 1'b0;
      settled_q <= '0;
    end else begin
      rst_n_q   <= 1'b1;
      settled_q <= {settled_q[1:0], 1'b1};
    end
  end

  // Skip the first two edges, where flops of random initial value meet a reset that had no edge
  logic [1:0] powered_q = 2'b00;
  always_ff @(posedge clk) powered_q <= {powered_q[0], 1'b1};

  // Accept nothing in reset and in the first clock after it
  property quiet_in_reset(sig);
    @(posedge clk) disable iff (!powered_q[1]) !rst_n |-> !sig;
  endproperty

  axil_awready_reset :
  assert property (quiet_in_reset(axil_if.awready))
  else $error("assertion axil_awready_reset failed");
  axil_wready_reset :
  assert property (quiet_in_reset(axil_if.wready))
  else $error("assertion axil_wready_reset failed");
  axil_arready_reset :
  assert property (quiet_in_reset(axil_if.arready))
  else $error("assertion axil_arready_reset failed");
  axil_bvalid_reset :
  assert property (quiet_in_reset(axil_if.bvalid))
  else $error("assertion axil_bvalid_reset failed");
  axil_rvalid_reset :
  assert property (quiet_in_reset(axil_if.rvalid))
  else $error("assertion axil_rvalid_reset failed");
  axi_awvalid_reset :
  assert property (quiet_in_reset(axi_if.awvalid))
  else $error("assertion axi_awvalid_reset failed");
  axi_wvalid_reset :
  assert property (quiet_in_reset(axi_if.wvalid))
  else $error("assertion axi_wvalid_reset failed");
  axi_arvalid_reset :
  assert property (quiet_in_reset(axi_if.arvalid))
  else $error("assertion axi_arvalid_reset failed");
  irq_reset :
  assert property (quiet_in_reset(fe_if.irq))
  else $error("assertion irq_reset failed");
  pps_reset :
  assert property (quiet_in_reset(fe_if.pps))
  else $error("assertion pps_reset failed");

  axil_ready_first_clock :
  assert property (@(posedge clk) rst_n && !rst_n_q |->
                   !axil_if.awready && !axil_if.wready && !axil_if.arready)
  else $error("assertion axil_ready_first_clock failed");

  // Hold a response until it is taken
  axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil_if.bvalid && !axil_if.bready |=> axil_if.bvalid && $stable(
      axil_if.bresp
  ))
  else $error("assertion axil_b_hold failed");
  axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil_if.rvalid && !axil_if.rready |=>
                   axil_if.rvalid && $stable(
      axil_if.rdata
  ) && $stable(
      axil_if.rresp
  ))
  else $error("assertion axil_r_hold failed");
  axil_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {axil_if.awready, axil_if.wready, axil_if.bvalid, axil_if.arready, axil_if.rvalid}
  ))
  else $error("assertion axil_resp_known failed");

  // Hold a manager request and its payload until it is taken
  axi_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_if.awvalid && !axi_if.awready |=>
                   axi_if.awvalid && $stable(
      {axi_if.awid, axi_if.awaddr, axi_if.awlen,
                                              axi_if.awsize, axi_if.awburst, axi_if.awcache,
                                              axi_if.awprot}
  ))
  else $error("assertion axi_aw_hold failed");
  axi_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_if.wvalid && !axi_if.wready |=>
                   axi_if.wvalid && $stable(
      {axi_if.wdata, axi_if.wstrb, axi_if.wlast}
  ))
  else $error("assertion axi_w_hold failed");
  axi_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_if.arvalid && !axi_if.arready |=>
                   axi_if.arvalid && $stable(
      {axi_if.arid, axi_if.araddr, axi_if.arlen,
                                              axi_if.arsize, axi_if.arburst, axi_if.arcache,
                                              axi_if.arprot}
  ))
  else $error("assertion axi_ar_hold failed");
  axi_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {axi_if.awvalid, axi_if.wvalid, axi_if.arvalid, axi_if.bready, axi_if.rready}
  ))
  else $error("assertion axi_valid_known failed");

  // Take every response outside reset
  axi_bready_high :
  assert property (@(posedge clk) disable iff (!settled_q[2]) rst_n |-> axi_if.bready)
  else $error("assertion axi_bready_high failed");
  axi_rready_high :
  assert property (@(posedge clk) disable iff (!settled_q[2]) rst_n |-> axi_if.rready)
  else $error("assertion axi_rready_high failed");

  // Count the write beats against the burst lengths
  int pending_beats  [$];
  int beats_seen = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_beats.delete();
      beats_seen = 0;
    end else begin
      if (axi_if.awvalid && axi_if.awready) pending_beats.push_back(int'(axi_if.awlen) + 1);
      if (axi_if.wvalid && axi_if.wready) begin
        beats_seen++;
        if (pending_beats.size() > 0) begin
          if (axi_if.wlast != (beats_seen == pending_beats[0]))
            $error(
                "assertion axi_wlast failed: WLAST %0d on beat %0d of %0d",
                axi_if.wlast,
                beats_seen,
                pending_beats[0]
            );
          if (axi_if.wlast || beats_seen == pending_beats[0]) begin
            void'(pending_beats.pop_front());
            beats_seen = 0;
          end
        end
      end
    end
  end
endmodule
