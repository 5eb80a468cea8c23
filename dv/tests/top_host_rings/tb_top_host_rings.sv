// Host ring top-level test

module tb_top_host_rings;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] DisableBase = 32'h0002_8000;
  localparam bit [31:0] MeasBase = 32'h0003_0000;
  localparam bit [31:0] DumpBase = 32'h0004_0000;
  localparam bit [31:0] CaptureBase = 32'h0010_0000;
  localparam bit [63:0] HighCapture = 64'h0000_0001_0020_0000;
  localparam bit [63:0] Sentinel = 64'h5E47_1E15_5E47_1E15;
  localparam bit [15:0] SearchGeneration = 16'd21;
  localparam int Region = 1;
  localparam int RegionMs = 2;
  localparam int CaptureWords = 1024;
  localparam int Channels = 24;

  bul_tb_harness #(.MaxCycles(64'd10_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard boards[4];
  int errors = 0;
  int checks = 0;
  bit [15:0] next_id = 16'h0100;

  // Write bursts seen on the bus, by ID
  int aw_count[16];
  int b_count[16];
  bit [31:0] capture_addresses[$];

  always @(posedge u_harness.clk) if (u_harness.selected) begin
    if (u_harness.axi_if.awvalid && u_harness.axi_if.awready) begin
      aw_count[u_harness.axi_if.awid]++;
      if (u_harness.axi_if.awid == 4'd4) capture_addresses.push_back(u_harness.axi_if.awaddr);
    end
    if (u_harness.axi_if.bvalid && u_harness.axi_if.bready) b_count[u_harness.axi_if.bid]++;
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_host_rings: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  task automatic read_ring(int ring, int offset, output bit [31:0] value);
    axil.read(host.ring_reg(ring, 16'(offset)), value);
  endtask

  task automatic write_ring(int ring, int offset, bit [31:0] value);
    axil.write(host.ring_reg(ring, 16'(offset)), value);
  endtask

  // Poll a ring register until it holds a value, return 0 on time-out
  task automatic wait_ring(int ring, int offset, bit [31:0] value, int max_clocks, output bit ok);
    bit [31:0] seen;
    int waited = 0;
    ok = 0;
    while (waited < max_clocks) begin
      read_ring(ring, offset, seen);
      if (seen == value) begin
        ok = 1;
        return;
      end
      clocks(100);
      waited += 100;
    end
  endtask

  // A command with an unknown opcode, answered by one status record
  task automatic push_malformed(output command_t command);
    command = '0;
    command.opcode = cmd_opcode_e'(8'h07);
    command.command_id = next_id;
    next_id++;
    host.push_command(command);
  endtask

  function automatic record_t status_record(bit [15:0] id, result_status_e status);
    result_record_t record;
    record = '0;
    record.header.flags = 8'(status);
    record.header.record_type = RecordResult;
    record.header.generation = SearchGeneration;
    record.command_id = id;
    record.last_of_command = 1;
    return record_t'(record);
  endfunction

  function automatic record_t read_slot(bit [31:0] base, int slot);
    return host.read_record(base + 32'(slot * 64));
  endfunction

  function automatic void fill_sentinel(bit [31:0] base, int slots);
    for (int w = 0; w < slots * 8; w++) mem.write_word(base + 32'(w * 8), Sentinel);
  endfunction

  function automatic bit slot_untouched(bit [31:0] base, int slot);
    for (int w = 0; w < 8; w++)
    if (mem.read_word(base + 32'(slot * 64 + w * 8)) != Sentinel) return 0;
    return 1;
  endfunction

  // Check a result record found in host memory against its command
  function automatic void check_status_at(bit [31:0] base, int slot, bit [15:0] id, longint seq,
                                          string what);
    record_t record;
    record_header_t header;
    record = read_slot(base, slot);
    header = record_header_t'(record[63:0]);
    boards[host.RingResult].compare(record, status_record(id, ResultMalformed), what);
    check(longint'(header.seq_number) == seq, $sformatf(
          "%s: sequence %0d, expected %0d", what, header.seq_number, seq));
  endfunction

  // Reset the block and configure the DFE before the first sample
  task automatic reset_block();
    host.consumer_run = '{0, 0, 0, 0};
    u_harness.reset(6);
    ref_model.reset();
    host.forget_rings();
    axil.max_delay = 0;
    axil.write(host.RegDfeControl, (32'(scenario.requant_shift) << 8) | 32'(fe.three_bit));
    axil.write(host.RegIfFreq, scenario.if_freq);
    axil.max_delay = 3;
    check(fe.samples_since_reset == 0, "samples arrived before the DFE was configured");
  endtask

  // SIZE_LOG2 of 0 acts as 1: two records, the rest wait in the FIFO or drop
  task automatic size_zero();
    command_t commands[7];
    bit [31:0] value;
    bit ok;
    $display("top_host_rings: SIZE_LOG2 0 on the result ring");
    fill_sentinel(ResultBase, 8);
    write_ring(host.RingResult, 16'h0C, 32'h0);
    write_ring(host.RingResult, 16'h00, ResultBase);
    write_ring(host.RingResult, 16'h08, 32'h0);
    write_ring(host.RingResult, 16'h14, 32'h0);
    write_ring(host.RingResult, 16'h0C, 32'h1);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h08), 32'h0, '1, "SIZE_LOG2 0 read back");
    foreach (commands[i]) push_malformed(commands[i]);
    wait_ring(host.RingCommand, 16'h14, 32'd7, 200000, ok);
    check(ok, "the command ring did not consume seven commands");
    clocks(3000);

    // Two records in the ring, four in the FIFO, one dropped
    axil.expect_read(host.ring_reg(host.RingResult, 16'h10), 32'd2, '1, "PRODUCER of a full ring");
    axil.expect_read(host.ring_reg(host.RingResult, 16'h1C), 32'd1, '1, "DROPPED with FIFO full");
    axil.expect_read(host.ring_reg(host.RingResult, 16'h20), 32'd7, '1, "SEQUENCE");
    check_status_at(ResultBase, 0, commands[0].command_id, 0, "record 0 of a two-record ring");
    check_status_at(ResultBase, 1, commands[1].command_id, 1, "record 1 of a two-record ring");
    for (int s = 2; s < 8; s++)
      check(slot_untouched(ResultBase, s), $sformatf(
            "slot %0d written though SIZE_LOG2 0 gives two slots", s));

    // Consume two at a time, the FIFO records follow at slots 0 and 1
    for (int round = 0; round < 2; round++) begin
      write_ring(host.RingResult, 16'h14, 32'(2 + 2 * round));
      wait_ring(host.RingResult, 16'h10, 32'(4 + 2 * round), 20000, ok);
      check(ok, $sformatf("PRODUCER did not reach %0d", 4 + 2 * round));
      check_status_at(ResultBase, 0, commands[2+2*round].command_id, 2 + 2 * round, $sformatf(
                      "record %0d", 2 + 2 * round));
      check_status_at(ResultBase, 1, commands[3+2*round].command_id, 3 + 2 * round, $sformatf(
                      "record %0d", 3 + 2 * round));
    end
    write_ring(host.RingResult, 16'h14, 32'd6);
    for (int s = 2; s < 8; s++)
      check(slot_untouched(ResultBase, s), $sformatf("slot %0d written after draining", s));
    read_ring(host.RingResult, 16'h10, value);
    check(value == 6, $sformatf("PRODUCER %0d after draining, expected 6", value));
  endtask

  // SIZE_LOG2 above 16 acts as 16: a ring of 65,536 records
  task automatic size_above_16();
    command_t commands[2];
    bit ok;
    $display("top_host_rings: SIZE_LOG2 20 on the result ring");
    write_ring(host.RingResult, 16'h0C, 32'h0);
    write_ring(host.RingResult, 16'h08, 32'd20);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h08), 32'd20, '1, "SIZE_LOG2 20 read back");

    // Leave one free slot of 65,536, so a larger ring would take both records
    write_ring(host.RingResult, 16'h14, 32'd6 - 32'd65535);
    write_ring(host.RingResult, 16'h0C, 32'h1);
    foreach (commands[i]) push_malformed(commands[i]);
    wait_ring(host.RingCommand, 16'h14, 32'd9, 200000, ok);
    check(ok, "the command ring did not consume two more commands");
    clocks(3000);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h10), 32'd7, '1,
                     "PRODUCER with one free slot of 65,536");
    check_status_at(ResultBase, 6, commands[0].command_id, 7, "record at index 6 of 65,536");
    check(slot_untouched(ResultBase, 7), "slot 7 written though the ring was full");

    // Free the ring while disabled, the waiting record goes to index 7
    write_ring(host.RingResult, 16'h0C, 32'h0);
    write_ring(host.RingResult, 16'h14, 32'd7);
    write_ring(host.RingResult, 16'h0C, 32'h1);
    wait_ring(host.RingResult, 16'h10, 32'd8, 20000, ok);
    check(ok, "the waiting record was not written after CONSUMER moved");
    check_status_at(ResultBase, 7, commands[1].command_id, 8, "record at index 7 of 65,536");
    write_ring(host.RingResult, 16'h14, 32'd8);
  endtask

  // CONSUMER across 2^32: PRODUCER - CONSUMER is taken modulo 2^32
  task automatic consumer_wrap();
    command_t commands[9];
    bit [31:0] consumer;
    bit ok;
    $display("top_host_rings: CONSUMER across 2^32");
    fill_sentinel(ResultBase, 16);
    write_ring(host.RingResult, 16'h0C, 32'h0);
    write_ring(host.RingResult, 16'h08, 32'd4);

    // PRODUCER is 8, so 14 records outstanding put CONSUMER at 2^32 - 6
    consumer = 32'd8 - 32'd14;
    write_ring(host.RingResult, 16'h14, consumer);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h14), consumer, '1,
                     "CONSUMER near 2^32 read back");
    write_ring(host.RingResult, 16'h0C, 32'h1);
    for (int i = 0; i < 4; i++) push_malformed(commands[i]);
    wait_ring(host.RingCommand, 16'h14, 32'd13, 200000, ok);
    check(ok, "the command ring did not consume four more commands");
    clocks(3000);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h10), 32'd10, '1,
                     "PRODUCER with two free slots below the wrap");
    check(slot_untouched(ResultBase, 10), "slot 10 written though the ring was full");

    // Advance CONSUMER to 2^32 - 1 and fill the ring again
    write_ring(host.RingResult, 16'h14, 32'hFFFF_FFFF);
    wait_ring(host.RingResult, 16'h10, 32'd12, 20000, ok);
    check(ok, "the two waiting records were not written after CONSUMER moved to 2^32 - 1");
    for (int i = 4; i < 9; i++) push_malformed(commands[i]);
    wait_ring(host.RingCommand, 16'h14, 32'd18, 200000, ok);
    check(ok, "the command ring did not consume five more commands");
    clocks(3000);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h10), 32'd15, '1,
                     "PRODUCER of a full ring with CONSUMER at 2^32 - 1");

    // Advance CONSUMER across the wrap to 3, the two waiting records follow
    write_ring(host.RingResult, 16'h14, 32'd3);
    wait_ring(host.RingResult, 16'h10, 32'd17, 20000, ok);
    check(ok, "PRODUCER did not reach 17 after CONSUMER crossed 2^32");
    for (int i = 0; i < 9; i++)
      check_status_at(ResultBase, (8 + i) % 16, commands[i].command_id, 9 + i, $sformatf(
                      "record %0d across the CONSUMER wrap", 8 + i));
    write_ring(host.RingResult, 16'h14, 32'd17);
  endtask

  // Clear enable while a burst is in flight: the burst ends, the FIFO stays
  task automatic disable_mid_burst();
    command_t kept[6];
    command_t lost[2];
    bit [31:0] producer, value, dropped_before, sequence_before;
    int aw_before, b_before, aw_at_disable;
    int saved_min, saved_max;
    bit ok;
    $display("top_host_rings: disable the result ring in mid-burst");
    fill_sentinel(DisableBase, 2);
    write_ring(host.RingResult, 16'h0C, 32'h0);
    write_ring(host.RingResult, 16'h00, DisableBase);
    write_ring(host.RingResult, 16'h08, 32'd1);
    write_ring(host.RingResult, 16'h14, 32'd17);
    write_ring(host.RingResult, 16'h0C, 32'h1);

    // Two records fill the ring and four wait in the FIFO
    foreach (kept[i]) push_malformed(kept[i]);
    wait_ring(host.RingCommand, 16'h14, 32'd24, 200000, ok);
    check(ok, "the command ring did not consume six more commands");
    clocks(3000);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h10), 32'd19, '1,
                     "PRODUCER before the disable");

    // Slow the memory, free one slot and disable at the burst's address
    saved_min = mem.min_latency;
    saved_max = mem.max_latency;
    mem.min_latency = 600;
    mem.max_latency = 600;
    aw_before = aw_count[1];
    b_before = b_count[1];
    write_ring(host.RingResult, 16'h14, 32'd18);
    while (aw_count[1] == aw_before) clocks(1);
    write_ring(host.RingResult, 16'h0C, 32'h0);
    aw_at_disable = aw_count[1];
    check(b_count[1] == b_before, "the burst had its response before the disable was written");
    axil.expect_read(host.ring_reg(host.RingResult, 16'h0C), 32'h0, 32'h1,
                     "CONTROL.enable cleared");

    // Records offered while disabled are discarded without a number or a count
    read_ring(host.RingResult, 16'h1C, dropped_before);
    read_ring(host.RingResult, 16'h20, sequence_before);
    foreach (lost[i]) push_malformed(lost[i]);
    wait_ring(host.RingCommand, 16'h14, 32'd26, 200000, ok);
    check(ok, "the command ring did not consume two commands while the result ring was off");
    clocks(3000);
    read_ring(host.RingResult, 16'h10, producer);
    check(producer == 20, $sformatf(
          "PRODUCER %0d after the burst in flight ended, expected 20", producer));
    check(b_count[1] == b_before + 1, "the burst in flight did not complete");
    check(aw_count[1] == aw_at_disable, $sformatf(
          "%0d result bursts started while the ring was disabled", aw_count[1] - aw_at_disable));
    check_status_at(DisableBase, 1, kept[2].command_id, 20, "record written across the disable");
    axil.expect_read(host.ring_reg(host.RingResult, 16'h1C), dropped_before, '1,
                     "DROPPED after records offered to the disabled ring");
    axil.expect_read(host.ring_reg(host.RingResult, 16'h20), sequence_before, '1,
                     "SEQUENCE after records offered to the disabled ring");
    mem.min_latency = saved_min;
    mem.max_latency = saved_max;

    // Enable again: the three FIFO records follow in order
    write_ring(host.RingResult, 16'h0C, 32'h1);
    for (int k = 0; k < 3; k++) begin
      write_ring(host.RingResult, 16'h14, 32'(19 + k));
      wait_ring(host.RingResult, 16'h10, 32'(21 + k), 20000, ok);
      check(ok, $sformatf("kept FIFO record %0d was not written after the enable", k));
      check_status_at(DisableBase, (20 + k) % 2, kept[3+k].command_id, 21 + k, $sformatf(
                      "kept FIFO record %0d", k));
    end
    write_ring(host.RingResult, 16'h14, 32'd23);
    clocks(3000);
    axil.expect_read(host.ring_reg(host.RingResult, 16'h10), 32'd23, '1,
                     "PRODUCER after the FIFO drained");
    read_ring(host.RingResult, 16'h1C, value);
    $display("top_host_rings: DROPPED %0d after two records offered to the disabled ring", value);
  endtask

  // Enable tracking channels with 1 ms dumps
  task automatic enable_channels(int count, bit [15:0] generation);
    for (int c = 0; c < count; c++) begin
      axil.write(host.chan_reg(16'h2000, c, 16'h08), 32'h0);
      axil.write(host.chan_reg(16'h2000, c, 16'h0C), 32'h0);
      axil.write(host.chan_reg(16'h2000, c, 16'h10), 32'h2000_0000);
      axil.write(host.chan_reg(16'h2000, c, 16'h00), 32'h1 | (32'(c % 32) << 8));
    end
    axil.write(host.RegCommit, 32'(generation));
  endtask

  task automatic disable_channels(int count, bit [15:0] generation);
    for (int c = 0; c < count; c++) axil.write(host.chan_reg(16'h2000, c, 16'h00), 32'h0);
    axil.write(host.RegCommit, 32'(generation));
  endtask

  // Check the sequence of every record received and the drop counters
  task automatic check_ring(int ring, string what, bit [31:0] dropped_before = 0);
    bit [31:0] dropped, next_sequence;
    foreach (host.received[ring][r]) void'(boards[ring].check_header(host.received[ring][r]));
    read_ring(ring, 16'h1C, dropped);
    dropped -= dropped_before;
    read_ring(ring, 16'h20, next_sequence);
    boards[ring].check_drops(longint'(dropped), longint'(next_sequence));
    $display("top_host_rings: %s: %0d records, %0d missing, DROPPED %0d, SEQUENCE %0d", what,
             host.received[ring].size(), boards[ring].gaps, dropped, next_sequence);
  endtask

  function automatic command_t capture_out(bit [63:0] address);
    command_t command;
    command = '0;
    command.opcode = CmdCaptureOut;
    command.command_id = next_id;
    next_id++;
    command.search_region   = RegionW'(Region);
    command.capture_words   = 32'(CaptureWords);
    command.capture_address = address;
    return command;
  endfunction

  // Every ring and the capture-out stream at once
  task automatic all_rings_loaded();
    command_t command;
    bit [15:0] capture_id;
    int mismatches, captured, result_seen;
    bit [31:0] value;
    bit [31:0] dropped_before[4];
    $display("top_host_rings: all rings and capture-out at once");
    host.ring_consumer[host.RingResult] = 23;
    host.setup_ring(host.RingResult, ResultBase, 5);
    host.setup_ring(host.RingMeas, MeasBase, 6);
    host.setup_ring(host.RingDump, DumpBase, 6);
    read_ring(host.RingResult, 16'h20, value);
    boards[host.RingResult].restart(longint'(value));
    for (int n = 1; n < 4; n++) read_ring(n, 16'h1C, dropped_before[n]);
    foreach (host.received[n]) host.received[n].delete();
    host.service_min = '{0, 50, 50, 50};
    host.service_max = '{0, 1500, 1500, 1500};
    fork
      host.consume(host.RingResult);
      host.consume(host.RingMeas);
      host.consume(host.RingDump);
    join_none
    enable_channels(Channels, 16'd31);
    axil.write(host.RegEpochPeriod, 32'd1);
    axil.write(host.RegTbControl, 32'h1);
    clocks(98208);

    // Capture-out and status commands while the channels run
    command = capture_out(64'(CaptureBase));
    capture_id = command.command_id;
    host.push_command(command);
    for (int i = 0; i < 3; i++) begin
      push_malformed(command);
      clocks(3000);
    end
    clocks(3 * 98208);
    axil.write(host.RegTbControl, 32'h0);
    disable_channels(Channels, 16'd32);
    clocks(2 * 98208);
    host.consumer_run = '{0, 0, 0, 0};
    clocks(5000);
    for (int n = 1; n < 4; n++) host.service(n);

    // Nothing lost, the capture equal to the reference
    check_ring(host.RingResult, "result ring under load", dropped_before[host.RingResult]);
    check_ring(host.RingMeas, "measurement ring under load", dropped_before[host.RingMeas]);
    check_ring(host.RingDump, "dump ring under load", dropped_before[host.RingDump]);
    for (int n = 1; n < 4; n++) begin
      read_ring(n, 16'h1C, value);
      check(value == dropped_before[n], $sformatf(
            "ring %0d dropped %0d records under load", n, value - dropped_before[n]));
    end
    check(host.received[host.RingMeas].size() >= 3 * Channels, $sformatf(
          "%0d measurement records under load", host.received[host.RingMeas].size()));
    check(host.received[host.RingDump].size() >= 3 * Channels, $sformatf(
          "%0d dump records under load", host.received[host.RingDump].size()));
    result_seen = 0;
    foreach (host.received[host.RingResult][r]) begin
      result_record_t record;
      record = result_record_t'(host.received[host.RingResult][r]);
      if (record.command_id == capture_id) begin
        result_seen++;
        check(record.header.flags == 8'(ResultOk) && record.last_of_command, $sformatf(
              "capture-out status %0d", record.header.flags));
      end
    end
    check(host.received[host.RingResult].size() == 4 && result_seen == 1, $sformatf(
          "%0d result records, %0d for the capture-out, expected 4 and 1",
          host.received[host.RingResult].size(),
          result_seen
          ));
    mismatches = 0;
    for (int w = 0; w < CaptureWords; w++) begin
      if (mem.read_word(CaptureBase + 32'(w * 8)) !== ref_model.region_word(RegionMs, w)) begin
        mismatches++;
        if (mismatches <= 3) $display("ERROR top_host_rings: capture word %0d differs", w);
      end
    end
    captured = capture_addresses.size();
    check(mismatches == 0, $sformatf(
          "%0d of %0d capture words differ under load", mismatches, CaptureWords));
    $display("top_host_rings: capture-out of %0d words in %0d bursts under load", CaptureWords,
             captured);
  endtask

  // Capture-out to an address above 4 GB: bits [63:32] are ignored on the 32-bit bus
  task automatic capture_above_4gb();
    command_t command;
    result_record_t record;
    bit found;
    int first;
    int waited;
    int mismatches;
    bit [31:0] low_address;
    $display("top_host_rings: capture-out to %016h", HighCapture);
    low_address = HighCapture[31:0];
    host.received[host.RingResult].delete();
    first   = capture_addresses.size();
    command = capture_out(HighCapture);
    host.push_command(command);
    found  = 0;
    waited = 0;
    while (!found && waited < 400000) begin
      clocks(1000);
      waited += 1000;
      host.service(host.RingResult);
      foreach (host.received[host.RingResult][r]) begin
        record = result_record_t'(host.received[host.RingResult][r]);
        if (record.command_id == command.command_id) found = 1;
      end
    end
    check(found && record.last_of_command && record.header.flags == 8'(ResultOk), $sformatf(
          "capture-out above 4 GB: record found %0d, status %0d", found, record.header.flags));
    for (int i = first; i < capture_addresses.size(); i++)
      check(
          capture_addresses[i] >= low_address
          && capture_addresses[i] < low_address + 32'(CaptureWords * 8),
          $sformatf(
          "capture-out burst at %08h, outside %08h plus %0d words",
          capture_addresses[i],
          low_address,
          CaptureWords
          ));
    mismatches = 0;
    for (int w = 0; w < CaptureWords; w++)
      if (mem.read_word(low_address + 32'(w * 8)) !== ref_model.region_word(RegionMs, w))
        mismatches++;
    check(mismatches == 0, $sformatf(
          "%0d of %0d words differ at the low 32 bits of the address", mismatches, CaptureWords));
    $display("top_host_rings: capture-out above 4 GB wrote %0d bursts at %08h",
             capture_addresses.size() - first, low_address);
  endtask

  // A stalled measurement ring: records drop and the sequence shows it
  task automatic full_measurement_ring();
    bit [31:0] epoch_before, epoch_after, epochs_dropped, dropped_before, next_sequence;
    longint first_seq, first_epoch;
    int bad;
    $display("top_host_rings: full measurement ring");
    host.setup_ring(host.RingMeas, MeasBase, 2);
    host.received[host.RingMeas].delete();
    read_ring(host.RingMeas, 16'h20, next_sequence);
    boards[host.RingMeas].restart(longint'(next_sequence));
    first_seq = longint'(next_sequence);
    read_ring(host.RingMeas, 16'h1C, dropped_before);
    enable_channels(Channels, 16'd33);
    clocks(2 * 98208);
    axil.read(host.RegEpochNumber, epoch_before);
    axil.write(host.RegTbControl, 32'h1);

    // Let four epochs arrive with nobody consuming, then consume again
    clocks(4 * 98208 + 20000);
    fork
      host.consume(host.RingMeas);
    join_none
    clocks(2 * 98208);
    axil.write(host.RegTbControl, 32'h0);
    clocks(30000);
    axil.read(host.RegEpochNumber, epoch_after);
    clocks(20000);
    host.consumer_run[host.RingMeas] = 0;
    clocks(3000);
    host.service(host.RingMeas);
    clocks(3000);
    host.service(host.RingMeas);

    // Every epoch offered its 24 records, each numbered
    check_ring(host.RingMeas, "stalled measurement ring", dropped_before);
    read_ring(host.RingMeas, 16'h24, epochs_dropped);
    read_ring(host.RingMeas, 16'h20, next_sequence);
    check(epochs_dropped == 0, $sformatf("EPOCHS_DROPPED %0d with 1 ms epochs", epochs_dropped));
    check(longint'(next_sequence) - first_seq == longint'(epoch_after - epoch_before) * Channels,
          $sformatf(
          "%0d records offered for %0d epochs of %0d channels",
          longint'(next_sequence) - first_seq,
          epoch_after - epoch_before,
          Channels
          ));
    check(boards[host.RingMeas].gaps > 0, "the stalled measurement ring dropped nothing");
    bad = 0;
    first_epoch = -1;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      longint index;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      index  = longint'(record.header.seq_number) - first_seq;
      if (first_epoch < 0) first_epoch = longint'(record.epoch_number) - index / Channels;
      if (longint'(record.epoch_number) != first_epoch + index / Channels) bad++;
    end
    check(bad == 0, $sformatf(
          "%0d measurement records whose epoch does not match their sequence number", bad));
    disable_channels(Channels, 16'd34);
  endtask

  initial begin
    bit ok;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd81);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.default_scenario();
    fe.start_gap = 400;
    axil = new(u_harness.axil_if, 64'd82);
    mem = new(u_harness.axi_if, 64'd83);
    host = new(axil, mem, 64'd84);
    boards[0] = new("command ring", RecordResult);
    boards[1] = new("result ring", RecordResult);
    boards[2] = new("measurement ring", RecordMeasurement);
    boards[3] = new("dump ring", RecordDump);
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    reset_block();

    // Capture a region for the capture-out cases while the ring cases run
    host.region_command(Region, 4, 1, RegionCmdSnapshot, 32'(RegionMs));
    host.setup_ring(host.RingCommand, CmdBase, 5);
    axil.write(16'h0800, 32'h0000_0480);
    axil.write(host.RegCommit, 32'(SearchGeneration));

    size_zero();
    size_above_16();
    consumer_wrap();
    disable_mid_burst();

    host.wait_region(Region, RegionValid, 1500000, ok);
    check(ok, "region did not become valid");
    ref_model.consume(fe.produced);
    check(ref_model.load_region(RegionMs, 1), "reference capture is short");
    fe.keep_samples = 0;

    all_rings_loaded();
    capture_above_4gb();
    full_measurement_ring();

    errors += axil.errors + mem.protocol_errors + ref_model.errors;
    foreach (boards[n]) errors += boards[n].errors;
    $display("top_host_rings: %0d checks, %0d write and %0d read bursts, most outstanding %0d",
             checks, mem.write_bursts, mem.read_bursts, mem.max_outstanding);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
