// C/A signal generator for the lane testbench

class signal_gen;

  localparam int MaxSignals = 4;
  localparam real Pi = 3.14159265358979;

  // Code phase and carrier of each signal, in the NCO units of the lane
  int count;
  int prn[MaxSignals];
  real amplitude[MaxSignals];
  real code_phase[MaxSignals];  // chips at the next sample
  real code_step[MaxSignals];  // chips per DFE sample
  real carrier_phase[MaxSignals];  // cycles at the next sample
  real carrier_step[MaxSignals];  // cycles per DFE sample
  real noise_sigma;
  bit code_table[32][1023];

  function new(lane_model model, real noise_sigma);
    this.count = 0;
    this.noise_sigma = noise_sigma;
    code_table = model.code_table;
  endfunction

  // Add a signal whose code and carrier phase follow the given NCO words exactly
  function void add(int prn_value, real amplitude_value, int chip, bit [31:0] frac,
                    bit [31:0] code_rate, bit [31:0] carrier_freq);
    prn[count] = prn_value;
    amplitude[count] = amplitude_value;
    code_phase[count] = chip + frac / 4294967296.0;
    code_step[count] = code_rate / 4294967296.0;
    carrier_phase[count] = 0.0;
    carrier_step[count] = $itor($signed(carrier_freq)) / 4294967296.0;
    count++;
  endfunction

  function real gaussian();
    real u1 = ($urandom % 1000000 + 1) / 1000001.0;
    real u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function int quantize(real value);
    int rounded = int'($floor(value + 0.5));
    if (rounded > 7) return 7;
    if (rounded < -7) return -7;
    return rounded;
  endfunction

  // Produce the next 4-bit complex sample
  function bul_pkg::dfe_sample_t next();
    bul_pkg::dfe_sample_t sample;
    real sum_i = noise_sigma * gaussian();
    real sum_q = noise_sigma * gaussian();
    for (int s = 0; s < count; s++) begin
      // Sample the code in the middle of the sample's eighth of a chip
      real middle = code_phase[s] + code_step[s] / 2.0;
      int  chip = int'($floor(middle)) % 1023;
      real value = code_table[prn[s]][chip] ? -amplitude[s] : amplitude[s];
      real angle = 2.0 * Pi * carrier_phase[s];
      sum_i += value * $cos(angle);
      sum_q += value * $sin(angle);
      code_phase[s] += code_step[s];
      if (code_phase[s] >= 1023.0) begin
        code_phase[s] -= 1023.0;
      end
      carrier_phase[s] += carrier_step[s];
      carrier_phase[s] -= $floor(carrier_phase[s]);
    end
    sample.i = 4'(quantize(sum_i));
    sample.q = 4'(quantize(sum_q));
    return sample;
  endfunction

endclass
