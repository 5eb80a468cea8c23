// Host interface top-level test

module tb_top_host;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [1:0] Okay = 2'b00;
  localparam bit [1:0] Slverr = 2'b10;
  localparam bit [1:0] Decerr = 2'b11;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] MeasBase = 32'h0003_0000;
  localparam bit [31:0] DumpBase = 32'h0004_0000;
  localparam int ChannelA = 0;
  localparam int ChannelB = 5;
  localparam int ChannelC = 13;

  // Setup window of 512 clocks in front-end samples of 6 clocks. The margin covers the
  // clocks from a front-end strobe to the lane's take point.
  localparam int SetupSamples = 512 / 6;
  localparam int SampleMargin = 8;

  bul_tb_harness #(.MaxCycles(64'd12_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ring_scoreboard result_board;
  bul_ring_scoreboard meas_board;
  bul_ring_scoreboard dump_board;
  int errors = 0;
  int checks = 0;
  int channels[3] = '{ChannelA, ChannelB, ChannelC};

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_host: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  task automatic sample_count(output longint count);
    bit [31:0] low, high;
    axil.read(16'h0214, low);
    axil.read(16'h0218, high);
    count = {high[15:0], low};
  endtask

  // Reset with an access in the first clock after release
  task automatic reset_with_access(bit write_first);
    bit [31:0] data;
    int saved;
    host.consumer_run = '{0, 0, 0, 0};
    u_harness.rst_n <= 1'b0;
    clocks(10);
    host.forget_rings();
    saved = axil.max_delay;
    axil.max_delay = 0;
    u_harness.rst_n <= 1'b1;
    if (write_first) begin
      axil.write(host.RegIrqEnable, 32'h0000_2A5A);
      axil.expect_read(host.RegIrqEnable, 32'h0000_2A5A, '1,
                       "IRQ_ENABLE after a first-clock write");
    end else begin
      axil.expect_read(host.RegId, 32'h4255_4C47, '1, "ID read in the first clock");
    end
    axil.max_delay = saved;
    checks++;
  endtask

  // Check the reset values of a selection of registers
  task automatic check_reset_values();
    axil.expect_read(host.RegId, 32'h4255_4C47, '1, "ID");
    axil.expect_read(host.RegVersion, 32'h0001_0000, '1, "VERSION");
    axil.expect_read(host.RegCommit, 32'h0, '1, "COMMIT");
    axil.expect_read(host.RegCommitPending, 32'h0, '1, "COMMIT_PENDING");
    axil.expect_read(host.RegIrqStatus, 32'h0, '1, "IRQ_STATUS");
    axil.expect_read(host.RegShadowDirty, 32'h0, '1, "SHADOW_DIRTY");
    axil.expect_read(host.RegDfeControl, 32'h0, '1, "DFE_CONTROL");
    axil.expect_read(host.RegIfFreq, 32'h4000_0000, '1, "IF_FREQ");
    axil.expect_read(host.RegEpochPeriod, 32'h0000_03E8, '1, "EPOCH_PERIOD_MS");
    axil.expect_read(16'h0208, 32'h00F9_C180, '1, "PPS_PERIOD");
    axil.expect_read(16'h0210, 32'h0000_3FF0, '1, "PPS_WIDTH");
    axil.expect_read(host.RegSearchGeneration, 32'h0, '1, "SEARCH_GENERATION");
    for (int r = 0; r < 4; r++) begin
      axil.expect_read(host.region_reg(r, 16'h00), 32'h40 + 32'(4 * r), '1, "REGION_CONFIG");
      axil.expect_read(host.region_reg(r, 16'h0C), 32'h0, '1, "REGION_STATUS");
    end
    for (int n = 0; n < 4; n++) begin
      axil.expect_read(host.ring_reg(n, 16'h08), 32'h4, '1, "SIZE_LOG2");
      axil.expect_read(host.ring_reg(n, 16'h0C), 32'h0, '1, "ring CONTROL");
      axil.expect_read(host.ring_reg(n, 16'h10), 32'h0, '1, "PRODUCER");
      axil.expect_read(host.ring_reg(n, 16'h14), 32'h0, '1, "CONSUMER");
      axil.expect_read(host.ring_reg(n, 16'h18), 32'h0, '1, "ring STATUS");
      axil.expect_read(host.ring_reg(n, 16'h20), 32'h0, '1, "SEQUENCE");
    end
    for (int c = 0; c < 24; c += 11) begin
      axil.expect_read(host.chan_reg(16'h2000, c, 16'h10), 32'h2000_0000, '1,
                       "shadow CH_CODE_RATE");
      axil.expect_read(host.chan_reg(16'h4000, c, 16'h10), 32'h2000_0000, '1,
                       "pending CH_CODE_RATE");
      axil.expect_read(host.chan_reg(16'h6000, c, 16'h10), 32'h2000_0000, '1,
                       "active CH_CODE_RATE");
      axil.expect_read(host.chan_reg(16'h6000, c, 16'h00), 32'h0, '1, "active CH_CONTROL");
      axil.expect_read(host.chan_reg(16'h4000, c, 16'h38), 32'h0, '1, "CH_PENDING_VALID");
    end
    $display("top_host: reset values checked");
  endtask

  // Check SLVERR on unmapped addresses and that they have no effect
  task automatic check_unmapped();
    bit [15:0] unmapped[$] = '{
        16'h003C,
        16'h0002,
        16'h0128,
        16'h022C,
        16'h0318,
        16'h0428,
        16'h0818,
        16'h0918,
        16'h100C,
        16'h13FC,
        16'h203C,
        16'h403C,
        16'h603C,
        16'h8004,
        16'hA000,
        16'hFFFC,
        16'h0101
    };
    bit [31:0] data;
    foreach (unmapped[i]) begin
      axil.write(unmapped[i], 32'hFFFF_FFFF, Slverr);
      axil.read(unmapped[i], data, Slverr);
      check(data == 0, $sformatf("unmapped read %04h returned %08h", unmapped[i], data));
    end
    axil.expect_read(host.RegIrqStatus, 32'h0, '1, "IRQ_STATUS after unmapped writes");
    axil.expect_read(host.RegShadowDirty, 32'h0, '1, "SHADOW_DIRTY after unmapped writes");

    // Write byte lanes of a plain register
    axil.write(host.RegIrqEnable, 32'h0000_0000);
    axil.write(host.RegIrqEnable, 32'h0000_3FFF, Okay, 4'b0010);
    axil.expect_read(host.RegIrqEnable, 32'h0000_3F00, '1, "IRQ_ENABLE byte 1 write");
    axil.write(host.RegIrqEnable, 32'h0000_0000);
    axil.expect_read(host.RegId, 32'h4255_4C47, '1, "ID after writes");
    axil.write(host.RegId, 32'h0);
    axil.expect_read(host.RegId, 32'h4255_4C47, '1, "RO ID after a write");
    $display("top_host: %0d unmapped addresses answered SLVERR", unmapped.size());
  endtask

  // Enable a tracking channel through its shadow bank
  task automatic write_channel(int channel, int prn, bit [15:0] lock_threshold);
    axil.write(host.chan_reg(16'h2000, channel, 16'h08), 32'h0);
    axil.write(host.chan_reg(16'h2000, channel, 16'h0C), 32'h0);
    axil.write(host.chan_reg(16'h2000, channel, 16'h10), 32'h2000_0000);
    axil.write(host.chan_reg(16'h2000, channel, 16'h2C), 32'(lock_threshold));
    axil.write(host.chan_reg(16'h2000, channel, 16'h00), 32'h1 | (32'(prn - 1) << 8));
  endtask

  // Stop every record source and let the rings drain
  task automatic stop_sources(bit [15:0] generation);
    axil.write(host.RegTbControl, 32'h0);
    foreach (channels[i]) axil.write(host.chan_reg(16'h2000, channels[i], 16'h00), 32'h0);
    axil.write(host.RegCommit, 32'(generation));
    clocks(2 * 98208);
    host.consumer_run = '{0, 0, 0, 0};
    clocks(3000);
    for (int n = 1; n < 4; n++) host.service(n);
    clocks(3000);
    for (int n = 1; n < 4; n++) host.service(n);
  endtask

  task automatic start_rings();
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 3);
    host.setup_ring(host.RingMeas, MeasBase, 4);
    host.setup_ring(host.RingDump, DumpBase, 4);
    result_board.restart();
    meas_board.restart();
    dump_board.restart();
    for (int n = 1; n < 4; n++) host.received[n].delete();
    fork
      host.consume(host.RingResult);
      host.consume(host.RingMeas);
      host.consume(host.RingDump);
    join_none
  endtask

  // Check dump records: sequence, generation switch and the closing epoch
  function automatic void check_dumps(int channel, int old_generation, int new_generation,
                                      longint commit_before, longint commit_after,
                                      bit expect_switch);
    longint last_old_close = -1;
    longint first_new_close = -1;
    int count = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (int'(dump.channel) != channel) continue;
      count++;
      if (int'(dump.header.generation) == old_generation) begin
        check(first_new_close < 0, $sformatf(
              "channel %0d dump of generation %0d after one of generation %0d",
              channel,
              old_generation,
              new_generation
              ));
        last_old_close = longint'(dump.close_sample);
      end else if (int'(dump.header.generation) == new_generation) begin
        if (first_new_close < 0) first_new_close = longint'(dump.close_sample);
      end
    end
    check(count > 4, $sformatf("channel %0d has only %0d dumps", channel, count));
    if (!expect_switch) begin
      check(first_new_close < 0, $sformatf(
            "untouched channel %0d shows generation %0d", channel, new_generation));
      return;
    end
    check(
        last_old_close >= commit_before + SetupSamples - SampleMargin
          && last_old_close < commit_after + SetupSamples + SampleMargin + 16368,
        $sformatf(
        "channel %0d switched at the epoch of sample %0d, commit between %0d and %0d, due %0d samples later",
        channel,
        last_old_close,
        commit_before,
        commit_after,
        SetupSamples
        ));
    check(first_new_close == last_old_close + 16368, $sformatf(
          "channel %0d first dump of generation %0d closes at %0d, previous at %0d",
          channel,
          new_generation,
          first_new_close,
          last_old_close
          ));
  endfunction

  // Check the headers and sequence of every record received on a ring
  task automatic check_ring(int ring, bul_ring_scoreboard board);
    bit [31:0] dropped, next_sequence;
    foreach (host.received[ring][r]) void'(board.check_header(host.received[ring][r]));
    axil.read(host.ring_reg(ring, 16'h1C), dropped);
    axil.read(host.ring_reg(ring, 16'h20), next_sequence);
    board.check_drops(longint'(dropped), longint'(next_sequence));
    check(board.next_seq == longint'(next_sequence), $sformatf(
          "ring %0d SEQUENCE %0d, records end at %0d", ring, next_sequence, board.next_seq));
    $display("top_host: ring %0d: %0d records, %0d missing, DROPPED %0d, SEQUENCE %0d", ring,
             host.received[ring].size(), board.gaps, dropped, next_sequence);
  endtask

  // Predict the record of a command that ends without a search
  function automatic record_t status_record(command_t command, result_status_e status,
                                            bit [15:0] generation);
    result_record_t record;
    record = '0;
    record.header.flags = 8'(status);
    record.header.record_type = RecordResult;
    record.header.generation = generation;
    record.command_id = command.command_id;
    record.last_of_command = 1;
    return record_t'(record);
  endfunction

  function automatic command_t search_command(bit [15:0] id, bit verify, int region);
    command_t command;
    command = '0;
    command.opcode = CmdSearchCold;
    command.command_id = id;
    command.prn_mask = 32'h0000_0010;
    command.search_region = RegionW'(region);
    command.verify_region = RegionW'(region);
    command.verify_enable = verify;
    command.search_start_ms = 0;
    command.search_length_ms = 4;
    command.verify_start_ms = 8;
    command.verify_length_ms = 4;
    command.k_ms = 1;
    command.n = 2;
    command.verify_k_ms = 1;
    command.verify_n = 2;
    return command;
  endfunction

  // Commands that end in a status record, one with a read error first
  task automatic run_commands();
    command_t commands[$];
    result_status_e statuses[$];
    record_t expected[$];
    bit [31:0] status, consumer;
    command_t command;
    int waited;
    axil.write(16'h0800, 32'h0000_0480);
    axil.write(host.RegCommit, 32'd21);
    command = search_command(16'h0101, 1, 0);
    command.opcode = cmd_opcode_e'(8'h07);
    commands.push_back(command);
    statuses.push_back(ResultMalformed);
    commands.push_back(search_command(16'h0102, 0, 0));
    statuses.push_back(ResultNoVerifySpan);
    commands.push_back(search_command(16'h0103, 1, 0));
    statuses.push_back(ResultRegionNotValid);
    command = search_command(16'h0104, 1, 2);
    command.k_ms = 0;
    commands.push_back(command);
    statuses.push_back(ResultMalformed);
    command = '0;
    command.opcode = CmdCaptureOut;
    command.command_id = 16'h0105;
    command.search_region = 2'd3;
    command.capture_words = 32'd64;
    command.capture_address = 64'h0005_0000;
    commands.push_back(command);
    statuses.push_back(ResultRegionNotValid);

    // Fail the read of the first command with DECERR
    mem.add_error(0, Decerr, 0, CmdBase, 32'hFFFF_0000);
    host.push_command(commands[0]);
    waited = 0;
    do begin
      clocks(200);
      axil.read(host.ring_reg(host.RingCommand, 16'h18), status);
      waited += 200;
    end while (!status[0] && waited < 100000);
    check(status == 32'h7, $sformatf("command ring STATUS %08h after DECERR, expected 7", status));
    axil.read(host.ring_reg(host.RingCommand, 16'h14), consumer);
    check(consumer == 0, $sformatf("command ring CONSUMER moved to %0d on a read error", consumer));
    host.restart_ring(host.RingCommand);
    axil.expect_read(host.ring_reg(host.RingCommand, 16'h18), 32'h0, '1,
                     "command STATUS after restart");

    for (int i = 1; i < commands.size(); i++) host.push_command(commands[i]);
    foreach (commands[i]) expected.push_back(status_record(commands[i], statuses[i], 16'd21));
    host.wait_records(host.RingResult, expected.size(), 400000);
    check(host.received[host.RingResult].size() == expected.size(), $sformatf(
          "%0d result records, expected %0d", host.received[host.RingResult].size(), expected.size()
          ));
    foreach (host.received[host.RingResult][r])
      if (r < expected.size())
        result_board.compare(host.received[host.RingResult][r], expected[r], $sformatf(
                             "status record of command %0d", r));
    $display("top_host: %0d commands gave status records", commands.size());
  endtask

  initial begin
    bit [31:0] value;
    longint sample_before, sample_after;
    bul_sat sat;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd11);
    mem  = new(u_harness.axi_if, 64'd12);
    host = new(axil, mem, 64'd13);
    fe   = new(u_harness.fe_if, 64'd14);
    sat  = new(4, 100.0, 500.0, 45.0);
    fe.add_sat(sat);
    result_board = new("result ring", RecordResult);
    meas_board = new("measurement ring", RecordMeasurement);
    dump_board = new("dump ring", RecordDump);
    fe.keep_samples = 0;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none

    $display("top_host: reset with a read in the first clock");
    reset_with_access(0);
    check_reset_values();
    check_unmapped();

    $display("top_host: reset with a write in the first clock");
    reset_with_access(1);
    axil.write(host.RegIrqEnable, 32'h0);

    // Channels, epochs and rings
    start_rings();
    axil.write(host.RegEpochPeriod, 32'd1);
    axil.write(host.RegTbControl, 32'h1);
    write_channel(ChannelA, 4, 16'h0000);
    write_channel(ChannelB, 9, 16'h0000);
    write_channel(ChannelC, 17, 16'h0000);
    axil.expect_read(host.RegShadowDirty,
                     (32'h1 << ChannelA) | (32'h1 << ChannelB) | (32'h1 << ChannelC), '1,
                     "SHADOW_DIRTY");
    axil.write(host.RegCommit, 32'd7);
    axil.expect_read(host.RegCommit, 32'd7, '1, "COMMIT read back");
    clocks(3 * 98208);
    axil.expect_read(host.chan_reg(16'h6000, ChannelA, 16'h34), 32'd7, '1, "active generation");
    axil.expect_read(host.chan_reg(16'h6000, ChannelC, 16'h00), 32'h1 | (32'(17 - 1) << 8),
                     32'h1F01, "active CH_CONTROL");

    // Commit a lock threshold change to one channel
    write_channel(ChannelA, 4, 16'h0040);
    sample_count(sample_before);
    axil.write(host.RegCommit, 32'd8);
    sample_count(sample_after);
    axil.read(host.RegCommitPending, value);
    axil.expect_read(host.chan_reg(16'h4000, ChannelA, 16'h34), 32'd8, '1, "pending generation");
    clocks(5 * 98208);
    axil.expect_read(host.chan_reg(16'h6000, ChannelA, 16'h34), 32'd8, '1, "active generation 8");
    axil.expect_read(host.chan_reg(16'h6000, ChannelA, 16'h2C), 32'h40, '1, "active CH_LOCK");
    axil.expect_read(host.chan_reg(16'h6000, ChannelB, 16'h34), 32'd7, '1, "untouched channel");
    axil.expect_read(host.RegCommitPending, 32'h0, '1, "COMMIT_PENDING after the epoch");
    host.service(host.RingDump);
    host.service(host.RingMeas);
    check_dumps(ChannelA, 7, 8, sample_before, sample_after, 1);
    check_dumps(ChannelB, 7, 8, sample_before, sample_after, 0);
    check_dumps(ChannelC, 7, 8, sample_before, sample_after, 0);
    $display(
        "top_host: commit of generation 8 applied at the channel's first code epoch after its window");

    // Stall the dump consumer so records drop, then fail one dump write
    host.consumer_run[host.RingDump] = 0;
    clocks(9 * 98208);
    mem.add_error(1, Slverr, 0, DumpBase, 32'hFFFF_0000);
    host.service(host.RingDump);
    begin
      int waited = 0;
      do begin
        clocks(1000);
        axil.read(host.ring_reg(host.RingDump, 16'h18), value);
        waited += 1000;
      end while (!value[0] && waited < 400000);
    end
    check(value == 32'h5, $sformatf("dump ring STATUS %08h after SLVERR, expected 5", value));
    axil.read(host.RegIrqStatus, value);
    check(value[5], "ring-error interrupt bit not set");
    axil.read(host.ring_reg(host.RingMeas, 16'h18), value);
    check(value == 0, "measurement ring stopped with the dump ring");
    clocks(2 * 98208);
    host.service(host.RingDump);
    host.restart_ring(host.RingDump);
    axil.write(host.RegIrqStatus, 32'h20);
    fork
      host.consume(host.RingDump);
    join_none
    clocks(3 * 98208);

    run_commands();

    stop_sources(16'd9);
    check_ring(host.RingResult, result_board);
    check_ring(host.RingMeas, meas_board);
    check_ring(host.RingDump, dump_board);
    check(dump_board.gaps > 0, "the stalled and failed dump ring lost no record");

    // Reset while dump writes are in flight, keep their responses
    $display("top_host: reset in mid-DMA");
    mem.keep_after_reset = 1;
    write_channel(ChannelA, 4, 16'h0000);
    write_channel(ChannelB, 9, 16'h0000);
    axil.write(host.RegCommit, 32'd10);
    axil.write(host.RegTbControl, 32'h1);
    fork
      host.consume(host.RingDump);
      host.consume(host.RingMeas);
    join_none
    begin
      int waited = 0;
      while (!(u_harness.axi_if.awvalid || mem.outstanding() > 0) && waited < 400000) begin
        clocks(1);
        waited++;
      end
      check(waited < 400000, "no DMA in flight before the reset");
    end
    reset_with_access(0);
    clocks(200);
    mem.keep_after_reset = 0;
    check_reset_values();
    start_rings();
    write_channel(ChannelB, 9, 16'h0000);
    axil.write(host.RegCommit, 32'd3);
    axil.write(host.RegEpochPeriod, 32'd1);
    axil.write(host.RegTbControl, 32'h1);
    clocks(4 * 98208);
    stop_sources(16'd4);
    check(host.received[host.RingDump].size() >= 4, "no dump records after the reset");
    check(host.received[host.RingMeas].size() >= 4, "no measurement records after the reset");
    check_ring(host.RingMeas, meas_board);
    check_ring(host.RingDump, dump_board);
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      check(
          dump.channel == ChannelB && (dump.header.generation == 3 || dump.header.generation == 4),
          $sformatf(
          "dump after reset from channel %0d generation %0d", dump.channel, dump.header.generation
          ));
    end

    errors += axil.errors + mem.protocol_errors + result_board.errors + meas_board.errors
        + dump_board.errors;
    $display(
        "top_host: %0d checks, %0d register accesses, %0d write and %0d read bursts, %0d error responses, most outstanding %0d",
        checks, axil.reads + axil.writes, mem.write_bursts, mem.read_bursts, mem.error_responses,
        mem.max_outstanding);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
