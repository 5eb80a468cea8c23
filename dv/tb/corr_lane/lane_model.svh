// Correlator lane reference model

class lane_model;

  typedef enum int {
    ModeDisabled,
    ModeWaiting,
    ModeRunning,
    ModeStopped
  } mode_e;

  localparam int Slots = bul_pkg::SlotsPerLane;
  localparam int Taps = 5;
  localparam longint AccMax = (longint'(1) << 31) - 1;
  localparam longint AccMin = -(longint'(1) << 31);

  // Carrier table and C/A codes, built from their definitions
  int cos_table[16];
  int sin_table[16];
  bit code_table[32][1023];

  int lane_index;

  // Slot state
  mode_e mode[Slots];
  bul_pkg::chan_cfg_t cfg[Slots];
  bit [15:0] generation[Slots];
  bit [7:0] assignment[Slots];
  bit [31:0] carrier_phase[Slots];
  bit [31:0] carrier_cycles[Slots];
  bit [31:0] carrier_freq[Slots];
  bit [9:0] code_chip[Slots];
  bit [31:0] code_frac[Slots];
  bit [31:0] code_rate[Slots];
  bit [31:0] epochs[Slots];
  bit first_seen[Slots];
  int epoch_phase[Slots];
  int interval_epochs[Slots];
  int acc_i[Slots][Taps];
  int acc_q[Slots][Taps];
  bit bit_sync[Slots];
  int bit_edge[Slots];
  bit weak_mode[Slots];
  bit realign[Slots];

  // Stored updates and the first-stage view of each pass
  bit update_valid[Slots];
  bul_pkg::nco_update_t update[Slots];
  bit pass_due[Slots];
  bit pass_stop[Slots];
  bul_pkg::nco_update_t pass_update[Slots];
  bit pass_candidate[Slots];
  bit [31:0] pass_carrier_freq[Slots];
  bit [31:0] pass_code_rate[Slots];

  // Statistics
  int updates_applied;
  int updates_dropped;
  int restarts;
  int saturations;

  function new(int lane_index);
    this.lane_index = lane_index;
    build_tables();
    reset();
  endfunction

  // Build the carrier table from its formula and the codes from G1 and the G2 phase taps
  function void build_tables();
    int taps[32][2] = '{
        '{2, 6},
        '{3, 7},
        '{4, 8},
        '{5, 9},
        '{1, 9},
        '{2, 10},
        '{1, 8},
        '{2, 9},
        '{3, 10},
        '{2, 3},
        '{3, 4},
        '{5, 6},
        '{6, 7},
        '{7, 8},
        '{8, 9},
        '{9, 10},
        '{1, 4},
        '{2, 5},
        '{3, 6},
        '{4, 7},
        '{5, 8},
        '{6, 9},
        '{1, 3},
        '{4, 6},
        '{5, 7},
        '{6, 8},
        '{7, 9},
        '{8, 10},
        '{1, 6},
        '{2, 7},
        '{3, 8},
        '{4, 9}
    };
    real pi = 3.14159265358979;
    for (int k = 0; k < 16; k++) begin
      real angle = 2.0 * pi * (k + 0.5) / 16.0;
      cos_table[k] = int'($floor(3.5 * $cos(angle) + 0.5));
      sin_table[k] = int'($floor(3.5 * $sin(angle) + 0.5));
    end
    for (int prn = 0; prn < 32; prn++) begin
      bit g1[10];
      bit g2[10];
      for (int i = 0; i < 10; i++) begin
        g1[i] = 1;
        g2[i] = 1;
      end
      for (int chip = 0; chip < 1023; chip++) begin
        bit g1_feedback;
        bit g2_feedback;
        code_table[prn][chip] = g1[9] ^ g2[taps[prn][0]-1] ^ g2[taps[prn][1]-1];
        g1_feedback = g1[2] ^ g1[9];
        g2_feedback = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9];
        for (int i = 9; i > 0; i--) begin
          g1[i] = g1[i-1];
          g2[i] = g2[i-1];
        end
        g1[0] = g1_feedback;
        g2[0] = g2_feedback;
      end
    end
  endfunction

  function void reset();
    for (int s = 0; s < Slots; s++) begin
      mode[s] = ModeDisabled;
      cfg[s] = '0;
      generation[s] = 0;
      assignment[s] = 0;
      carrier_phase[s] = 0;
      carrier_cycles[s] = 0;
      carrier_freq[s] = 0;
      code_chip[s] = 0;
      code_frac[s] = 0;
      code_rate[s] = 0;
      epochs[s] = 0;
      first_seen[s] = 0;
      epoch_phase[s] = 0;
      interval_epochs[s] = 0;
      bit_sync[s] = 0;
      bit_edge[s] = 0;
      weak_mode[s] = 0;
      realign[s] = 0;
      update_valid[s] = 0;
      update[s] = '0;
      pass_due[s] = 0;
      pass_stop[s] = 0;
      pass_candidate[s] = 0;
      for (int t = 0; t < Taps; t++) begin
        acc_i[s][t] = 0;
        acc_q[s][t] = 0;
      end
    end
  endfunction

  // Keep the newest update of each slot in this lane
  function void store_update(bul_pkg::nco_update_t value);
    int slot = int'(value.channel) - lane_index * Slots;
    if (slot >= 0 && slot < Slots) begin
      update_valid[slot] = 1;
      update[slot] = value;
    end
  endfunction

  // First stage of a pass: consume the stored update and test the start sample
  function void first_stage(int slot, bit [47:0] sample_count);
    bit [31:0] now = sample_count[31:0];
    bit [31:0] distance = now - update[slot].apply_sample;
    bit [31:0] start_distance = now - cfg[slot].start_sample;
    pass_due[slot] = 0;
    pass_stop[slot] = update[slot].stop;
    pass_carrier_freq[slot] = update[slot].carrier_freq;
    pass_code_rate[slot] = update[slot].code_rate;
    pass_update[slot] = update[slot];
    if (update_valid[slot] && !distance[31]) begin
      if (distance == 0 && mode[slot] == ModeRunning &&
          update[slot].assignment == assignment[slot]) begin
        pass_due[slot] = 1;
        updates_applied++;
      end else begin
        updates_dropped++;
      end
      update_valid[slot] = 0;
    end
    pass_candidate[slot] = mode[slot] == ModeWaiting && !start_distance[31];
  endfunction

  function bit on_boundary(int phase, bul_pkg::dump_len_e length);
    case (length)
      bul_pkg::DumpLen2: return phase % 2 == 0;
      bul_pkg::DumpLen4: return phase % 4 == 0;
      bul_pkg::DumpLen5: return phase % 5 == 0;
      bul_pkg::DumpLen10: return phase % 10 == 0;
      bul_pkg::DumpLen20: return phase % 20 == 0;
      default: return 1;
    endcase
  endfunction

  function int saturate(longint value);
    if (value > AccMax) begin
      saturations++;
      return AccMax;
    end
    if (value < AccMin) begin
      saturations++;
      return AccMin;
    end
    return int'(value);
  endfunction

  // Correlate one sample with the five taps
  function void correlate(int slot, bit [9:0] chip, bit [31:0] frac, bit [31:0] phase,
                          bul_pkg::dfe_sample_t sample, bit fresh);
    int offsets[Taps];
    int half_spacing;
    int k = int'(phase[31:28]);
    int sample_i = int'(sample.i);
    int sample_q = int'(sample.q);
    int wipe_i = sample_i * cos_table[k] + sample_q * sin_table[k];
    int wipe_q = sample_q * cos_table[k] - sample_i * sin_table[k];
    int prn = int'(cfg[slot].prn);
    case (cfg[slot].spacing)
      bul_pkg::Spacing1: half_spacing = 8;
      bul_pkg::SpacingHalf: half_spacing = 4;
      bul_pkg::SpacingQuarter: half_spacing = 2;
      default: half_spacing = 1;
    endcase
    offsets[0] = cfg[slot].very_early_offset > 16 ? 16 : int'(cfg[slot].very_early_offset);
    offsets[1] = half_spacing;
    offsets[2] = 0;
    offsets[3] = -half_spacing;
    offsets[4] = cfg[slot].very_late_offset > 16 ? -16 : -int'(cfg[slot].very_late_offset);
    for (int t = 0; t < Taps; t++) begin
      int u = int'(frac[31:28]) + offsets[t];
      int n = (u < 0) ? -1 : (u < 16) ? 0 : 1;
      int sub = u - 16 * n;
      int chip_a = (int'(chip) + n + 1023) % 1023;
      int chip_b = (chip_a + 1) % 1023;
      int a = code_table[prn][chip_a] ? -1 : 1;
      int b = code_table[prn][chip_b] ? -1 : 1;
      int replica;
      if (sub >= 14) begin
        int w = (sub % 2) * 128 + int'(frac[27:21]);
        replica = a * (256 - w) + b * w;
      end else begin
        replica = 256 * a;
      end
      if (fresh) begin
        acc_i[slot][t] = 0;
        acc_q[slot][t] = 0;
      end
      acc_i[slot][t] = saturate(longint'(acc_i[slot][t]) + wipe_i * replica);
      acc_q[slot][t] = saturate(longint'(acc_q[slot][t]) + wipe_q * replica);
    end
  endfunction

  function bul_pkg::corr_t dump_sum(int slot, int tap);
    bul_pkg::corr_t sum;
    sum.i = 24'(acc_i[slot][tap] >>> 8);
    sum.q = 24'(acc_q[slot][tap] >>> 8);
    return sum;
  endfunction

  // Decision stage of a pass, with the pending inputs of that clock
  function void decide(int slot, bul_pkg::dfe_sample_t sample, bul_pkg::sample_time_t time_value,
                       bit pending_valid, bul_pkg::chan_cfg_t pending,
                       bit [15:0] pending_generation, output bul_pkg::bank_apply_t apply,
                       output bit meas_valid, output bul_pkg::meas_entry_t meas, output bit close,
                       output bul_pkg::dump_t dump);
    bit candidate = pass_candidate[slot];
    bit due = pass_due[slot];
    bit stop_now = due && pass_stop[slot];
    bit [9:0] chip;
    bit [31:0] frac;
    bit [31:0] phase;
    bit [31:0] cycles;
    bit [31:0] word_carrier;
    bit [31:0] word_code;
    bit [31:0] advance_carrier;
    bit [31:0] advance_code;
    bit [31:0] epoch_count;
    bit seen;
    int phase20;
    int interval;
    bit [32:0] code_sum;
    bit [32:0] carrier_sum;
    bit epoch;
    bit running = mode[slot] == ModeRunning;
    bit take;
    bit restart;
    bit run;
    bit reassign;
    bit boundary;
    bit [31:0] next_epochs;
    int next_phase20;
    int next_interval;
    int modulo20;
    int bit_phase;
    bul_pkg::dump_len_e length;

    // Phases of the sample
    if (candidate) begin
      chip = cfg[slot].code_chip > 1022 ? 10'd0 : cfg[slot].code_chip;
      frac = cfg[slot].code_frac;
      phase = 0;
      cycles = 0;
      word_carrier = cfg[slot].carrier_freq;
      word_code = cfg[slot].code_rate;
      epoch_count = 0;
      seen = 0;
      phase20 = 19;
      interval = 0;
    end else begin
      chip = code_chip[slot];
      frac = code_frac[slot];
      phase = carrier_phase[slot];
      cycles = carrier_cycles[slot];
      word_carrier = carrier_freq[slot];
      word_code = code_rate[slot];
      epoch_count = epochs[slot];
      seen = first_seen[slot];
      phase20 = epoch_phase[slot];
      interval = interval_epochs[slot];
    end
    advance_carrier = (due && !pass_stop[slot]) ? pass_carrier_freq[slot] : word_carrier;
    advance_code = (due && !pass_stop[slot]) ? pass_code_rate[slot] : word_code;
    code_sum = {1'b0, frac} + {1'b0, advance_code};
    carrier_sum = {1'b0, phase} + {1'b0, advance_carrier};
    epoch = code_sum[32] && chip == 10'd1022;

    // Epoch phases and the boundary, from the state before the pass
    next_epochs = epoch_count + epoch;
    next_phase20 = epoch ? (phase20 == 19 ? 0 : phase20 + 1) : phase20;
    next_interval = interval + epoch;
    modulo20 = (next_phase20 + 1) % 20;
    bit_phase = (modulo20 - bit_edge[slot] + 20) % 20;
    length = weak_mode[slot] ? bul_pkg::DumpLen20 : cfg[slot].dump_len;
    boundary = epoch && seen && (realign[slot] ||
                                 on_boundary(bit_sync[slot] ? bit_phase : next_phase20, length));

    // Commit, a coherent-length change waits for a bit edge after bit sync
    take = pending_valid && (!running || (epoch && seen));
    if (running && bit_sync[slot] && pending.dump_len != cfg[slot].dump_len && bit_phase != 0) begin
      take = 0;
    end
    restart = candidate && !take;
    run = running || restart;
    reassign = pending.enable && (mode[slot] == ModeDisabled || pending.prn != cfg[slot].prn ||
                                  pending.reload || pending.handoff);
    apply = '0;
    if (take) begin
      apply.valid = 1;
      apply.channel = 5'(lane_index * Slots + slot);
      apply.generation = pending_generation;
    end

    // Measurement entry
    meas_valid = time_value.meas_epoch;
    meas = '0;
    meas.active = run;
    meas.channel = 5'(lane_index * Slots + slot);
    meas.prn = cfg[slot].prn;
    meas.generation = generation[slot];
    meas.assignment = assignment[slot];
    meas.epoch_number = time_value.epoch_number;
    meas.sample_count = time_value.sample_count;
    if (run) begin
      meas.code_chip = chip;
      meas.code_frac_1024 = frac[31:22];
      meas.code_epochs = epoch_count;
      meas.carrier_phase_1024 = {cycles, phase[31:22]};
      meas.carrier_freq = word_carrier;
      meas.code_rate = word_code;
    end

    // Correlate
    if (run) begin
      correlate(slot, chip, frac, phase, sample, restart);
      if (restart) begin
        restarts++;
      end
    end

    // Dump decision
    close = running && (boundary || take || stop_now);
    dump = '0;
    if (close) begin
      dump.channel = 5'(lane_index * Slots + slot);
      dump.prn = cfg[slot].prn;
      dump.generation = generation[slot];
      dump.assignment = assignment[slot];
      dump.length_ms = 5'(next_interval);
      dump.partial = take && !boundary;
      dump.superseded = stop_now || (take && (reassign || !pending.enable));
      dump.epoch_count = next_epochs;
      dump.epoch_phase = 5'(modulo20);
      dump.close_sample = time_value.sample_count;
      dump.very_early = dump_sum(slot, 0);
      dump.early = dump_sum(slot, 1);
      dump.prompt = dump_sum(slot, 2);
      dump.late = dump_sum(slot, 3);
      dump.very_late = dump_sum(slot, 4);
      for (int t = 0; t < Taps; t++) begin
        acc_i[slot][t] = 0;
        acc_q[slot][t] = 0;
      end
    end

    // Write back
    if (run) begin
      carrier_phase[slot] = carrier_sum[31:0];
      carrier_cycles[slot] = cycles + carrier_sum[32] - advance_carrier[31];
      carrier_freq[slot] = advance_carrier;
      code_chip[slot] = !code_sum[32] ? chip : (chip == 10'd1022 ? 10'd0 : chip + 10'd1);
      code_frac[slot] = code_sum[31:0];
      code_rate[slot] = advance_code;
      epochs[slot] = next_epochs;
      first_seen[slot] = seen || epoch;
      epoch_phase[slot] = next_phase20;
      interval_epochs[slot] = close ? 0 : next_interval;
      if (restart) begin
        bit_sync[slot] = 0;
        bit_edge[slot] = 0;
        weak_mode[slot] = 0;
        realign[slot] = 0;
      end else if (due) begin
        realign[slot] = pass_update[slot].bit_sync && !bit_sync[slot];
        bit_sync[slot] = pass_update[slot].bit_sync;
        bit_edge[slot] = int'(pass_update[slot].bit_edge);
        weak_mode[slot] = pass_update[slot].weak_mode;
      end else if (epoch) begin
        realign[slot] = 0;
      end
    end
    if (take) begin
      if (!pending.enable) begin
        mode[slot] = ModeDisabled;
      end else if (reassign) begin
        mode[slot] = ModeWaiting;
      end else if (stop_now) begin
        mode[slot] = ModeStopped;
      end
      cfg[slot] = pending;
      generation[slot] = pending_generation;
      assignment[slot] = assignment[slot] + reassign;
    end else if (restart) begin
      mode[slot] = ModeRunning;
    end else if (stop_now) begin
      mode[slot] = ModeStopped;
    end
  endfunction

  // Sample on which the running slot's next epoch falls, from sample_index
  function longint next_epoch_sample(int slot, longint sample_index);
    longint remaining = (longint'(1022 - int'(code_chip[slot])) << 32) +
        (longint'(1) << 32) - longint'(code_frac[slot]);
    longint rate = longint'(code_rate[slot]);
    return sample_index + (remaining + rate - 1) / rate - 1;
  endfunction

endclass
