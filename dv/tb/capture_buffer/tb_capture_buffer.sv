// Capture buffer unit testbench

module tb_capture_buffer;
  import bul_pkg::*;

  localparam int WatchdogCycles = 5_000_000;
  localparam int BlockSamples = 2048;
  localparam int SegmentSamples = 16384;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic acq_valid = 1'b0;
  acq_sample_t acq_sample = '0;
  logic acq_block_start = 1'b0;
  logic [MsW-1:0] acq_ms = '0;
  region_cfg_t [NumRegions-1:0] region_cfg = '0;
  logic region_cmd_valid = 1'b0;
  logic [RegionW-1:0] region_cmd_region = '0;
  region_cmd_e region_cmd = RegionCmdNone;
  region_status_t [NumRegions-1:0] region_status;
  logic [NumRegions-1:0] capture_done;
  logic [NumRegions-1:0] capture_refused;
  logic acquire_valid = 1'b0;
  logic [RegionW-1:0] acquire_region = '0;
  logic acquire_ok;
  logic release_valid = 1'b0;
  logic [RegionW-1:0] release_region = '0;
  logic [1:0] read_req_valid = '0;
  logic [1:0] read_req_ready;
  logic [1:0][RegionW-1:0] read_req_region = '0;
  logic [1:0][BufferAddrW-1:0] read_req_offset = '0;
  logic [1:0][BufferLenW-1:0] read_req_length = '0;
  logic [1:0] read_valid;
  logic [1:0] read_ready = '0;
  acq_sample_t [1:0] read_sample;
  logic [1:0] read_last;
  logic dma_req_valid = 1'b0;
  logic dma_req_ready;
  logic [RegionW-1:0] dma_req_region = '0;
  logic [WordAddrW-1:0] dma_req_word_offset = '0;
  logic [WordAddrW:0] dma_req_words = '0;
  logic dma_valid;
  logic dma_ready = 1'b0;
  logic [AxiDataW-1:0] dma_data;
  logic dma_last;

  always #5 clk = ~clk;

  bul_capture_buffer dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .acq_valid_i          (acq_valid),
      .acq_sample_i         (acq_sample),
      .acq_block_start_i    (acq_block_start),
      .acq_ms_i             (acq_ms),
      .region_cfg_i         (region_cfg),
      .region_cmd_valid_i   (region_cmd_valid),
      .region_cmd_region_i  (region_cmd_region),
      .region_cmd_i         (region_cmd),
      .region_status_o      (region_status),
      .capture_done_o       (capture_done),
      .capture_refused_o    (capture_refused),
      .acquire_valid_i      (acquire_valid),
      .acquire_region_i     (acquire_region),
      .acquire_ok_o         (acquire_ok),
      .release_valid_i      (release_valid),
      .release_region_i     (release_region),
      .read_req_valid_i     (read_req_valid),
      .read_req_ready_o     (read_req_ready),
      .read_req_region_i    (read_req_region),
      .read_req_offset_i    (read_req_offset),
      .read_req_length_i    (read_req_length),
      .read_valid_o         (read_valid),
      .read_ready_i         (read_ready),
      .read_sample_o        (read_sample),
      .read_last_o          (read_last),
      .dma_req_valid_i      (dma_req_valid),
      .dma_req_ready_o      (dma_req_ready),
      .dma_req_region_i     (dma_req_region),
      .dma_req_word_offset_i(dma_req_word_offset),
      .dma_req_words_i      (dma_req_words),
      .dma_valid_o          (dma_valid),
      .dma_ready_i          (dma_ready),
      .dma_data_o           (dma_data),
      .dma_last_o           (dma_last)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the documented region table and writer
  // ---------------------------------------------------------------------------
  typedef struct {
    region_state_e state;
    int owners;
    bit refused;
    bit ring;
    bit started;
    bit freeze;
    bit wrapped;
    bit finish_pending;
    int pointer;
    int first;
    int num;
    bit [15:0] mask;
    bit [31:0] start_ms;
    bit [31:0] first_ms;
    bit [31:0] block_ms;
    bit [31:0] time_tag;
    int wrap;
  } model_region_t;

  model_region_t m[NumRegions];
  bit m_in_block;
  int m_position;
  bit [63:0] m_word;
  bit [63:0] memory[int];
  bit [3:0] m_done;
  bit [3:0] m_refused;

  longint cycle = 0;
  int errors = 0;
  int done_count[NumRegions];
  longint done_cycle[NumRegions];
  longint final_sample_cycle[NumRegions];

  function automatic bit [15:0] segment_set(int first, int num);
    bit [15:0] mask = '0;
    for (int k = 0; k < num; k++) mask[(first+k)%16] = 1'b1;
    return mask;
  endfunction

  function automatic void model_reset();
    foreach (m[r]) begin
      m[r].state = RegionIdle;
      m[r].owners = 0;
      m[r].refused = 0;
      m[r].ring = 0;
      m[r].started = 0;
      m[r].freeze = 0;
      m[r].wrapped = 0;
      m[r].finish_pending = 0;
      m[r].pointer = 0;
      m[r].first = 0;
      m[r].num = 1;
      m[r].mask = '0;
      m[r].start_ms = '0;
      m[r].first_ms = '0;
      m[r].block_ms = '0;
      m[r].time_tag = '0;
      m[r].wrap = 0;
    end
    m_in_block = 0;
    m_position = 0;
    m_done = '0;
    m_refused = '0;
  endfunction

  function automatic bit model_acquire_ok();
    int a;
    if (!acquire_valid) return 0;
    a = int'(acquire_region);
    if (!(m[a].state == RegionValid || m[a].state == RegionOwned)) return 0;
    if (m[a].owners >= 7) return 0;
    foreach (m[r]) if (m[r].state == RegionCapturing && (m[r].mask & m[a].mask) != 0) return 0;
    return 1;
  endfunction

  function automatic void model_step();
    bit ok;
    bit capture_cmd;
    bit freeze_cmd;
    bit refuse;
    bit accept;
    int c;
    int cfirst;
    int cnum;
    bit [15:0] cmask;
    bit [3:0] hit;
    bit [3:0] clear;
    bit block_start;
    bit word_done;
    bit block_end;
    int position;

    ok = model_acquire_ok();
    capture_cmd = region_cmd_valid && (region_cmd == RegionCmdSnapshot || region_cmd == RegionCmdRing);
    freeze_cmd = region_cmd_valid && region_cmd == RegionCmdFreeze;
    c = int'(region_cmd_region);
    cfirst = int'(region_cfg[c].first_segment);
    cnum = int'(region_cfg[c].num_segments);
    cmask = segment_set(cfirst, (cnum > 16) ? 0 : cnum);
    refuse = 0;
    if (capture_cmd) begin
      if (cnum < 1 || cnum > 16) refuse = 1;
      if (m[c].state == RegionOwned) refuse = 1;
      foreach (m[r]) if (m[r].state == RegionOwned && (m[r].mask & cmask) != 0) refuse = 1;
      if (ok && (int'(acquire_region) == c || (m[acquire_region].mask & cmask) != 0)) refuse = 1;
    end
    accept = capture_cmd && !refuse;
    foreach (m[r]) begin
      clear[r] = accept && r != c && (m[r].state == RegionCapturing || m[r].state == RegionValid) &&
          (m[r].mask & cmask) != 0;
      hit[r] = (accept && r == c) || clear[r];
      if (clear[r]) count_cleared++;
    end
    if (accept) count_accepted++;
    if (refuse) count_refused++;

    // Writer
    block_start = acq_valid && acq_block_start;
    word_done   = 0;
    block_end   = 0;
    if (acq_valid) begin
      position = acq_block_start ? 0 : m_position;
      if ((acq_block_start || m_in_block) && position < BlockSamples) begin
        m_word[4*(position%16)+:4] = acq_sample;
        word_done = (position % 16) == 15;
        block_end = position == BlockSamples - 1;
        m_in_block = 1;
        m_position = position + 1;
      end
    end

    m_done = '0;
    m_refused = '0;
    if (capture_cmd && refuse) begin
      m_refused[c] = 1'b1;
      m[c].refused = 1'b1;
    end

    foreach (m[r]) begin
      bit freeze_now;
      bit start_now;
      bit write_now;
      bit final_word;
      bit acquire_here;
      bit release_here;
      int last_word;
      freeze_now = freeze_cmd && c == r && m[r].state == RegionCapturing && m[r].ring;
      start_now = block_start && m[r].state == RegionCapturing && !m[r].started &&
          (m[r].ring || $signed(acq_ms - m[r].start_ms) >= 0);
      write_now = word_done && m[r].started;
      last_word = m[r].num * 1024 - 1;
      final_word = write_now && (m[r].ring ? (block_end && (m[r].freeze || freeze_now)) :
          m[r].pointer == last_word);
      acquire_here = ok && int'(acquire_region) == r;
      release_here = release_valid && int'(release_region) == r && m[r].owners != 0;
      if (write_now && !hit[r]) begin
        memory[((m[r].first+m[r].pointer/1024)%16)*1024+m[r].pointer%1024] = m_word;
      end
      if (final_word && !hit[r]) final_sample_cycle[r] = cycle;
      if (accept && r == c) begin
        m[r].state = RegionCapturing;
        m[r].mask = cmask;
        m[r].first = cfirst;
        m[r].num = cnum;
        m[r].start_ms = region_cfg[r].start_ms;
        m[r].ring = region_cmd == RegionCmdRing;
        m[r].started = 0;
        m[r].freeze = 0;
        m[r].wrapped = 0;
        m[r].refused = 0;
        m[r].pointer = 0;
      end else if (clear[r]) begin
        m[r].state   = RegionIdle;
        m[r].started = 0;
        m[r].freeze  = 0;
      end else if (m[r].finish_pending) begin
        m[r].state = RegionValid;
        m_done[r]  = 1'b1;
        count_done++;
        if (m[r].ring && m[r].wrapped) begin
          m[r].time_tag = m[r].block_ms - (8 * m[r].num - 1);
          m[r].wrap = m[r].pointer * 16;
        end else begin
          m[r].time_tag = m[r].first_ms;
          m[r].wrap = 0;
        end
      end else if (m[r].state == RegionCapturing) begin
        if (freeze_now) begin
          m[r].freeze  = 1;
          m[r].refused = 0;
        end
        if (start_now) begin
          m[r].started  = 1;
          m[r].first_ms = acq_ms;
        end
        if (block_start) m[r].block_ms = acq_ms;
        if (write_now) begin
          if (m[r].pointer == last_word) m[r].wrapped = 1;
          m[r].pointer = (m[r].pointer == last_word) ? 0 : m[r].pointer + 1;
          if (final_word) m[r].started = 0;
        end
      end else begin
        m[r].owners = m[r].owners + int'(acquire_here) - int'(release_here);
        if (acquire_here) m[r].state = RegionOwned;
        else if (release_here && m[r].owners == 0) m[r].state = RegionValid;
      end
      m[r].finish_pending = final_word && !hit[r];
    end
  endfunction

  // Compare the visible state with the model, then step it
  typedef struct {
    int first;
    int num;
    int start;
    int length;
    int taken;
  } stream_t;

  stream_t read_streams[2][$];
  stream_t dma_streams[$];
  int read_checked[2];
  int read_unknown[2];
  int dma_checked;
  int dma_unknown;
  longint read_first_cycle[2];
  longint read_accept_cycle[2];
  longint read_last_cycle[2];
  int acquire_grants;
  int acquire_refusals;
  int count_accepted;
  int count_refused;
  int count_cleared;
  int count_done;

  function automatic void check_visible();
    foreach (m[r]) begin
      if (region_status[r].state != m[r].state || int'(region_status[r].owners) != m[r].owners ||
          region_status[r].time_tag_ms != m[r].time_tag ||
          int'(region_status[r].wrap_offset) != m[r].wrap ||
          region_status[r].refused != m[r].refused) begin
        if (errors < 30)
          $display(
              "ERROR: cycle %0d region %0d status %s/%0d/%0d/%0d/%0d, model %s/%0d/%0d/%0d/%0d",
              cycle,
              r,
              region_status[r].state.name(),
              region_status[r].owners,
              region_status[r].time_tag_ms,
              region_status[r].wrap_offset,
              region_status[r].refused,
              m[r].state.name(),
              m[r].owners,
              m[r].time_tag,
              m[r].wrap,
              m[r].refused
          );
        errors++;
      end
    end
    if (capture_done != m_done || capture_refused != m_refused) begin
      $display("ERROR: cycle %0d done %b refused %b, model %b %b", cycle, capture_done,
               capture_refused, m_done, m_refused);
      errors++;
    end
    if (acquire_valid && acquire_ok != model_acquire_ok()) begin
      $display("ERROR: cycle %0d acquire of region %0d answered %0d, model %0d", cycle,
               acquire_region, acquire_ok, model_acquire_ok());
      errors++;
    end
    if (!acquire_valid && acquire_ok) begin
      $display("ERROR: cycle %0d acquire_ok without a request", cycle);
      errors++;
    end
    if (acquire_valid) begin
      if (acquire_ok) acquire_grants++;
      else acquire_refusals++;
    end
  endfunction

  function automatic int sample_at(int first, int num, int position, output bit known);
    int word;
    int key;
    word  = position / 16;
    key   = ((first + word / 1024) % 16) * 1024 + word % 1024;
    known = memory.exists(key);
    return known ? int'(memory[key][4*(position%16)+:4]) : 0;
  endfunction

  function automatic void check_streams();
    for (int p = 0; p < 2; p++) begin
      if (read_req_valid[p] && read_req_ready[p]) begin
        stream_t s;
        int a;
        a = int'(read_req_region[p]);
        s.first = m[a].first;
        s.num = m[a].num;
        s.start = (m[a].wrap + int'(read_req_offset[p])) % (m[a].num * SegmentSamples);
        s.length = int'(read_req_length[p]);
        s.taken = 0;
        read_streams[p].push_back(s);
        read_accept_cycle[p] = cycle;
      end
      if (read_valid[p] && read_ready[p]) begin
        if (read_streams[p].size() == 0) begin
          $display("ERROR: cycle %0d port %0d sample without a request", cycle, p);
          errors++;
        end else begin
          bit known;
          int expected;
          int position;
          stream_t s;
          s = read_streams[p][0];
          position = (s.start + s.taken) % (s.num * SegmentSamples);
          expected = sample_at(s.first, s.num, position, known);
          if (known && expected != int'(read_sample[p])) begin
            if (errors < 30)
              $display(
                  "ERROR: cycle %0d port %0d sample %0d at %0d is %h, expected %h",
                  cycle,
                  p,
                  s.taken,
                  position,
                  read_sample[p],
                  expected
              );
            errors++;
          end
          if (read_last[p] != (s.taken == s.length - 1)) begin
            $display("ERROR: cycle %0d port %0d last %0d on sample %0d of %0d", cycle, p,
                     read_last[p], s.taken, s.length);
            errors++;
          end
          if (known) read_checked[p]++;
          else read_unknown[p]++;
          if (s.taken == 0) read_first_cycle[p] = cycle;
          read_last_cycle[p] = cycle;
          read_streams[p][0].taken++;
          if (read_streams[p][0].taken == s.length) void'(read_streams[p].pop_front());
        end
      end
    end
    if (dma_req_valid && dma_req_ready) begin
      stream_t s;
      int a;
      a = int'(dma_req_region);
      s.first = m[a].first;
      s.num = m[a].num;
      s.start = (m[a].wrap / 16 + int'(dma_req_word_offset)) % (m[a].num * 1024);
      s.length = int'(dma_req_words);
      s.taken = 0;
      dma_streams.push_back(s);
    end
    if (dma_valid && dma_ready) begin
      if (dma_streams.size() == 0) begin
        $display("ERROR: cycle %0d DMA word without a request", cycle);
        errors++;
      end else begin
        stream_t s;
        int word;
        int key;
        s = dma_streams[0];
        word = (s.start + s.taken) % (s.num * 1024);
        key = ((s.first + word / 1024) % 16) * 1024 + word % 1024;
        if (memory.exists(key)) begin
          if (memory[key] != dma_data) begin
            if (errors < 30)
              $display(
                  "ERROR: cycle %0d DMA word %0d is %h, expected %h",
                  cycle,
                  s.taken,
                  dma_data,
                  memory[key]
              );
            errors++;
          end
          dma_checked++;
        end else begin
          dma_unknown++;
        end
        if (dma_last != (s.taken == s.length - 1)) begin
          $display("ERROR: cycle %0d DMA last %0d on word %0d of %0d", cycle, dma_last, s.taken,
                   s.length);
          errors++;
        end
        dma_streams[0].taken++;
        if (dma_streams[0].taken == s.length) void'(dma_streams.pop_front());
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_reset();
      read_streams[0].delete();
      read_streams[1].delete();
      dma_streams.delete();
      if (read_req_ready != '0 || dma_req_ready || read_valid != '0 || dma_valid || acquire_ok) begin
        $display("ERROR: cycle %0d port active in reset", cycle);
        errors++;
      end
    end else begin
      check_visible();
      check_streams();
      foreach (m[r]) begin
        if (capture_done[r]) begin
          done_count[r]++;
          done_cycle[r] = cycle;
        end
      end
      model_step();
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Commands tied to a sample position, for same-clock corner cases
  bit hook_armed = 1'b0;
  int hook_index;
  int hook_delay;
  int hook_region;
  region_cmd_e hook_cmd;
  bit hook_acquire;
  bit [MsW-1:0] hook_ms;
  event hook_fired;

  task automatic drive_hook();
    region_cmd_valid = hook_cmd != RegionCmdNone;
    region_cmd_region = RegionW'(hook_region);
    region_cmd = hook_cmd;
    acquire_valid = hook_acquire;
    acquire_region = RegionW'(hook_region);
  endtask

  task automatic clear_hook();
    region_cmd_valid = 1'b0;
    region_cmd = RegionCmdNone;
    acquire_valid = 1'b0;
    hook_armed = 1'b0;
    ->hook_fired;
  endtask

  // Acquisition samples, one every two to four clocks, in blocks of 2,048
  initial begin
    int index;
    bit fire;
    index  = 700;
    acq_ms = 32'd5000;
    forever begin
      repeat ($urandom_range(1, 3)) @(negedge clk);
      acq_valid = 1'b1;
      acq_sample = acq_sample_t'($urandom);
      acq_block_start = index == 0;
      if (index == 0) acq_ms = acq_ms + 1;
      fire = hook_armed && index == hook_index;
      if (fire) hook_ms = acq_ms;
      if (fire && hook_delay == 0) drive_hook();
      index = (index + 1) % BlockSamples;
      @(negedge clk);
      acq_valid = 1'b0;
      acq_block_start = 1'b0;
      if (fire) begin
        if (hook_delay == 1) begin
          drive_hook();
          @(negedge clk);
        end
        clear_hook();
      end
    end
  end

  task automatic hook(int index, int delay, int region, region_cmd_e cmd, bit with_acquire);
    hook_index = index;
    hook_delay = delay;
    hook_region = region;
    hook_cmd = cmd;
    hook_acquire = with_acquire;
    hook_armed = 1'b1;
    @(hook_fired);
  endtask

  // Random consumer readiness
  int read_ready_percent[2] = '{100, 100};
  int dma_ready_percent = 100;

  always @(negedge clk) begin
    for (int p = 0; p < 2; p++) read_ready[p] = $urandom_range(0, 99) < read_ready_percent[p];
    dma_ready = $urandom_range(0, 99) < dma_ready_percent;
  end

  task automatic command(int region, region_cmd_e cmd);
    @(negedge clk);
    region_cmd_valid = 1'b1;
    region_cmd_region = RegionW'(region);
    region_cmd = cmd;
    @(negedge clk);
    region_cmd_valid = 1'b0;
    region_cmd = RegionCmdNone;
  endtask

  task automatic set_region(int region, int first, int num, int start_ms);
    region_cfg[region].first_segment = SegmentW'(first);
    region_cfg[region].num_segments = (SegmentW + 1)'(num);
    region_cfg[region].start_ms = start_ms;
  endtask

  task automatic acquire(int region, output bit ok);
    @(negedge clk);
    acquire_valid  = 1'b1;
    acquire_region = RegionW'(region);
    @(posedge clk);
    ok = acquire_ok;
    @(negedge clk);
    acquire_valid = 1'b0;
  endtask

  task automatic release_region_task(int region);
    @(negedge clk);
    release_valid  = 1'b1;
    release_region = RegionW'(region);
    @(negedge clk);
    release_valid = 1'b0;
  endtask

  task automatic read_request(int port, int region, int offset, int length);
    @(negedge clk);
    read_req_valid[port]  = 1'b1;
    read_req_region[port] = RegionW'(region);
    read_req_offset[port] = BufferAddrW'(offset);
    read_req_length[port] = BufferLenW'(length);
    do @(posedge clk); while (!read_req_ready[port]);
    @(negedge clk);
    read_req_valid[port] = 1'b0;
  endtask

  task automatic dma_request(int region, int offset, int words);
    @(negedge clk);
    dma_req_valid = 1'b1;
    dma_req_region = RegionW'(region);
    dma_req_word_offset = WordAddrW'(offset);
    dma_req_words = (WordAddrW + 1)'(words);
    do @(posedge clk); while (!dma_req_ready);
    @(negedge clk);
    dma_req_valid = 1'b0;
  endtask

  task automatic wait_done(int region, int max_cycles);
    int start_count;
    start_count = done_count[region];
    for (int n = 0; n < max_cycles && done_count[region] == start_count; n++) @(posedge clk);
    if (done_count[region] == start_count) begin
      $display("ERROR: region %0d capture not done within %0d cycles", region, max_cycles);
      errors++;
    end else if (done_cycle[region] != final_sample_cycle[region] + 2) begin
      $display("ERROR: region %0d done at cycle %0d, final sample at %0d", region,
               done_cycle[region], final_sample_cycle[region]);
      errors++;
    end
  endtask

  task automatic wait_streams_idle();
    int n;
    n = 0;
    while ((read_streams[0].size() != 0 || read_streams[1].size() != 0 ||
            dma_streams.size() != 0) && n < 400_000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 400_000) begin
      $display("ERROR: streams did not finish");
      errors++;
    end
  endtask

  task automatic wait_ms(int count);
    repeat (count) @(posedge acq_block_start);
  endtask

  task automatic random_reads(int port, int region, int requests, int max_length);
    int length;
    int region_length;
    region_length = m[region].num * SegmentSamples;
    for (int k = 0; k < requests; k++) begin
      length = $urandom_range(1, max_length);
      read_request(port, region, $urandom_range(0, region_length - 1), length);
    end
  endtask

  task automatic expect_bit(string what, bit actual, bit expected);
    if (actual != expected) begin
      $display("ERROR: %s is %0d, expected %0d", what, actual, expected);
      errors++;
    end
  endtask

  task automatic progress(string what);
    $display("cycle %0d ms %0d: %s (%0d errors, samples checked %0d/%0d, unknown %0d/%0d, DMA %0d)",
             cycle, acq_ms, what, errors, read_checked[0], read_checked[1], read_unknown[0],
             read_unknown[1], dma_checked);
  endtask

  // Random mix of operations, reading only regions the testbench owns
  int held[NumRegions];
  bit port_busy[2];
  int port_region[2];

  task automatic start_stream(int port, int region);
    int written;
    int offset;
    written = m[region].num * SegmentSamples;
    if (m[region].ring && !m[region].wrapped) written = m[region].pointer * 16;
    if (written == 0) return;
    offset = $urandom_range(0, written - 1);
    port_busy[port] = 1'b1;
    port_region[port] = region;
    fork
      begin
        read_request(port, region, offset, $urandom_range(1, written - offset));
        while (read_streams[port].size() != 0) @(posedge clk);
        port_busy[port] = 1'b0;
      end
    join_none
  endtask

  function automatic bit region_streaming(int region);
    for (int p = 0; p < 2; p++) if (port_busy[p] && port_region[p] == region) return 1;
    return 0;
  endfunction

  task automatic random_operations(int count);
    bit ok;
    int region;
    int port;
    int num;
    int operation;
    int length;
    for (int n = 0; n < count; n++) begin
      region = $urandom_range(0, NumRegions - 1);
      port = $urandom_range(0, 1);
      operation = $urandom_range(0, 13);
      length = $urandom_range(1, 300);
      case (operation)
        0: begin
          num = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 31) : $urandom_range(1, 4);
          set_region(region, $urandom_range(0, 15), num, int'(acq_ms) + $urandom_range(0, 6) - 2);
          command(region, ($urandom_range(0, 3) == 0) ? RegionCmdSnapshot : RegionCmdRing);
        end
        1, 2: command(region, RegionCmdFreeze);
        3: begin
          if (held[region] == 0) begin
            acquire(region, ok);
            if (ok) held[region]++;
          end
        end
        4, 5, 6: begin
          if (held[region] > 0 && !region_streaming(region)) begin
            release_region_task(region);
            held[region]--;
          end
        end
        7, 8: if (held[region] > 0 && !port_busy[port]) start_stream(port, region);
        9: begin
          if (held[region] > 0 && dma_streams.size() == 0 && !dma_req_valid) begin
            dma_request(region, $urandom_range(0, m[region].num * 1024 - 1), length);
          end
        end
        default: repeat ($urandom_range(1, 3000)) @(negedge clk);
      endcase
      read_ready_percent = '{$urandom_range(30, 100), $urandom_range(30, 100)};
      dma_ready_percent  = $urandom_range(30, 100);
      if (n % 500 == 499) progress($sformatf("%0d random operations", n + 1));
    end
    while (port_busy[0] || port_busy[1]) @(posedge clk);
    wait_streams_idle();
    for (int r = 0; r < NumRegions; r++) begin
      while (held[r] > 0) begin
        release_region_task(r);
        held[r]--;
      end
    end
    $display("random operations: %0d captures accepted, %0d refused, %0d regions dropped, %0d done",
             count_accepted, count_refused, count_cleared, count_done);
  endtask

  initial begin
    bit ok;
    int throughput_length;
    void'($urandom(2024));
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);

    // Reset release, with a command, an acquire and a DMA request in the first cycle
    set_region(0, 0, 2, 5003);
    set_region(1, 2, 3, 0);
    set_region(2, 5, 1, 0);
    set_region(3, 8, 2, 0);
    rst_n = 1'b1;
    region_cmd_valid = 1'b1;
    region_cmd_region = 2'd0;
    region_cmd = RegionCmdSnapshot;
    acquire_valid = 1'b1;
    acquire_region = 2'd1;
    dma_req_valid = 1'b1;
    dma_req_region = 2'd2;
    dma_req_word_offset = '0;
    dma_req_words = 15'd4;
    @(posedge clk);
    expect_bit("read_req_ready in the first cycle", read_req_ready[0], 1'b0);
    expect_bit("dma_req_ready in the first cycle", dma_req_ready, 1'b0);
    expect_bit("acquire_ok of an idle region", acquire_ok, 1'b0);
    @(negedge clk);
    region_cmd_valid = 1'b0;
    acquire_valid = 1'b0;
    @(posedge clk);
    expect_bit("read_req_ready in the second cycle", read_req_ready[0], 1'b1);
    expect_bit("dma_req_ready in the second cycle", dma_req_ready, 1'b1);
    @(negedge clk);
    dma_req_valid = 1'b0;
    progress("reset released, snapshot of region 0 from ms 5003 requested");

    // Start a ring and a late snapshot while the first snapshot waits
    command(1, RegionCmdRing);
    command(2, RegionCmdSnapshot);
    wait_done(2, 200_000);
    progress("late snapshot of region 2 done");
    wait_done(0, 400_000);
    progress("snapshot of region 0 done");
    if (m[0].time_tag != 5003) begin
      $display("ERROR: region 0 time tag %0d, expected 5003", m[0].time_tag);
      errors++;
    end

    // Own region 0, refuse captures that touch it and an acquire of the ring
    acquire(0, ok);
    expect_bit("acquire of valid region 0", ok, 1'b1);
    acquire(0, ok);
    expect_bit("second acquire of region 0", ok, 1'b1);
    acquire(1, ok);
    expect_bit("acquire of capturing region 1", ok, 1'b0);
    command(0, RegionCmdRing);
    set_region(3, 1, 2, 0);
    command(3, RegionCmdSnapshot);
    set_region(3, 8, 0, 0);
    command(3, RegionCmdRing);
    set_region(3, 8, 2, 0);
    repeat (2) @(posedge clk);
    progress("refusals on owned region 0 checked");

    // Read region 0 on both ports with backpressure while the ring writes
    read_ready_percent = '{70, 40};
    fork
      random_reads(0, 0, 12, 5000);
      random_reads(1, 0, 12, 3000);
    join
    wait_streams_idle();
    release_region_task(0);
    progress("random reads of region 0 done");

    // Freeze the ring after it wrapped, then read across its wrap point
    wait_ms(10);
    command(1, RegionCmdFreeze);
    wait_done(1, 100_000);
    progress("ring region 1 frozen");
    if (m[1].wrap == 0) begin
      $display("ERROR: ring region 1 did not wrap");
      errors++;
    end
    acquire(1, ok);
    expect_bit("acquire of frozen region 1", ok, 1'b1);
    acquire(0, ok);
    expect_bit("acquire of region 0", ok, 1'b1);
    read_ready_percent = '{50, 90};
    fork
      random_reads(0, 1, 10, 20000);
      random_reads(1, 1, 10, 20000);
    join
    read_request(0, 1, 3 * SegmentSamples - 100, 300);
    wait_streams_idle();
    progress("reads across the wrap point of region 1 done");

    // Stream region 1 out through DMA with backpressure
    dma_ready_percent = 60;
    dma_request(1, 100, 3000);
    dma_request(1, 3 * 1024 - 10, 40);
    wait_streams_idle();
    progress("DMA reads of region 1 done");

    // Freeze a ring before it fills its region
    command(3, RegionCmdRing);
    wait_ms(3);
    command(3, RegionCmdFreeze);
    wait_done(3, 100_000);
    progress("early freeze of region 3 done");

    // Freeze on the clock of a block-final sample and on the clock after it
    command(3, RegionCmdRing);
    wait_ms(2);
    hook(BlockSamples - 1, 0, 3, RegionCmdFreeze, 1'b0);
    wait_done(3, 100_000);
    if (m[3].block_ms != hook_ms) begin
      $display("ERROR: freeze on the final sample of ms %0d stopped after ms %0d", hook_ms,
               m[3].block_ms);
      errors++;
    end
    command(3, RegionCmdRing);
    wait_ms(2);
    hook(BlockSamples - 1, 1, 3, RegionCmdFreeze, 1'b0);
    wait_done(3, 100_000);
    if (m[3].block_ms != hook_ms + 1) begin
      $display("ERROR: freeze after the final sample of ms %0d stopped after ms %0d", hook_ms,
               m[3].block_ms);
      errors++;
    end
    progress("freezes at the block end done");

    // Snapshot on the clock of a block start begins with the next block
    set_region(3, 8, 1, 0);
    hook(0, 0, 3, RegionCmdSnapshot, 1'b0);
    wait_done(3, 200_000);
    if (m[3].time_tag != hook_ms + 1) begin
      $display("ERROR: snapshot commanded in ms %0d began at ms %0d", hook_ms, m[3].time_tag);
      errors++;
    end
    progress("snapshot commanded on a block start done");

    // An acquire in the same clock refuses a capture of the region
    hook(100, 0, 3, RegionCmdRing, 1'b1);
    @(negedge clk);
    if (m[3].state != RegionOwned || !m[3].refused) begin
      $display("ERROR: same-clock acquire and capture left region 3 %s", m[3].state.name());
      errors++;
    end
    @(negedge clk);
    acquire_valid  = 1'b1;
    acquire_region = 2'd3;
    release_valid  = 1'b1;
    release_region = 2'd3;
    @(negedge clk);
    acquire_valid = 1'b0;
    release_valid = 1'b0;
    if (m[3].owners != 1) begin
      $display("ERROR: same-clock acquire and release left %0d owners", m[3].owners);
      errors++;
    end
    release_region_task(3);

    // Seven owners at most
    for (int k = 0; k < 8; k++) begin
      acquire(3, ok);
      expect_bit($sformatf("acquire %0d of region 3", k + 1), ok, k < 7);
    end
    for (int k = 0; k < 7; k++) release_region_task(3);
    if (m[3].state != RegionValid) begin
      $display("ERROR: region 3 is %s after the last release", m[3].state.name());
      errors++;
    end
    set_region(3, 8, 2, 0);
    progress("same-clock acquire cases and owner limit done");

    // Both ports at full rate with the writer active on another segment
    command(2, RegionCmdRing);
    read_ready_percent = '{100, 100};
    throughput_length  = 40000;
    fork
      read_request(0, 1, 5000, throughput_length);
      read_request(1, 0, 7, throughput_length);
    join
    wait_streams_idle();
    for (int p = 0; p < 2; p++) begin
      if (read_last_cycle[p] - read_first_cycle[p] != throughput_length - 1) begin
        $display("ERROR: port %0d took %0d cycles for %0d samples", p,
                 read_last_cycle[p] - read_first_cycle[p] + 1, throughput_length);
        errors++;
      end
    end
    if (read_first_cycle[0] - read_accept_cycle[0] != 5) begin
      $display("ERROR: first sample %0d clocks after the request",
               read_first_cycle[0] - read_accept_cycle[0]);
      errors++;
    end
    progress("full-rate reads on both ports done");

    // Both ports on the same segment at full rate
    fork
      read_request(0, 1, 1000, throughput_length);
      read_request(1, 1, 1003, throughput_length);
    join
    wait_streams_idle();
    for (int p = 0; p < 2; p++) begin
      if (read_last_cycle[p] - read_first_cycle[p] != throughput_length - 1) begin
        $display("ERROR: port %0d took %0d cycles for %0d samples on a shared segment", p,
                 read_last_cycle[p] - read_first_cycle[p] + 1, throughput_length);
        errors++;
      end
    end
    progress("full-rate reads of one segment on both ports done");

    // Reset during a capture and during a read stream
    read_ready_percent = '{80, 80};
    fork
      read_request(0, 1, 0, 30000);
      dma_request(0, 0, 2000);
    join
    repeat (2000) @(negedge clk);
    if (read_streams[0].size() == 0 || dma_streams.size() == 0 || m[2].state != RegionCapturing)
    begin
      $display("ERROR: reset test does not hit a running stream and capture");
      errors++;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (read_valid != '0 || dma_valid) begin
      $display("ERROR: streams still valid in reset");
      errors++;
    end
    rst_n = 1'b1;
    dma_req_valid = 1'b1;
    dma_req_region = 2'd1;
    dma_req_word_offset = 14'd3;
    dma_req_words = 15'd5;
    @(posedge clk);
    expect_bit("dma_req_ready in the first cycle after reset", dma_req_ready, 1'b0);
    do @(posedge clk); while (!dma_req_ready);
    @(negedge clk);
    dma_req_valid = 1'b0;
    wait_streams_idle();
    progress("reset during capture and read stream done");

    // Capture again after reset, including a region that wraps past segment 15
    set_region(3, 14, 4, 0);
    command(0, RegionCmdSnapshot);
    command(3, RegionCmdRing);
    if (m[0].state != RegionIdle) begin
      $display("ERROR: region 0 not dropped by the overlapping ring");
      errors++;
    end
    wait_ms(2);
    command(3, RegionCmdFreeze);
    wait_done(3, 100_000);
    acquire(3, ok);
    expect_bit("acquire of region 3", ok, 1'b1);
    read_ready_percent = '{60, 60};
    fork
      read_request(0, 3, 0, 5000);
      read_request(1, 3, 2000, 2 * BlockSamples);
    join
    wait_streams_idle();
    release_region_task(3);
    progress("capture and read after reset done");

    // Read a ring region of all 16 segments from past its middle and across its wrap
    set_region(3, 5, 16, 0);
    command(3, RegionCmdRing);
    wait_ms(136);
    command(3, RegionCmdFreeze);
    wait_done(3, 400_000);
    acquire(3, ok);
    expect_bit("acquire of the whole-buffer region", ok, 1'b1);
    fork
      read_request(0, 3, BufferSamples - 3000, 5000);
      read_request(1, 3, BufferSamples / 2 + 17, 2 * BlockSamples);
    join
    wait_streams_idle();
    read_request(0, 3, BufferSamples - 2000, 100_000);
    wait_streams_idle();
    release_region_task(3);
    progress("whole-buffer region read done");

    // Random commands, acquires, releases and reads against the model
    random_operations(2000);
    progress("random operations done");

    if (read_checked[0] < 50000 || read_checked[1] < 50000 || dma_checked < 2000) begin
      $display("ERROR: too few samples compared");
      errors++;
    end
    if (count_refused < 10 || count_cleared < 5 || count_done < 15) begin
      $display("ERROR: region table coverage too low");
      errors++;
    end
    if (acquire_grants < 4 || acquire_refusals < 2) begin
      $display("ERROR: acquire coverage too low (%0d grants, %0d refusals)", acquire_grants,
               acquire_refusals);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
