// DFE unit testbench

module tb_dfe;
  import bul_pkg::*;

  `include "bul_dfe_ref.svh"

  localparam int Latency = 11;
  localparam longint WatchdogCycles = 40_000_000;
  localparam int SamplesPerPhase = 6000;
  localparam real InputRate = 16.368e6;
  localparam real OutputRate = 8.184e6;
  localparam real TwoPi = 6.283185307179586;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  dfe_cfg_t cfg;
  notch_cfg_t [NumNotches-1:0] pending;
  logic pending_valid = 1'b0;
  logic [GenW-1:0] pending_generation = '0;
  logic apply;
  logic [GenW-1:0] apply_generation;
  dfe_status_t status;
  logic fe_valid = 1'b0;
  logic [2:0] fe_sample = '0;
  logic [5:0] fe_gain;
  logic dfe_valid;
  dfe_sample_t dfe_sample;

  always #5 clk = ~clk;

  bul_dfe dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cfg_i                     (cfg),
      .notch_pending_i           (pending),
      .notch_pending_valid_i     (pending_valid),
      .notch_pending_generation_i(pending_generation),
      .notch_apply_o             (apply),
      .notch_apply_generation_o  (apply_generation),
      .status_o                  (status),
      .fe_valid_i                (fe_valid),
      .fe_sample_i               (fe_sample),
      .fe_gain_o                 (fe_gain),
      .dfe_valid_o               (dfe_valid),
      .dfe_sample_o              (dfe_sample)
  );

  dfe_model model = new();
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int saturated = 0;
  int value_hist[int];
  int expect_i[$];
  int expect_q[$];
  longint expect_cycle[$];

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  function automatic void fail(string message);
    if (errors < 30) $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Compare every DFE output with the model
  always @(posedge clk) begin
    if (rst_n && dfe_valid) begin
      if (expect_i.size() == 0) begin
        fail("unexpected dfe_valid");
      end else begin
        int ei, eq;
        longint ec;
        ei = expect_i.pop_front();
        eq = expect_q.pop_front();
        ec = expect_cycle.pop_front();
        if (ec != cycle || int'(dfe_sample.i) != ei || int'(dfe_sample.q) != eq) begin
          fail($sformatf(
               "expected (%0d,%0d) at %0d, got (%0d,%0d)", ei, eq, ec, dfe_sample.i, dfe_sample.q));
        end
        checked++;
        if (ei == 7 || ei == -7) saturated++;
        value_hist[ei]++;
      end
    end
  end

  // Check that missing outputs are noticed
  always @(posedge clk) begin
    if (rst_n && expect_cycle.size() > 0 && expect_cycle[0] < cycle) begin
      fail($sformatf("output due at cycle %0d missing", expect_cycle[0]));
      void'(expect_cycle.pop_front());
      void'(expect_i.pop_front());
      void'(expect_q.pop_front());
    end
  end

  // Expected status, changed by events stamped with the clock they become visible in
  typedef enum int {
    EvBlanked,
    EvHistogram,
    EvWindowCount,
    EvGain,
    EvFreq,
    EvPower,
    EvGeneration,
    EvApply
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    int index;
    longint value;
  } status_event_t;

  status_event_t events[longint][$];
  longint exp_blanked;
  longint exp_histogram[8];
  longint exp_window_count;
  int exp_gain;
  longint exp_freq[2];
  longint exp_power[2];
  longint exp_generation;
  bit exp_apply;
  longint exp_apply_generation;
  bit previous_agc_enable;
  int previous_manual_gain;
  bit rst_seen = 1'b0;
  int status_checks = 0;

  function automatic void add_event(longint at, event_kind_e kind, int index, longint value);
    status_event_t item;
    item.kind  = kind;
    item.index = index;
    item.value = value;
    events[at].push_back(item);
  endfunction

  function automatic void clear_expected();
    events.delete();
    exp_blanked = 0;
    foreach (exp_histogram[c]) exp_histogram[c] = 0;
    exp_window_count = 0;
    exp_gain = 0;
    exp_freq = '{0, 0};
    exp_power = '{0, 0};
    exp_generation = 0;
    exp_apply = 0;
    exp_apply_generation = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_seen <= 1'b0;
    end else begin
      if (events.exists(cycle)) begin
        foreach (events[cycle][e]) begin
          status_event_t item;
          item = events[cycle][e];
          case (item.kind)
            EvBlanked: exp_blanked = item.value;
            EvHistogram: exp_histogram[item.index] = item.value;
            EvWindowCount: exp_window_count = item.value;
            EvGain: exp_gain = int'(item.value);
            EvFreq: exp_freq[item.index] = item.value;
            EvPower: exp_power[item.index] = item.value;
            EvGeneration: exp_generation = item.value;
            EvApply: begin
              exp_apply = item.value >= 0;
              if (item.value >= 0) exp_apply_generation = item.value;
            end
            default: ;
          endcase
        end
        events.delete(cycle);
      end
      if (rst_seen && !previous_agc_enable) exp_gain = previous_manual_gain;
      if (rst_seen) begin
        status_checks++;
        if (longint'(status.blanked_count) != exp_blanked)
          fail($sformatf("blanked_count %0d, expected %0d", status.blanked_count, exp_blanked));
        for (int c = 0; c < 8; c++) begin
          if (longint'(status.histogram[c]) != exp_histogram[c])
            fail($sformatf(
                 "histogram[%0d] %0d, expected %0d", c, status.histogram[c], exp_histogram[c]));
        end
        if (longint'(status.window_count) != exp_window_count)
          fail($sformatf("window_count %0d, expected %0d", status.window_count, exp_window_count));
        if (int'(fe_gain) != exp_gain || status.gain != fe_gain)
          fail($sformatf("fe_gain_o %0d (status %0d), expected %0d", fe_gain, status.gain, exp_gain
               ));
        for (int i = 0; i < 2; i++) begin
          if (longint'(unsigned'(status.notch[i].freq)) != exp_freq[i])
            fail($sformatf(
                 "notch %0d freq 0x%08h, expected 0x%08h", i, status.notch[i].freq, exp_freq[i]));
          if (longint'(status.notch[i].power) != exp_power[i])
            fail($sformatf(
                 "notch %0d power %0d, expected %0d", i, status.notch[i].power, exp_power[i]));
        end
        if (longint'(status.notch_generation) != exp_generation)
          fail($sformatf(
               "notch_generation %0d, expected %0d", status.notch_generation, exp_generation));
        if (apply !== exp_apply || (apply && longint'(apply_generation) != exp_apply_generation))
          fail($sformatf(
               "notch_apply_o %0b generation %0d, expected %0b generation %0d",
               apply,
               apply_generation,
               exp_apply,
               exp_apply_generation
               ));
      end
      rst_seen <= 1'b1;
    end
    previous_agc_enable  = cfg.agc_enable;
    previous_manual_gain = int'(cfg.manual_gain);
  end

  // Host side of the notch bank: clear the pending bank when its generation was applied
  always @(posedge clk) begin
    if (rst_n && apply && apply_generation == pending_generation) begin
      pending_valid <= 1'b0;
    end
  end

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    fe_valid = 1'b0;
    pending_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    expect_i.delete();
    expect_q.delete();
    expect_cycle.delete();
    model.reset();
    clear_expected();
    bank_read_due = -1;
    rst_n = 1'b1;
  endtask

  // Read the pending notch bank in clock 12 of the last DFE sample, as the DFE does
  longint bank_read_due = -1;
  longint slew_step_max;

  function automatic void service_bank();
    if (bank_read_due != cycle) return;
    bank_read_due = -1;
    if (model.read_bank(pending_valid, pending, pending_generation)) begin
      add_event(cycle + 1, EvGeneration, 0, longint'(model.generation));
      add_event(cycle + 1, EvApply, 0, longint'(model.generation));
      add_event(cycle + 2, EvApply, 0, -1);
    end
    for (int i = 0; i < 2; i++) begin
      add_event(cycle + 2 + i, EvFreq, i, longint'(model.notch[i].w));
      if (model.notch[i].slew_step > slew_step_max) slew_step_max = model.notch[i].slew_step;
    end
  endfunction

  task automatic idle(int clocks);
    repeat (clocks) begin
      @(negedge clk);
      service_bank();
    end
  endtask

  // Drive one front-end sample at this negative edge and predict everything it causes
  task automatic drive_one(bit [2:0] raw);
    longint base;
    base = cycle;
    service_bank();
    fe_valid  = 1'b1;
    fe_sample = raw;
    if (model.push(raw, cfg)) begin
      expect_i.push_back(model.out_i);
      expect_q.push_back(model.out_q);
      expect_cycle.push_back(base + Latency);
      for (int i = 0; i < 2; i++) begin
        add_event(base + 12 + i, EvPower, i, model.notch[i].a_power >> 10);
      end
      bank_read_due = base + 12;
    end
    add_event(base + 2, EvBlanked, 0, longint'(model.blanked_count));
    if (model.window_done) begin
      for (int c = 0; c < 8; c++) add_event(base + 2, EvHistogram, c, model.histogram[c]);
      add_event(base + 2, EvWindowCount, 0, longint'(model.window_count));
      if (cfg.agc_enable) add_event(base + 7, EvGain, 0, model.gain);
    end
    @(negedge clk);
    fe_valid = 1'b0;
    // Leave the last edge to the caller, which may commit there before the next read
    idle(4);
    @(negedge clk);
  endtask

  // Drive n random samples, one every six clocks
  task automatic drive_random(int samples);
    for (int n = 0; n < samples; n++) drive_one(3'($urandom));
  endtask

  // Let the pipeline and the status events drain
  task automatic settle();
    service_bank();
    idle(Latency + 12);
    if (expect_cycle.size() != 0)
      fail($sformatf("%0d outputs never appeared", expect_cycle.size()));
  endtask

  // Front end: noise, tones and pulses at the IF, scaled by the gain code and quantized
  real noise_sigma;
  real tone_amplitude[$];
  real tone_hz[$];
  real tone_phase[$];
  int pulse_period;
  int pulse_width;
  real pulse_amplitude;
  real db_per_code = 1.0;
  int gain_reference = 32;
  longint analog_k;

  function automatic real gaussian();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TwoPi * u2);
  endfunction

  function automatic void clear_source();
    noise_sigma = 2.0;
    tone_amplitude.delete();
    tone_hz.delete();
    tone_phase.delete();
    pulse_period = 0;
    pulse_width = 0;
    pulse_amplitude = 0.0;
    analog_k = 0;
  endfunction

  // Tone at a baseband offset from the 4.092 MHz IF
  function automatic void add_tone(real amplitude, real offset_hz);
    tone_amplitude.push_back(amplitude);
    tone_hz.push_back(InputRate / 4.0 + offset_hz);
    tone_phase.push_back(real'($urandom % 1000) / 1000.0);
  endfunction

  function automatic bit [2:0] next_code(int gain_code, bit three_bit);
    real value, scale, magnitude;
    int level;
    value = noise_sigma * gaussian();
    foreach (tone_amplitude[t]) begin
      real cycles;
      cycles = tone_hz[t] * real'(analog_k) / InputRate + tone_phase[t];
      cycles = cycles - $floor(cycles);
      value += tone_amplitude[t] * $cos(TwoPi * cycles);
    end
    if (pulse_period > 0 && (analog_k % pulse_period) < pulse_width) value += pulse_amplitude;
    analog_k++;
    scale = $pow(10.0, db_per_code * real'(gain_code - gain_reference) / 20.0);
    value = value * scale;
    magnitude = (value < 0.0) ? -value : value;
    level = int'($floor(magnitude / 2.0));
    if (three_bit) begin
      if (level > 3) level = 3;
      return {value < 0.0, 2'(level)};
    end
    return {value < 0.0, level > 0, 1'b0};
  endfunction

  task automatic drive_analog(int samples);
    for (int n = 0; n < samples; n++) drive_one(next_code(int'(fe_gain), cfg.three_bit));
  endtask

  // Amplitude and phase of a tone in the model's notch output over a block
  function automatic void measure_tone(int start, int length, real offset_hz, ref int out_i[$],
                                       ref int out_q[$], output real amplitude,
                                       output real phase_cycles);
    real sum_i, sum_q;
    sum_i = 0.0;
    sum_q = 0.0;
    for (int n = start; n < start + length; n++) begin
      real angle;
      angle = -TwoPi * offset_hz * real'(n) / OutputRate;
      angle = angle - TwoPi * $floor(angle / TwoPi);
      sum_i += real'(out_i[n]) * $cos(angle) - real'(out_q[n]) * $sin(angle);
      sum_q += real'(out_i[n]) * $sin(angle) + real'(out_q[n]) * $cos(angle);
    end
    amplitude = $sqrt(sum_i * sum_i + sum_q * sum_q) / real'(length);
    phase_cycles = $atan2(sum_q, sum_i) / TwoPi;
  endfunction

  // Commit a notch bank as the host would
  task automatic commit_notch(notch_cfg_t bank0, notch_cfg_t bank1, int generation);
    pending[0] = bank0;
    pending[1] = bank1;
    pending_generation = 16'(generation);
    pending_valid = 1'b1;
  endtask

  function automatic notch_cfg_t notch_setting(bit enable, bit adapt, int bandwidth, int rate,
                                               real freq_hz);
    notch_cfg_t setting;
    setting.enable = enable;
    setting.adapt = adapt;
    setting.bandwidth_log2 = 4'(bandwidth);
    setting.rate_log2 = 4'(rate);
    setting.freq = 32'($rtoi(freq_hz / OutputRate * 4294967296.0));
    return setting;
  endfunction

  function automatic real freq_hz(logic signed [31:0] word);
    return real'(word) * OutputRate / 4294967296.0;
  endfunction

  function automatic void check_range(string name, real value, real low, real high);
    if (value < low || value > high)
      fail($sformatf("%s = %0.4f outside %0.4f to %0.4f", name, value, low, high));
    else $display("  %s = %0.4f (limit %0.4f to %0.4f)", name, value, low, high);
  endfunction

  // Start a phase with a clean configuration
  task automatic start_phase(bit three_bit, int shift);
    cfg = '0;
    cfg.three_bit = three_bit;
    cfg.requant_shift = 4'(shift);
    cfg.if_freq = 32'h4000_0000;
    cfg.agc_window = 24'd1024;
    pending = '0;
    apply_reset(3);
    clear_source();
    repeat (3) @(negedge clk);
  endtask

  task automatic run_random_phase(string name, bit three_bit, int shift, int samples);
    start_phase(three_bit, shift);
    cfg.if_freq = $urandom;
    cfg.manual_gain = 6'($urandom);
    drive_random(samples);
    settle();
    $display("phase %s: three_bit %0d shift %0d if_freq 0x%08h, %0d outputs checked, %0d errors",
             name, three_bit, shift, cfg.if_freq, checked, errors);
  endtask

  // Pulses of several widths against the blanker window, threshold and hold
  task automatic run_pulses(bit three_bit, int threshold, int window, int hold);
    int effective, missed, spurious;
    start_phase(three_bit, 7);
    cfg.blanker_enable = 1'b1;
    cfg.blanker_threshold = 16'(threshold);
    cfg.blanker_window = 16'(window);
    cfg.blanker_hold = 16'(hold);
    cfg.agc_window = 24'd500;
    cfg.manual_gain = 6'd32;
    noise_sigma = 2.0;
    pulse_period = 997;
    pulse_width = 40;
    pulse_amplitude = 30.0;
    repeat (2) @(negedge clk);
    effective = (window < 1) ? 1 : (window > 64) ? 64 : window;
    missed = 0;
    spurious = 0;
    for (int n = 0; n < 8000; n++) begin
      int position;
      position = int'(analog_k % pulse_period);
      drive_one(next_code(int'(fe_gain), three_bit));
      // Every pulse sample from the threshold-th on must be blanked
      if (position < pulse_width && position >= threshold - 1 && effective >= threshold &&
          !model.blanked)
        missed++;
      // Nothing may be blanked well after a pulse, unless noise alone can reach the threshold
      if (position >= pulse_width + effective + hold + 8 && model.blanked && threshold >= 4)
        spurious++;
    end
    settle();
    $display("phase pulses: three_bit %0d threshold %0d window %0d hold %0d, %0d samples blanked",
             three_bit, threshold, window, hold, model.blanked_count);
    if (missed != 0) fail($sformatf("%0d pulse samples not blanked", missed));
    if (spurious != 0) fail($sformatf("%0d samples blanked away from the pulses", spurious));
    if (model.blanked_count < 8 * (pulse_width - threshold + 1 + hold))
      fail($sformatf("too few samples blanked (%0d)", model.blanked_count));
  endtask

  // Closed AGC loop from an input level, gain starting at the reference
  task automatic run_agc(bit three_bit, real level_db, int target, int step);
    real share;
    start_phase(three_bit, 7);
    cfg.manual_gain = 6'(gain_reference);
    cfg.agc_window = 24'd2000;
    cfg.agc_target = 16'(target);
    cfg.agc_gain_min = 6'd2;
    cfg.agc_gain_max = 6'd62;
    cfg.agc_step = 4'(step);
    // Put the converter's top threshold at the target share at 0 dB
    noise_sigma = (three_bit ? 3.56 : 2.0) * $pow(10.0, level_db / 20.0);
    repeat (3) @(negedge clk);
    cfg.agc_enable = 1'b1;
    model.gain = gain_reference;
    drive_analog(60_000);
    settle();
    share = real'(model.histogram[3] + model.histogram[7]) / 2000.0;
    $display("phase AGC: three_bit %0d level %0.1f dB target %0.3f step %0d: gain %0d, share %0.3f",
             three_bit, level_db, real'(target) / 65536.0, step, fe_gain, share);
    // One code of 1 dB moves the 3-bit share by about 40%
    check_range("share / target", share / (real'(target) / 65536.0), 0.6, 1.5);
    check_range("gain error in dB", real'(fe_gain) - real'(gain_reference) + level_db, -2.0, 2.0);
  endtask

  // Input far above the target with the blanker firing on nearly every sample
  task automatic run_agc_blanked(bit three_bit, real level_db);
    longint blanked_before;
    real blanked_share;
    start_phase(three_bit, 7);
    cfg.manual_gain = 6'(gain_reference);
    cfg.agc_window = 24'd2048;
    cfg.agc_target = three_bit ? 16'd6000 : 16'h5555;
    cfg.agc_gain_max = 6'd63;
    cfg.agc_step = 4'd2;
    cfg.blanker_enable = 1'b1;
    cfg.blanker_threshold = 16'd6;
    cfg.blanker_window = 16'd8;
    cfg.blanker_hold = 16'd16;
    noise_sigma = (three_bit ? 3.56 : 2.0) * $pow(10.0, level_db / 20.0);
    repeat (3) @(negedge clk);
    cfg.agc_enable = 1'b1;
    model.gain = gain_reference;

    // Check that the blanker holds at the start, so the case is the intended one
    drive_analog(2048);
    settle();
    blanked_share = real'(model.blanked_count) / 2048.0;
    $display("phase AGC under the blanker: level %0.1f dB, first window %0.3f blanked, gain %0d",
             level_db, blanked_share, fe_gain);
    check_range("blanked share of the first window", blanked_share, 0.9, 1.0);

    // Let the gain come down, then measure the blanked share
    drive_analog(60_000);
    settle();
    blanked_before = longint'(model.blanked_count);
    drive_analog(8192);
    settle();
    blanked_share = real'(longint'(model.blanked_count) - blanked_before) / 8192.0;
    $display("phase AGC under the blanker: %0d windows, gain %0d, %0.4f blanked at the end",
             model.window_count, fe_gain, blanked_share);
    check_range("gain error in dB", real'(fe_gain) - real'(gain_reference) + level_db, -3.0, 3.0);
    check_range("blanked share at the end", blanked_share, 0.0, 0.5);
  endtask

  // Jammer found by the sweep and followed, checked bit for bit and by its suppression
  task automatic run_jammer();
    int out_i[$], out_q[$];
    real level_before, level_after, phase_unused;
    real jammer_hz = -620.0e3;
    start_phase(1'b1, 7);
    cfg.manual_gain = 6'(gain_reference - 6);
    noise_sigma = 2.0;
    add_tone(10.0, jammer_hz);
    repeat (2) @(negedge clk);
    commit_notch(notch_setting(1'b1, 1'b1, 5, 2, 0.0), notch_setting(1'b0, 1'b0, 5, 2, 0.0), 11);
    for (int n = 0; n < 180_000; n++) begin
      bit [2:0] raw;
      raw = next_code(int'(fe_gain), 1'b1);
      drive_one(raw);
      if (model.k % 2 == 0) begin
        out_i.push_back(model.notch[1].out_i);
        out_q.push_back(model.notch[1].out_q);
      end
    end
    settle();
    measure_tone(1000, 4096, jammer_hz, out_i, out_q, level_before, phase_unused);
    measure_tone(out_i.size() - 4096, 4096, jammer_hz, out_i, out_q, level_after, phase_unused);
    $display("phase jammer: notch 0 at %0.1f kHz, power %0d, engaged %0d", freq_hz(
             status.notch[0].freq) / 1000.0, status.notch[0].power, model.notch[0].engaged);
    check_range("found frequency error in kHz", (freq_hz(status.notch[0].freq) - jammer_hz) / 1e3,
                -2.0, 2.0);
    check_range("jammer suppression in dB", 20.0 * $log10(level_before / level_after), 20.0, 200.0);
    if (!model.notch[0].engaged) fail("notch 0 not engaged on the jammer");
  endtask

  // Two jammers, one per notch, and a notch with no interferer that stays transparent
  task automatic run_two_jammers();
    int engaged_count[2];
    start_phase(1'b1, 7);
    cfg.manual_gain = 6'(gain_reference - 6);
    noise_sigma = 2.0;
    add_tone(11.2, 310.0e3);
    add_tone(8.0, -880.0e3);
    repeat (2) @(negedge clk);
    commit_notch(notch_setting(1'b1, 1'b1, 6, 3, 280.0e3), notch_setting(1'b1, 1'b1, 6, 3, -900.0e3
                 ), 21);
    drive_analog(60_000);
    settle();
    $display("phase two jammers: notch 0 at %0.1f kHz, notch 1 at %0.1f kHz", freq_hz(
             status.notch[0].freq) / 1000.0, freq_hz(status.notch[1].freq) / 1000.0);
    check_range("notch 0 error in kHz", freq_hz(status.notch[0].freq) / 1e3 - 310.0, -3.0, 3.0);
    check_range("notch 1 error in kHz", freq_hz(status.notch[1].freq) / 1e3 + 880.0, -3.0, 3.0);
    if (!model.notch[0].engaged || !model.notch[1].engaged) fail("a notch is not engaged");
  endtask

  // Two equal jammers 270 kHz apart, where a notch steered on its own output
  // would settle about 1.5 kHz from the first one
  task automatic run_jammer_pair();
    real fixed_hz = -178.48e3;
    real second_hz = 91.52e3;
    real error_khz, mean_khz, worst_khz;
    int reads = 8;
    start_phase(1'b1, 7);
    cfg.manual_gain = 6'(gain_reference - 6);
    noise_sigma = 2.0;
    add_tone(8.0, fixed_hz);
    add_tone(8.0, second_hz);
    repeat (2) @(negedge clk);
    commit_notch(notch_setting(1'b1, 1'b1, 6, 2, fixed_hz - 15.0e3), notch_setting(
                 1'b1, 1'b1, 6, 2, second_hz - 15.0e3), 31);
    drive_analog(40_000);
    mean_khz  = 0.0;
    worst_khz = 0.0;
    for (int read = 0; read < reads; read++) begin
      drive_analog(4000);
      error_khz = (freq_hz(status.notch[0].freq) - fixed_hz) / 1e3;
      mean_khz += error_khz / real'(reads);
      if ((error_khz < 0.0 ? -error_khz : error_khz) > worst_khz)
        worst_khz = error_khz < 0.0 ? -error_khz : error_khz;
    end
    settle();
    $display("phase jammer pair: notch 0 at %0.2f kHz, notch 1 at %0.2f kHz", freq_hz(
             status.notch[0].freq) / 1000.0, freq_hz(status.notch[1].freq) / 1000.0);
    check_range("notch 0 mean error in kHz", mean_khz, -0.3, 0.3);
    check_range("notch 0 largest error in kHz", worst_khz, 0.0, 0.6);
    check_range("notch 1 error in kHz", (freq_hz(status.notch[1].freq) - second_hz) / 1e3, -0.6,
                0.6);
    if (!model.notch[0].engaged || !model.notch[1].engaged) fail("a notch is not engaged");
  endtask

  // Noise only: the notch must stay out of the path
  task automatic run_no_interferer();
    int engaged_samples;
    start_phase(1'b0, 6);
    cfg.manual_gain = 6'(gain_reference);
    noise_sigma = 2.0;
    repeat (2) @(negedge clk);
    commit_notch(notch_setting(1'b1, 1'b1, 5, 2, 1.0e6), notch_setting(1'b1, 1'b0, 8, 2, -2.0e6),
                 31);
    engaged_samples = 0;
    for (int n = 0; n < 80_000; n++) begin
      drive_one(next_code(int'(fe_gain), 1'b0));
      if (model.notch[0].engaged || model.notch[1].engaged) engaged_samples++;
    end
    settle();
    $display("phase no interferer: %0d samples with a notch engaged", engaged_samples);
    if (engaged_samples != 0) fail("a notch engaged on noise alone");
  endtask

  // Retune an engaged notch and watch its effect on a test signal in a noise-free copy
  task automatic run_retune();
    real gain_db[$], phase_deg[$];
    real sum_i, sum_q, energy;
    int  block = 256;
    int  count;
    bit  retuned;
    int  released;
    real signal_hz = -410.0e3;
    start_phase(1'b1, 7);
    cfg.manual_gain = 6'(gain_reference - 6);
    noise_sigma = 2.0;
    add_tone(12.0, 520.0e3);
    repeat (2) @(negedge clk);
    commit_notch(notch_setting(1'b1, 1'b1, 6, 3, 500.0e3), notch_setting(1'b0, 1'b0, 6, 3, 0.0),
                 41);
    slew_step_max = 0;
    retuned = 0;
    released = 0;
    sum_i = 0.0;
    sum_q = 0.0;
    energy = 0.0;
    count = 0;
    for (int n = 0; n < 160_000; n++) begin
      // Feed the copy with the test signal of the next DFE sample
      if (model.k % 2 == 1) begin
        real angle;
        angle = TwoPi * signal_hz * real'(model.k / 2) / OutputRate;
        angle = angle - TwoPi * $floor(angle / TwoPi);
        model.notch[0].shadow_in_i = 100.0 * $cos(angle);
        model.notch[0].shadow_in_q = 100.0 * $sin(angle);
      end
      drive_one(next_code(int'(fe_gain), 1'b1));
      if (model.k % 2 == 0) begin
        sum_i += model.notch[0].shadow_out_i * model.notch[0].shadow_in_i +
            model.notch[0].shadow_out_q * model.notch[0].shadow_in_q;
        sum_q += model.notch[0].shadow_out_q * model.notch[0].shadow_in_i -
            model.notch[0].shadow_out_i * model.notch[0].shadow_in_q;
        energy += model.notch[0].shadow_in_i ** 2 + model.notch[0].shadow_in_q ** 2;
        count++;
        if (count == block) begin
          gain_db.push_back(10.0 * $log10((sum_i * sum_i + sum_q * sum_q) / (energy * energy)));
          phase_deg.push_back($atan2(sum_q, sum_i) * 360.0 / TwoPi);
          sum_i  = 0.0;
          sum_q  = 0.0;
          energy = 0.0;
          count  = 0;
        end
      end
      if (retuned && !model.notch[0].engaged) released++;
      // Narrow the notch, then retune it 40 kHz below the interferer and let it follow again
      if (n == 60_000) begin
        commit_notch(notch_setting(1'b1, 1'b1, 7, 4, 500.0e3), notch_setting(1'b0, 1'b0, 6, 3, 0.0),
                     42);
        retuned = 1;
        if (!model.notch[0].engaged) fail("notch 0 not engaged before the retune");
      end
      if (n == 100_000) begin
        commit_notch(notch_setting(1'b1, 1'b1, 6, 3, 480.0e3), notch_setting(1'b0, 1'b0, 6, 3, 0.0),
                     43);
      end
    end
    settle();
    begin
      real worst_phase, worst_gain;
      worst_phase = 0.0;
      worst_gain  = 0.0;
      for (int b = 10; b < phase_deg.size(); b++) begin
        real dp, dg;
        dp = phase_deg[b] - phase_deg[b-1];
        dg = gain_db[b] - gain_db[b-1];
        if (dp < 0.0) dp = -dp;
        if (dg < 0.0) dg = -dg;
        if (dp > worst_phase) worst_phase = dp;
        if (dg > worst_gain) worst_gain = dg;
      end
      $display("phase retune: %0d blocks of %0d samples, largest slew step %0d per sample",
               phase_deg.size(), block, slew_step_max);
      check_range("largest block-to-block signal phase change in degrees", worst_phase, 0.0, 1.0);
      check_range("largest block-to-block signal gain change in dB", worst_gain, 0.0, 0.1);
      if (slew_step_max != (1 << 14))
        fail($sformatf("largest slew step %0d, expected %0d", slew_step_max, 1 << 14));
      if (released != 0) fail($sformatf("notch 0 released for %0d samples", released));
      check_range("frequency error after the retune in kHz", freq_hz(status.notch[0].freq
                  ) / 1e3 - 520.0, -2.0, 2.0);
    end
  endtask

  // Commit racing the apply read: the later generation applies one DFE sample later
  task automatic run_commit_race();
    start_phase(1'b1, 7);
    cfg.manual_gain = 6'(gain_reference);
    noise_sigma = 2.0;
    add_tone(2.0 * 5.0, 200.0e3);
    repeat (2) @(negedge clk);
    drive_analog(201);
    // Commit at the negative edge after the strobe of an odd sample, then again in its clock 1
    fork
      drive_one(next_code(int'(fe_gain), 1'b1));
      begin
        @(negedge clk);
        commit_notch(notch_setting(1'b1, 1'b1, 6, 2, 100.0e3), '0, 51);
        @(negedge clk);
        commit_notch(notch_setting(1'b1, 1'b1, 6, 2, 150.0e3), '0, 52);
      end
    join
    drive_analog(400);
    // Back-to-back commits every few clocks
    for (int g = 0; g < 40; g++) begin
      fork
        drive_one(next_code(int'(fe_gain), 1'b1));
        begin
          repeat (1 + g % 5) @(negedge clk);
          commit_notch(notch_setting(1'b1, 1'(g), 4 + g % 6, g % 8, 1.0e5 * real'(g % 7)),
                       notch_setting(g[1], 1'b1, 6, 3, -2.0e5), 60 + g);
        end
      join
    end
    drive_analog(2000);
    settle();
    $display("phase commit race: generation %0d active", status.notch_generation);
    if (status.notch_generation != 16'd99) fail("last generation not active");
  endtask

  initial begin
    void'($urandom(1234));
    cfg = '0;
    pending = '0;
    clear_expected();
    repeat (3) @(negedge clk);

    // Main path with every new stage disabled
    run_random_phase("3-bit", 1'b1, 7, SamplesPerPhase);
    run_random_phase("2-bit", 1'b0, 6, SamplesPerPhase);
    for (int shift = 0; shift < 16; shift += 3) begin
      run_random_phase("shift sweep", shift[0], shift, 600);
    end
    run_random_phase("shift 15", 1'b1, 15, 300);

    // Histograms without the gain loop, random codes, several windows
    start_phase(1'b1, 7);
    cfg.agc_window = 24'd37;
    drive_random(2000);
    cfg.three_bit = 1'b0;
    drive_random(2000);
    // The window is read ahead of the sample, so change it between samples
    cfg.agc_window = 24'd0;
    idle(6);
    drive_random(50);
    cfg.agc_window = 24'd5;
    idle(6);
    drive_random(50);
    settle();
    $display("phase histograms: %0d windows", model.window_count);

    // Pulse blanker
    run_pulses(1'b1, 8, 16, 20);
    run_pulses(1'b0, 40, 48, 10);
    run_pulses(1'b1, 1, 1, 5);
    run_pulses(1'b1, 30, 200, 100);

    // AGC from several input levels
    run_agc(1'b0, 0.0, 21_000, 4);
    run_agc(1'b0, -10.0, 21_000, 4);
    run_agc(1'b0, 9.0, 21_000, 2);
    run_agc(1'b1, 0.0, 6_000, 2);
    run_agc(1'b1, -12.0, 6_000, 2);
    run_agc(1'b1, 10.0, 6_000, 2);
    run_agc_blanked(1'b0, 20.0);
    run_agc_blanked(1'b1, 20.0);

    // Notches
    run_no_interferer();
    run_jammer();
    run_two_jammers();
    run_jammer_pair();
    run_retune();
    run_commit_race();

    // Reset in mid-traffic, then drive a sample in the first cycle after reset
    start_phase(1'b1, 7);
    cfg.blanker_enable = 1'b1;
    cfg.blanker_threshold = 16'd3;
    cfg.blanker_window = 16'd8;
    commit_notch(notch_setting(1'b1, 1'b1, 6, 2, 1.0e5), notch_setting(1'b1, 1'b1, 6, 2, -1.0e5),
                 71);
    fork
      drive_random(400);
      begin
        repeat (1003) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    fe_valid = 1'b0;
    pending_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (dfe_valid !== 1'b0 || dfe_sample !== '0 || apply !== 1'b0 || status !== '0 ||
        fe_gain !== '0) begin
      fail("outputs not cleared in reset");
    end
    expect_i.delete();
    expect_q.delete();
    expect_cycle.delete();
    model.reset();
    clear_expected();
    rst_n = 1'b1;
    drive_random(1000);
    settle();
    $display("phase reset in traffic: %0d outputs checked, %0d errors", checked, errors);

    if (saturated == 0 || value_hist.num() < 10) begin
      fail($sformatf(
           "stimulus too narrow (%0d saturated, %0d distinct values)", saturated, value_hist.num()
           ));
    end
    if (errors == 0 && checked > 100_000 && status_checks > 1_000_000) begin
      $display("TEST PASSED (%0d outputs and %0d status clocks checked)", checked, status_checks);
    end else begin
      $display("TEST FAILED (%0d errors, %0d outputs and %0d status clocks checked)", errors,
               checked, status_checks);
    end
    $finish;
  end

endmodule
