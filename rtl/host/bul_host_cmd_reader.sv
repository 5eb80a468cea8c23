// Host command ring reader

`include "bul_assert.svh"

module bul_host_cmd_reader
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [AxiAddrW-1:0] base_i,
    input  logic [         4:0] size_log2_i,
    input  logic                enable_i,
    input  logic                restart_i,
    input  logic [        31:0] producer_i,
    output logic [        31:0] consumer_o,
    output logic                stopped_o,
    output logic [         1:0] resp_o,
    output logic                consumed_o,
    output logic                error_o,

    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [AxiAddrW-1:0] ar_addr_o,
    input  logic                r_valid_i,
    input  logic [AxiDataW-1:0] r_data_i,
    input  logic [         1:0] r_resp_i,
    input  logic                r_last_i,

    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output command_t cmd_o,
    input  logic     cmd_done_i,

    input  logic           [GenW-1:0] generation_i,
    output logic                      refuse_valid_o,
    input  logic                      refuse_ready_i,
    output result_record_t            refuse_o,
    output logic                      refused_o
);

  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned OutstandingW = 8;

  logic     [            31:0] consumer_q;
  logic     [            31:0] consumer;
  logic                        stopped_q;
  logic     [             1:0] resp_q;
  logic                        ar_pending_q;
  logic                        reading_q;
  logic     [       BeatW-1:0] beat_q;
  logic                        beat_error_q;
  logic     [             1:0] beat_resp_q;
  logic     [    AxiAddrW-1:0] addr_q;
  record_t                     command_q;
  logic                        cmd_valid_q;
  logic                        consumed_q;
  logic                        error_q;
  logic     [OutstandingW-1:0] outstanding_q;
  logic                        refuse_valid_q;
  logic     [        GenW-1:0] refuse_generation_q;
  logic                        refused_q;

  logic                        start;
  logic                        beat;
  logic                        beat_bad;
  logic                        last_beat;
  logic     [            31:0] index_mask;
  command_t                    command;
  logic                        address_high;
  logic                        given;
  logic                        refuse_taken;

  assign index_mask = ~(32'hFFFF_FFFF << size_log2_i);
  assign command = command_t'(command_q);

  // The manager has a 32-bit address, so a capture-out above 4 GB is refused
  // here and never reaches the scheduler
  assign address_high = command.opcode == CmdCaptureOut &&
      command.capture_address[63:AxiAddrW] != '0;
  assign given = cmd_valid_o && cmd_ready_i;
  assign refuse_taken = refuse_valid_q && refuse_ready_i;
  // Advance the consumer index one clock after the handshake, so the ready
  // input only reaches a flop, and add the step back wherever it is used
  assign consumer = consumer_q + 32'(consumed_q);
  assign start = enable_i && !stopped_q && !restart_i && producer_i != consumer &&
      !ar_pending_q && !reading_q && !cmd_valid_q;

  // Collect beats of the read in flight, discard any other
  assign beat = r_valid_i && reading_q && !ar_pending_q;
  assign beat_bad = r_resp_i != RespOkay;
  assign last_beat = beat && (r_last_i || beat_q == BeatW'(RecordBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumer_q   <= '0;
      stopped_q    <= 1'b0;
      resp_q       <= RespOkay;
      ar_pending_q <= 1'b0;
      reading_q    <= 1'b0;
      beat_q       <= '0;
      beat_error_q <= 1'b0;
      beat_resp_q  <= RespOkay;
      addr_q       <= '0;
      cmd_valid_q  <= 1'b0;
      consumed_q   <= 1'b0;
      error_q      <= 1'b0;
      refused_q    <= 1'b0;
    end else begin
      consumed_q <= given || refuse_taken;
      refused_q  <= refuse_taken;
      error_q    <= 1'b0;

      // Read the command at the consumer index
      if (start) begin
        ar_pending_q <= 1'b1;
        reading_q    <= 1'b1;
        beat_q       <= '0;
        beat_error_q <= 1'b0;
        addr_q       <= base_i + ((consumer & index_mask) << 6);
      end
      if (ar_valid_o && ar_ready_i) begin
        ar_pending_q <= 1'b0;
      end

      // Keep the first error response of the read
      if (beat) begin
        beat_q <= beat_q + BeatW'(1'b1);
        if (beat_bad && !beat_error_q) begin
          beat_error_q <= 1'b1;
          beat_resp_q  <= r_resp_i;
        end
      end

      // Deliver the command or stop the ring
      if (last_beat) begin
        reading_q <= 1'b0;
        if (beat_error_q || beat_bad) begin
          stopped_q <= 1'b1;
          resp_q    <= beat_error_q ? beat_resp_q : r_resp_i;
          error_q   <= 1'b1;
        end else begin
          cmd_valid_q <= 1'b1;
        end
      end
      consumer_q <= consumer;
      if (given || refuse_taken) begin
        cmd_valid_q <= 1'b0;
      end
      if (restart_i) begin
        stopped_q <= 1'b0;
        resp_q    <= RespOkay;
      end
    end
  end

  // Store the command beats, contents need no reset
  always_ff @(posedge clk_i) begin
    if (beat) begin
      command_q[{beat_q, 6'd0}+:AxiDataW] <= r_data_i;
    end
  end

  // Count the commands given whose last result is not yet written. A refusal
  // waits until none is left, so results stay in command order. The count
  // holds at zero on a stray done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (given && !(cmd_done_i && outstanding_q != '0)) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!given && cmd_done_i && outstanding_q != '0) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Refuse the held command once the earlier ones are done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refuse_valid_q      <= 1'b0;
      refuse_generation_q <= '0;
    end else if (refuse_taken) begin
      refuse_valid_q <= 1'b0;
    end else if (cmd_valid_q && address_high && outstanding_q == '0 && !refuse_valid_q) begin
      refuse_valid_q      <= 1'b1;
      refuse_generation_q <= generation_i;
    end
  end

  always_comb begin
    refuse_o = '0;
    refuse_o.header.flags = ResultMalformed;
    refuse_o.header.record_type = RecordResult;
    refuse_o.header.generation = refuse_generation_q;
    refuse_o.command_id = command.command_id;
    refuse_o.last_of_command = 1'b1;
  end

  assign ar_valid_o     = ar_pending_q;
  assign ar_addr_o      = addr_q;
  assign cmd_valid_o    = cmd_valid_q && !address_high;
  assign refuse_valid_o = refuse_valid_q;
  assign refused_o      = refused_q;

  assign cmd_o          = command;
  assign consumer_o     = consumer;
  assign stopped_o      = stopped_q;
  assign resp_o         = resp_q;
  assign consumed_o     = consumed_q;
  assign error_o        = error_q;

  `BUL_ASSERT(ArHeld, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_addr_o), clk_i, rst_ni)
  `BUL_ASSERT(CmdHeld, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o), clk_i, rst_ni)
  `BUL_ASSERT(RefuseHeld, refuse_valid_o && !refuse_ready_i |=> refuse_valid_o && $stable(refuse_o),
              clk_i, rst_ni)
  `BUL_ASSERT(RefuseOnlyHighAddress, refuse_valid_o |-> cmd_valid_q && address_high, clk_i, rst_ni)
  `BUL_ASSERT(OutstandingBelowLimit, outstanding_q != '1, clk_i, rst_ni)
  `BUL_ASSERT(LastOnEighthBeat, beat && r_last_i |-> beat_q == BeatW'(RecordBeats - 1), clk_i,
              rst_ni)

endmodule
