// Ring restart with discarded bursts in flight

module tb_top_host_restart;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [63:0] Sentinel = 64'h5E47_1E15_5E47_1E15;
  localparam bit [3:0] ResultId = 4'd1;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam int InFlight = 4;

  bul_tb_harness #(.MaxCycles(64'd2_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  int errors = 0;
  int checks = 0;
  bit [15:0] next_id = 16'h0200;

  // Result ring bursts seen on the bus
  bit [31:0] result_addresses[$];

  always @(posedge u_harness.clk)
    if (u_harness.selected && u_harness.axi_if.awvalid && u_harness.axi_if.awready &&
        u_harness.axi_if.awid == ResultId)
      result_addresses.push_back(u_harness.axi_if.awaddr);

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_host_restart: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  task automatic expect_ring(int offset, bit [31:0] want, string what);
    bit [31:0] value;
    axil.read(host.ring_reg(host.RingResult, 16'(offset)), value);
    check(value == want, $sformatf("%s: %08h, expected %08h", what, value, want));
  endtask

  // Wait for a ring register to hold a value
  task automatic wait_ring(int offset, bit [31:0] want, int max_clocks, string what);
    bit [31:0] value;
    int waited = 0;
    do begin
      axil.read(host.ring_reg(host.RingResult, 16'(offset)), value);
      if (value == want) break;
      clocks(50);
      waited += 50;
    end while (waited < max_clocks);
    check(value == want, $sformatf("%s: %08h, expected %08h", what, value, want));
  endtask

  // A command with an unknown opcode gives one status 1 result
  task automatic push_malformed(output command_t command);
    command = '0;
    command.opcode = cmd_opcode_e'(8'h07);
    command.command_id = next_id;
    next_id++;
    host.push_command(command);
  endtask

  function automatic record_t status_record(bit [15:0] id, bit [31:0] seq);
    result_record_t record;
    record = '0;
    record.header.seq_number = seq;
    record.header.flags = 8'(ResultMalformed);
    record.header.record_type = RecordResult;
    record.command_id = id;
    record.last_of_command = 1;
    return record_t'(record);
  endfunction

  // Wait for bursts to start and for the memory to hold their responses
  task automatic wait_bursts(int bursts, int held, string what);
    int waited = 0;
    while ((result_addresses.size() < bursts || mem.held_responses(
        ResultId
    ) < held) && waited < 100000) begin
      clocks(10);
      waited += 10;
    end
    check(result_addresses.size() == bursts && mem.held_responses(ResultId) == held, $sformatf(
          "%s: %0d bursts started and %0d responses held, expected %0d and %0d",
          what,
          result_addresses.size(),
          mem.held_responses(
              ResultId
          ),
          bursts,
          held
          ));
  endtask

  task automatic restart_in_flight();
    command_t commands[InFlight];
    command_t after[2];
    bit [31:0] dropped;
    bit [31:0] seq;
    record_t record;

    $display("top_host_restart: %0d result bursts in flight, the first answered SLVERR", InFlight);
    for (int w = 0; w < 8 * 8; w++) mem.write_word(ResultBase + 32'(w * 8), Sentinel);
    host.setup_ring(host.RingResult, ResultBase, 3);
    axil.read(host.ring_reg(host.RingResult, 16'h1C), dropped);
    axil.read(host.ring_reg(host.RingResult, 16'h20), seq);

    // Hold every response until all four bursts are written
    mem.b_allowed[ResultId] = 0;
    mem.add_error(1, RespSlverr, 0, ResultBase, 32'hFFFF_FFFF);
    foreach (commands[k]) push_malformed(commands[k]);
    wait_bursts(InFlight, InFlight, "before the error");
    for (int k = 0; k < InFlight; k++)
      check(result_addresses[k] == ResultBase + 32'(64 * k), $sformatf(
            "burst %0d at %08h, expected %08h", k, result_addresses[k], ResultBase + 32'(64 * k)));

    // The error stops the ring, the three bursts behind it stay unanswered
    mem.b_allowed[ResultId] = 1;
    wait_ring(16'h18, 32'h0000_0005, 20000, "STATUS after SLVERR");
    check(mem.held_responses(ResultId) == InFlight - 1, $sformatf(
          "%0d responses held after the error, expected %0d",
          mem.held_responses(
              ResultId
          ),
          InFlight - 1
          ));
    expect_ring(16'h10, 32'd0, "PRODUCER after the error");
    expect_ring(16'h1C, dropped, "DROPPED after the error");

    // Restart: only the failed record leaves the FIFO now
    $display("top_host_restart: restart with %0d discarded bursts in flight", mem.held_responses(
             ResultId));
    axil.write(host.ring_reg(host.RingResult, 16'h0C), 32'h3);
    expect_ring(16'h18, 32'h0, "STATUS after the restart");
    expect_ring(16'h1C, dropped + 1, "DROPPED after the restart");
    expect_ring(16'h10, 32'd0, "PRODUCER after the restart");

    // The next record goes to PRODUCER behind the discarded bursts
    push_malformed(after[0]);
    wait_bursts(InFlight + 1, InFlight, "after the restart");
    check(result_addresses[InFlight] == ResultBase, $sformatf(
          "burst after the restart at %08h, expected %08h", result_addresses[InFlight], ResultBase
          ));
    clocks(500);
    expect_ring(16'h10, 32'd0, "PRODUCER while the discarded bursts wait");
    expect_ring(16'h1C, dropped + 1, "DROPPED while the discarded bursts wait");

    // Their responses remove and count them, then the new record lands
    mem.b_allowed[ResultId] = -1;
    wait_ring(16'h10, 32'd1, 20000, "PRODUCER after the responses");
    clocks(500);
    expect_ring(16'h10, 32'd1, "PRODUCER counts the new record only");
    expect_ring(16'h1C, dropped + 4, "DROPPED after the discarded responses");
    expect_ring(16'h20, seq + 5, "SEQUENCE after five records");
    expect_ring(16'h18, 32'h0, "STATUS after the discarded responses");
    record = host.read_record(ResultBase);
    check(record == status_record(after[0].command_id, seq + 4), $sformatf(
          "slot 0 after the restart:\n got  %h\n want %h",
          record,
          status_record(
              after[0].command_id, seq + 4
          )
          ));

    // The ring carries on at the next index
    push_malformed(after[1]);
    wait_ring(16'h10, 32'd2, 20000, "PRODUCER after one more record");
    record = host.read_record(ResultBase + 32'd64);
    check(record == status_record(after[1].command_id, seq + 5), "slot 1 after the restart");
    check(
        result_addresses.size() == InFlight + 2 && result_addresses[InFlight+1] == ResultBase + 64,
        "the next burst did not go to slot 1");
    $display("top_host_restart: DROPPED %0d, PRODUCER 2, SEQUENCE %0d", dropped + 4, seq + 6);
  endtask

  initial begin
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd301);
    mem = new(u_harness.axi_if, 64'd302);
    host = new(axil, mem, 64'd303);
    fe = new(u_harness.fe_if, 64'd304);
    fe.keep_samples = 0;
    mem.min_latency = 20;
    mem.max_latency = 60;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset(6);
    host.forget_rings();
    host.setup_ring(host.RingCommand, CmdBase, 4);

    restart_in_flight();

    errors += axil.errors + mem.protocol_errors;
    $display("top_host_restart: %0d checks, %0d write bursts", checks, mem.write_bursts);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
