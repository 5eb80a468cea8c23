// Host model: registers, rings and commands

class bul_host_model;
  // Register addresses
  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegVersion = 16'h0004;
  localparam bit [15:0] RegCommit = 16'h0008;
  localparam bit [15:0] RegCommitPending = 16'h000C;
  localparam bit [15:0] RegCommitRefused = 16'h0010;
  localparam bit [15:0] RegSearchStatus = 16'h0014;
  localparam bit [15:0] RegIrqStatus = 16'h0018;
  localparam bit [15:0] RegIrqEnable = 16'h001C;
  localparam bit [15:0] RegLockLost = 16'h0020;
  localparam bit [15:0] RegAbort = 16'h0024;
  localparam bit [15:0] RegMeasRequest = 16'h0028;
  localparam bit [15:0] RegPerfControl = 16'h002C;
  localparam bit [15:0] RegPerfFftBusy = 16'h0030;
  localparam bit [15:0] RegPerfSearchActive = 16'h0034;
  localparam bit [15:0] RegShadowDirty = 16'h0038;
  localparam bit [15:0] RegDfeControl = 16'h0100;
  localparam bit [15:0] RegIfFreq = 16'h0104;
  localparam bit [15:0] RegTbControl = 16'h0200;
  localparam bit [15:0] RegEpochPeriod = 16'h0204;
  localparam bit [15:0] RegMsCount = 16'h021C;
  localparam bit [15:0] RegEpochNumber = 16'h0228;
  localparam bit [15:0] RegSearchThreshold = 16'h0800;
  localparam bit [15:0] RegSearchFine = 16'h0804;
  localparam bit [15:0] RegSearchColdRange = 16'h0808;
  localparam bit [15:0] RegSearchPool = 16'h080C;
  localparam bit [15:0] RegSearchMargin = 16'h0810;
  localparam bit [15:0] RegSearchGeneration = 16'h0914;

  // Ring numbers
  localparam int RingCommand = 0;
  localparam int RingResult = 1;
  localparam int RingMeas = 2;
  localparam int RingDump = 3;

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_dv_rng rng;

  // Ring state as the host sees it
  bit [31:0] ring_base[4];
  int ring_size_log2[4];
  bit [31:0] ring_consumer[4];
  bit [31:0] cmd_producer = 0;
  int service_min[4] = '{0, 200, 200, 200};  // clocks between consumer polls
  int service_max[4] = '{0, 2000, 2000, 2000};
  bit consumer_run[4];
  record_t received[4][$];  // records in arrival order
  int polls[4];

  function new(bul_axil_driver axil, bul_axi_mem mem, bit [63:0] seed);
    this.axil = axil;
    this.mem = mem;
    rng = new(seed);
  endfunction

  static function bit [15:0] ring_reg(int ring, int offset);
    return 16'(16'h0400 + ring * 16'h40 + offset);
  endfunction

  static function bit [15:0] region_reg(int region, int offset);
    return 16'(16'h0300 + region * 16'h20 + offset);
  endfunction

  static function bit [15:0] chan_reg(int bank_base, int channel, int offset);
    return 16'(bank_base + channel * 16'h80 + offset);
  endfunction

  // Clear host state after a reset of the block
  function void forget_rings();
    foreach (ring_consumer[n]) ring_consumer[n] = 0;
    cmd_producer = 0;
  endfunction

  task automatic setup_ring(int ring, bit [31:0] base, int size_log2, bit enable = 1);
    ring_base[ring] = base;
    ring_size_log2[ring] = size_log2;
    axil.write(ring_reg(ring, 16'h0C), 32'h0);
    axil.write(ring_reg(ring, 16'h00), base);
    axil.write(ring_reg(ring, 16'h04), 32'h0);
    axil.write(ring_reg(ring, 16'h08), 32'(size_log2));
    if (ring == RingCommand) axil.write(ring_reg(ring, 16'h10), cmd_producer);
    else axil.write(ring_reg(ring, 16'h14), ring_consumer[ring]);
    if (enable) axil.write(ring_reg(ring, 16'h0C), 32'h1);
  endtask

  task automatic restart_ring(int ring);
    axil.write(ring_reg(ring, 16'h0C), 32'h3);
  endtask

  function bit [31:0] record_address(int ring, bit [31:0] index);
    return ring_base[ring] + ((index & ((32'h1 << ring_size_log2[ring]) - 1)) << 6);
  endfunction

  function record_t read_record(bit [31:0] address);
    record_t record;
    for (int w = 0; w < 8; w++) record[w*64+:64] = mem.read_word(address + 32'(w * 8));
    return record;
  endfunction

  // Place a command in the ring and advance PRODUCER
  task automatic push_command(command_t command);
    bit [31:0] address;
    record_t record;
    record  = record_t'(command);
    address = record_address(RingCommand, cmd_producer);
    for (int w = 0; w < 8; w++) mem.write_word(address + 32'(w * 8), record[w*64+:64]);
    cmd_producer++;
    axil.write(ring_reg(RingCommand, 16'h10), cmd_producer);
  endtask

  // Read every new record of an output ring and advance CONSUMER
  task automatic service(int ring);
    bit [31:0] producer;
    axil.read(ring_reg(ring, 16'h10), producer);
    polls[ring]++;
    if (producer == ring_consumer[ring]) return;
    if (producer - ring_consumer[ring] > (32'h1 << ring_size_log2[ring])) begin
      axil.errors++;
      $display("ERROR host: ring %0d PRODUCER %0d is more than a ring ahead of CONSUMER %0d", ring,
               producer, ring_consumer[ring]);
    end
    while (ring_consumer[ring] != producer) begin
      received[ring].push_back(read_record(record_address(ring, ring_consumer[ring])));
      ring_consumer[ring]++;
    end
    axil.write(ring_reg(ring, 16'h14), ring_consumer[ring]);
  endtask

  // Poll an output ring with a random service delay until stopped
  task automatic consume(int ring);
    virtual bul_axil_if vif;
    vif = axil.vif;
    consumer_run[ring] = 1;
    while (consumer_run[ring]) begin
      repeat (rng.range(service_min[ring], service_max[ring])) @(posedge vif.clk);
      if (!vif.rst_n) continue;
      service(ring);
    end
  endtask

  task automatic wait_records(int ring, int count, int max_clocks);
    int waited = 0;
    while (received[ring].size() < count && waited < max_clocks) begin
      @(posedge axil.vif.clk);
      waited++;
    end
  endtask

  // Write a region configuration and command
  task automatic region_command(int region, int first_segment, int num_segments, region_cmd_e cmd,
                                bit [31:0] start_ms = 0);
    axil.write(region_reg(region, 16'h00), 32'(first_segment) | (32'(num_segments) << 4));
    axil.write(region_reg(region, 16'h04), start_ms);
    axil.write(region_reg(region, 16'h08), 32'(cmd));
  endtask

  task automatic region_status(int region, output region_state_e state, output int owners,
                               output bit refused);
    bit [31:0] value;
    axil.read(region_reg(region, 16'h0C), value);
    state   = region_state_e'(value[1:0]);
    owners  = int'(value[6:4]);
    refused = value[8];
  endtask

  // Wait for a region to reach a state, return 0 on time-out
  task automatic wait_region(int region, region_state_e state, int max_clocks, output bit ok);
    region_state_e seen;
    int owners;
    bit refused;
    longint start;
    ok = 0;
    start = 0;
    while (start < max_clocks) begin
      region_status(region, seen, owners, refused);
      if (seen == state) begin
        ok = 1;
        return;
      end
      repeat (500) @(posedge axil.vif.clk);
      start += 500;
    end
  endtask
endclass
