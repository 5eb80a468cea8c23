// Floating-point code discriminator

class bul_ref_track_float;
  localparam real TwoPi = 6.283185307179586;
  localparam real ReplicaCentre = 0.0625;

  bul_fe_model fe;
  longint fe_origin;

  // DFE output of the last series, with the front-end index of its filter centre
  real out_i[$];
  real out_q[$];
  longint out_centre[$];

  function new(bul_fe_model fe, longint fe_origin);
    this.fe = fe;
    this.fe_origin = fe_origin;
  endfunction

  // Mix a real input series at a quarter of the sample rate, half-band filter and decimate
  // on odd indices, as the DFE does but without rounding or requantization
  function void dfe(real x[$]);
    out_i.delete();
    out_q.delete();
    out_centre.delete();
    for (int j = 11; j < x.size(); j += 2) begin
      real sum_i, sum_q;
      sum_i = 0.0;
      sum_q = 0.0;
      for (int t = 0; t < 11; t++) begin
        int k;
        k = j - t;
        sum_i += real'(bul_ref_dfe::Taps[t]) * x[k] * $cos(TwoPi * real'(k % 4) / 4.0);
        sum_q -= real'(bul_ref_dfe::Taps[t]) * x[k] * $sin(TwoPi * real'(k % 4) / 4.0);
      end
      out_i.push_back(sum_i / 512.0);
      out_q.push_back(sum_q / 512.0);
      out_centre.push_back(longint'(j - 5));
    end
  endfunction

  // Run the recorded front-end samples since the last reset through the float DFE
  function void dfe_recorded();
    real x[$];
    foreach (fe.produced[j]) x.push_back(real'(bul_ref_dfe::decode(fe.produced[j], fe.three_bit)));
    dfe(x);
  endfunction

  // Run one satellite without noise or quantization through the float DFE
  function void dfe_clean(bul_sat sat, longint first, int count);
    real x[$];
    for (longint j = 0; j < first + count; j++) begin
      real t, phase;
      if (j < first - 11) begin
        x.push_back(0.0);
        continue;
      end
      t = real'(fe_origin + j) / fe.SampleRate;
      phase = fe.if_hz * t + fe.doppler_cycles(sat, fe_origin + j);
      x.push_back(fe.path_value(sat, fe.code_chips(sat, fe_origin + j)) * $cos(
                  TwoPi * (phase - $floor(phase))));
    end
    dfe(x);
  endfunction

  // Return the mean of the code of a PRN over the 1/8 chip after a phase
  static function real replica(int prn, real phase);
    real whole, weight;
    int chip;
    whole  = $floor(phase);
    chip   = int'(whole - 1023.0 * $floor(whole / 1023.0));
    weight = (phase - whole - 0.875) * 8.0;
    if (weight <= 0.0) return real'(bul_ca_code::value(prn, chip));
    return real'(bul_ca_code::value(
        prn, chip
    )) * (1.0 - weight) + real'(bul_ca_code::value(
        prn, (chip + 1) % 1023
    )) * weight;
  endfunction

  // Average the normalized early-minus-late envelope discriminator over code periods of a
  // replica placed at an offset from the truth, in the loop processor's units of 2^-15
  function real discriminator(bul_sat sat, real offset, longint first, longint last,
                              output int periods);
    real early_i, early_q, late_i, late_q, sum;
    longint period;
    bit open;
    early_i = 0.0;
    early_q = 0.0;
    late_i = 0.0;
    late_q = 0.0;
    sum = 0.0;
    periods = 0;
    open = 0;
    period = -1;
    foreach (out_centre[n]) begin
      real prompt, early, late;
      longint this_period;
      if (out_centre[n] < first || out_centre[n] > last) continue;
      prompt = fe.code_chips(sat, fe_origin + out_centre[n]) - ReplicaCentre + offset;
      this_period = longint'($floor(prompt / 1023.0));

      // Close a period at each replica epoch, dropping the partial one at the start
      if (this_period != period) begin
        if (open) begin
          early = $sqrt(early_i * early_i + early_q * early_q);
          late  = $sqrt(late_i * late_i + late_q * late_q);
          if (early + late > 0.0) begin
            sum += 32768.0 * (early - late) / (early + late);
            periods++;
          end
        end
        open = period >= 0;
        period = this_period;
        early_i = 0.0;
        early_q = 0.0;
        late_i = 0.0;
        late_q = 0.0;
      end
      early = replica(sat.prn, prompt + 0.0625);
      late  = replica(sat.prn, prompt - 0.0625);
      early_i += out_i[n] * early;
      early_q += out_q[n] * early;
      late_i += out_i[n] * late;
      late_q += out_q[n] * late;
    end
    return periods > 0 ? sum / real'(periods) : 0.0;
  endfunction

  // Return the normalized early-minus-late discriminator of one dump, in units of 2^-15,
  // from the logged DFE output of the samples with counts first to last, with a replica
  // placed at an offset from the truth
  function real dump_discriminator(bul_sat sat, real offset, real spacing, longint first,
                                   longint last, const ref longint counts[$],
                                   const ref int dfe_i[$], const ref int dfe_q[$]);
    real early_i, early_q, late_i, late_q, early, late;
    int n;
    early_i = 0.0;
    early_q = 0.0;
    late_i = 0.0;
    late_q = 0.0;

    // Find the first sample by bisection, the log being in count order
    n = find_count(first, counts);
    for (; n < counts.size() && counts[n] <= last; n++) begin
      real prompt, replica_early, replica_late;
      prompt = fe.code_chips(sat, fe_origin + counts[n] - 4) - ReplicaCentre + offset;
      replica_early = replica(sat.prn, prompt + spacing / 2.0);
      replica_late = replica(sat.prn, prompt - spacing / 2.0);
      early_i += real'(dfe_i[n]) * replica_early;
      early_q += real'(dfe_q[n]) * replica_early;
      late_i += real'(dfe_i[n]) * replica_late;
      late_q += real'(dfe_q[n]) * replica_late;
    end
    early = $sqrt(early_i * early_i + early_q * early_q);
    late  = $sqrt(late_i * late_i + late_q * late_q);
    return early + late > 0.0 ? 32768.0 * (early - late) / (early + late) : 0.0;
  endfunction

  static function int find_count(longint count, const ref longint counts[$]);
    int low, high;
    low  = 0;
    high = counts.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (counts[middle] < count) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction
endclass

// Effective C/N0 of each satellite at the correlator input, from a floating-point
// correlation of the DFE output with the truth code, data and carrier
class bul_cn0_meter;
  localparam real TwoPi = 6.283185307179586;
  localparam longint FilterDelay = 4;

  bul_fe_model fe;
  longint fe_origin;
  bul_sat sats[$];
  longint first_count = 0;
  longint last_count = 64'h7FFF_FFFF_FFFF_FFFF;
  longint samples = 0;

  // Open code period and the sums of the closed ones, per satellite
  longint period[$];
  bit started[$];
  bit whole[$];
  real open_i[$];
  real open_q[$];
  real sum_i[$];
  real sum_q[$];
  real sum_square[$];
  int blocks[$];

  // Every closed period, for estimates over a window
  int block_sat[$];
  real block_i[$];
  real block_q[$];
  longint block_end[$];

  function new(bul_fe_model fe, longint fe_origin, bul_sat sats[$]);
    this.fe = fe;
    this.fe_origin = fe_origin;
    this.sats = sats;
    foreach (sats[s]) begin
      period.push_back(0);
      started.push_back(0);
      whole.push_back(0);
      open_i.push_back(0.0);
      open_q.push_back(0.0);
      sum_i.push_back(0.0);
      sum_q.push_back(0.0);
      sum_square.push_back(0.0);
      blocks.push_back(0);
    end
  endfunction

  // Take one DFE output sample, at a sample count since the reset
  function void add(longint sample_count, int dfe_i, int dfe_q);
    longint k;
    if (sample_count < first_count || sample_count > last_count) return;
    k = fe_origin + sample_count - FilterDelay;
    samples++;
    foreach (sats[s]) begin
      real chips, cycles, wipe, c, q;
      longint this_period, chip;
      int bit_index;
      bul_sat sat;
      sat = sats[s];
      chips = fe.code_chips(sat, k);
      this_period = longint'($floor(chips / 1023.0));

      // Close a code period, dropping the partial one at the start
      if (this_period != period[s]) begin
        if (whole[s]) begin
          sum_i[s] += open_i[s];
          sum_q[s] += open_q[s];
          sum_square[s] += open_i[s] * open_i[s] + open_q[s] * open_q[s];
          blocks[s]++;
          block_sat.push_back(s);
          block_i.push_back(open_i[s]);
          block_q.push_back(open_q[s]);
          block_end.push_back(sample_count);
        end
        whole[s]   = started[s];
        started[s] = 1;
        period[s]  = this_period;
        open_i[s]  = 0.0;
        open_q[s]  = 0.0;
      end

      // Wipe off the code, the data bit and the carrier
      chip = longint'($floor(chips));
      wipe = real'(bul_ca_code::value(sat.prn, int'(((chip % 1023) + 1023) % 1023)));
      if (sat.data_enable && sat.data_bits.size() > 0) begin
        bit_index = int'($floor((chips - 1023.0 * sat.data_offset_ms) / 20460.0));
        bit_index = ((bit_index % sat.data_bits.size()) + sat.data_bits.size()) % sat.data_bits.size();
        if (sat.data_bits[bit_index]) wipe = -wipe;
      end
      cycles = fe.doppler_cycles(sat, k);
      cycles = cycles - $floor(cycles);
      c = $cos(TwoPi * cycles);
      q = $sin(TwoPi * cycles);
      open_i[s] += wipe * (real'(dfe_i) * c + real'(dfe_q) * q);
      open_q[s] += wipe * (real'(dfe_q) * c - real'(dfe_i) * q);
    end
  endfunction

  // Return the C/N0 of one satellite in dB-Hz, or -99 without enough periods. With the
  // truth carrier removed the signal is the mean of the period sums, and their spread
  // about it is the noise.
  function real cn0_dbhz(int s);
    return estimate(s, blocks[s], sum_i[s], sum_q[s], sum_square[s]);
  endfunction

  // Return the C/N0 of one satellite over the periods that end in a window of sample counts
  function real window_dbhz(int s, longint from_count, longint to_count, output int n);
    real total_i, total_q, square;
    n = 0;
    total_i = 0.0;
    total_q = 0.0;
    square = 0.0;
    foreach (block_sat[b]) begin
      if (block_sat[b] != s || block_end[b] < from_count || block_end[b] > to_count) continue;
      total_i += block_i[b];
      total_q += block_q[b];
      square += block_i[b] * block_i[b] + block_q[b] * block_q[b];
      n++;
    end
    return estimate(s, n, total_i, total_q, square);
  endfunction

  local function real estimate(int s, int n, real total_i, real total_q, real square);
    real mean_i, mean_q, noise, signal, period_s;
    if (n < 10) return -99.0;
    mean_i = total_i / real'(n);
    mean_q = total_q / real'(n);
    noise = (square - real'(n) * (mean_i * mean_i + mean_q * mean_q)) / real'(n - 1);
    signal = mean_i * mean_i + mean_q * mean_q - noise / real'(n);
    period_s = 1023.0 / fe.ChipRate / (1.0 + sats[s].doppler_hz / fe.CarrierHz);
    if (signal <= 0.0 || noise <= 0.0) return -99.0;
    return 10.0 * $log10(signal / (noise * period_s));
  endfunction
endclass
