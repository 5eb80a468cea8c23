// Correlator lane discriminator zero against a float correlation

`timescale 1ns / 1ps

module tb_corr_lane_zero;
  import bul_pkg::*;

  `include "bul_ca_code.svh"

  localparam int Slots = SlotsPerLane;
  localparam int NumSats = 4;
  localparam int NumOffsets = 3;
  localparam int Dumps = 28;
  localparam int SkipDumps = 2;
  localparam real Pi = 3.14159265358979;
  localparam longint Unit = 64'd4294967296;
  localparam longint Step = 64'd536870912;
  localparam int PulseSteps = 256;
  localparam int PulseHalf = 6;
  localparam real BandwidthHz = 2.0e6;
  localparam real ZeroBound = 0.0001;
  localparam real WeightStep = 1.0 / 2048.0;

  // One sector of the carrier table per millisecond
  localparam real SweepCycles = 62.5 / 8.184e6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dfe_valid = 1'b0;
  dfe_sample_t dfe_sample = '0;
  sample_time_t sample_time = '0;
  chan_cfg_t [Slots-1:0] pending_cfg = '0;
  chan_take_t [Slots-1:0] pending_take;
  logic [Slots-1:0][GenW-1:0] pending_generation = '0;
  logic [Slots-1:0] pending_valid = '0;
  bank_apply_t apply;
  slot_return_t slot_return;
  slot_return_t [2:0] return_pipe = '0;
  nco_update_t nco_update = '0;
  logic dump_push_valid;
  logic [SlotW-1:0] dump_push_slot;
  logic [SlotW-1:0] dump_read_slot = '0;
  dump_t dump_read;
  logic meas_valid;
  meas_entry_t meas_entry;

  always #5 clk = ~clk;

  bul_corr_lane #(
      .LaneIndex(0)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dfe_valid_i         (dfe_valid),
      .dfe_sample_i        (dfe_sample),
      .sample_time_i       (sample_time),
      .pending_take_i      (pending_take),
      .pending_generation_i(pending_generation),
      .pending_valid_i     (pending_valid),
      .apply_o             (apply),
      .slot_return_i       (slot_return),
      .nco_update_valid_i  (1'b0),
      .nco_update_i        (nco_update),
      .dump_push_valid_o   (dump_push_valid),
      .dump_push_slot_o    (dump_push_slot),
      .dump_read_slot_i    (dump_read_slot),
      .dump_read_o         (dump_read),
      .meas_valid_o        (meas_valid),
      .meas_entry_o        (meas_entry)
  );

  // Host interface stand-in: show the take fields of each pending bank and
  // return the slot fields of a taken bank three clocks after the take
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      pending_take[s].enable   = pending_cfg[s].enable;
      pending_take[s].reload   = pending_cfg[s].reload;
      pending_take[s].handoff  = pending_cfg[s].handoff;
      pending_take[s].prn      = pending_cfg[s].prn;
      pending_take[s].dump_len = pending_cfg[s].dump_len;
    end
  end

  assign slot_return = return_pipe[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      return_pipe <= '0;
    end else begin
      return_pipe[0] <= '0;
      if (apply.valid) begin
        return_pipe[0].valid <= 1'b1;
        return_pipe[0].slot <= SlotW'(apply.channel);
        return_pipe[0].fields.spacing <= pending_cfg[apply.channel].spacing;
        return_pipe[0].fields.very_early_offset <= pending_cfg[apply.channel].very_early_offset;
        return_pipe[0].fields.very_late_offset <= pending_cfg[apply.channel].very_late_offset;
        return_pipe[0].fields.start_sample <= pending_cfg[apply.channel].start_sample;
        return_pipe[0].fields.carrier_freq <= pending_cfg[apply.channel].carrier_freq;
        return_pipe[0].fields.code_rate <= pending_cfg[apply.channel].code_rate;
        return_pipe[0].fields.code_chip <= pending_cfg[apply.channel].code_chip;
        return_pipe[0].fields.code_frac <= pending_cfg[apply.channel].code_frac;
      end
      return_pipe[1] <= return_pipe[0];
      return_pipe[2] <= return_pipe[1];
    end
  end

  // Filtered chip pulse per 1/256 chip from -PulseHalf to PulseHalf chips
  real pulse[2*PulseHalf*PulseSteps+1];

  // Case settings
  real amplitude;
  real noise_sigma;
  real carrier_cycles_per_sample;
  real carrier_start;
  bit [31:0] carrier_word;
  longint lane_shift;

  // Signal code phase of each satellite at sample 0, in 2^-32 chip
  longint sat_base[NumSats];

  // Discriminators per slot and dump: the lane's sums with exact magnitudes, the same with
  // the loop processor's CORDIC and divider, and float correlations of the same samples
  // with the exact and the 8-bit replica weight
  real lane_d[Slots][$];
  real loop_d[Slots][$];
  real float_d[Slots][$];
  real quant_d[Slots][$];
  real float_e_i[Slots], float_e_q[Slots], float_l_i[Slots], float_l_q[Slots];
  real quant_e_i[Slots], quant_e_q[Slots], quant_l_i[Slots], quant_l_q[Slots];
  longint start_index = 2000;
  longint first_index[Slots];
  bit open_dump[Slots];
  int errors = 0;
  int checks = 0;

  function automatic real sinc(real x);
    return (x == 0.0) ? 1.0 : $sin(Pi * x) / (Pi * x);
  endfunction

  // Blackman-windowed sinc of a double-sided bandwidth, integrated over one chip
  function automatic void build_pulse(real bandwidth_hz);
    int taps = 2 * 4 * PulseSteps + 1;
    real h[];
    real sum;
    real cutoff;
    real running[];
    h = new[taps];
    running = new[taps + 1];
    cutoff = 0.5 * bandwidth_hz / 1.023e6;
    sum = 0.0;
    for (int k = 0; k < taps; k++) begin
      real u = real'(k - 4 * PulseSteps) / PulseSteps;
      real w = 0.42 - 0.5 * $cos(
          2.0 * Pi * k / (taps - 1)
      ) + 0.08 * $cos(
          4.0 * Pi * k / (taps - 1)
      );
      h[k] = sinc(2.0 * cutoff * u) * w;
      sum += h[k];
    end
    running[0] = 0.0;
    for (int k = 0; k < taps; k++) running[k+1] = running[k] + h[k] / sum;
    // Pulse of a chip on [0, 1): g(t) = H(t) - H(t - 1), H the step response
    for (int k = 0; k < $size(pulse); k++) begin
      int  t = k - PulseHalf * PulseSteps;
      int  a = t + 4 * PulseSteps;
      int  b = t - PulseSteps + 4 * PulseSteps;
      real ha = (a < 0) ? 0.0 : (a >= taps) ? 1.0 : running[a];
      real hb = (b < 0) ? 0.0 : (b >= taps) ? 1.0 : running[b];
      pulse[k] = ha - hb;
    end
  endfunction

  // Filtered code of a PRN at a code phase in chips
  function automatic real filtered(int prn, real phase);
    real total = 0.0;
    int  centre = int'($floor(phase));
    for (int k = centre - PulseHalf + 1; k <= centre + PulseHalf; k++) begin
      real t = (phase - real'(k)) * PulseSteps;
      int  i = int'($floor(t));
      real f = t - real'(i);
      int  index = i + PulseHalf * PulseSteps;
      if (index >= 0 && index + 1 < $size(pulse)) begin
        total += real'(bul_ca_code::value(prn, k)) *
            (pulse[index] * (1.0 - f) + pulse[index+1] * f);
      end
    end
    return total;
  endfunction

  // Mean of the code over the 1/8 chip after a phase, exact or with the lane's 8-bit weight
  function automatic real mean_replica(int prn, longint phase_units, bit lane_weight);
    longint whole = phase_units >>> 32;
    longint fraction = phase_units - (whole <<< 32);
    real weight = (real'(fraction) / real'(Unit) - 0.875) * 8.0;
    if (weight <= 0.0) return real'(bul_ca_code::value(prn, int'(whole % 1023)));
    if (lane_weight) weight = $floor(weight * 256.0) / 256.0;
    return real'(bul_ca_code::value(
        prn, int'(whole % 1023)
    )) * (1.0 - weight) + real'(bul_ca_code::value(
        prn, int'((whole + 1) % 1023)
    )) * weight;
  endfunction

  function automatic real gaussian();
    real u1 = real'($urandom % 1000000 + 1) / 1000001.0;
    real u2 = real'($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic int quantize(real value);
    int rounded = int'($floor(value + 0.5));
    if (rounded > 7) return 7;
    if (rounded < -7) return -7;
    return rounded;
  endfunction

  // CORDIC magnitude of the loop processor
  function automatic longint cordic(longint i_value, longint q_value);
    longint x, y, xn, yn;
    if (i_value < 0) begin
      x = -i_value;
      y = -q_value;
    end else begin
      x = i_value;
      y = q_value;
    end
    for (int k = 0; k < 14; k++) begin
      if (y >= 0) begin
        xn = x + (y >>> k);
        yn = y - (x >>> k);
      end else begin
        xn = x - (y >>> k);
        yn = y + (x >>> k);
      end
      x = xn;
      y = yn;
    end
    return x;
  endfunction

  function automatic real discriminator(real e_i, real e_q, real l_i, real l_q);
    real e = $sqrt(e_i * e_i + e_q * e_q);
    real l = $sqrt(l_i * l_i + l_q * l_q);
    return 32768.0 * (e - l) / (e + l);
  endfunction

  // Slot s of satellite s / 3 at offset (s mod 3 - 1) / 16 chip from the matched phase
  function automatic longint lane_phase(int slot, longint index);
    int sat = slot / NumOffsets;
    longint offset = longint'(slot % NumOffsets - 1) * (Step / 2);
    return sat_base[sat] + index * Step - Step / 2 + offset + lane_shift;
  endfunction

  function automatic real mean_d(const ref real values[$]);
    real sum = 0.0;
    int  n = 0;
    foreach (values[k]) begin
      if (k < SkipDumps) continue;
      sum += values[k];
      n++;
    end
    return sum / real'(n);
  endfunction

  // Zero of the discriminator between the offsets -1/16, 0 and +1/16
  function automatic real crossing(real m[NumOffsets]);
    for (int j = 0; j + 1 < NumOffsets; j++) begin
      if (m[j] >= 0.0 && m[j+1] < 0.0)
        return -0.0625 + 0.0625 * j + m[j] / (m[j] - m[j+1]) * 0.0625;
    end
    return 99.0;
  endfunction

  // Read every pushed dump
  int push_queue[$];
  always @(posedge clk) begin
    if (dump_push_valid) push_queue.push_back(int'(dump_push_slot));
  end

  task automatic read_dumps();
    forever begin
      @(posedge clk);
      if (push_queue.size() > 0) begin
        int slot = push_queue.pop_front();
        dump_read_slot <= SlotW'(slot);
        @(posedge clk);
        @(posedge clk);
        #1;
        if (!dump_read.superseded) begin
          lane_d[slot].push_back(discriminator(
                                 real'(dump_read.early.i),
                                 real'(dump_read.early.q),
                                 real'(dump_read.late.i),
                                 real'(dump_read.late.q)
                                 ));
          begin
            longint e = cordic(longint'(dump_read.early.i), longint'(dump_read.early.q));
            longint l = cordic(longint'(dump_read.late.i), longint'(dump_read.late.q));
            longint diff = e - l;
            longint q = (e + l == 0) ? 0 : ((diff < 0 ? -diff : diff) * 32768) / (e + l);
            loop_d[slot].push_back(real'(diff < 0 ? -q : q));
          end
        end
      end
    end
  endtask

  // Correlate one sample in float for every slot, closing a float dump on the lane's epochs
  function automatic void float_sample(longint index, int sample_i, int sample_q);
    for (int slot = 0; slot < Slots; slot++) begin
      int sat = slot / NumOffsets;
      longint phase = lane_phase(slot, index);
      longint previous = lane_phase(slot, index - 1);
      real early, late, early_q8, late_q8;
      if (index < first_index[slot]) continue;
      // A code epoch closes the dump that it ends
      if (index > first_index[slot] && (phase / (1023 * Unit)) != (previous / (1023 * Unit))) begin
        if (open_dump[slot]) begin
          float_d[slot].push_back(
              discriminator(float_e_i[slot], float_e_q[slot], float_l_i[slot], float_l_q[slot]));
          quant_d[slot].push_back(
              discriminator(quant_e_i[slot], quant_e_q[slot], quant_l_i[slot], quant_l_q[slot]));
        end
        open_dump[slot] = 1;
        float_e_i[slot] = 0.0;
        float_e_q[slot] = 0.0;
        float_l_i[slot] = 0.0;
        float_l_q[slot] = 0.0;
        quant_e_i[slot] = 0.0;
        quant_e_q[slot] = 0.0;
        quant_l_i[slot] = 0.0;
        quant_l_q[slot] = 0.0;
      end
      early = mean_replica(11 + sat, phase + Step / 2, 0);
      late = mean_replica(11 + sat, phase - Step / 2, 0);
      early_q8 = mean_replica(11 + sat, phase + Step / 2, 1);
      late_q8 = mean_replica(11 + sat, phase - Step / 2, 1);
      float_e_i[slot] += sample_i * early;
      float_e_q[slot] += sample_q * early;
      float_l_i[slot] += sample_i * late;
      float_l_q[slot] += sample_q * late;
      quant_e_i[slot] += sample_i * early_q8;
      quant_e_q[slot] += sample_q * early_q8;
      quant_l_i[slot] += sample_i * late_q8;
      quant_l_q[slot] += sample_q * late_q8;
    end
  endfunction

  // Run one case from reset and return the zeros of each edge position
  task automatic run_case(string name, output real lane_zero[NumSats],
                          output real loop_zero[NumSats], output real float_zero[NumSats],
                          output real quant_zero[NumSats]);
    int samples;
    $display(
        "corr_lane_zero: %s: amplitude %.2f, noise sigma %.2f, carrier %.3f Hz, replica %.6f chip off the weight grid",
        name, amplitude, noise_sigma, carrier_cycles_per_sample * 8.184e6,
        real'(lane_shift) / real'(Unit));
    carrier_word = 32'($rtoi(carrier_cycles_per_sample * 4294967296.0));

    // Reset the lane and clear the results
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    push_queue.delete();
    for (int slot = 0; slot < Slots; slot++) begin
      lane_d[slot].delete();
      loop_d[slot].delete();
      float_d[slot].delete();
      quant_d[slot].delete();
      open_dump[slot] = 0;
    end
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Start every slot on the same sample, three per satellite
    for (int slot = 0; slot < Slots; slot++) begin
      longint phase;
      chan_cfg_t cfg;
      phase = lane_phase(slot, start_index);
      cfg = '0;
      cfg.enable = 1'b1;
      cfg.prn = PrnW'(11 + slot / NumOffsets - 1);
      cfg.dump_len = DumpLen1;
      cfg.spacing = SpacingEighth;
      cfg.start_sample = StartSampleW'(2 * start_index);
      cfg.carrier_freq = carrier_word;
      cfg.code_rate = 32'(Step);
      cfg.code_chip = ChipW'((phase >>> 32) % 1023);
      cfg.code_frac = 32'(phase);
      pending_cfg[slot] = cfg;
      pending_generation[slot] = GenW'(1);
      first_index[slot] = start_index;
    end
    pending_valid = '1;

    // Feed one sample every 12 clocks and correlate it in float as well
    samples = 2 * 8184 + int'(start_index) + Dumps * 8184;
    for (int n = 0; n < samples; n++) begin
      real sum_i, sum_q, angle;
      int qi, qq;
      sum_i = noise_sigma * gaussian();
      sum_q = noise_sigma * gaussian();
      angle = 2.0 * Pi * (carrier_start + carrier_cycles_per_sample * real'(n - start_index));
      for (int s = 0; s < NumSats; s++) begin
        real phase, value;
        phase = real'(sat_base[s] + longint'(n) * Step) / real'(Unit);
        value = amplitude * filtered(11 + s, phase);
        sum_i += value * $cos(angle);
        sum_q += value * $sin(angle);
      end
      qi = quantize(sum_i);
      qq = quantize(sum_q);
      @(posedge clk);
      dfe_valid <= 1'b1;
      dfe_sample.i <= 4'(qi);
      dfe_sample.q <= 4'(qq);
      sample_time.sample_count <= SampleCountW'(2 * n);
      @(posedge clk);
      dfe_valid <= 1'b0;
      if (n == 10) pending_valid = '0;
      float_sample(longint'(n), qi, qq);
      repeat (10) @(posedge clk);
      if (n % 65472 == 0) $display("corr_lane_zero: %s: sample %0d of %0d", name, n, samples);
    end
    repeat (200) @(posedge clk);

    // Find the zeros from the mean discriminators
    for (int s = 0; s < NumSats; s++) begin
      real m_lane[NumOffsets], m_loop[NumOffsets], m_float[NumOffsets], m_quant[NumOffsets];
      for (int j = 0; j < NumOffsets; j++) begin
        int slot;
        slot = NumOffsets * s + j;
        if (lane_d[slot].size() < Dumps || float_d[slot].size() < Dumps - 1) begin
          errors++;
          $display("corr_lane_zero: ERROR: %s: slot %0d has %0d lane and %0d float dumps", name,
                   slot, lane_d[slot].size(), float_d[slot].size());
        end
        m_lane[j]  = mean_d(lane_d[slot]);
        m_loop[j]  = mean_d(loop_d[slot]);
        m_float[j] = mean_d(float_d[slot]);
        m_quant[j] = mean_d(quant_d[slot]);
      end
      lane_zero[s]  = crossing(m_lane);
      loop_zero[s]  = crossing(m_loop);
      float_zero[s] = crossing(m_float);
      quant_zero[s] = crossing(m_quant);
      $display(
          "corr_lane_zero: %s: edges %0d/64 chip before a sample: zero %.5f chip, float %.5f, lane minus float %.5f, 8-bit weight %.5f, loop arithmetic %.5f",
          name, 2 * s + 1, lane_zero[s], float_zero[s], lane_zero[s] - float_zero[s],
          lane_zero[s] - quant_zero[s], loop_zero[s] - float_zero[s]);
      if (lane_zero[s] > 1.0 || float_zero[s] > 1.0) begin
        errors++;
        $display("corr_lane_zero: ERROR: %s: a discriminator does not cross zero", name);
      end
    end
  endtask

  // Check that the lane's zero lies within a bound of a float zero
  function automatic void check_close(string name, string against, real lane_zero[NumSats],
                                      real reference[NumSats], real low, real high);
    for (int s = 0; s < NumSats; s++) begin
      real difference;
      difference = lane_zero[s] - reference[s];
      checks++;
      if (difference < low || difference > high) begin
        errors++;
        $display(
            "corr_lane_zero: ERROR: %s: edges %0d/64: lane minus %s %.5f chip, outside %.5f to %.5f",
            name, 2 * s + 1, against, difference, low, high);
      end
    end
  endfunction

  initial begin
    real lane_zero[NumSats], loop_zero[NumSats], float_zero[NumSats], quant_zero[NumSats];
    build_pulse(BandwidthHz);
    fork
      read_dumps();
    join_none

    // Place the chip edges 1/64, 3/64, 5/64 and 7/64 chip before a sample
    for (int s = 0; s < NumSats; s++) begin
      sat_base[s] = longint'(100 + 211 * s) * Unit + longint'(2 * s + 1) * (Step / 8);
    end

    // Noise-free, the carrier inside one sector of the table
    amplitude = 1.5;
    noise_sigma = 0.0;
    carrier_cycles_per_sample = 0.0;
    carrier_start = 1.0 / 32.0;
    lane_shift = 0;
    run_case("noise-free", lane_zero, loop_zero, float_zero, quant_zero);
    check_close("noise-free", "float", lane_zero, float_zero, -ZeroBound, ZeroBound);

    // Noise-free, the replica half a weight step off the grid
    lane_shift = longint'(Unit / 4096);
    run_case("noise-free off the grid", lane_zero, loop_zero, float_zero, quant_zero);
    check_close("noise-free off the grid", "8-bit float", lane_zero, quant_zero, -ZeroBound,
                ZeroBound);
    check_close("noise-free off the grid", "float", lane_zero, float_zero, -ZeroBound,
                WeightStep + ZeroBound);

    // 50 dB-Hz for each satellite, the carrier inside one sector
    amplitude   = 0.39;
    noise_sigma = 2.5;
    lane_shift  = 0;
    run_case("50 dB-Hz", lane_zero, loop_zero, float_zero, quant_zero);
    check_close("50 dB-Hz", "float", lane_zero, float_zero, -ZeroBound, ZeroBound);

    // 50 dB-Hz with one sector change of the carrier table in every dump, measured only
    carrier_cycles_per_sample = SweepCycles;
    carrier_start = 0.0;
    run_case("50 dB-Hz sweeping the table", lane_zero, loop_zero, float_zero, quant_zero);

    $display("corr_lane_zero: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $display("corr_lane_zero: ERROR: watchdog");
    $display("TEST FAILED");
    $finish;
  end
endmodule
