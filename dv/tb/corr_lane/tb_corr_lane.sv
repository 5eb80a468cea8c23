// Correlator lane testbench

`timescale 1ns / 1ps

module tb_corr_lane;
  import bul_pkg::*;

  `include "lane_model.svh"
  `include "signal_gen.svh"

  localparam int LaneUnderTest = 1;
  localparam int Slots = SlotsPerLane;
  localparam int SamplesPerMs = 8184;
  localparam longint WatchdogCycles = 30_000_000;
  localparam longint UpdateDelaySamples = 1024;
  localparam bit [31:0] NominalCodeRate = 32'd536870912;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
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
  logic nco_update_valid = 1'b0;
  nco_update_t nco_update = '0;
  logic dump_push_valid;
  logic [SlotW-1:0] dump_push_slot;
  logic [SlotW-1:0] dump_read_slot = '0;
  dump_t dump_read;
  logic meas_valid;
  meas_entry_t meas_entry;

  always #5 clk = ~clk;

  bul_corr_lane #(
      .LaneIndex(LaneUnderTest)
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
      .nco_update_valid_i  (nco_update_valid),
      .nco_update_i        (nco_update),
      .dump_push_valid_o   (dump_push_valid),
      .dump_push_slot_o    (dump_push_slot),
      .dump_read_slot_i    (dump_read_slot),
      .dump_read_o         (dump_read),
      .meas_valid_o        (meas_valid),
      .meas_entry_o        (meas_entry)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    longint index;
    dfe_sample_t sample;
    sample_time_t time_value;
  } pass_t;

  typedef struct {
    longint cycle;
    int slot;
    chan_cfg_t cfg;
    logic [GenW-1:0] generation;
  } copy_t;

  typedef struct {
    longint cycle;
    nco_update_t update;
  } update_t;

  typedef struct {
    longint cycle;
    meas_entry_t entry;
  } expected_meas_t;

  typedef struct {
    longint cycle;
    int slot;
  } expected_push_t;

  typedef struct {
    longint cycle;
    int slot;
    longint index;
    logic [GenW-1:0] generation;
  } apply_event_t;

  typedef struct {
    longint index;
    int slot;
    meas_entry_t entry;
  } meas_record_t;

  lane_model model;
  signal_gen generator;

  longint cyc = 0;
  int errors = 0;

  // Time base
  longint next_index = 0;
  longint index_cycle[longint];
  bit meas_at[longint];
  logic [EpochCountW-1:0] epoch_number = '0;
  int dfe_phase = 0;
  bit dfe_enable = 1'b0;

  // Reset requests
  longint reset_at = -1;
  longint release_at = -1;

  // Host pending banks
  copy_t copy_queue[$];
  bit [Slots-1:0] copy_request;
  chan_cfg_t copy_cfg[Slots];
  logic [GenW-1:0] copy_generation[Slots];
  logic [GenW-1:0] last_generation = '0;

  // Loop processor stand-in
  update_t update_queue[$];
  bit [Slots-1:0] loop_slots = '0;
  bit [Slots-1:0] loop_bit_sync = '0;
  bit [Slots-1:0] loop_weak = '0;
  bit [Slots-1:0] loop_mode_kept = '0;
  logic [AssignW-1:0] loop_mode_assignment[Slots];
  int loop_bit_edge[Slots];
  bit [31:0] truth_carrier_freq[Slots];
  bit [31:0] truth_code_rate[Slots];

  // Monitor state
  pass_t passes[$];
  longint last_decided_index[Slots];
  expected_meas_t expected_meas[$];
  expected_push_t expected_push[$];
  dump_t expected_dumps[Slots][$];
  int push_queue[$];
  bit reader_active = 1'b0;
  bit reader_loaded = 1'b0;
  int reader_slot = 0;
  int reader_wait = 0;
  dump_t read_dumps[Slots][$];
  apply_event_t apply_events[$];
  meas_record_t meas_records[$];
  int close_counts[longint];
  bit phase_two = 1'b0;

  // Counters
  int dumps_checked = 0;
  int meas_checked = 0;
  int applies_checked = 0;
  int pushes_seen = 0;
  int sweep_passed = 0;

  function automatic slot_fields_t bank_slot_fields(chan_cfg_t cfg);
    slot_fields_t fields;
    fields.spacing           = cfg.spacing;
    fields.very_early_offset = cfg.very_early_offset;
    fields.very_late_offset  = cfg.very_late_offset;
    fields.start_sample      = cfg.start_sample;
    fields.carrier_freq      = cfg.carrier_freq;
    fields.code_rate         = cfg.code_rate;
    fields.code_chip         = cfg.code_chip;
    fields.code_frac         = cfg.code_frac;
    return fields;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("[corr_lane] ERROR at cycle %0d: %s", cyc, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers, all on the falling edge
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    // Reset
    if (cyc == reset_at) begin
      rst_n = 1'b0;
    end
    if (cyc == release_at) begin
      rst_n = 1'b1;
      dfe_phase = 0;
    end

    // DFE sample and time
    dfe_valid = 1'b0;
    if (dfe_enable) begin
      if (dfe_phase == 0) begin
        dfe_valid = 1'b1;
        dfe_sample = generator.next();
        sample_time = '0;
        sample_time.sample_count = SampleCountW'(2 * next_index + 1000);
        sample_time.ms_count = MsW'(next_index / SamplesPerMs);
        sample_time.ms_start = (next_index % SamplesPerMs) == 0;
        sample_time.meas_epoch = meas_at.exists(next_index);
        if (sample_time.meas_epoch) begin
          epoch_number = epoch_number + 1'b1;
        end
        sample_time.epoch_number = epoch_number;
        index_cycle[next_index]  = cyc;
        next_index++;
      end
      dfe_phase = (dfe_phase + 1) % 12;
    end

    // Commit copies into the pending banks
    copy_request = '0;
    while (copy_queue.size() > 0 && copy_queue[0].cycle <= cyc) begin
      copy_t copy;
      copy = copy_queue.pop_front();
      copy_request[copy.slot] = 1'b1;
      copy_cfg[copy.slot] = copy.cfg;
      copy_generation[copy.slot] = copy.generation;
    end

    // NCO updates, one per clock
    nco_update_valid = 1'b0;
    if (update_queue.size() > 0 && update_queue[0].cycle <= cyc) begin
      update_t item;
      item = update_queue.pop_front();
      nco_update_valid = 1'b1;
      nco_update = item.update;
    end

    // Dump reader
    if (reader_active) begin
      dump_read_slot = SlotW'(reader_slot);
    end
  end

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
        return_pipe[0].slot <= SlotW'(int'(apply.channel) - LaneUnderTest * Slots);
        return_pipe[0].fields <= bank_slot_fields(
            pending_cfg[int'(apply.channel)-LaneUnderTest*Slots]
        );
      end
      return_pipe[1] <= return_pipe[0];
      return_pipe[2] <= return_pipe[1];
    end
  end

  // Copy lands at the clock edge, else clear on apply
  always @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (copy_request[s]) begin
        pending_cfg[s] <= copy_cfg[s];
        pending_generation[s] <= copy_generation[s];
        pending_valid[s] <= 1'b1;
      end else if (apply.valid && int'(apply.channel) == LaneUnderTest * Slots + s) begin
        pending_valid[s] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor and checker, on the rising edge
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      if (apply.valid || dump_push_valid || meas_valid) begin
        fail("output active during reset");
      end
      model.reset();
      passes.delete();
      expected_meas.delete();
      expected_push.delete();
      push_queue.delete();
      for (int s = 0; s < Slots; s++) begin
        expected_dumps[s].delete();
      end
      reader_active = 1'b0;
      reader_loaded = 1'b0;
      reader_wait   = 0;
    end else begin
      monitor_cycle();
    end
    cyc++;
    if (cyc > WatchdogCycles) begin
      $display("[corr_lane] watchdog expired at cycle %0d", cyc);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic monitor_cycle();
    bit decided = 1'b0;

    // New sample
    if (dfe_valid) begin
      pass_t pass;
      pass.cycle = cyc;
      pass.index = next_index - 1;
      pass.sample = dfe_sample;
      pass.time_value = sample_time;
      passes.push_back(pass);
      if (passes.size() > 2) begin
        void'(passes.pop_front());
      end
    end

    // First stage, before this clock's update arrival
    foreach (passes[p]) begin
      longint slot = cyc - passes[p].cycle - 1;
      if (slot >= 0 && slot < Slots) begin
        model.first_stage(int'(slot), passes[p].time_value.sample_count);
      end
    end
    if (nco_update_valid) begin
      model.store_update(nco_update);
    end

    // Decision stage
    foreach (passes[p]) begin
      longint slot = cyc - passes[p].cycle - 3;
      if (slot >= 0 && slot < Slots) begin
        bank_apply_t expected_apply;
        bit meas_expected;
        meas_entry_t meas_value;
        bit close;
        dump_t dump_value;
        int s = int'(slot);
        model.decide(s, passes[p].sample, passes[p].time_value, pending_valid[s], pending_cfg[s],
                     pending_generation[s], expected_apply, meas_expected, meas_value, close,
                     dump_value);
        decided = 1'b1;
        last_decided_index[s] = passes[p].index;
        if (apply.valid !== expected_apply.valid || (apply.valid && apply !== expected_apply)) begin
          fail($sformatf("slot %0d apply %p, expected %p", s, apply, expected_apply));
        end
        if (apply.valid) begin
          apply_events.push_back('{cyc, s, passes[p].index, apply.generation});
          applies_checked++;
        end
        if (meas_expected) begin
          expected_meas.push_back('{cyc + 1, meas_value});
        end
        if (close) begin
          expected_push.push_back('{cyc + 4, s});
          expected_dumps[s].push_back(dump_value);
        end
      end
    end
    if (!decided && apply.valid) begin
      fail("apply outside a decision clock");
    end

    // Measurement entries
    if (expected_meas.size() > 0 && expected_meas[0].cycle == cyc) begin
      expected_meas_t item = expected_meas.pop_front();
      if (!meas_valid) begin
        fail("missing measurement entry");
      end else if (meas_entry !== item.entry) begin
        fail($sformatf("measurement entry\n  got      %p\n  expected %p", meas_entry, item.entry));
      end else begin
        meas_checked++;
        meas_records.push_back('{(longint'(meas_entry.sample_count) - 1000) / 2,
                               int'(meas_entry.channel) - LaneUnderTest * Slots, meas_entry});
      end
    end else if (meas_valid) begin
      fail("unexpected measurement entry");
    end

    // Dump pushes
    if (expected_push.size() > 0 && expected_push[0].cycle == cyc) begin
      expected_push_t item = expected_push.pop_front();
      if (!dump_push_valid || int'(dump_push_slot) != item.slot) begin
        fail($sformatf("missing push of slot %0d", item.slot));
      end
    end else if (dump_push_valid) begin
      fail($sformatf("unexpected push of slot %0d", dump_push_slot));
    end
    if (dump_push_valid) begin
      push_queue.push_back(int'(dump_push_slot));
      pushes_seen++;
    end

    // Reader, one clock for the registered read port
    if (reader_active && !reader_loaded) begin
      reader_loaded = 1'b1;
    end else if (reader_active) begin
      check_read();
      reader_active = 1'b0;
      reader_loaded = 1'b0;
      reader_wait   = int'($urandom % 28);
    end else if (reader_wait > 0) begin
      reader_wait--;
    end else if (push_queue.size() > 0) begin
      reader_slot   = push_queue.pop_front();
      reader_active = 1'b1;
    end
  endtask

  // Compare a dump with the model and feed the loop stand-in
  task automatic check_read();
    dump_t expected;
    if (expected_dumps[reader_slot].size() == 0) begin
      fail($sformatf("read of slot %0d with no expected dump", reader_slot));
      return;
    end
    expected = expected_dumps[reader_slot].pop_front();
    if (dump_read !== expected) begin
      fail($sformatf(
           "dump of slot %0d\n  got      %p\n  expected %p", reader_slot, dump_read, expected));
      return;
    end
    dumps_checked++;
    read_dumps[reader_slot].push_back(dump_read);
    if (phase_two) begin
      if (close_counts.exists(longint'(dump_read.close_sample))) begin
        close_counts[longint'(dump_read.close_sample)]++;
      end else begin
        close_counts[longint'(dump_read.close_sample)] = 1;
      end
    end
    if (loop_slots[reader_slot] && !dump_read.superseded && ($urandom % 2) == 0) begin
      update_t item;
      item.cycle = cyc + 5 + longint'($urandom % 100);
      item.update = '0;
      item.update.channel = ChanW'(LaneUnderTest * Slots + reader_slot);
      item.update.assignment = dump_read.assignment;
      item.update.apply_sample = dump_read.close_sample[31:0] + 32'(2 * UpdateDelaySamples);
      item.update.carrier_freq = truth_carrier_freq[reader_slot] + 32'($urandom % 4001) - 32'd2000;
      item.update.code_rate = truth_code_rate[reader_slot];
      item.update.bit_sync = loop_bit_sync[reader_slot];
      item.update.bit_edge = 5'(loop_bit_edge[reader_slot]);
      item.update.weak_mode = loop_weak[reader_slot];

      // Start a later assignment in pull-in, as the loop processor does
      if (loop_mode_kept[reader_slot] &&
          dump_read.assignment != loop_mode_assignment[reader_slot]) begin
        item.update.bit_sync  = 1'b0;
        item.update.bit_edge  = '0;
        item.update.weak_mode = 1'b0;
      end
      if (!phase_two) begin
        item.update.code_rate = item.update.code_rate + 32'($urandom % 201) - 32'd100;
      end
      schedule_update(item);
    end
  endtask

  function automatic void schedule_update(update_t item);
    int position = 0;
    while (position < update_queue.size() && update_queue[position].cycle <= item.cycle) begin
      position++;
    end
    update_queue.insert(position, item);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] carrier_word(real doppler_hz);
    return 32'($rtoi($floor(doppler_hz / 8.184e6 * 4294967296.0 + 0.5)));
  endfunction

  function automatic bit [31:0] code_word(real doppler_hz);
    return 32'($rtoi($floor(536870912.0 * (1.0 + doppler_hz / 1575.42e6) + 0.5)));
  endfunction

  // Code phase of a signal at a sample, in 2^-32 chip
  function automatic longint phase_at(longint phase0, bit [31:0] rate, longint index);
    longint period = longint'(1023) << 32;
    longint value = (phase0 + index * longint'(rate)) % period;
    return value < 0 ? value + period : value;
  endfunction

  function automatic chan_cfg_t make_cfg(
      int prn, dump_len_e length, spacing_e spacing, int very_early, int very_late,
      longint start_index, bit [31:0] carrier_freq, bit [31:0] code_rate, longint code_phase);
    chan_cfg_t cfg = '0;
    cfg.enable = 1'b1;
    cfg.prn = PrnW'(prn);
    cfg.dump_len = length;
    cfg.spacing = spacing;
    cfg.very_early_offset = 5'(very_early);
    cfg.very_late_offset = 5'(very_late);
    cfg.start_sample = 32'(2 * start_index + 1000);
    cfg.carrier_freq = carrier_freq;
    cfg.code_rate = code_rate;
    cfg.code_chip = ChipW'(code_phase >> 32);
    cfg.code_frac = code_phase[31:0];
    return cfg;
  endfunction

  task automatic commit_at(int slot, chan_cfg_t cfg, longint cycle, output logic [GenW-1:0] gen);
    copy_t copy;
    last_generation = last_generation + 1'b1;
    gen = last_generation;
    copy.cycle = cycle;
    copy.slot = slot;
    copy.cfg = cfg;
    copy.generation = gen;
    copy_queue.push_back(copy);
  endtask

  task automatic commit(int slot, chan_cfg_t cfg);
    logic [GenW-1:0] gen;
    commit_at(slot, cfg, cyc + 1, gen);
  endtask

  task automatic wait_index(longint index);
    while (next_index < index) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_cycle(longint cycle);
    while (cyc < cycle) begin
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  int signal_prn[4] = '{2, 10, 18, 26};
  real signal_doppler[4] = '{1250.0, -2300.0, 450.0, 3100.0};
  longint signal_phase0[4];
  bit [31:0] signal_carrier[4];
  bit [31:0] signal_code[4];

  function automatic longint aligned_phase(int signal, longint index, longint shift);
    longint period = longint'(1023) << 32;
    longint value = phase_at(signal_phase0[signal], signal_code[signal], index) + shift;
    return (value % period + period) % period;
  endfunction

  function automatic void set_truth(int slot, int signal);
    truth_carrier_freq[slot] = signal_carrier[signal];
    truth_code_rate[slot] = signal_code[signal];
  endfunction

  // ---------------------------------------------------------------------------
  // Independent checks on the dumps that were read
  // ---------------------------------------------------------------------------
  function automatic real power(corr_t value, int length);
    real i = $itor(value.i) / length;
    real q = $itor(value.q) / length;
    return i * i + q * q;
  endfunction

  function automatic real mean_prompt_power(int slot, int assignment);
    real sum = 0.0;
    int  count = 0;
    for (int k = 0; k < read_dumps[slot].size(); k++) begin
      dump_t d = read_dumps[slot][k];
      if (int'(d.assignment) == assignment && d.length_ms != 0 && !d.partial && !d.superseded) begin
        sum += power(d.prompt, int'(d.length_ms));
        count++;
      end
    end
    return count == 0 ? 0.0 : sum / count;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  initial begin
    chan_cfg_t cfg[Slots];
    logic [GenW-1:0] gen;
    longint start;

    // Assert reset with an edge so the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    model = new(LaneUnderTest);
    generator = new(model, 2.0);
    for (int s = 0; s < Slots; s++) begin
      last_decided_index[s] = -1;
    end

    // Four satellites in noise
    for (int k = 0; k < 4; k++) begin
      signal_carrier[k] = carrier_word(signal_doppler[k]);
      signal_code[k] = code_word(signal_doppler[k]);
      signal_phase0[k] = (longint'(137 + 211 * k) << 32) + longint'($urandom);
      generator.add(signal_prn[k], 0.6, int'(signal_phase0[k] >> 32), signal_phase0[k][31:0],
                    signal_code[k], signal_carrier[k]);
    end
    check_known_chips();

    $display("[corr_lane] reset, then configure 12 slots in the first clock after it");
    dfe_enable = 1'b1;
    reset_at   = 2;
    release_at = 20;
    wait_cycle(release_at - 1);
    start = 150;
    cfg[0] = make_cfg(
        2,
        DumpLen1,
        Spacing1,
        16,
        16,
        start,
        signal_carrier[0],
        signal_code[0],
        aligned_phase(
            0, start, 0)
    );
    cfg[1] = make_cfg(
        10,
        DumpLen2,
        SpacingHalf,
        12,
        12,
        start,
        signal_carrier[1],
        signal_code[1],
        aligned_phase(
            1, start, 0)
    );
    cfg[2] = make_cfg(
        18,
        DumpLen1,
        Spacing1,
        16,
        16,
        start,
        signal_carrier[2],
        signal_code[2],
        aligned_phase(
            2, start, -(longint'(1) << 30))
    );
    cfg[3] = make_cfg(
        26,
        DumpLen4,
        SpacingQuarter,
        6,
        6,
        start,
        signal_carrier[3],
        signal_code[3],
        aligned_phase(
            3, start, 0)
    );
    cfg[4] = make_cfg(
        4,
        DumpLen5,
        SpacingHalf,
        10,
        10,
        start,
        carrier_word(
            -800.0
        ),
        code_word(
            -800.0
        ),
        longint'(512) << 32
    );
    cfg[5] = make_cfg(
        2,
        DumpLen10,
        SpacingEighth,
        12,
        16,
        start,
        signal_carrier[0],
        signal_code[0],
        aligned_phase(
            0, start, 0)
    );
    cfg[6] = make_cfg(
        10,
        DumpLen20,
        Spacing1,
        16,
        8,
        start,
        signal_carrier[1],
        signal_code[1],
        aligned_phase(
            1, start, 0)
    );
    cfg[7] = make_cfg(
        19,
        DumpLen1,
        SpacingHalf,
        20,
        3,
        start,
        carrier_word(
            2000.0
        ),
        code_word(
            2000.0
        ),
        longint'(77) << 32
    );
    cfg[8] = make_cfg(
        18,
        DumpLen1,
        SpacingQuarter,
        4,
        4,
        start,
        signal_carrier[2],
        signal_code[2],
        aligned_phase(
            2, start, 0)
    );
    cfg[9] = make_cfg(
        26,
        DumpLen2,
        Spacing1,
        16,
        16,
        start,
        signal_carrier[3],
        signal_code[3],
        aligned_phase(
            3, start, longint'(1) << 28)
    );
    cfg[10] = make_cfg(
        10,
        DumpLen1,
        SpacingEighth,
        2,
        2,
        start,
        signal_carrier[1],
        signal_code[1],
        aligned_phase(
            1, start, 0)
    );
    cfg[11] = make_cfg(
        26,
        DumpLen1,
        SpacingHalf,
        16,
        16,
        start,
        signal_carrier[3],
        signal_code[3],
        aligned_phase(
            3, start, 0)
    );
    cfg[11].code_chip = 10'd1023;
    for (int s = 0; s < Slots; s++) begin
      commit_at(s, cfg[s], release_at, gen);
    end
    set_truth(0, 0);
    set_truth(1, 1);
    set_truth(2, 2);
    set_truth(3, 3);
    set_truth(5, 0);
    set_truth(7, 0);
    truth_carrier_freq[7] = carrier_word(2000.0);
    truth_code_rate[7] = code_word(2000.0);
    set_truth(8, 2);
    set_truth(9, 3);
    set_truth(10, 1);
    loop_slots = 12'b0110_1010_1110;

    // NCO update in the first clock after reset, for slot 0's first assignment
    schedule_update('{release_at,
                    '{
                        channel: ChanW'(LaneUnderTest * Slots),
                        assignment: 8'd1,
                        stop: 1'b0,
                        apply_sample: 32'(2 * 3000 + 1000),
                        carrier_freq: signal_carrier[0] + 32'd500,
                        code_rate: signal_code[0],
                        default: '0
                    }
                    });
    meas_at[2999] = 1'b1;
    meas_at[3000] = 1'b1;
    meas_at[3001] = 1'b1;

    // Regular measurement epochs
    for (int ms = 1; ms < 45; ms++) begin
      meas_at[longint'(ms*SamplesPerMs+37*ms)] = 1'b1;
    end

    fork
      progress();
      commit_sweep();
      channel_events();
    join

    check_phase_one();
    reset_and_align();
    bit_edge_events();
    soft_edge_sweep();
    reset_idle_latch();
    finish_test();
  end

  // Check the first ten chips of PRN 1 to 4 against the standard's octal values
  task automatic check_known_chips();
    int expected[4] = '{'o1440, 'o1620, 'o1710, 'o1744};
    for (int prn = 0; prn < 4; prn++) begin
      int value = 0;
      for (int chip = 0; chip < 10; chip++) begin
        value = value * 2 + int'(model.code_table[prn][chip]);
      end
      if (value != expected[prn]) begin
        fail($sformatf("PRN %0d first chips %o, expected %o", prn + 1, value, expected[prn]));
      end
    end
  endtask

  task automatic progress();
    for (int ms = 1; ms <= 28; ms++) begin
      wait_index(longint'(ms * SamplesPerMs));
      $display(
          "[corr_lane] ms %0d: %0d dumps, %0d measurement entries, %0d applies checked, %0d updates applied, %0d errors",
          ms, dumps_checked, meas_checked, applies_checked, model.updates_applied, errors);
    end
  endtask

  // Sweep a commit over 12 clocks around slot 4's epoch, on a measurement sample
  task automatic commit_sweep();
    localparam int Slot = 4;
    for (int offset = 0; offset < 12; offset++) begin
      logic [GenW-1:0] previous_gen;
      logic [GenW-1:0] first_gen;
      logic [GenW-1:0] second_gen;
      longint epoch_index;
      longint decide_cycle;
      longint copy_cycle;
      chan_cfg_t first_cfg;
      chan_cfg_t second_cfg;
      int first_apply;
      int second_apply;

      wait_index(longint'((2 * offset + 2) * SamplesPerMs + 4000));
      forever begin
        @(negedge clk);
        epoch_index = model.next_epoch_sample(Slot, last_decided_index[Slot] + 1);
        if (epoch_index >= next_index + 20) break;
        wait_index(epoch_index + 2);
      end
      previous_gen = model.generation[Slot];
      meas_at[epoch_index] = 1'b1;
      first_cfg = model.cfg[Slot];
      first_cfg.spacing = spacing_e'(offset % 4);
      first_cfg.dump_len = (offset % 2 == 0) ? DumpLen2 : DumpLen5;
      second_cfg = first_cfg;
      second_cfg.very_early_offset = 5'(offset + 1);
      commit_at(Slot, first_cfg, cyc + 1, first_gen);

      // Cycle of the slot's decision stage on the epoch sample
      wait_index(epoch_index - 2);
      @(negedge clk);
      decide_cycle = index_cycle[next_index-1] + 12 * (epoch_index - (next_index - 1)) + 3 + Slot;
      copy_cycle   = decide_cycle - 6 + offset;
      commit_at(Slot, second_cfg, copy_cycle, second_gen);

      // Wait for the next epoch to pass
      wait_index(epoch_index + SamplesPerMs + 200);
      @(negedge clk);
      first_apply  = -1;
      second_apply = -1;
      foreach (apply_events[k]) begin
        if (apply_events[k].slot == Slot && apply_events[k].generation == first_gen) begin
          first_apply = k;
        end
        if (apply_events[k].slot == Slot && apply_events[k].generation == second_gen) begin
          second_apply = k;
        end
      end
      if (copy_cycle < decide_cycle) begin
        if (first_apply >= 0 || second_apply < 0 ||
            apply_events[second_apply].cycle != decide_cycle) begin
          fail($sformatf("sweep offset %0d: replaced commit not applied at the epoch", offset));
        end
      end else begin
        if (first_apply < 0 || apply_events[first_apply].cycle != decide_cycle ||
            second_apply < 0 || apply_events[second_apply].index <= epoch_index) begin
          fail($sformatf("sweep offset %0d: commits not applied at consecutive epochs", offset));
        end
      end
      if (!sweep_meas_ok(Slot, epoch_index, previous_gen)) begin
        fail($sformatf(
             "sweep offset %0d: latch on the epoch sample shows the new generation", offset));
      end else begin
        sweep_passed++;
      end
    end
    $display("[corr_lane] commit sweep: %0d of 12 offsets passed", sweep_passed);
  endtask

  function automatic bit sweep_meas_ok(int slot, longint index, logic [GenW-1:0] generation);
    foreach (meas_records[k]) begin
      if (meas_records[k].slot == slot &&
          meas_records[k].entry.sample_count == SampleCountW'(2 * index + 1000)) begin
        return meas_records[k].entry.generation == generation && meas_records[k].entry.active;
      end
    end
    return 1'b0;
  endfunction

  // Reassignments, stop, stale update, disable and enable
  task automatic channel_events();
    chan_cfg_t cfg;
    longint now;
    logic [GenW-1:0] enable_gen;
    logic [GenW-1:0] early_gen;
    logic [GenW-1:0] late_gen;
    longint start;
    longint decide_cycle;
    bit second_seen = 1'b0;

    // Stale update and an update for the other lane
    wait_index(5 * SamplesPerMs);
    @(negedge clk);
    schedule_update('{cyc + 2,
                    '{
                        channel: ChanW'(LaneUnderTest * Slots + 1),
                        assignment: model.assignment[1] - 8'd1,
                        stop: 1'b0,
                        apply_sample: 32'(2 * (next_index + 1000) + 1000),
                        carrier_freq: 32'd123456789,
                        code_rate: 32'd536000000,
                        default: '0
                    }
                    });
    schedule_update('{cyc + 3,
                    '{
                        channel: 5'd3,
                        assignment: model.assignment[3],
                        stop: 1'b1,
                        apply_sample: 32'(2 * (next_index + 500) + 1000),
                        carrier_freq: 32'd0,
                        code_rate: 32'd0,
                        default: '0
                    }
                    });

    // New PRN with a start sample in the future
    wait_index(7 * SamplesPerMs);
    @(negedge clk);
    now = next_index;
    start = now + SamplesPerMs + 800;
    cfg = make_cfg(
        26,
        DumpLen1,
        Spacing1,
        16,
        16,
        start,
        signal_carrier[3],
        signal_code[3],
        aligned_phase(
            3, start, 0)
    );
    set_truth(8, 3);
    commit(8, cfg);

    // A second bank on the start sample is taken there and delays the restart by one sample
    wait_index(start - 2);
    @(negedge clk);
    if (model.mode[8] != lane_model::ModeWaiting) begin
      fail("slot 8 is not waiting for its start sample");
    end
    decide_cycle = index_cycle[next_index-1] + 12 * (start - (next_index - 1)) + 3 + 8;
    meas_at[start] = 1'b1;
    meas_at[start+1] = 1'b1;
    cfg.spacing = SpacingHalf;
    commit_at(8, cfg, decide_cycle - 1, late_gen);
    wait_index(start + 4);
    @(negedge clk);
    check_start_latch(8, start, cfg);

    // Reload with a start sample in the past
    wait_index(9 * SamplesPerMs);
    @(negedge clk);
    now = next_index;
    cfg = model.cfg[9];
    cfg.reload = 1'b1;
    cfg.start_sample = 32'(2 * (now - 5000) + 1000);
    cfg.code_chip = 10'd300;
    cfg.code_frac = 32'h8000_0000;
    commit(9, cfg);

    // Handoff to the same PRN
    wait_index(11 * SamplesPerMs);
    @(negedge clk);
    now = next_index;
    cfg = make_cfg(
        10,
        DumpLen2,
        SpacingQuarter,
        8,
        8,
        now + 100,
        signal_carrier[1],
        signal_code[1],
        aligned_phase(
            1, now + 100, 0)
    );
    cfg.handoff = 1'b1;
    commit(10, cfg);

    // Stop slot 11 through an NCO update
    wait_index(13 * SamplesPerMs);
    @(negedge clk);
    schedule_update('{cyc + 2,
                    '{
                        channel: ChanW'(LaneUnderTest * Slots + 11),
                        assignment: model.assignment[11],
                        stop: 1'b1,
                        apply_sample: 32'(2 * (next_index + 777) + 1000),
                        carrier_freq: 32'd0,
                        code_rate: 32'd0,
                        default: '0
                    }
                    });

    // Disable slot 10, then enable it again
    wait_index(15 * SamplesPerMs);
    @(negedge clk);
    cfg = model.cfg[10];
    cfg.enable = 1'b0;
    cfg.handoff = 1'b0;
    commit(10, cfg);
    wait_index(17 * SamplesPerMs);
    @(negedge clk);
    now = next_index;
    cfg = make_cfg(
        10,
        DumpLen1,
        SpacingHalf,
        16,
        16,
        now + 10,
        signal_carrier[1],
        signal_code[1],
        aligned_phase(
            1, now + 10, 0)
    );
    commit_at(10, cfg, cyc + 1, enable_gen);

    // Commit again between the restart and the first epoch: it waits for the second epoch
    wait_index(now + 40);
    @(negedge clk);
    if (model.mode[10] != lane_model::ModeRunning || model.first_seen[10]) begin
      fail("slot 10 is not between its restart and its first epoch");
    end
    cfg.spacing = SpacingQuarter;
    commit_at(10, cfg, cyc + 1, early_gen);

    // Slot 0 update on an exact sample with latches around it
    wait_index(20 * SamplesPerMs);
    @(negedge clk);
    now = next_index + 2000;
    meas_at[now-1] = 1'b1;
    meas_at[now] = 1'b1;
    meas_at[now+1] = 1'b1;
    schedule_update('{cyc + 2,
                    '{
                        channel: ChanW'(LaneUnderTest * Slots),
                        assignment: model.assignment[0],
                        stop: 1'b0,
                        apply_sample: 32'(2 * now + 1000),
                        carrier_freq: signal_carrier[0] - 32'd300,
                        code_rate: signal_code[0] + 32'd7,
                        default: '0
                    }
                    });
    wait_index(now + 20);
    @(negedge clk);
    check_update_latch(0, now, signal_carrier[0] - 32'd300);
    check_update_latch(0, 3000, signal_carrier[0] + 32'd500);

    // The early commit on slot 10 took effect after the dump of the second epoch
    for (int k = 0; k < read_dumps[10].size(); k++) begin
      dump_t d;
      d = read_dumps[10][k];
      if (d.generation == enable_gen || d.generation == early_gen) begin
        if (d.epoch_count < 2 || d.partial) begin
          fail($sformatf("slot 10 closed a dump at epoch %0d of its assignment", d.epoch_count));
        end
        if (d.epoch_count == 2) begin
          second_seen = 1'b1;
          if (d.generation != enable_gen || d.length_ms != 5'd2) begin
            fail("first dump of slot 10 does not hold the fold under its first generation");
          end
        end
        if (d.epoch_count > 2 && d.generation != early_gen) begin
          fail("commit before the first epoch did not apply at the second epoch");
        end
      end
    end
    if (!second_seen) begin
      fail("no first dump of slot 10 after its enable");
    end

    wait_index(28 * SamplesPerMs);
  endtask

  // The slot is still waiting on its start sample and starts on the next one
  task automatic check_start_latch(int slot, longint index, chan_cfg_t cfg);
    int seen = 0;
    foreach (meas_records[k]) begin
      if (meas_records[k].slot == slot) begin
        meas_entry_t entry;
        entry = meas_records[k].entry;
        if (entry.sample_count == SampleCountW'(2 * index + 1000)) begin
          seen++;
          if (entry.active) begin
            fail("slot restarted on the sample where it took a bank");
          end
        end
        if (entry.sample_count == SampleCountW'(2 * index + 1002)) begin
          seen++;
          if (!entry.active || entry.code_chip != cfg.code_chip || entry.code_epochs != 0 ||
              entry.code_frac_1024 != cfg.code_frac[31:22]) begin
            fail("slot did not restart from its start fields on the next sample");
          end
        end
      end
    end
    if (seen != 2) begin
      fail("no latches around the start sample");
    end
  endtask

  // The words change on the sample after the update's sample
  task automatic check_update_latch(int slot, longint index, bit [31:0] new_word);
    bit seen_at = 1'b0;
    bit seen_after = 1'b0;
    foreach (meas_records[k]) begin
      if (meas_records[k].slot == slot) begin
        if (meas_records[k].entry.sample_count == SampleCountW'(2 * index + 1000)) begin
          seen_at = 1'b1;
          if (meas_records[k].entry.carrier_freq == new_word) begin
            fail($sformatf("update at sample %0d changed the words of its own sample", index));
          end
        end
        if (meas_records[k].entry.sample_count == SampleCountW'(2 * index + 1002)) begin
          seen_after = 1'b1;
          if (meas_records[k].entry.carrier_freq != new_word) begin
            fail($sformatf("update at sample %0d not applied on the next sample", index));
          end
        end
      end
    end
    if (!seen_at || !seen_after) begin
      fail($sformatf("no latch around the update at sample %0d", index));
    end
  endtask

  // Checks that do not rely on the model
  task automatic check_phase_one();
    real aligned;
    real absent;
    real early_power = 0.0;
    real late_power = 0.0;
    int  superseded = 0;
    bit  stopped_late = 1'b0;

    // Wait for the reader to drain
    repeat (2000) @(negedge clk);

    aligned = mean_prompt_power(0, 1);
    absent  = mean_prompt_power(7, 1);
    $display("[corr_lane] prompt power per ms: aligned %0.0f, absent PRN %0.0f", aligned, absent);
    if (aligned < 25.0 * absent) begin
      fail("aligned prompt power is not well above an absent PRN");
    end
    for (int k = 0; k < read_dumps[2].size(); k++) begin
      early_power += power(read_dumps[2][k].early, 1);
      late_power += power(read_dumps[2][k].late, 1);
    end
    if (early_power < 4.0 * late_power) begin
      fail("early tap is not stronger with the replica a quarter chip behind");
    end

    // Reassigned slots: a superseded dump, then the new assignment
    for (int s = 8; s <= 10; s++) begin
      bit found = 1'b0;
      for (int k = 0; k < read_dumps[s].size(); k++) begin
        if (read_dumps[s][k].superseded && k + 1 < read_dumps[s].size()) begin
          dump_t next = read_dumps[s][k+1];
          superseded++;
          if (next.assignment != read_dumps[s][k].assignment + 8'd1 || next.partial) begin
            fail($sformatf(
                 "slot %0d: dump after a superseded one has assignment %0d", s, next.assignment));
          end
          found = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf("slot %0d: no superseded dump followed by the new assignment", s));
      end
    end
    for (int k = 0; k < read_dumps[11].size(); k++) begin
      if (read_dumps[11][k].superseded && k + 1 != read_dumps[11].size()) begin
        stopped_late = 1'b1;
      end
    end
    if (read_dumps[11].size() == 0 || !read_dumps[11][read_dumps[11].size()-1].superseded ||
        stopped_late) begin
      fail("stopped slot did not end with one superseded dump");
    end
    if (model.updates_dropped == 0 || model.updates_applied < 10) begin
      fail($sformatf(
           "too few updates exercised: %0d applied, %0d dropped",
           model.updates_applied,
           model.updates_dropped
           ));
    end
    $display(
        "[corr_lane] phase one: %0d dumps, %0d superseded checked, %0d updates applied, %0d dropped, %0d saturations",
        dumps_checked, superseded, model.updates_applied, model.updates_dropped, model.saturations);
  endtask

  // Reset in mid-tracking, then close all 12 slots on the same sample
  task automatic reset_and_align();
    chan_cfg_t cfg;
    logic [GenW-1:0] gen;
    longint start;
    longint phase;
    int checked = 0;

    $display("[corr_lane] reset in mid-tracking");
    @(negedge clk);
    reset_at = cyc + 5;
    release_at = cyc + 13;
    start = next_index + 60;

    // An update during reset is refused, one in the first clock after it is taken
    schedule_update('{reset_at + 3,
                    '{
                        channel: ChanW'(LaneUnderTest * Slots),
                        assignment: 8'd1,
                        stop: 1'b0,
                        apply_sample: 32'(2 * (start + 1000) + 1000),
                        carrier_freq: 32'd99999999,
                        code_rate: NominalCodeRate,
                        default: '0
                    }
                    });
    schedule_update('{release_at,
                    '{
                        channel: ChanW'(LaneUnderTest * Slots + 1),
                        assignment: 8'd1,
                        stop: 1'b0,
                        apply_sample: 32'(2 * (start + 2000) + 1000),
                        carrier_freq: signal_carrier[1] + 32'd700,
                        code_rate: NominalCodeRate,
                        default: '0
                    }
                    });
    wait_cycle(release_at - 1);
    phase_two = 1'b1;
    loop_slots = 12'hffc;
    phase = (longint'(900) << 32) + 32'h1234_5678;
    for (int s = 0; s < Slots; s++) begin
      int signal = s % 4;
      cfg = make_cfg(
          (signal_prn[signal] + 5 * (s / 4)) % 32,
          DumpLen1,
          spacing_e'(s % 4),
          s + 1,
          16 - s,
          start,
          signal_carrier[signal] + 32'(s * 1000),
          NominalCodeRate,
          phase
      );
      truth_carrier_freq[s] = cfg.carrier_freq;
      truth_code_rate[s] = NominalCodeRate;
      commit_at(s, cfg, release_at, gen);
    end
    for (int ms = 1; ms <= 6; ms++) begin
      wait_index(start + longint'(ms * SamplesPerMs));
      $display("[corr_lane] aligned ms %0d: %0d dumps, %0d pushes, %0d errors", ms, dumps_checked,
               pushes_seen, errors);
    end
    repeat (2000) @(negedge clk);
    foreach (close_counts[sample]) begin
      checked++;
      if (close_counts[sample] != Slots) begin
        fail($sformatf(
             "%0d dumps closed on sample count %0d, expected 12", close_counts[sample], sample));
      end
    end
    if (checked < 5) begin
      fail($sformatf("only %0d common closing samples", checked));
    end
    $display("[corr_lane] aligned slots: %0d closing samples with 12 dumps each", checked);
  endtask

  // Dumps of one slot and assignment after a close sample, in read order
  function automatic int regular_dumps(int slot, longint after, int length, int edge_phase,
                                       int step, output int others);
    int matching = 0;
    others = 0;
    foreach (read_dumps[slot][k]) begin
      dump_t d = read_dumps[slot][k];
      if (longint'(d.close_sample) > after && !d.partial && !d.superseded) begin
        if (int'(d.length_ms) == length &&
            ((int'(d.epoch_phase) - edge_phase + 20) % 20) % step == 0) begin
          matching++;
        end else begin
          others++;
          $display("[corr_lane]   slot %0d dump at sample %0d: %0d ms, epoch phase %0d", slot,
                   d.close_sample, d.length_ms, d.epoch_phase);
        end
      end
    end
    return matching;
  endfunction

  // Bit sync and weak-signal intervals from the loop stand-in's updates, and a
  // coherent-length commit that waits for a bit edge
  task automatic bit_edge_events();
    chan_cfg_t cfg;
    logic [GenW-1:0] length_gen;
    longint length_sample;
    longint weak_sample;
    longint reassign_sample;
    longint stale_sample;
    logic [AssignW-1:0] old_assignment;
    int dropped_before;
    int new_dumps;
    int matching, others;
    bit found = 1'b0;

    $display("[corr_lane] bit sync, coherent-length commit and weak-signal intervals");
    loop_bit_edge[4] = 7;
    loop_bit_edge[5] = 13;
    loop_bit_sync[4] = 1'b1;
    loop_bit_sync[5] = 1'b1;
    wait_index(next_index + 6 * SamplesPerMs);

    // Slot 4 goes to 4 ms dumps, which must wait for a bit edge
    @(negedge clk);
    cfg = model.cfg[4];
    cfg.dump_len = DumpLen4;
    commit_at(4, cfg, cyc + 1, length_gen);
    wait_index(next_index + 40 * SamplesPerMs);
    foreach (apply_events[k]) begin
      if (apply_events[k].slot == 4 && apply_events[k].generation == length_gen) begin
        length_sample = 2 * apply_events[k].index + 1000;
        found = 1'b1;
      end
    end
    if (!found) begin
      fail("coherent-length commit never applied");
    end else begin
      foreach (read_dumps[4][k]) begin
        if (longint'(read_dumps[4][k].close_sample) == length_sample &&
            read_dumps[4][k].epoch_phase != 5'd7) begin
          fail($sformatf(
               "coherent-length commit applied at epoch phase %0d, bit edge 7",
               read_dumps[4][k].epoch_phase
               ));
        end
      end
      matching = regular_dumps(4, length_sample, 4, 7, 4, others);
      $display("[corr_lane] slot 4: length commit at sample %0d, then %0d 4 ms dumps on bit edges",
               length_sample, matching);
      if (matching < 3 || others != 0) fail("4 ms dumps not aligned to the bit edges");
    end

    // Slot 5 goes to 20 ms weak-signal dumps on its bit edges
    weak_sample  = 2 * next_index + 1000;
    loop_weak[5] = 1'b1;
    wait_index(next_index + 70 * SamplesPerMs);
    matching = regular_dumps(5, weak_sample + 4 * SamplesPerMs, 20, 13, 20, others);
    $display("[corr_lane] slot 5: %0d 20 ms dumps closing on bit edges, %0d others", matching,
             others);
    if (matching < 2 || others > 1) fail("weak-signal dumps not 20 ms on bit edges");

    // Reassign slot 5 in weak-signal mode. The old assignment's updates keep
    // weak mode and bit sync, and one of them is due after the restart.
    old_assignment = model.assignment[5];
    loop_mode_assignment[5] = old_assignment;
    loop_mode_kept[5] = 1'b1;
    @(negedge clk);
    cfg = model.cfg[5];
    cfg.prn = cfg.prn + 5'd1;
    cfg.start_sample = 32'(next_index + 100);
    reassign_sample = 2 * next_index + 1000;
    commit(5, cfg);
    while (model.assignment[5] == old_assignment || model.mode[5] != lane_model::ModeRunning) begin
      @(negedge clk);
    end
    dropped_before = model.updates_dropped;
    stale_sample   = 2 * (next_index + 200) + 1000;
    schedule_update('{cyc + 2,
                    '{
                        channel: ChanW'(LaneUnderTest * Slots + 5),
                        assignment: old_assignment,
                        stop: 1'b0,
                        apply_sample: 32'(stale_sample),
                        carrier_freq: truth_carrier_freq[5],
                        code_rate: truth_code_rate[5],
                        bit_sync: 1'b1,
                        bit_edge: 5'd13,
                        weak_mode: 1'b1,
                        default: '0
                    }
                    });
    wait_index(next_index + 30 * SamplesPerMs);
    if (model.updates_dropped == dropped_before) fail("stale weak-signal update not dropped");

    // Every dump of the new assignment runs 1 ms, the first one with the fold
    new_dumps = 0;
    foreach (read_dumps[5][k]) begin
      dump_t d = read_dumps[5][k];
      if (d.assignment == old_assignment || d.superseded) continue;
      new_dumps++;
      if (int'(d.length_ms) > 2) begin
        fail($sformatf(
             "reassigned slot 5 closed a %0d ms dump at sample %0d", d.length_ms, d.close_sample));
      end
    end
    matching = regular_dumps(5, reassign_sample + 4 * SamplesPerMs, 1, 0, 1, others);
    $display(
        "[corr_lane] slot 5 after reassignment in weak-signal mode: %0d dumps, %0d 1 ms, %0d others",
        new_dumps, matching, others);
    if (new_dumps < 20 || matching < 20 || others != 0)
      fail("reassigned slot kept weak-signal intervals");
    if (model.bit_sync[5] || model.weak_mode[5]) fail("reassigned slot kept bit sync");
    loop_bit_sync[5] = 1'b0;
    loop_weak[5] = 1'b0;
    loop_mode_kept[5] = 1'b0;

    // Return slot 4 to 1 ms dumps, which again waits for a bit edge
    loop_bit_sync = '0;
    @(negedge clk);
    cfg = model.cfg[4];
    cfg.dump_len = DumpLen1;
    commit(4, cfg);
    wait_index(next_index + 25 * SamplesPerMs);
    if (model.cfg[4].dump_len != DumpLen1) fail("slot 4 did not return to 1 ms dumps");
  endtask

  // Eight slots 1/64 chip apart on one signal: the prompt sum must fall at every step
  task automatic soft_edge_sweep();
    localparam int Steps = 8;
    chan_cfg_t cfg;
    longint start;
    real magnitude[Steps];
    int assignment[Steps];

    $display("[corr_lane] soft replica: 8 slots 1/64 chip apart");
    @(negedge clk);
    generator.noise_sigma = 1.5;
    loop_slots = '0;
    start = next_index + SamplesPerMs + 800;
    for (int k = 0; k < Steps; k++) begin
      cfg = make_cfg(
          signal_prn[0],
          DumpLen1,
          Spacing1,
          16,
          16,
          start,
          signal_carrier[0],
          signal_code[0],
          aligned_phase(
              0, start, longint'(Steps + k) << 26)
      );
      cfg.reload = 1'b1;
      assignment[k] = int'(model.assignment[k]) + 1;
      commit(k, cfg);
    end
    wait_index(start + 7 * SamplesPerMs);
    repeat (2000) @(negedge clk);

    // Sum the first four regular dumps of the new assignment
    for (int k = 0; k < Steps; k++) begin
      int used = 0;
      magnitude[k] = 0.0;
      for (int j = 0; j < read_dumps[k].size(); j++) begin
        dump_t d;
        d = read_dumps[k][j];
        if (int'(d.assignment) == assignment[k] && d.epoch_count > 2 && used < 4) begin
          magnitude[k] += $sqrt(power(d.prompt, int'(d.length_ms)));
          used++;
        end
      end
      if (used < 4) begin
        magnitude[k] = 0.0;
      end
      $display("[corr_lane] offset %0d/64 chip: prompt magnitude %0.1f", Steps + k, magnitude[k]);
      if (magnitude[k] == 0.0) begin
        fail($sformatf("no dumps at offset %0d/64 chip", Steps + k));
      end else if (k > 0 && magnitude[k] >= magnitude[k-1]) begin
        fail($sformatf(
             "prompt sum does not fall from offset %0d/64 to %0d/64 chip", Steps + k - 1, Steps + k
             ));
      end
    end
  endtask

  // Entries latched while no slot has been assigned since the last reset
  bit idle_capture = 1'b0;
  meas_entry_t idle_entries[$];

  always @(posedge clk) begin
    if (rst_n && idle_capture && meas_valid) begin
      idle_entries.push_back(meas_entry);
    end
  end

  // Reset clears every slot register (prn is part of cfg), so a latch before any
  // assignment shows prn 0, generation 0, assignment 0 and an inactive entry
  task automatic reset_idle_latch();
    longint first;
    int seen[Slots];

    $display("[corr_lane] reset, then a measurement latch before any assignment");
    @(negedge clk);
    reset_at   = cyc + 5;
    release_at = cyc + 13;
    wait_cycle(reset_at + 1);
    first = next_index;
    for (longint i = first; i < first + 4; i++) begin
      meas_at[i] = 1'b1;
    end
    if (copy_queue.size() != 0 || pending_valid != '0) begin
      fail("a bank is pending across the idle reset");
    end
    idle_entries.delete();
    idle_capture = 1'b1;
    wait_index(first + 6);
    repeat (40) @(negedge clk);
    idle_capture = 1'b0;
    foreach (seen[s]) begin
      seen[s] = 0;
    end
    foreach (idle_entries[k]) begin
      meas_entry_t entry;
      int s;
      entry = idle_entries[k];
      s = int'(entry.channel) - LaneUnderTest * Slots;
      if (s < 0 || s >= Slots) begin
        fail($sformatf("idle latch: channel %0d outside the lane", entry.channel));
        continue;
      end
      seen[s]++;
      if (entry.prn !== '0 || entry.generation !== '0 || entry.assignment !== '0 ||
          entry.active !== 1'b0 || entry.code_chip !== '0 || entry.code_frac_1024 !== '0 ||
          entry.code_epochs !== '0 || entry.carrier_phase_1024 !== '0 ||
          entry.carrier_freq !== '0 || entry.code_rate !== '0) begin
        fail($sformatf(
             "idle latch: slot %0d prn %0d generation %0d assignment %0d active %0b, expected 0",
             s,
             entry.prn,
             entry.generation,
             entry.assignment,
             entry.active
             ));
      end
    end
    foreach (seen[s]) begin
      if (seen[s] == 0) begin
        fail($sformatf("idle latch: no entry for slot %0d", s));
      end
    end
    $display("[corr_lane] idle latch after reset: %0d entries checked", idle_entries.size());
  endtask

  task automatic finish_test();
    int left = 0;
    for (int s = 0; s < Slots; s++) begin
      left += expected_dumps[s].size();
    end
    if (left != 0 || expected_meas.size() != 0 || expected_push.size() != 0) begin
      fail($sformatf("%0d dumps never read", left));
    end
    if (sweep_passed != 12) begin
      fail("commit sweep incomplete");
    end
    $display("[corr_lane] %0d dumps, %0d measurement entries and %0d applies checked bit-exactly",
             dumps_checked, meas_checked, applies_checked);
    $display("[corr_lane] %0d updates applied, %0d dropped, %0d restarts, %0d saturations",
             model.updates_applied, model.updates_dropped, model.restarts, model.saturations);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

endmodule
