// RF front-end model

class bul_sat;
  int prn = 1;
  real code_delay_chips = 0.0;  // delay of the received code at sample 0
  real doppler_hz = 0.0;
  real doppler_rate_hz_s = 0.0;
  real cn0_dbhz = 45.0;
  real carrier_phase_cycles = 0.0;  // carrier phase at sample 0
  bit data_enable = 0;
  int data_offset_ms = 0;  // code period at which data bit 0 starts
  bit data_bits[$];  // repeated when exhausted
  bit enable = 1;
  bit direct_path = 1;  // clear for a satellite seen only through its echoes

  // Multipath echoes, delay and gain relative to the direct path
  real echo_delay_chips[$];
  real echo_gain_db[$];
  real echo_phase_cycles[$];

  function new(int prn = 1, real code_delay_chips = 0.0, real doppler_hz = 0.0,
               real cn0_dbhz = 45.0);
    this.prn = prn;
    this.code_delay_chips = code_delay_chips;
    this.doppler_hz = doppler_hz;
    this.cn0_dbhz = cn0_dbhz;
  endfunction

  function void add_echo(real delay_chips, real gain_db, real phase_cycles);
    echo_delay_chips.push_back(delay_chips);
    echo_gain_db.push_back(gain_db);
    echo_phase_cycles.push_back(phase_cycles);
  endfunction

  // Receive the satellite through echoes alone, with cn0_dbhz their total power
  function void echoes_only(real delay_chips[$], real gain_db[$], real phase_cycles[$]);
    real total;
    total = 0.0;
    foreach (gain_db[e]) total += $pow(10.0, gain_db[e] / 10.0);
    direct_path = 0;
    echo_delay_chips.delete();
    echo_gain_db.delete();
    echo_phase_cycles.delete();
    foreach (delay_chips[e])
    add_echo(delay_chips[e], gain_db[e] - 10.0 * $log10(total), phase_cycles[e]);
  endfunction

  function void random_bits(bul_dv_rng rng, int count);
    data_bits.delete();
    repeat (count) data_bits.push_back(rng.next32() & 1);
    data_enable = 1;
  endfunction
endclass

// Narrowband jammer, a carrier whose frequency may drift or sweep
class bul_jammer;
  real freq_hz = 4.2e6;  // at sample 0, real input frequency (IF included)
  real jn_db = 0.0;  // jammer power relative to the noise power
  real phase_cycles = 0.0;
  real rate_hz_s = 0.0;  // linear drift
  real sweep_hz = 0.0;  // peak deviation of a sinusoidal sweep
  real sweep_period_s = 0.0;
  bit enable = 1;

  function new(real freq_hz = 4.2e6, real jn_db = 0.0);
    this.freq_hz = freq_hz;
    this.jn_db   = jn_db;
  endfunction

  // Instantaneous frequency at time t
  function real frequency(real t);
    real value;
    value = freq_hz + rate_hz_s * t;
    if (sweep_period_s > 0.0) value += sweep_hz * $sin(6.283185307179586 * t / sweep_period_s);
    return value;
  endfunction

  // Phase in cycles at time t, the integral of the frequency
  function real cycles(real t);
    real value;
    value = phase_cycles + freq_hz * t + 0.5 * rate_hz_s * t * t;
    if (sweep_period_s > 0.0)
      value += sweep_hz * sweep_period_s / 6.283185307179586 * (1.0 - $cos(
          6.283185307179586 * t / sweep_period_s
      ));
    return value;
  endfunction
endclass

// Train of RF pulses, each a carrier burst of fixed width
class bul_pulse_train;
  longint period = 16368;  // front-end samples
  longint width = 16;
  longint offset = 0;  // sample of the first pulse
  real amplitude = 30.0;  // peak, in noise sigma at the reference gain
  real freq_hz = 4.3e6;
  bit enable = 1;

  function new(longint period = 16368, longint width = 16, real amplitude = 30.0);
    this.period = period;
    this.width = width;
    this.amplitude = amplitude;
  endfunction

  function bit active(longint k);
    longint position;
    if (!enable || k < offset || period <= 0) return 0;
    position = (k - offset) % period;
    return position < width;
  endfunction
endclass

// Truth of one satellite at one front-end sample
typedef struct {
  longint sample;
  int prn;
  real code_phase_chips;  // received code phase, 0 to 1023
  real code_chips_total;  // unwrapped, from sample 0
  real carrier_cycles;  // accumulated Doppler phase, IF excluded
  real doppler_hz;
} bul_sat_truth_t;

class bul_fe_model;
  localparam real SampleRate = 16.368e6;
  localparam real ChipRate = 1.023e6;
  localparam real CarrierHz = 1575.42e6;
  localparam real TwoPi = 6.283185307179586;

  virtual bul_fe_if vif;
  bul_dv_rng rng;

  // Scenario
  bul_sat sats[$];
  real if_hz = 4.092e6;
  bit three_bit = 0;
  real noise_sigma = 1.0;
  real threshold = 1.0;  // 2-bit magnitude threshold, 3-bit step, in noise sigma
  real jammer_jn_db = -200.0;  // jammer to noise power
  real jammer_hz = 4.2e6;
  int pulse_period = 0;  // samples, 0 for no pulses
  int pulse_width = 0;
  real pulse_amplitude = 0.0;  // in noise sigma

  // Band-limiting filter of the RF front end, double-sided bandwidth in Hz, 0 for none
  real band_limit_hz = 0.0;
  localparam int FilterHalfChips = 4;
  localparam int FilterSteps = 256;  // table points per chip
  real filter_step[];  // step response from -FilterHalfChips to +FilterHalfChips chips
  real filter_built_hz = -1.0;

  // Driver state
  int start_gap = 16;  // clocks after reset release before sample 0
  bit run_in_reset = 0;  // keep the strobe going while reset is asserted
  bit hold = 0;
  longint sample_index = 0;  // front-end sample number since the stream started
  longint samples_since_reset = 0;
  bit [2:0] produced[$];  // samples since the last reset, for the reference model
  bit keep_samples = 1;

  // Interferers and the gain law of the front end
  bul_jammer jammers[$];
  bul_pulse_train pulses[$];
  bit gain_law = 0;  // scale the input by the gain code on fe_gain_o
  real gain_db_per_code = 1.0;
  int gain_reference = 32;  // code at which the input has the level below
  real input_level_db = 0.0;  // input gain relative to noise_sigma at the reference code
  logic [5:0] gain_code = '0;  // code on fe_gain_o at the last strobe

  // Truth log at a fixed interval
  int truth_interval = 16368;
  bul_sat_truth_t truth_log[$];

  function new(virtual bul_fe_if vif, bit [63:0] seed);
    this.vif = vif;
    rng = new(seed);
  endfunction

  function void add_sat(bul_sat sat);
    sats.push_back(sat);
  endfunction

  // Compute the unwrapped received code phase at a sample
  function real code_chips(bul_sat sat, longint k, real extra_delay = 0.0);
    real t;
    t = real'(k) / SampleRate;
    return ChipRate * (t + (sat.doppler_hz * t + 0.5 * sat.doppler_rate_hz_s * t * t) / CarrierHz)
        - sat.code_delay_chips - extra_delay;
  endfunction

  // Compute the accumulated Doppler phase in cycles at a sample
  function real doppler_cycles(bul_sat sat, longint k);
    real t;
    t = real'(k) / SampleRate;
    return sat.carrier_phase_cycles + sat.doppler_hz * t + 0.5 * sat.doppler_rate_hz_s * t * t;
  endfunction

  function bul_sat_truth_t truth(int index, longint k);
    bul_sat_truth_t entry;
    real chips;
    chips = code_chips(sats[index], k);
    entry.sample = k;
    entry.prn = sats[index].prn;
    entry.code_chips_total = chips;
    entry.code_phase_chips = chips - 1023.0 * $floor(chips / 1023.0);
    entry.carrier_cycles = doppler_cycles(sats[index], k);
    entry.doppler_hz = sats[index].doppler_hz
        + sats[index].doppler_rate_hz_s * real'(k) / SampleRate;
    return entry;
  endfunction

  // Return the data and code product of one path
  local function int path_code(bul_sat sat, real chips);
    longint total;
    int bit_index;
    int value;
    total = longint'($floor(chips));
    value = bul_ca_code::value(sat.prn, int'(((total % 1023) + 1023) % 1023));
    if (sat.data_enable && sat.data_bits.size() > 0) begin
      bit_index = int'($floor((chips - 1023.0 * sat.data_offset_ms) / 20460.0));
      bit_index = ((bit_index % sat.data_bits.size()) + sat.data_bits.size()) % sat.data_bits.size();
      if (sat.data_bits[bit_index]) value = -value;
    end
    return value;
  endfunction

  // Return the data and code product of one chip
  local function int chip_value(bul_sat sat, longint chip);
    int bit_index;
    int value;
    value = bul_ca_code::value(sat.prn, int'(((chip % 1023) + 1023) % 1023));
    if (sat.data_enable && sat.data_bits.size() > 0) begin
      bit_index = int'($floor((real'(chip) - 1023.0 * sat.data_offset_ms) / 20460.0));
      bit_index = ((bit_index % sat.data_bits.size()) + sat.data_bits.size()) % sat.data_bits.size();
      if (sat.data_bits[bit_index]) value = -value;
    end
    return value;
  endfunction

  // Tabulate the step response of the band-limiting filter, a Blackman-windowed sinc whose
  // gain is 0.5 at half the double-sided bandwidth from the carrier
  function void build_filter();
    int  points;
    real cutoff;
    real sum;
    real impulse[];
    points = 2 * FilterHalfChips * FilterSteps + 1;
    cutoff = 0.5 * band_limit_hz / ChipRate;
    impulse = new[points];
    filter_step = new[points];
    sum = 0.0;
    for (int i = 0; i < points; i++) begin
      real u, window, x;
      u = real'(i - FilterHalfChips * FilterSteps) / real'(FilterSteps);
      x = TwoPi * cutoff * u / 2.0;
      window = 0.42 - 0.5 * $cos(TwoPi * real'(i) / real'(points - 1)) +
          0.08 * $cos(2.0 * TwoPi * real'(i) / real'(points - 1));
      impulse[i] = window * (u == 0.0 ? 1.0 : $sin(2.0 * x) / (2.0 * x));
      sum += impulse[i];
    end

    // Integrate to the step response, centred on each sample of the table
    filter_step[0] = 0.5 * impulse[0] / sum;
    for (int i = 1; i < points; i++)
    filter_step[i] = filter_step[i-1] + 0.5 * (impulse[i-1] + impulse[i]) / sum;
    filter_built_hz = band_limit_hz;
  endfunction

  // Return the step response at u chips after an edge
  local function real step_response(real u);
    real position;
    int  index;
    position = (u + real'(FilterHalfChips)) * real'(FilterSteps);
    if (position <= 0.0) return 0.0;
    index = int'($floor(position));
    if (index >= filter_step.size() - 1) return 1.0;
    return filter_step[index] + (position - real'(index)) * (filter_step[index+1] - filter_step[index]);
  endfunction

  // Return the band-limited data and code product of one path, summed over nearby chip edges
  function real filtered_path(bul_sat sat, real chips);
    longint first, last;
    real value;
    if (filter_built_hz != band_limit_hz) build_filter();
    first = longint'($ceil(chips - real'(FilterHalfChips)));
    last  = longint'($floor(chips + real'(FilterHalfChips)));
    value = real'(chip_value(sat, first - 1));
    for (longint boundary = first; boundary <= last; boundary++) begin
      int change;
      change = chip_value(sat, boundary) - chip_value(sat, boundary - 1);
      if (change != 0) value += real'(change) * step_response(chips - real'(boundary));
    end
    return value;
  endfunction

  // Return the code of one path, band-limited when the front end has a filter
  function real path_value(bul_sat sat, real chips);
    if (band_limit_hz > 0.0) return filtered_path(sat, chips);
    return real'(path_code(sat, chips));
  endfunction

  // Compute the analog input at a sample
  function real input_value(longint k);
    real value;
    real t;
    real amplitude;
    real phase;
    t = real'(k) / SampleRate;
    value = noise_sigma * rng.gauss();
    foreach (sats[s]) begin
      bul_sat sat;
      sat = sats[s];
      if (!sat.enable) continue;
      amplitude = 2.0 * noise_sigma * $sqrt($pow(10.0, sat.cn0_dbhz / 10.0) / SampleRate);
      phase = if_hz * t + doppler_cycles(sat, k);
      phase = phase - $floor(phase);
      if (sat.direct_path)
        value += amplitude * path_value(sat, code_chips(sat, k)) * $cos(TwoPi * phase);
      foreach (sat.echo_delay_chips[e]) begin
        real echo_phase;
        echo_phase = phase + sat.echo_phase_cycles[e];
        value += amplitude * $pow(
            10.0, sat.echo_gain_db[e] / 20.0
        ) * path_value(
            sat, code_chips(sat, k, sat.echo_delay_chips[e])
        ) * $cos(
            TwoPi * echo_phase
        );
      end
    end
    if (jammer_jn_db > -100.0) begin
      real jam_phase;
      jam_phase = jammer_hz * t;
      jam_phase = jam_phase - $floor(jam_phase);
      value += noise_sigma * $sqrt(2.0 * $pow(10.0, jammer_jn_db / 10.0)) * $cos(TwoPi * jam_phase);
    end
    if (pulse_period > 0 && (k % pulse_period) < pulse_width)
      value += pulse_amplitude * noise_sigma;
    return value;
  endfunction

  // Quantize to {sign, mag1, mag0}
  function bit [2:0] quantize(real value);
    real magnitude;
    int  level;
    bit  sign;
    sign = value < 0.0;
    magnitude = sign ? -value : value;
    if (three_bit) begin
      level = int'($floor(magnitude / (threshold * noise_sigma)));
      if (level > 3) level = 3;
      return {sign, 2'(level)};
    end
    // The low bit is ignored in 2-bit mode, so fill it with noise
    return {sign, magnitude > threshold * noise_sigma, 1'(rng.next32())};
  endfunction

  // Produce the next sample and its truth
  function bit [2:0] next_sample();
    bit [2:0] code;
    if (truth_interval > 0 && sample_index % truth_interval == 0)
      foreach (sats[s]) truth_log.push_back(truth(s, sample_index));
    code = quantize(scaled_input(input_value(sample_index) + interference(sample_index)));
    sample_index++;
    samples_since_reset++;
    if (keep_samples) produced.push_back(code);
    return code;
  endfunction

  function void add_jammer(bul_jammer jammer);
    jammers.push_back(jammer);
  endfunction

  function void add_pulses(bul_pulse_train train);
    pulses.push_back(train);
  endfunction

  // Sum the jammers and pulse trains at a sample, in units of the reference gain
  function real interference(longint k);
    real value;
    real t;
    real phase;
    t = real'(k) / SampleRate;
    value = 0.0;
    foreach (jammers[j]) begin
      if (!jammers[j].enable) continue;
      phase = jammers[j].cycles(t);
      phase = phase - $floor(phase);
      value += noise_sigma * $sqrt(2.0 * $pow(10.0, jammers[j].jn_db / 10.0)) * $cos(TwoPi * phase);
    end
    foreach (pulses[p]) begin
      if (!pulses[p].active(k)) continue;
      phase = pulses[p].freq_hz * t;
      phase = phase - $floor(phase);
      value += pulses[p].amplitude * noise_sigma * $cos(TwoPi * phase);
    end
    return value;
  endfunction

  // Return the input gain of the front end as a voltage ratio
  function real gain_ratio();
    if (!gain_law) return 1.0;
    return $pow(
        10.0,
        (input_level_db + gain_db_per_code * (real'(gain_code) - real'(gain_reference))) / 20.0
    );
  endfunction

  // Apply the gain law before the converter, whose thresholds stay fixed
  function real scaled_input(real value);
    if (!gain_law) return value;
    return value * gain_ratio();
  endfunction

  // Drive one strobe every six clocks, restarting the count after each reset. The strobe is
  // cleared only when it is set, because each nonblocking assignment from a class costs the
  // simulator a forked process.
  task run();
    int phase;
    int gap;
    vif.fe_valid  <= 1'b0;
    vif.fe_sample <= '0;
    phase = 0;
    gap   = start_gap;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        gap = start_gap;
        samples_since_reset = 0;
        produced.delete();
        if (!run_in_reset) begin
          phase = 0;
          if (vif.fe_valid !== 1'b0) vif.fe_valid <= 1'b0;
          continue;
        end
      end else if (gap > 0) begin
        gap--;
        if (vif.fe_valid !== 1'b0) vif.fe_valid <= 1'b0;
        if (gap == 0) phase = 0;
        else continue;
      end
      if (hold) begin
        if (vif.fe_valid !== 1'b0) vif.fe_valid <= 1'b0;
        continue;
      end
      if (phase == 0) begin
        gain_code = vif.fe_gain;
        vif.fe_sample <= next_sample();
        vif.fe_valid  <= 1'b1;
      end else begin
        if (vif.fe_valid !== 1'b0) vif.fe_valid <= 1'b0;
      end
      phase = (phase + 1) % 6;
    end
  endtask
endclass
