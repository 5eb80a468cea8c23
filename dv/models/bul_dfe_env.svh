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
  bul_dfe_gain_monitor gain_monitor;
  string name;
  int histograms_checked = 0;

  function new(bul_ref_track_env env, bul_dfe_gain_monitor gain_monitor);
    this.env = env;
    this.axil = env.axil;
    this.host = env.host;
    this.gain_monitor = gain_monitor;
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

  // Write every direct DFE register
  task automatic write_dfe(bul_dfe_settings_t settings);
    axil.write(16'h0108, 32'(settings.blanker_threshold));
    axil.write(16'h010C, 32'(settings.blanker_window));
    axil.write(16'h0110, 32'(settings.blanker_hold));
    axil.write(16'h0118, 32'(settings.agc_window));
    axil.write(16'h011C, 32'(settings.agc_target));
    axil.write(16'h0120,
               32'(settings.gain_min) | (32'(settings.gain_max) << 8)
               | (32'(settings.step) << 16) | (32'(settings.hold) << 24));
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

  // Compare the settled status registers and fe_gain_o with the model once the samples stopped
  task automatic check_final();
    bit [31:0] value;
    bul_ref_dfe model;
    model = dfe();
    axil.read(RegBlankedCount, value);
    env.check(value == 32'(model.blanked_count), $sformatf(
              "BLANKED_COUNT reads %0d, the model blanked %0d", value, model.blanked_count));
    axil.read(RegAgcStatus, value);
    env.check(int'(value[5:0]) == model.gain && int'(value[31:16]) == model.window_count, $sformatf(
              "AGC_STATUS reads gain %0d window %0d, the model has %0d and %0d",
              value[5:0],
              value[31:16],
              model.gain,
              model.window_count
              ));
    for (int c = 0; c < AgcCodes; c++) begin
      axil.read(RegAgcHist + 16'(4 * c), value);
      env.check(int'(value) == model.histogram[c], $sformatf(
                "AGC_HIST%0d reads %0d, the model has %0d", c, value, model.histogram[c]));
    end
    for (int i = 0; i < NumNotches; i++) begin
      axil.read(RegNotchFound + 16'(8 * i), value);
      env.check(value == model.notch_found[i], $sformatf(
                "NOTCH%0d_FOUND reads %08h, the model has %08h", i, value, model.notch_found[i]));
      axil.read(RegNotchFound + 16'(8 * i + 4), value);
      env.check(value == model.notch_power[i], $sformatf(
                "NOTCH%0d_POWER reads %0d, the model has %0d", i, value, model.notch_power[i]));
    end
    axil.read(RegNotchGeneration, value);
    env.check(value[15:0] == model.notch_generation, $sformatf(
              "NOTCH_GENERATION reads %0d, the model has %0d", value, model.notch_generation));
    env.errors += gain_monitor.compare(model.gain_events, name);
    env.checks++;
    $display(
        "%s: final status: %0d blanked, %0d windows, gain %0d, %0d gain changes, notch 0 at %.1f Hz, notch 1 at %.1f Hz",
        name, model.blanked_count, model.window_count, model.gain, model.gain_events.size(),
        model.notch_hz(model.notch_found[0]), model.notch_hz(model.notch_found[1]));
  endtask

  // Read a notch's frequency in Hz
  task automatic found_hz(int index, output real hz);
    bit [31:0] value;
    axil.read(RegNotchFound + 16'(8 * index), value);
    hz = bul_ref_dfe::notch_hz(value);
  endtask
endclass
