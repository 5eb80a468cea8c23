// Tracking stimulus monitor

// One register write, with the clock in which the block performs it
typedef struct {
  longint clock;
  int segment;
  bit [15:0] address;
  bit [31:0] data;
  bit [3:0] strobe;
} bul_reg_write_t;

// Log the front-end strobes and register writes at the pins, labelled by clock
class bul_ref_track_monitor;
  virtual bul_fe_if fe_vif;
  virtual bul_axil_if axil_vif;

  longint clock = 0;
  int segment = 0;
  bit in_reset = 1;

  longint fe_edge[$];
  bit [2:0] fe_code[$];
  int fe_segment[$];
  bul_reg_write_t writes[$];
  longint reset_edges[$];
  longint release_clocks[$];  // first clock with the reset pin high
  int timing_errors = 0;

  local bit aw_seen, w_seen;
  local longint aw_edge, w_edge;
  local bit [15:0] aw_address;
  local bit [31:0] w_data;
  local bit [3:0] w_strobe;
  local bul_reg_write_t awaiting[$];
  local bit bvalid_last;

  // Return whether the slave may hold a write while a bank copy runs
  static function bit may_hold(bit [15:0] address);
    return address == 16'h0008 || (address >= 16'h0800 && address < 16'h0900)
        || (address >= 16'h1000 && address < 16'h1400) || (address >= 16'h1800 && address < 16'h1C00)
        || (address >= 16'h2000 && address < 16'h4000);
  endfunction

  function new(virtual bul_fe_if fe_vif, virtual bul_axil_if axil_vif);
    this.fe_vif   = fe_vif;
    this.axil_vif = axil_vif;
  endfunction

  // Sample in the middle of every clock; the label is the clock's number
  task run();
    forever begin
      @(negedge fe_vif.clk);
      clock++;
      if (fe_vif.rst_n !== 1'b1) begin
        if (!in_reset) begin
          segment++;
          reset_edges.push_back(clock);
        end
        in_reset = 1;
        aw_seen  = 0;
        w_seen   = 0;
        awaiting.delete();
        bvalid_last = 0;
        continue;
      end
      if (in_reset) begin
        in_reset = 0;
        release_clocks.push_back(clock);
        if (reset_edges.size() == 0) begin
          segment++;
          reset_edges.push_back(clock);
        end
      end

      // Log a front-end sample
      if (fe_vif.fe_valid === 1'b1) begin
        fe_edge.push_back(clock);
        fe_code.push_back(fe_vif.fe_sample);
        fe_segment.push_back(segment);
      end

      // Log a write as performed in the clock before its BVALID rises. Only a shadow bank
      // or COMMIT write may be held past the clock after its handshakes.
      if (axil_vif.bvalid === 1'b1 && !bvalid_last) begin
        if (awaiting.size() == 0) begin
          timing_errors++;
          $display("ERROR track_monitor: BVALID rose in clock %0d without a write", clock);
        end else begin
          bul_reg_write_t write;
          write = awaiting.pop_front();
          if (clock - 1 < write.clock || (clock - 1 > write.clock && !may_hold(
                  write.address
              ))) begin
            timing_errors++;
            $display(
                "ERROR track_monitor: BVALID of the write to %04h rose in clock %0d, expected %0d",
                write.address, clock, write.clock + 1);
          end
          write.clock = clock - 1;
          writes.push_back(write);
        end
      end
      bvalid_last = axil_vif.bvalid === 1'b1;

      // Pair write address and data
      if (axil_vif.awvalid === 1'b1 && axil_vif.awready === 1'b1) begin
        aw_seen = 1;
        aw_edge = clock;
        aw_address = axil_vif.awaddr;
      end
      if (axil_vif.wvalid === 1'b1 && axil_vif.wready === 1'b1) begin
        w_seen   = 1;
        w_edge   = clock;
        w_data   = axil_vif.wdata;
        w_strobe = axil_vif.wstrb;
      end
      if (aw_seen && w_seen) begin
        bul_reg_write_t write;
        write.clock = (aw_edge > w_edge ? aw_edge : w_edge) + 1;
        write.segment = segment;
        write.address = aw_address;
        write.data = w_data;
        write.strobe = w_strobe;
        awaiting.push_back(write);
        aw_seen = 0;
        w_seen  = 0;
      end
    end
  endtask
endclass
