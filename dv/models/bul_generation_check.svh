// Generation check of the received records

// Check that every record carries the generation its channel had at its sample. The model's
// bank log gives each take by its DFE sample: a record latched or closed on that sample still
// carries the older generation, and every later one the newer.
class bul_generation_check;
  int records = 0;
  int mismatches = 0;
  int taken = 0;
  int replaced = 0;
  int seen_taken = 0;

  // Generations and take samples of each channel, in take order
  local longint take_sample[NumChannels][$];
  local bit [GenW-1:0] take_generation[NumChannels][$];
  local bit replaced_generation[int];
  local bit shown[int];

  // Key of a channel and generation in the sets above
  static function int key(int channel, bit [GenW-1:0] generation);
    return (channel << GenW) | int'(generation);
  endfunction

  // Return the generation the model gives a channel for a record at a sample count
  function bit [GenW-1:0] expected(int channel, longint sample);
    bit [GenW-1:0] generation;
    generation = '0;
    for (int i = 0; i < take_sample[channel].size(); i++) begin
      if (take_sample[channel][i] >= sample) break;
      generation = take_generation[channel][i];
    end
    return generation;
  endfunction

  local function void check_one(bul_ref_track_env env, string kind, int channel, longint sample,
                                bit [GenW-1:0] generation);
    bit [GenW-1:0] want;
    records++;
    want = expected(channel, sample);
    shown[key(channel, generation)] = 1;
    if (generation == want) return;
    mismatches++;
    if (mismatches <= 10)
      env.error($sformatf(
                "channel %0d: %s at sample %0d carries generation %0d, the model's takes give %0d",
                channel,
                kind,
                sample,
                generation,
                want
                ));
  endfunction

  // Check the records of the current segment and count the takes whose generation arrived
  function void run(bul_ref_track_env env);
    int segment;
    segment = env.model.segment;
    for (int c = 0; c < NumChannels; c++) begin
      take_sample[c].delete();
      take_generation[c].delete();
    end
    replaced_generation.delete();
    shown.delete();
    records = 0;
    mismatches = 0;
    taken = 0;
    replaced = 0;
    seen_taken = 0;
    foreach (env.model.bank_events[e]) begin
      bul_bank_event_t entry;
      entry = env.model.bank_events[e];
      if (entry.segment != segment) continue;
      if (entry.replaced) begin
        replaced_generation[key(entry.channel, entry.generation)] = 1;
        replaced++;
      end else begin
        take_sample[entry.channel].push_back(2 * entry.take_n);
        take_generation[entry.channel].push_back(entry.generation);
        taken++;
      end
    end

    // Compare every dump, soft-bit and measurement record
    for (int r = env.dump_segment_start; r < env.host.received[env.host.RingDump].size(); r++) begin
      record_t seen;
      dump_record_t dump;
      softbit_record_t soft_bit;
      seen = env.host.received[env.host.RingDump][r];
      dump = dump_record_t'(seen);
      soft_bit = softbit_record_t'(seen);
      if (dump.header.record_type == RecordDump)
        check_one(env, "dump", int'(dump.channel), longint'(dump.close_sample),
                  dump.header.generation);
      else if (soft_bit.header.record_type == RecordSoftBit)
        check_one(env, "soft bit", int'(soft_bit.channel), longint'(soft_bit.close_sample),
                  soft_bit.header.generation);
    end
    for (int r = env.meas_segment_start; r < env.host.received[env.host.RingMeas].size(); r++) begin
      meas_record_t record;
      record = meas_record_t'(env.host.received[env.host.RingMeas][r]);
      check_one(env, "measurement", int'(record.channel), longint'(record.sample_count),
                record.header.generation);
    end

    // Check that no replaced generation reached its channel
    for (int c = 0; c < NumChannels; c++) begin
      for (int i = 0; i < take_generation[c].size(); i++) begin
        if (shown.exists(key(c, take_generation[c][i]))) seen_taken++;
        if (replaced_generation.exists(key(c, take_generation[c][i])))
          replaced_generation.delete(key(c, take_generation[c][i]));
      end
    end
    foreach (replaced_generation[k])
    env.check(!shown.exists(k), $sformatf(
              "channel %0d: replaced generation %0d appears in a record", k >> GenW, k % (1 << GenW)
              ));
    env.check(mismatches == 0, $sformatf(
              "%0d of %0d records carry another generation than the model's takes give",
              mismatches,
              records
              ));
    $display(
        "%s: %0d records carry the generation of the model's takes, %0d takes (%0d seen in records), %0d banks replaced",
        env.name, records - mismatches, taken, seen_taken, replaced);
  endfunction
endclass
