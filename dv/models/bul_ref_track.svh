// Tracking reference model

typedef enum int {
  SlotDisabled = 0,
  SlotWaiting  = 1,
  SlotRunning  = 2,
  SlotStopped  = 3
} bul_slot_mode_e;

typedef struct {
  bul_slot_mode_e mode;
  chan_cfg_t cfg;
  bit [GenW-1:0] generation;
  bit [AssignW-1:0] assignment;
  bit [31:0] phase;
  bit [31:0] cycles;
  bit [31:0] carrier_word;
  bit [9:0] chip;
  bit [31:0] fraction;
  bit [31:0] code_word;
  bit [31:0] epochs;
  bit first_seen;
  int epoch_phase;
  int interval_epochs;
  int acc[5][2];
  bit update_valid;
  nco_update_t update;
  bit bit_sync;
  int bit_edge;
  bit weak_signal;
  bit realign;
} bul_slot_state_t;

typedef struct {
  int segment;
  meas_record_t record;
} bul_meas_expect_t;

// One pending bank as the model applied or replaced it
typedef struct {
  int segment;
  int channel;
  bit [GenW-1:0] generation;
  longint commit_clock;
  longint due_clock;
  longint take_n;
  bit replaced;
  bit waits_bit_edge;
} bul_bank_event_t;

typedef struct {
  int segment;
  dump_record_t record;
} bul_dump_expect_t;

// NCO words and state of every closed dump, for truth checks
typedef struct {
  int segment;
  int channel;
  longint close_n;
  bit stale;
  bul_loop_state_t loop;
  bul_loop_trace_t trace;
} bul_loop_event_t;

class bul_ref_track;
  localparam int ChanWords = 21;
  static const int CosTable[16] = '{3, 3, 2, 1, -1, -2, -3, -3, -3, -3, -2, -1, 1, 2, 3, 3};
  static const int SinTable[16] = '{1, 2, 3, 3, 3, 3, 2, 1, -1, -2, -3, -3, -3, -3, -2, -1};
  static const
  bit [31:0]
  ShadowMask[ChanWords] = '{
      32'h0337_1F03,
      32'h0000_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_03FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_3FFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h00FF_FFFF,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  bul_ref_track_monitor monitor;
  bul_ref_dfe dfe;
  bul_ref_loop loop;

  // Registers
  bit [31:0] shadow[NumChannels][ChanWords];
  bit [NumChannels-1:0] dirty;
  chan_cfg_t pending[NumChannels];
  bit [GenW-1:0] pending_generation[NumChannels];
  bit [NumChannels-1:0] pending_valid;
  longint pending_commit_clock[NumChannels];
  longint pending_due[NumChannels];
  chan_cfg_t active[NumChannels];
  bit [GenW-1:0] active_generation[NumChannels];
  bit epoch_enable;
  int epoch_period;
  bit request_pending;

  // Time base
  longint dfe_n;
  int ms_position;
  bit [31:0] epoch_counter;

  // Slots
  bul_slot_state_t slots[NumChannels];

  // Progress through the monitor logs
  int segment;
  int fe_next;
  int write_next;
  int dfe_write_next;
  bit segment_started;
  int errors = 0;

  // Outputs
  bul_dump_expect_t dumps[$];
  bul_meas_expect_t meas[$];
  bul_loop_event_t loop_events[$];
  longint samples_done = 0;
  int takes = 0;
  int restarts = 0;
  int updates_applied = 0;
  int updates_dropped = 0;
  bit keep_loop_events = 1;

  // Setup window S, the clocks from a performed COMMIT write to its due clock (interface
  // specification, Setup window)
  int setup_window = 512;

  // Take point of the slot being run, the last clock that a due clock may reach
  longint slot_clock;

  // Every bank taken or replaced, in the order of the takes and replacements
  bul_bank_event_t bank_events[$];

  // DFE output log, taken and emptied by the test
  bit keep_dfe = 0;
  bit dfe_only = 0;
  longint dfe_count[$];
  int dfe_out_i[$];
  int dfe_out_q[$];

  function new(bul_ref_track_monitor monitor);
    this.monitor = monitor;
    dfe = new();
    loop = new();
    bul_ca_code::build();
    segment = -1;
    fe_next = 0;
    write_next = 0;
    dfe_write_next = 0;
  endfunction

  function void error(string message);
    errors++;
    $display("ERROR ref_track: %s", message);
  endfunction

  // Put every register, counter and slot at its reset value
  function void reset_block();
    chan_cfg_t bank;
    for (int c = 0; c < NumChannels; c++) begin
      foreach (shadow[c][w]) shadow[c][w] = '0;
      shadow[c][4] = 32'h2000_0000;
      bank = words_to_cfg(shadow[c]);
      pending[c] = bank;
      active[c] = bank;
      pending_generation[c] = '0;
      pending_commit_clock[c] = 0;
      pending_due[c] = 0;
      active_generation[c] = '0;
      slots[c] = '{mode: SlotDisabled, default: 0};
      slots[c].mode = SlotDisabled;
    end
    dirty = '0;
    pending_valid = '0;
    epoch_enable = 0;
    epoch_period = 1000;
    request_pending = 0;
    dfe_n = 0;
    ms_position = 0;
    epoch_counter = '0;
    loop.reset();
    dfe.reset();
    dfe.reset_registers();
    segment_started = 0;
  endfunction

  static function chan_cfg_t words_to_cfg(bit [31:0] w[ChanWords]);
    chan_cfg_t cfg;
    cfg = '0;
    cfg.enable = w[0][0];
    cfg.reload = w[0][1];
    cfg.handoff = 1'b0;
    cfg.prn = w[0][12:8];
    cfg.dump_len = dump_len_e'(w[0][18:16]);
    cfg.spacing = spacing_e'(w[0][21:20]);
    cfg.pll_third_order = w[0][24];
    cfg.fallback_stop = w[0][25];
    cfg.very_early_offset = w[1][4:0];
    cfg.very_late_offset = w[1][12:8];
    cfg.start_sample = w[2];
    cfg.carrier_freq = w[3];
    cfg.code_rate = w[4];
    cfg.code_chip = w[5][9:0];
    cfg.code_frac = w[6];
    cfg.fll_k1 = w[7][15:0];
    cfg.fll_k2 = w[7][31:16];
    cfg.pll_k1 = w[8][15:0];
    cfg.pll_k2 = w[8][31:16];
    cfg.pll_k3 = w[9][15:0];
    cfg.dll_k1 = w[10][15:0];
    cfg.dll_k2 = w[10][31:16];
    cfg.pll_lock_threshold = w[11][15:0];
    cfg.fll_lock_threshold = w[11][31:16];
    cfg.lock_count = w[12][7:0];
    cfg.lock_average = w[12][10:8];
    cfg.cn0_average = w[12][13:12];
    cfg.bit_sync_min_count = w[16][15:0];
    cfg.bit_sync_threshold = w[16][23:16];
    cfg.weak_enable = w[17][0];
    cfg.weak_enter_cn0 = w[18][15:0];
    cfg.weak_exit_cn0 = w[18][31:16];
    cfg.weak_pll_k1 = w[19][15:0];
    cfg.weak_pll_k2 = w[19][31:16];
    cfg.weak_dll_k1 = w[20][15:0];
    cfg.weak_dll_k2 = w[20][31:16];
    return cfg;
  endfunction

  static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return (old & ~mask) | (data & mask);
  endfunction

  // Apply one register write as the register map defines it
  function void apply_write(bul_reg_write_t write);
    bit [15:0] a;
    a = write.address;
    if (a[1:0] != 0) return;
    if (a >= 16'h2000 && a < 16'h2000 + 16'h80 * NumChannels) begin
      int channel, word;
      channel = int'((a - 16'h2000) >> 7);
      word = int'(a[6:2]);
      if (word > 20 || (word > 12 && word < 16)) return;
      shadow[channel][word] = merge(shadow[channel][word], write.data, write.strobe) &
          ShadowMask[word];
      dirty[channel] = 1;
      return;
    end
    case (a)
      16'h0008: begin
        for (int c = 0; c < NumChannels; c++) begin
          if (!dirty[c]) continue;
          if (pending_valid[c]) log_bank(c, 1, -1);
          pending[c] = words_to_cfg(shadow[c]);
          pending_generation[c] = write.data[15:0];
          pending_commit_clock[c] = write.clock;
          pending_due[c] = write.clock + longint'(setup_window);
          pending_valid[c] = 1;
          dirty[c] = 0;
        end
      end
      16'h0028: if (write.data[0]) request_pending = 1;
      16'h0200: epoch_enable = merge({31'b0, epoch_enable}, write.data, write.strobe) & 1;
      16'h0204: epoch_period = int'(merge(32'(epoch_period), write.data, write.strobe) & 32'hFFFF);
      default:  ;
    endcase
  endfunction

  // Log the pending bank of a channel as taken at a DFE sample or replaced
  function void log_bank(int channel, bit replaced, longint take_n);
    bul_bank_event_t entry;
    entry.segment = segment;
    entry.channel = channel;
    entry.generation = pending_generation[channel];
    entry.commit_clock = pending_commit_clock[channel];
    entry.due_clock = pending_due[channel];
    entry.take_n = take_n;
    entry.replaced = replaced;
    entry.waits_bit_edge = slots[channel].mode == SlotRunning && slots[channel].bit_sync
        && pending[channel].dump_len != slots[channel].cfg.dump_len;
    bank_events.push_back(entry);
  endfunction

  function void apply_writes_until(longint clock);
    while (write_next < monitor.writes.size() && monitor.writes[write_next].segment == segment
           && monitor.writes[write_next].clock <= clock) begin
      apply_write(monitor.writes[write_next]);
      write_next++;
    end
  endfunction

  // Pass the DFE and commit writes of the segment to the DFE model
  function void forward_dfe_writes(longint clock);
    while (dfe_write_next < monitor.writes.size()
           && monitor.writes[dfe_write_next].segment <= segment
           && monitor.writes[dfe_write_next].clock <= clock) begin
      bul_reg_write_t write;
      write = monitor.writes[dfe_write_next];
      dfe_write_next++;
      if (write.segment < segment) continue;
      if (write.address == 16'h0008 || (write.address >= 16'h0100 && write.address < 16'h0200))
        dfe.write(write.clock, write.address, write.data, write.strobe);
    end
  endfunction

  // Move to the next segment of the logs when the current one has ended
  function bit next_segment();
    int next;
    next = -1;
    if (fe_next < monitor.fe_segment.size()) next = monitor.fe_segment[fe_next];
    if (next < 0 || next == segment) return 0;
    segment = next;
    while (write_next < monitor.writes.size() && monitor.writes[write_next].segment < segment)
    write_next++;
    while (dfe_write_next < monitor.writes.size()
           && monitor.writes[dfe_write_next].segment < segment)
    dfe_write_next++;
    reset_block();
    return 1;
  endfunction

  // Process every DFE sample whose passes end before a clock
  function void advance(longint limit_edge);
    forever begin
      int dfe_i, dfe_q, full_i, full_q;
      longint edge_t;
      void'(next_segment());
      if (fe_next + 1 >= monitor.fe_edge.size()) return;
      if (monitor.fe_segment[fe_next+1] != segment) begin
        fe_next++;
        continue;
      end
      edge_t = monitor.fe_edge[fe_next+1] + 11;
      if (edge_t + 16 > limit_edge) return;

      // Hand the DFE model every write up to the last stage of the sample pair
      forward_dfe_writes(edge_t + 1);
      if (!segment_started) begin
        apply_writes_until(monitor.fe_edge[fe_next] - 1);
        segment_started = 1;
      end
      void'(dfe.push(
          monitor.fe_code[fe_next], dfe_i, dfe_q, full_i, full_q, monitor.fe_edge[fe_next]
      ));
      if (!dfe.push(
              monitor.fe_code[fe_next+1], dfe_i, dfe_q, full_i, full_q, monitor.fe_edge[fe_next+1]
          ))
        error("DFE model out of step");
      fe_next += 2;

      // Log the DFE output for a float correlation, and skip the lanes when only that is wanted
      if (keep_dfe) begin
        dfe_count.push_back(2 * dfe_n);
        dfe_out_i.push_back(dfe_i);
        dfe_out_q.push_back(dfe_q);
      end
      if (dfe_only) begin
        dfe_n++;
        samples_done++;
        continue;
      end
      sample (edge_t, dfe_i, dfe_q);
    end
  endfunction

  // Run one DFE sample through the time base and both lanes
  function void sample (longint edge_t, int dfe_i, int dfe_q);
    sample_time_t t;
    bit ms_start;
    meas_entry_t entries[NumChannels];
    chan_status_t statuses[NumChannels];

    apply_writes_until(edge_t - 1);
    ms_start = dfe_n % DfeSamplesPerMs == 0;
    if (ms_start && dfe_n > 0)
      ms_position = ms_position + 1 >= (epoch_period == 0 ? 1 : epoch_period) ? 0 : ms_position + 1;
    t = '0;
    t.sample_count = SampleCountW'(2 * dfe_n);
    t.ms_count = MsW'(dfe_n / DfeSamplesPerMs);
    t.ms_start = ms_start;
    t.meas_epoch = (epoch_enable && ms_start && ms_position == 0) || request_pending;
    t.epoch_number = epoch_counter;
    request_pending = 0;
    loop.show_staged(t.sample_count[31:0]);

    for (int s = 0; s < SlotsPerLane; s++) begin
      slot_clock = edge_t + 2 + s;
      apply_writes_until(slot_clock);
      for (int lane = 0; lane < NumLanes; lane++) begin
        int c;
        c = lane * SlotsPerLane + s;
        statuses[c] = loop.shown[c];
        pass(c, t, dfe_i, dfe_q, entries[c]);
      end
    end

    if (t.meas_epoch) begin
      for (int c = 0; c < NumChannels; c++)
      if (entries[c].active) emit_meas(entries[c], statuses[c]);
      epoch_counter++;
    end
    dfe_n++;
    samples_done++;
  endfunction

  function void emit_meas(meas_entry_t entry, chan_status_t status);
    bul_meas_expect_t expected_entry;
    meas_record_t record;
    record = '0;
    record.header.generation = entry.generation;
    record.header.record_type = RecordMeasurement;
    record.epoch_number = entry.epoch_number;
    record.channel = 8'(entry.channel);
    record.prn = 8'(entry.prn);
    record.assignment = entry.assignment;
    record.mode = status.mode;
    record.pll_lock = status.pll_lock;
    record.fll_lock = status.fll_lock;
    record.sample_count = entry.sample_count;
    record.code_phase_1024 = 20'(entry.code_chip) * 20'd1024 + 20'(entry.code_frac_1024);
    record.code_epochs = entry.code_epochs;
    record.carrier_phase_1024 = 64'(entry.carrier_phase_1024);
    record.carrier_freq = entry.carrier_freq;
    record.code_rate = entry.code_rate;
    record.cn0 = status.cn0;
    expected_entry.segment = segment;
    expected_entry.record = record;
    meas.push_back(expected_entry);
  endfunction

  // Return the soft replica of one tap
  static function int replica(int window[4], bit [31:0] fraction, int offset);
    int u, n, sub, w, a, b;
    u   = int'(fraction[31:28]) + offset;
    n   = u < 0 ? -1 : (u < 16 ? 0 : 1);
    sub = u & 15;
    a   = window[n+1];
    b   = window[n+2];
    if (sub >= 14) begin
      w = int'({sub[0], fraction[27:21]});
      return a * (256 - w) + b * w;
    end
    return 256 * a;
  endfunction

  static function int saturate_acc(longint value);
    if (value > longint'(32'h7FFF_FFFF)) return int'(32'h7FFF_FFFF);
    if (value < -longint'(33'h0_8000_0000)) return int'(32'h8000_0000);
    return int'(value);
  endfunction

  // One pass of a slot, following the order of the correlator lane
  function void pass(int c, sample_time_t t, int dfe_i, int dfe_q, output meas_entry_t entry);
    bul_slot_state_t s;
    bit [31:0] count32;
    bit due, candidate, take, restart, run, epoch, regular, close, reassign, stop;
    bit [9:0] chip0;
    bit [31:0] fraction0, phase0, cycles0, carrier0, code0, carrier_advance, code_advance;
    bit [31:0] epochs0;
    bit first0;
    int phase_index0, interval0;
    int acc[5][2];
    bit [32:0] code_sum, carrier_sum;
    chan_cfg_t new_cfg;
    bit [GenW-1:0] new_generation;
    int next_phase, n_len, epoch_phase, edge_distance;
    bit keeps_length;
    nco_update_t applied;

    s = slots[c];
    count32 = t.sample_count[31:0];

    // Check the stored NCO update
    due = 0;
    if (s.update_valid) begin
      int d;
      d   = int'(count32 - s.update.apply_sample);
      due = d == 0 && s.mode == SlotRunning && s.update.assignment == s.assignment;
      if (d >= 0) begin
        s.update_valid = 0;
        if (due) updates_applied++;
        else updates_dropped++;
      end
    end
    stop = due && s.update.stop;
    applied = s.update;

    // Pick the phases of the sample
    candidate = s.mode == SlotWaiting && int'(count32 - s.cfg.start_sample) >= 0;
    if (candidate) begin
      chip0 = s.cfg.code_chip == 10'd1023 ? 10'd0 : s.cfg.code_chip;
      fraction0 = s.cfg.code_frac;
      phase0 = '0;
      cycles0 = '0;
      carrier0 = s.cfg.carrier_freq;
      code0 = s.cfg.code_rate;
      epochs0 = '0;
      first0 = 0;
      phase_index0 = 19;
      interval0 = 0;
      foreach (acc[j, k]) acc[j][k] = 0;
    end else begin
      chip0 = s.chip;
      fraction0 = s.fraction;
      phase0 = s.phase;
      cycles0 = s.cycles;
      carrier0 = s.carrier_word;
      code0 = s.code_word;
      epochs0 = s.epochs;
      first0 = s.first_seen;
      phase_index0 = s.epoch_phase;
      interval0 = s.interval_epochs;
      acc = s.acc;
    end
    carrier_advance = due && !s.update.stop ? s.update.carrier_freq : carrier0;
    code_advance = due && !s.update.stop ? s.update.code_rate : code0;
    code_sum = {1'b0, fraction0} + {1'b0, code_advance};
    epoch = chip0 == 10'd1022 && code_sum[32];

    // Take a due pending bank, a coherent-length change after bit sync only on a bit edge
    epoch_phase = int'((epochs0 + 32'(epoch)) % 20);
    edge_distance = (epoch_phase - s.bit_edge + 20) % 20;
    keeps_length = pending[c].dump_len == s.cfg.dump_len;
    take = pending_valid[c] && pending_due[c] <= slot_clock
        && ((s.mode == SlotRunning && epoch && s.first_seen
             && (keeps_length || !s.bit_sync || edge_distance == 0))
            || s.mode != SlotRunning);
    reassign = 0;
    if (take) begin
      new_cfg = pending[c];
      new_generation = pending_generation[c];
      reassign = new_cfg.enable && (s.mode == SlotDisabled || new_cfg.prn != s.cfg.prn
                                    || new_cfg.reload || new_cfg.handoff);
      active[c] = pending[c];
      active_generation[c] = pending_generation[c];
      pending_valid[c] = 0;
      log_bank(c, 0, dfe_n);
      takes++;
    end
    restart = candidate && !take;
    run = s.mode == SlotRunning || restart;
    if (restart) restarts++;

    // Correlate the sample
    if (run) begin
      int window[4];
      int wiped_i, wiped_q, k, offsets[5], es;
      k = int'(phase0[31:28]);
      wiped_i = dfe_i * CosTable[k] + dfe_q * SinTable[k];
      wiped_q = dfe_q * CosTable[k] - dfe_i * SinTable[k];
      for (int j = 0; j < 4; j++)
      window[j] = bul_ca_code::chips[s.cfg.prn][(int'(chip0)+1022+j)%1023] ? -1 : 1;
      es = 8 >> int'(s.cfg.spacing);
      offsets[0] = s.cfg.very_early_offset > 16 ? 16 : int'(s.cfg.very_early_offset);
      offsets[1] = es;
      offsets[2] = 0;
      offsets[3] = -es;
      offsets[4] = -(s.cfg.very_late_offset > 16 ? 16 : int'(s.cfg.very_late_offset));
      for (int tap = 0; tap < 5; tap++) begin
        int r;
        r = replica(window, fraction0, offsets[tap]);
        acc[tap][0] = saturate_acc(longint'(acc[tap][0]) + longint'(wiped_i * r));
        acc[tap][1] = saturate_acc(longint'(acc[tap][1]) + longint'(wiped_q * r));
      end
    end

    // Decide the close
    next_phase = (phase_index0 + 1) % 20;
    case (s.cfg.dump_len)
      DumpLen1:  n_len = 1;
      DumpLen2:  n_len = 2;
      DumpLen4:  n_len = 4;
      DumpLen5:  n_len = 5;
      DumpLen10: n_len = 10;
      DumpLen20: n_len = 20;
      default:   n_len = 1;
    endcase
    if (s.weak_signal) n_len = 20;
    regular = epoch && first0 && (s.realign || (!s.bit_sync && next_phase % n_len == 0)
                                  || (s.bit_sync && edge_distance % n_len == 0));
    close = s.mode == SlotRunning && (regular || take || stop);

    // Latch the measurement entry
    entry = '0;
    entry.active = run;
    entry.channel = ChanW'(c);
    entry.prn = s.cfg.prn;
    entry.generation = s.generation;
    entry.assignment = s.assignment;
    entry.epoch_number = t.epoch_number;
    entry.sample_count = t.sample_count;
    if (run) begin
      entry.code_chip = chip0;
      entry.code_frac_1024 = fraction0[31:22];
      entry.code_epochs = epochs0;
      entry.carrier_phase_1024 = {cycles0, phase0[31:22]};
      entry.carrier_freq = carrier0;
      entry.code_rate = code0;
    end

    // Close the dump and run the loop on it
    if (close) begin
      dump_t dump;
      dump_record_t record;
      dump_record_t soft_record;
      bit soft_valid;
      nco_update_t update;
      bul_dump_expect_t expected_entry;
      bul_loop_event_t event_entry;
      dump = '0;
      dump.channel = ChanW'(c);
      dump.prn = s.cfg.prn;
      dump.generation = s.generation;
      dump.assignment = s.assignment;
      dump.length_ms = 5'(interval0 + int'(epoch));
      dump.partial = take && !regular;
      dump.superseded = stop || (take && (!new_cfg.enable || reassign));
      dump.epoch_count = epochs0 + 32'(epoch);
      dump.epoch_phase = 5'(epoch_phase);
      dump.close_sample = t.sample_count;
      dump.very_early = '{i: CorrW'(acc[0][0] >>> 8), q: CorrW'(acc[0][1] >>> 8)};
      dump.early = '{i: CorrW'(acc[1][0] >>> 8), q: CorrW'(acc[1][1] >>> 8)};
      dump.prompt = '{i: CorrW'(acc[2][0] >>> 8), q: CorrW'(acc[2][1] >>> 8)};
      dump.late = '{i: CorrW'(acc[3][0] >>> 8), q: CorrW'(acc[3][1] >>> 8)};
      dump.very_late = '{i: CorrW'(acc[4][0] >>> 8), q: CorrW'(acc[4][1] >>> 8)};
      if (loop.process(dump, c, active[c], record, update, soft_valid, soft_record)) begin
        s.update = update;
        s.update_valid = 1;
      end
      expected_entry.segment = segment;
      expected_entry.record  = record;
      dumps.push_back(expected_entry);
      if (soft_valid) begin
        expected_entry.record = soft_record;
        dumps.push_back(expected_entry);
      end
      if (keep_loop_events) begin
        event_entry.segment = segment;
        event_entry.channel = c;
        event_entry.close_n = dfe_n;
        event_entry.stale = dump.superseded;
        event_entry.loop = loop.state[c];
        event_entry.trace = loop.trace[c];
        loop_events.push_back(event_entry);
      end
    end

    // Write the slot back
    if (run) begin
      carrier_sum = {1'b0, phase0} + {1'b0, carrier_advance};
      s.phase = carrier_sum[31:0];
      s.cycles = cycles0 + 32'(carrier_sum[32]) - 32'(carrier_advance[31]);
      s.carrier_word = carrier_advance;
      s.code_word = code_advance;
      s.fraction = code_sum[31:0];
      s.chip = code_sum[32] ? (chip0 == 10'd1022 ? 10'd0 : chip0 + 10'd1) : chip0;
      s.epochs = epochs0 + 32'(epoch);
      s.first_seen = first0 | epoch;
      s.epoch_phase = epoch ? next_phase : phase_index0;
      s.interval_epochs = close ? 0 : interval0 + int'(epoch);
      if (close) foreach (s.acc[j, k]) s.acc[j][k] = 0;
      else s.acc = acc;

      // Take the bit-sync and weak-signal fields of an applied update
      if (due && applied.bit_sync && !s.bit_sync) s.realign = 1;
      else if (epoch) s.realign = 0;
      if (due) begin
        s.weak_signal = applied.weak_mode;
        s.bit_sync = applied.bit_sync;
        s.bit_edge = int'(applied.bit_edge);
      end
      if (restart) begin
        s.bit_sync = 0;
        s.bit_edge = 0;
        s.weak_signal = 0;
        s.realign = 0;
      end
    end
    if (take) begin
      s.cfg = new_cfg;
      s.generation = new_generation;
      if (reassign) s.assignment++;
      if (!new_cfg.enable) s.mode = SlotDisabled;
      else if (reassign) s.mode = SlotWaiting;
      else if (stop) s.mode = SlotStopped;
    end else if (restart) begin
      s.mode = SlotRunning;
    end else if (stop) begin
      s.mode = SlotStopped;
    end
    slots[c] = s;
  endfunction
endclass
