// Front-end test environment

// Direct DFE registers of a test
typedef struct {
  bit three_bit;
  bit agc_enable;
  bit blanker_enable;
  int requant_shift;
  int manual_gain;
  int blanker_threshold;
  int blanker_window;
  int blanker_hold;
  int agc_window;
  int agc_target;
  int gain_min;
  int gain_max;
  int step;
  bit hold;
} bul_dfe_settings_t;

class bul_dfe_env;
  localparam bit [15:0] RegBlankedCount = 16'h0114;
  localparam bit [15:0] RegAgcStatus = 16'h0124;
  localparam bit [15:0] RegAgcHist = 16'h0140;
  localparam bit [15:0] RegNotchShadow = 16'h0160;
  localparam bit [15:0] RegNotchActive = 16'h0180;
  localparam bit [15:0] RegNotchGeneration = 16'h0190;
  localparam bit [15:0] RegNotchPending = 16'h0194;
  localparam bit [15:0] RegNotchFound = 16'h01A0;

  bul_ref_track_env env;
  bul_axil_driver axil;
  bul_host_model host;
  bul_dfe_pin_monitor pins;
  string name;
  int histograms_checked = 0;

  int reads_checked = 0;

  function new(bul_ref_track_env env, bul_dfe_pin_monitor pins);
    this.env  = env;
    this.axil = env.axil;
    this.host = env.host;
    this.pins = pins;
    this.name = env.name;
  endfunction

  function bul_ref_dfe dfe();
    return env.model.dfe;
  endfunction

  static function bul_dfe_settings_t default_settings();
    bul_dfe_settings_t settings;
    settings.three_bit = 0;
    settings.agc_enable = 0;
    settings.blanker_enable = 0;
    settings.requant_shift = 5;
    settings.manual_gain = 32;
    settings.blanker_threshold = 6;
    settings.blanker_window = 8;
    settings.blanker_hold = 16;
    settings.agc_window = 4096;
    settings.agc_target = 16'h5555;
    settings.gain_min = 0;
    settings.gain_max = 63;
    settings.step = 4;
    settings.hold = 0;
    return settings;
  endfunction

  static function bit [31:0] control_word(bul_dfe_settings_t settings);
    return 32'(settings.three_bit) | (32'(settings.agc_enable) << 1)
        | (32'(settings.blanker_enable) << 2) | (32'(settings.requant_shift) << 8)
        | (32'(settings.manual_gain) << 16);
  endfunction

  // Write every direct DFE register, starting an enabled AGC from the manual gain
  task automatic write_dfe(bul_dfe_settings_t settings);
    axil.write(16'h0108, 32'(settings.blanker_threshold));
    axil.write(16'h010C, 32'(settings.blanker_window));
    axil.write(16'h0110, 32'(settings.blanker_hold));
    axil.write(16'h0118, 32'(settings.agc_window));
    axil.write(16'h011C, 32'(settings.agc_target));
    axil.write(16'h0120,
               32'(settings.gain_min) | (32'(settings.gain_max) << 8)
               | (32'(settings.step) << 16) | (32'(settings.hold) << 24));
    if (settings.agc_enable) begin
      bul_dfe_settings_t manual;
      manual = settings;
      manual.agc_enable = 0;
      axil.write(16'h0100, control_word(manual));
    end
    axil.write(16'h0100, control_word(settings));
  endtask

  // Write one notch of the shadow bank
  task automatic write_notch(int index, bit enable, bit adapt, int bandwidth_log2, int rate_log2,
                             bit [31:0] freq);
    axil.write(
        RegNotchShadow + 16'(8 * index),
        32'(enable) | (32'(adapt) << 1) | (32'(bandwidth_log2) << 8) | (32'(rate_log2) << 16));
    axil.write(RegNotchShadow + 16'(8 * index + 4), freq);
  endtask

  // Set up the rings and the epoch period after a reset, with the DFE left as written
  task automatic start_rings(int epoch_period_ms);
    env.find_origin();
    host.forget_rings();
    host.setup_ring(host.RingMeas, 32'h0003_0000, 8);
    host.setup_ring(host.RingDump, 32'h0004_0000, 8);
    host.service_min[host.RingMeas] = 500;
    host.service_max[host.RingMeas] = 3000;
    host.service_min[host.RingDump] = 500;
    host.service_max[host.RingDump] = 3000;
    fork
      host.consume(host.RingMeas);
      host.consume(host.RingDump);
    join_none
    env.new_segment();
    axil.write(16'h0204, 32'(epoch_period_ms));
    axil.write(16'h0200, 32'h1);
  endtask

  // Read the last histogram with its window count and compare it with the model's window
  task automatic check_histogram();
    bit [31:0] status_before, status_after, value;
    int seen[AgcCodes];
    int index;
    bul_ref_dfe model;
    model = dfe();
    for (int attempt = 0; attempt < 4; attempt++) begin
      axil.read(RegAgcStatus, status_before);
      for (int c = 0; c < AgcCodes; c++) begin
        axil.read(RegAgcHist + 16'(4 * c), value);
        seen[c] = int'(value);
      end
      axil.read(RegAgcStatus, status_after);
      if (status_before[31:16] == status_after[31:16]) break;
    end
    env.check(status_before[31:16] == status_after[31:16],
              "window count kept changing during the reads");
    if (status_before[31:16] != status_after[31:16] || status_before[31:16] == 0) return;
    repeat (100) @(posedge axil.vif.clk);
    env.advance();
    index = int'(status_before[31:16]) - 1;
    while (index + 65536 < model.histograms.size()) index += 65536;
    env.check(index < model.histograms.size(), $sformatf(
              "window %0d read before the model completed it (%0d windows)",
              index + 1,
              model.histograms.size()
              ));
    if (index >= model.histograms.size()) return;
    env.check(
        seen == model.histograms[index], $sformatf(
        "histogram of window %0d is %p, the model has %p", index + 1, seen, model.histograms[index]
        ));
    histograms_checked++;
    $display("%s: window %0d histogram %p matches, gain code %0d", name, index + 1, seen,
             status_before[5:0]);
  endtask

  // Read every DFE status register once
  task automatic read_status();
    bit [31:0] value;
    axil.read(RegBlankedCount, value);
    axil.read(RegAgcStatus, value);
    for (int c = 0; c < AgcCodes; c++) axil.read(RegAgcHist + 16'(4 * c), value);
    axil.read(RegNotchGeneration, value);
    for (int i = 0; i < NumNotches; i++) begin
      axil.read(RegNotchFound + 16'(8 * i), value);
      axil.read(RegNotchFound + 16'(8 * i + 4), value);
    end
  endtask

  // Values a status register can show in a read performed in a clock. The unit document gives
  // the clock of each update inside the DFE but not the delay to the register read, so every
  // value the model held in the last Slack clocks is accepted.
  function void status_candidates(bit [15:0] address, longint clock, output bit [31:0] values[$]);
    localparam int Slack = 30;
    bul_ref_dfe model;
    model = dfe();
    values.delete();
    if (address == RegBlankedCount || address == RegAgcStatus
        || (address >= RegAgcHist && address < RegAgcHist + 16'h20)) begin
      bul_dfe_count_event_t state;
      int first;
      state = '{clock: 0, blanked_count: 0, window_count: 0, window_index: -1};
      first = 0;
      foreach (model.count_events[e]) begin
        if (model.count_events[e].clock > clock) break;
        if (model.count_events[e].clock < clock - Slack) begin
          state = model.count_events[e];
          continue;
        end
        if (!first) begin
          first = 1;
          count_value(address, state, clock, values);
        end
        count_value(address, model.count_events[e], clock, values);
      end
      if (!first) count_value(address, state, clock, values);
      return;
    end
    if (address == RegNotchGeneration
        || (address >= RegNotchFound && address < RegNotchFound + 16'h10)) begin
      int index, word;
      bit [31:0] previous;
      index = int'(address[3]);
      word = int'(address[2]);
      previous = '0;
      foreach (model.notch_events[e]) begin
        bit [31:0] value;
        if (model.notch_events[e].clock > clock) break;
        if (address == RegNotchGeneration) value = 32'(model.notch_events[e].generation);
        else if (word == 0) value = model.notch_events[e].found[index];
        else value = model.notch_events[e].power[index];
        if (model.notch_events[e].clock < clock - Slack) begin
          previous = value;
          continue;
        end
        if (values.size() == 0) values.push_back(previous);
        values.push_back(value);
      end
      if (values.size() == 0) values.push_back(previous);
    end
  endfunction

  // Add the value of a counter register for one state of the model
  function void count_value(bit [15:0] address, bul_dfe_count_event_t state, longint clock,
                            ref bit [31:0] values[$]);
    bul_ref_dfe model;
    model = dfe();
    if (address == RegBlankedCount) begin
      values.push_back(32'(state.blanked_count));
    end else if (address == RegAgcStatus) begin
      int gains[$];
      gains.push_back(0);
      foreach (model.gain_events[g]) begin
        if (model.gain_events[g].clock > clock) break;
        if (model.gain_events[g].clock < clock - 30) gains[0] = model.gain_events[g].gain;
        else gains.push_back(model.gain_events[g].gain);
      end
      foreach (gains[g]) values.push_back({16'(state.window_count), 10'b0, 6'(gains[g])});
    end else begin
      int code;
      code = int'(address - RegAgcHist) / 4;
      values.push_back(
          state.window_index < 0 ? 32'h0 : 32'(model.histograms[state.window_index][code]));
    end
  endfunction

  // Compare every logged read of a DFE status register with the model
  function void check_reads(longint up_to);
    foreach (pins.reads[r]) begin
      bul_reg_read_t read;
      bit [31:0] values[$];
      bit found;
      read = pins.reads[r];
      if (read.clock > up_to) break;
      if (!(read.address == RegBlankedCount || read.address == RegAgcStatus
            || (read.address >= RegAgcHist && read.address < RegAgcHist + 16'h20)
            || read.address == RegNotchGeneration
            || (read.address >= RegNotchFound && read.address < RegNotchFound + 16'h10)))
        continue;
      status_candidates(read.address, read.clock, values);
      found = 0;
      foreach (values[v]) if (values[v] == read.data) found = 1;
      reads_checked++;
      env.check(found, $sformatf(
                "read of %04h in clock %0d gave %08h, the model held %p",
                read.address,
                read.clock,
                read.data,
                values
                ));
    end
  endfunction

  // End a run with the samples still flowing: compare the records that arrived, the gain changes
  // and every status read with the model
  task automatic finish();
    bit [31:0] value;
    longint limit;
    int expect_dumps, expect_meas;
    read_status();
    repeat (30000) @(posedge axil.vif.clk);
    host.consumer_run[host.RingMeas] = 0;
    host.consumer_run[host.RingDump] = 0;
    repeat (4000) @(posedge axil.vif.clk);
    host.service(host.RingMeas);
    host.service(host.RingDump);
    env.advance();
    env.compare_records(env.model.segment);

    // Every record closed a millisecond before the model's last sample must have arrived
    limit = 2 * (env.model.samples_done - longint'(DfeSamplesPerMs));
    expect_dumps = 0;
    expect_meas = 0;
    foreach (env.model.dumps[i])
      if (env.model.dumps[i].segment == env.model.segment
        && longint'(env.model.dumps[i].record.close_sample) < limit)
        expect_dumps++;
    foreach (env.model.meas[i])
      if (env.model.meas[i].segment == env.model.segment
        && longint'(env.model.meas[i].record.sample_count) < limit)
        expect_meas++;
    env.check(env.dumps_compared >= expect_dumps, $sformatf(
              "%0d dump records compared, the model closed %0d before sample %0d",
              env.dumps_compared,
              expect_dumps,
              limit
              ));
    env.check(env.meas_compared >= expect_meas, $sformatf(
              "%0d measurement records compared, the model latched %0d before sample %0d",
              env.meas_compared,
              expect_meas,
              limit
              ));
    axil.read(host.ring_reg(host.RingDump, 16'h1C), value);
    env.check(value == 0, $sformatf("dump ring DROPPED reads %0d", value));
    axil.read(host.ring_reg(host.RingMeas, 16'h1C), value);
    env.check(value == 0, $sformatf("measurement ring DROPPED reads %0d", value));

    // Compare the gain changes and the status reads up to the model's last sample
    limit = dfe().last_clock;
    env.errors += pins.compare(dfe().gain_events, name, limit);
    env.checks++;
    check_reads(limit);
    env.check(reads_checked > 0, "no DFE status read was compared");
    $display(
        "%s: %0d dump and %0d measurement records matched, %0d status reads and %0d gain changes compared, %0d samples blanked, %0d AGC windows",
        name, env.dumps_compared, env.meas_compared, reads_checked, dfe().gain_events.size(),
        dfe().blanked_count, dfe().window_count);
  endtask

  // Read a notch's frequency in Hz
  task automatic found_hz(int index, output real hz);
    bit [31:0] value;
    axil.read(RegNotchFound + 16'(8 * index), value);
    hz = bul_ref_dfe::notch_hz(value);
  endtask
endclass
