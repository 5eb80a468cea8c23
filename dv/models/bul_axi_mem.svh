// AXI4 memory model

typedef struct {
  bit [3:0] id;
  bit [31:0] address;
  int beats;
  bit [63:0] data[$];
  bit [1:0] resp;
  longint due;  // clock count when the response may leave
} bul_axi_burst_t;

// One-shot error response on a matching transaction
typedef struct {
  bit is_write;
  bit [31:0] address_mask;  // address bits that must match
  bit [31:0] address;
  int skip;  // matching transactions to let through first
  bit [1:0] resp;
} bul_axi_error_rule_t;

class bul_axi_mem;
  virtual bul_axi_if vif;
  bul_dv_rng rng;

  // Sparse memory of 64-bit words
  bit [63:0] mem[bit [28:0]];

  // Behaviour
  int ready_percent = 70;  // chance of ready on each clock and channel
  int valid_percent = 80;  // chance of R and B valid on each eligible clock
  int min_latency = 2;
  int max_latency = 40;
  bit keep_after_reset = 0;  // deliver responses of transactions cut by a reset
  int b_allowed[16] = '{default: -1};  // write responses still allowed per ID, -1 for any
  bul_axi_error_rule_t error_rules[$];

  // Statistics and checks
  int protocol_errors = 0;
  int write_bursts = 0;
  int read_bursts = 0;
  int error_responses = 0;
  int max_outstanding = 0;
  longint clock = 0;
  bul_axi_burst_t write_log[$];  // completed writes, for the ring consumers
  bit log_writes = 0;

  local bul_axi_burst_t aw_queue[$];
  local bit [63:0] w_beats[$];
  local bit w_last[$];
  local bul_axi_burst_t b_pending[$];
  local bul_axi_burst_t r_pending[$];

  function new(virtual bul_axi_if vif, bit [63:0] seed);
    this.vif = vif;
    rng = new(seed);
  endfunction

  function void add_error(bit is_write, bit [1:0] resp, int skip = 0, bit [31:0] address = '0,
                          bit [31:0] address_mask = '0);
    bul_axi_error_rule_t rule;
    rule.is_write = is_write;
    rule.resp = resp;
    rule.skip = skip;
    rule.address_mask = address_mask;
    rule.address = address;
    error_rules.push_back(rule);
  endfunction

  function bit [1:0] error_for(bit is_write, bit [31:0] address);
    foreach (error_rules[i]) begin
      if (error_rules[i].is_write != is_write) continue;
      if (((error_rules[i].address ^ address) & error_rules[i].address_mask) != 0) continue;
      if (error_rules[i].skip > 0) begin
        error_rules[i].skip--;
        continue;
      end
      begin
        bit [1:0] resp;
        resp = error_rules[i].resp;
        error_rules.delete(i);
        return resp;
      end
    end
    return 2'b00;
  endfunction

  function bit [63:0] read_word(bit [31:0] address);
    if (mem.exists(address[31:3])) return mem[address[31:3]];
    return {32'hDEAD_0000 | 32'(address[31:16]), address};
  endfunction

  function void write_word(bit [31:0] address, bit [63:0] data);
    mem[address[31:3]] = data;
  endfunction

  local function void protocol_error(string message);
    protocol_errors++;
    $display("ERROR axi_mem: %s", message);
  endfunction

  local function void check_burst(string kind, bit [31:0] address, bit [7:0] len, bit [2:0] size,
                                  bit [1:0] burst, bit [3:0] cache, bit [2:0] prot);
    if (size != 3) protocol_error($sformatf("%s size %0d, expected 3", kind, size));
    if (burst != 2'b01) protocol_error($sformatf("%s burst type %0d, expected INCR", kind, burst));
    if (address[2:0] != 0)
      protocol_error($sformatf("%s address %08h not 8-byte aligned", kind, address));
    if ((address & 32'hFFF) + (32'(len) + 1) * 8 > 32'h1000)
      protocol_error($sformatf("%s address %08h length %0d crosses 4 KB", kind, address, len + 1));
    if (cache != 4'b0011) protocol_error($sformatf("%s cache %0h, expected 3", kind, cache));
    if (prot != 0) protocol_error($sformatf("%s prot %0h, expected 0", kind, prot));
  endfunction

  // Write responses of one ID held back and waiting
  function int held_responses(bit [3:0] id);
    int count = 0;
    foreach (b_pending[i]) if (b_pending[i].id == id) count++;
    return count;
  endfunction

  function int outstanding();
    return aw_queue.size() + b_pending.size() + r_pending.size();
  endfunction

  // Drop everything in flight at a reset, or keep the responses
  local function void on_reset();
    aw_queue.delete();
    w_beats.delete();
    w_last.delete();
    if (!keep_after_reset) begin
      b_pending.delete();
      r_pending.delete();
    end
  endfunction

  task run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rlast   <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    forever begin
      @(negedge vif.clk);
      clock++;
      if (!vif.rst_n) begin
        on_reset();
      end else begin
        sample_channels();
      end
      @(posedge vif.clk);
      drive_channels();
    end
  endtask

  // Record every handshake that the coming edge completes
  local int r_beat = 0;
  local function void sample_channels();
    bul_axi_burst_t burst;
    if (vif.awvalid && vif.awready) begin
      check_burst("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot);
      burst.id = vif.awid;
      burst.address = vif.awaddr;
      burst.beats = int'(vif.awlen) + 1;
      burst.data = {};
      aw_queue.push_back(burst);
    end
    if (vif.wvalid && vif.wready) begin
      if (vif.wstrb != 8'hFF) protocol_error($sformatf("write strobes %02h", vif.wstrb));
      w_beats.push_back(vif.wdata);
      w_last.push_back(vif.wlast);
    end
    if (vif.arvalid && vif.arready) begin
      check_burst("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot);
      burst.id = vif.arid;
      burst.address = vif.araddr;
      burst.beats = int'(vif.arlen) + 1;
      burst.resp = error_for(0, vif.araddr);
      if (burst.resp != 0) error_responses++;
      burst.due  = clock + rng.range(min_latency, max_latency);
      burst.data = {};
      for (int beat = 0; beat < burst.beats; beat++)
      burst.data.push_back(read_word(burst.address + 32'(beat * 8)));
      r_pending.push_back(burst);
      read_bursts++;
    end
    if (vif.bvalid && vif.bready) begin
      if (b_allowed[b_pending[b_index].id] > 0) b_allowed[b_pending[b_index].id]--;
      b_pending.delete(b_index);
    end
    if (vif.rvalid && vif.rready) begin
      r_beat++;
      if (r_beat == r_pending[0].beats) begin
        r_pending.delete(0);
        r_beat = 0;
      end
    end
    complete_writes();
    if (outstanding() > max_outstanding) max_outstanding = outstanding();
  endfunction

  // Match write data to addresses in order
  local function void complete_writes();
    while (aw_queue.size() > 0 && w_beats.size() >= aw_queue[0].beats) begin
      bul_axi_burst_t burst;
      burst = aw_queue.pop_front();
      for (int beat = 0; beat < burst.beats; beat++) begin
        bit last;
        burst.data.push_back(w_beats.pop_front());
        last = w_last.pop_front();
        if (last != (beat == burst.beats - 1))
          protocol_error(
              $sformatf(
              "WLAST %0d on beat %0d of %0d at %08h", last, beat, burst.beats, burst.address));
      end
      burst.resp = error_for(1, burst.address);
      if (burst.resp != 0) error_responses++;
      else foreach (burst.data[beat]) write_word(burst.address + 32'(beat * 8), burst.data[beat]);
      burst.due = clock + rng.range(min_latency, max_latency);
      b_pending.push_back(burst);
      write_bursts++;
      if (log_writes) write_log.push_back(burst);
    end
  endfunction

  local int b_index  = -1;
  local bit b_active = 0;

  // Drive ready and response signals for the next clock. A handshake signal is assigned only
  // when its value changes, because every nonblocking assignment from a class costs the
  // simulator a forked process, and this model is the only driver of these signals.
  local function void drive_channels();
    bit [15:0] seen;
    bit aw_ready, w_ready, ar_ready;
    if (!vif.rst_n) begin
      if (vif.awready !== 1'b0) vif.awready <= 1'b0;
      if (vif.wready !== 1'b0) vif.wready <= 1'b0;
      if (vif.arready !== 1'b0) vif.arready <= 1'b0;
      if (vif.bvalid !== 1'b0) vif.bvalid <= 1'b0;
      if (vif.rvalid !== 1'b0) vif.rvalid <= 1'b0;
      b_active = 0;
      if (!keep_after_reset) r_beat = 0;
      return;
    end

    // Draw the three ready signals in a fixed order
    aw_ready = rng.range(0, 99) < ready_percent && aw_queue.size() < 8;
    w_ready  = rng.range(0, 99) < ready_percent;
    ar_ready = rng.range(0, 99) < ready_percent && r_pending.size() < 8;
    if (vif.awready !== aw_ready) vif.awready <= aw_ready;
    if (vif.wready !== w_ready) vif.wready <= w_ready;
    if (vif.arready !== ar_ready) vif.arready <= ar_ready;

    // Hold a presented B until taken, else pick the oldest due burst of any ID
    if (!(vif.bvalid && !vif.bready) || !b_active) begin
      b_active = 0;
      b_index = -1;
      seen = '0;
      foreach (b_pending[i]) begin
        if (seen[b_pending[i].id]) continue;
        seen[b_pending[i].id] = 1;
        if (b_allowed[b_pending[i].id] == 0) continue;
        if (b_pending[i].due <= clock && rng.range(0, 99) < valid_percent) begin
          b_index = i;
          break;
        end
      end
      if (b_index >= 0) begin
        vif.bvalid <= 1'b1;
        vif.bid <= b_pending[b_index].id;
        vif.bresp <= b_pending[b_index].resp;
        b_active = 1;
      end else if (vif.bvalid !== 1'b0) begin
        vif.bvalid <= 1'b0;
      end
    end

    // Stream read beats in order
    if (!(vif.rvalid && !vif.rready)) begin
      if (r_pending.size() > 0 && r_pending[0].due <= clock && rng.range(
              0, 99
          ) < valid_percent) begin
        vif.rvalid <= 1'b1;
        vif.rid <= r_pending[0].id;
        vif.rdata <= r_pending[0].data[r_beat];
        vif.rresp <= r_pending[0].resp;
        vif.rlast <= r_beat == r_pending[0].beats - 1;
      end else if (vif.rvalid !== 1'b0) begin
        vif.rvalid <= 1'b0;
      end
    end
  endfunction
endclass
