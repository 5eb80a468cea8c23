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
endclass
