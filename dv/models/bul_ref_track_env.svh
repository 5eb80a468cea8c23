// Tracking test environment

// Loop settings of one channel
typedef struct {
  real fll_hz;
  real pll_hz;
  real dll_hz;
  bit third_order;
  int pll_lock_threshold;
  int fll_lock_threshold;
  int lock_count;
  int lock_average;
  dump_len_e dump_len;
  spacing_e spacing;
  bit fallback_stop;
} bul_loop_settings_t;

// Truth comparison of one measurement record
typedef struct {
  longint sample_count;
  int channel;
  real code_error_chips;
  real doppler_error_hz;
  real carrier_phase_cycles;
  real truth_phase_cycles;
  track_mode_e mode;
  bit pll_lock;
} bul_track_error_t;

class bul_ref_track_env;
  localparam real DfeRate = 8.184e6;
  localparam real CarrierHz = 1575.42e6;
  localparam real TwoTo32 = 4294967296.0;
  localparam real TwoTo29 = 536870912.0;
  localparam real FilterDelay = 4.0;  // front-end samples from the DFE sample to the filter centre
  localparam real ReplicaCentre = 0.0625;  // chips from the prompt phase to the replica centre

  bul_axil_driver axil;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track model;
  string name;
  int errors = 0;
  int checks = 0;

  // Front-end sample number of the first sample after the last reset
  longint fe_origin = 0;

  // Mean delay of the echoes that smooth the code edges, subtracted from the truth
  real smear_chips = 0.0;

  // Float correlation of the DFE output, fed while the model logs it
  bul_cn0_meter meter;

  // Records already compared, per ring
  int dumps_compared = 0;
  int meas_compared = 0;
  int dump_segment_start = 0;
  int meas_segment_start = 0;

  function new(string name, bul_axil_driver axil, bul_host_model host, bul_fe_model fe,
               bul_ref_track_monitor monitor);
    this.name = name;
    this.axil = axil;
    this.host = host;
    this.fe = fe;
    this.monitor = monitor;
    model = new(monitor);
  endfunction

  function void error(string message);
    errors++;
    $display("ERROR %s: %s", name, message);
  endfunction

  function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  // Coefficients of the analog designs for the given bandwidths
  static function bit [15:0] coef(real value);
    if (value > 65535.0) return 16'hFFFF;
    return 16'(longint'($floor(value + 0.5)));
  endfunction

  static function bul_loop_settings_t default_settings();
    bul_loop_settings_t settings;
    settings.fll_hz = 10.0;
    settings.pll_hz = 15.0;
    settings.dll_hz = 1.0;
    settings.third_order = 0;
    settings.pll_lock_threshold = 4000;
    settings.fll_lock_threshold = 4000;
    settings.lock_count = 4;
    settings.lock_average = 0;
    settings.dump_len = DumpLen1;
    settings.spacing = SpacingHalf;
    settings.fallback_stop = 0;
    return settings;
  endfunction

  // Form CH_FLL_COEF to CH_LOCK_COUNT from the loop settings
  static function void loop_words(bul_loop_settings_t settings, output bit [31:0] words[6]);
    real b;
    b = settings.pll_hz;
    words[0] = {coef(119.5 * settings.fll_hz * settings.fll_hz), coef(1400.0 * settings.fll_hz)};
    if (settings.third_order) begin
      words[1] = {coef(15.0 * b * b), coef(1605.0 * b)};
      words[2] = {16'h0, coef(8.9 * b * b * b)};
    end else begin
      words[1] = {coef(29.9 * b * b), coef(1400.0 * b)};
      words[2] = '0;
    end
    words[3] = {coef(15300.0 * settings.dll_hz * settings.dll_hz), coef(11200.0 * settings.dll_hz)};
    words[4] = {16'(settings.fll_lock_threshold), 16'(settings.pll_lock_threshold)};
    words[5] = (32'(settings.lock_average) << 8) | 32'(settings.lock_count);
  endfunction

  // Write the loop words of a shadow bank
  task automatic write_loop(int channel, bul_loop_settings_t settings);
    bit [31:0] words[6];
    loop_words(settings, words);
    for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, channel, 16'(16'h1C + 4 * w)), words[w]);
  endtask

  static function bit [31:0] control_word(bit enable, bit reload, int prn,
                                          bul_loop_settings_t settings);
    return 32'(enable) | (32'(reload) << 1) | (32'(prn - 1) << 8) | (32'(settings.dump_len) << 16)
        | (32'(settings.spacing) << 20) | (32'(settings.third_order) << 24)
        | (32'(settings.fallback_stop) << 25);
  endfunction

  // Received code phase in chips at a DFE sample count, unwrapped
  function real truth_chips(bul_sat sat, longint sample_count);
    return fe.code_chips(sat, fe_origin + sample_count - longint'(FilterDelay)) - smear_chips;
  endfunction

  // Spread a satellite over equal paths a fraction of a chip apart, so that its code edges
  // are no longer placed on the 1/16-chip grid of the front-end samples
  static function void smooth_edges(bul_sat sat, int paths, real step_chips);
    sat.cn0_dbhz -= 20.0 * $log10(real'(paths));
    for (int p = 1; p < paths; p++) sat.add_echo(step_chips * real'(p), 0.0, 0.0);
  endfunction

  function real truth_doppler(bul_sat sat, longint sample_count);
    real t;
    t = real'(fe_origin + sample_count - longint'(FilterDelay)) / fe.SampleRate;
    return sat.doppler_hz + sat.doppler_rate_hz_s * t;
  endfunction

  function real truth_cycles(bul_sat sat, longint sample_count);
    return fe.doppler_cycles(sat, fe_origin + sample_count - longint'(FilterDelay));
  endfunction

  // Compute the start fields that put the replica on the signal at the start sample
  function void start_fields(bul_sat sat, longint start_count, real code_offset_chips,
                             real carrier_offset_hz, output bit [31:0] fields[5]);
    real phase, doppler;
    longint whole;
    phase = truth_chips(sat, start_count) - ReplicaCentre + code_offset_chips;
    phase = phase - 1023.0 * $floor(phase / 1023.0);
    whole = longint'($floor(phase));
    doppler = truth_doppler(sat, start_count) + carrier_offset_hz;
    fields[0] = 32'(start_count);
    fields[1] = 32'(longint'($floor(doppler / DfeRate * TwoTo32 + 0.5)));
    fields[2] = 32'(longint'($floor(TwoTo29 * (1.0 + doppler / CarrierHz) + 0.5)));
    fields[3] = 32'(whole);
    fields[4] = 32'(longint'((phase - real'(whole)) * TwoTo32));
  endfunction

  // Return the first start sample from a count on which the replica carrier meets the signal.
  // A satellite near 0 Hz needs a span of half a carrier cycle, 7.7 ms at 65 Hz.
  function longint aligned_start(bul_sat sat, longint from_count, real tolerance = 0.02,
                                 longint span = 40000);
    for (longint count = from_count - from_count % 2; count < from_count + span; count += 2) begin
      real cycles;
      cycles = 2.0 * (truth_cycles(sat, count) + 0.25 * real'(fe_origin % 4));
      if (cycles - $floor(cycles + 0.5) < tolerance && $floor(cycles + 0.5) - cycles < tolerance)
        return count;
    end
    return from_count;
  endfunction

  // Write the start fields, CH_START_SAMPLE to CH_CODE_FRAC
  task automatic write_start(int channel, bul_sat sat, longint start_count, real code_offset_chips,
                             real carrier_offset_hz);
    bit [31:0] fields[5];
    start_fields(sat, start_count, code_offset_chips, carrier_offset_hz, fields);
    for (int w = 0; w < 5; w++)
      axil.write(host.chan_reg(16'h2000, channel, 16'(16'h08 + 4 * w)), fields[w]);
  endtask

  // Set the DFE, the epoch period and the measurement and dump rings after a reset
  task automatic configure(int epoch_period_ms, bit [31:0] meas_base = 32'h0003_0000,
                           bit [31:0] dump_base = 32'h0004_0000);
    axil.write(16'h0100, 32'h0000_0500);
    find_origin();
    host.forget_rings();
    host.setup_ring(host.RingMeas, meas_base, 8);
    host.setup_ring(host.RingDump, dump_base, 8);
    host.service_min[host.RingMeas] = 500;
    host.service_max[host.RingMeas] = 3000;
    host.service_min[host.RingDump] = 500;
    host.service_max[host.RingDump] = 3000;
    fork
      host.consume(host.RingMeas);
      host.consume(host.RingDump);
    join_none
    new_segment();
    axil.write(16'h0204, 32'(epoch_period_ms));
    axil.write(16'h0200, 32'h1);
  endtask

  // Run the model and the comparison while the block runs for some milliseconds
  task automatic run_ms(int ms, int report_ms = 5);
    virtual bul_axil_if vif;
    vif = axil.vif;
    for (int m = 1; m <= ms; m++) begin
      repeat (98208) @(posedge vif.clk);
      advance();
      compare_records(model.segment);
      if (m % report_ms == 0 || m == ms)
        $display(
            "%s: %0d ms, %0d dump and %0d measurement records matched, %0d errors",
            name,
            model.samples_done / DfeSamplesPerMs,
            dumps_compared,
            meas_compared,
            errors + model.errors
        );
    end
  endtask

  // Stop the samples, let the rings drain and compare every record
  task automatic drain();
    bit [31:0] value;
    fe.hold = 1;
    repeat (30000) @(posedge axil.vif.clk);
    host.consumer_run[host.RingMeas] = 0;
    host.consumer_run[host.RingDump] = 0;
    repeat (4000) @(posedge axil.vif.clk);
    host.service(host.RingMeas);
    host.service(host.RingDump);
    advance();
    compare_records(model.segment);
    check_complete(model.segment);
    axil.read(host.ring_reg(host.RingDump, 16'h1C), value);
    check(value == 0, $sformatf("dump ring DROPPED reads %0d", value));
    axil.read(host.ring_reg(host.RingMeas, 16'h1C), value);
    check(value == 0, $sformatf("measurement ring DROPPED reads %0d", value));
    axil.read(host.ring_reg(host.RingMeas, 16'h24), value);
    check(value == 0, $sformatf("EPOCHS_DROPPED reads %0d", value));
    $display("%s: drained, %0d dump and %0d measurement records matched the model", name,
             dumps_compared, meas_compared);
  endtask

  // Check the epoch counts, assignments and stale flags of one channel's dumps
  function void check_dump_stream(int channel, output int assignments[$], output int counts[$],
                                  output bit stale_last[$]);
    int last_assignment;
    longint last_epochs;
    bit last_stale;
    last_assignment = -1;
    last_epochs = 0;
    last_stale = 0;
    assignments.delete();
    counts.delete();
    stale_last.delete();
    for (int r = dump_segment_start; r < host.received[host.RingDump].size(); r++) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (dump.header.record_type != RecordDump) continue;
      if (int'(dump.channel) != channel) continue;
      if (int'(dump.assignment) != last_assignment) begin
        check(last_assignment < 0 || last_stale, $sformatf(
              "channel %0d: assignment %0d ends without a stale dump", channel, last_assignment));
        last_assignment = int'(dump.assignment);
        last_epochs = 0;
        assignments.push_back(last_assignment);
        counts.push_back(0);
        stale_last.push_back(0);
      end else begin
        check(!last_stale, $sformatf(
              "channel %0d: dump after the stale dump of assignment %0d", channel, last_assignment
              ));
      end
      check(longint'(dump.epoch_count) == last_epochs + longint'(dump.length_ms), $sformatf(
            "channel %0d: dump at sample %0d counts %0d epochs after %0d with length %0d",
            channel,
            dump.close_sample,
            dump.epoch_count,
            last_epochs,
            dump.length_ms
            ));
      last_epochs = longint'(dump.epoch_count);
      last_stale  = dump.header.flags[0];
      counts[$]++;
      stale_last[$] = last_stale;
    end
  endfunction

  // Count every error source
  function int total_errors();
    return errors + model.errors + model.dfe.errors + monitor.timing_errors + axil.errors + host.mem.protocol_errors;
  endfunction

  // Read the live sample counter
  task automatic sample_count(output longint count);
    bit [31:0] low, high;
    axil.read(16'h0214, low);
    axil.read(16'h0218, high);
    count = {high[15:0], low};
  endtask

  // Note where the front-end stream of the current reset starts
  task automatic find_origin();
    while (fe.samples_since_reset == 0) @(posedge axil.vif.clk);
    fe_origin = fe.sample_index - fe.samples_since_reset;
  endtask

  // Run the model on everything the monitor has seen
  function void advance();
    model.advance(monitor.clock);
    feed_meter();
  endfunction

  // Hand the logged DFE output to the C/N0 meter
  function void feed_meter();
    if (meter == null) return;
    foreach (model.dfe_count[i])
    meter.add(model.dfe_count[i], model.dfe_out_i[i], model.dfe_out_q[i]);
    model.dfe_count.delete();
    model.dfe_out_i.delete();
    model.dfe_out_q.delete();
  endfunction

  // Compare the records received so far with the model, in order
  function void compare_records(int segment, bit allow_short = 0);
    int expect_dumps[$], expect_meas[$];
    int seen_dumps, seen_meas;
    foreach (model.dumps[i]) if (model.dumps[i].segment == segment) expect_dumps.push_back(i);
    foreach (model.meas[i]) if (model.meas[i].segment == segment) expect_meas.push_back(i);
    seen_dumps = host.received[host.RingDump].size() - dump_segment_start;
    seen_meas  = host.received[host.RingMeas].size() - meas_segment_start;
    for (int r = dumps_compared; r < seen_dumps; r++) begin
      record_t seen;
      dump_record_t expected;
      seen = host.received[host.RingDump][dump_segment_start+r];
      if (r >= expect_dumps.size()) begin
        error($sformatf(
              "dump record %0d has no model counterpart (model has %0d)", r, expect_dumps.size()));
        break;
      end
      expected = model.dumps[expect_dumps[r]].record;
      compare_record("dump", r, seen, record_t'(expected), '0);
      dumps_compared = r + 1;
    end
    for (int r = meas_compared; r < seen_meas; r++) begin
      record_t seen, expected;
      bul_meas_expect_t expected_entry;
      if (r >= expect_meas.size()) begin
        error(
            $sformatf(
            "measurement record %0d has no model counterpart (model has %0d)", r, expect_meas.size()
            ));
        break;
      end
      seen = host.received[host.RingMeas][meas_segment_start+r];
      expected_entry = model.meas[expect_meas[r]];
      expected = record_t'(expected_entry.record);
      compare_record("measurement", r, seen, expected, '0);
      meas_compared = r + 1;
    end
  endfunction

  // Compare two records with the sequence number checked apart
  function void compare_record(string kind, int index, record_t seen, record_t expected,
                               record_t ignore);
    record_t mask;
    mask = ~ignore;
    mask[31:0] = '0;
    checks++;
    if (seen[31:0] != 32'(index)) begin
      error($sformatf("%s record %0d has sequence number %0d", kind, index, seen[31:0]));
    end
    if ((seen & mask) !== (expected & mask)) begin
      error($sformatf("%s record %0d differs from the model", kind, index));
      for (int w = 0; w < 8; w++)
      if ((seen[w*64+:64] & mask[w*64+:64]) !== (expected[w*64+:64] & mask[w*64+:64]))
        $display(
            "%s:   word %0d seen %016h expected %016h", name, w, seen[w*64+:64], expected[w*64+:64]
        );
    end
  endfunction

  // Check that every record the model expects has arrived, none more
  function void check_complete(int segment);
    int expect_dumps, expect_meas;
    expect_dumps = 0;
    expect_meas  = 0;
    foreach (model.dumps[i]) if (model.dumps[i].segment == segment) expect_dumps++;
    foreach (model.meas[i]) if (model.meas[i].segment == segment) expect_meas++;
    check(dumps_compared == expect_dumps, $sformatf(
          "%0d dump records compared, model closed %0d dumps", dumps_compared, expect_dumps));
    check(meas_compared == expect_meas, $sformatf(
          "%0d measurement records compared, model latched %0d", meas_compared, expect_meas));
  endfunction

  // Start comparing a new segment after a reset
  function void new_segment();
    dump_segment_start = host.received[host.RingDump].size();
    meas_segment_start = host.received[host.RingMeas].size();
    dumps_compared = 0;
    meas_compared = 0;
  endfunction

  // Compare a measurement record with the front-end truth
  function bul_track_error_t truth_error(meas_record_t record, bul_sat sat);
    bul_track_error_t result;
    real measured, expected, difference, doppler;
    measured = real'(record.code_phase_1024) / 1024.0;
    expected = truth_chips(sat, longint'(record.sample_count)) - ReplicaCentre;
    difference = measured - expected;
    difference = difference - 1023.0 * $floor(difference / 1023.0 + 0.5);
    doppler = real'(record.carrier_freq) * DfeRate / TwoTo32;
    result.sample_count = longint'(record.sample_count);
    result.channel = int'(record.channel);
    result.code_error_chips = difference;
    result.doppler_error_hz = doppler - truth_doppler(sat, longint'(record.sample_count));
    result.carrier_phase_cycles = real'(record.carrier_phase_1024) / 1024.0;
    result.truth_phase_cycles = truth_cycles(sat, longint'(record.sample_count));
    result.mode = record.mode;
    result.pll_lock = record.pll_lock;
    return result;
  endfunction
endclass
