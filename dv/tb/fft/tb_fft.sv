// FFT unit testbench

module tb_fft;
  import bul_pkg::*;

  `include "fft_model.svh"

  localparam int Points = 2048;
  localparam int Latency = 2111;
  localparam int ResetCycles = 3;
  localparam int ErrorBound = 22;
  localparam real RmsBound = 1.0;
  localparam int LargestBound = 23190;
  localparam int ExpectScale = 256;
  localparam int MaxErrors = 20;
  localparam longint WatchdogCycles = 400000;

  class fft_frame;
    int gap;
    bit inverse;
    int mag_bits;
    int exponent;
    int user;
    int reset_after;
    int in_re[Points];
    int in_im[Points];
    int model_re[Points];
    int model_im[Points];
    int expect_re[Points];
    int expect_im[Points];
  endclass

  typedef struct {
    int frame;
    longint first_cycle;
  } flight_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_first;
  fft_cplx_t in_data;
  fft_tag_t in_tag;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic [FftIndexW-1:0] out_index;
  fft_cplx_t out_data;
  fft_tag_t out_tag;
  logic busy;

  fft_model model;
  fft_frame frames[$];
  flight_t flight[$];
  int drive_frame;
  bit driving_done;
  longint cycle;
  int errors;
  int checked;
  int dropped;
  int out_pos;
  real square_error;
  int worst_error;
  real worst_rms;

  bul_fft u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_data_i  (in_data),
      .in_tag_i   (in_tag),
      .out_valid_o(out_valid),
      .out_first_o(out_first),
      .out_last_o (out_last),
      .out_index_o(out_index),
      .out_data_o (out_data),
      .out_tag_o  (out_tag),
      .busy_o     (busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int bit_reverse(int value);
    int result;
    result = 0;
    for (int index = 0; index < FftIndexW; index++) begin
      result |= ((value >> index) & 1) << (FftIndexW - 1 - index);
    end
    return result;
  endfunction

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("tb_fft: cycle %0d: ERROR %s", cycle, message);
    end
  endtask

  // Read the frames and their float transforms
  task automatic load_frames();
    string build;
    int frames_fd;
    int expect_fd;
    int count;
    int fields;
    fft_frame frame;
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    frames_fd = $fopen({build, "/frames.txt"}, "r");
    expect_fd = $fopen({build, "/expected.txt"}, "r");
    if (frames_fd == 0 || expect_fd == 0) begin
      $display("tb_fft: cannot open %s/frames.txt or expected.txt", build);
      $display("TEST FAILED");
      $fatal(1);
    end
    fields = $fscanf(frames_fd, "%d\n", count);
    for (int index = 0; index < count; index++) begin
      frame = new();
      fields = $fscanf(
          frames_fd,
          "%d %d %d %d %d %d\n",
          frame.gap,
          frame.inverse,
          frame.mag_bits,
          frame.exponent,
          frame.user,
          frame.reset_after
      );
      if (fields != 6) begin
        $display("tb_fft: bad header for frame %0d", index);
        $display("TEST FAILED");
        $fatal(1);
      end
      for (int n = 0; n < Points; n++) begin
        fields = $fscanf(frames_fd, "%d %d\n", frame.in_re[n], frame.in_im[n]);
        if (fields != 2) begin
          $display("tb_fft: bad sample %0d of frame %0d", n, index);
          $display("TEST FAILED");
          $fatal(1);
        end
        fields = $fscanf(expect_fd, "%d %d\n", frame.expect_re[n], frame.expect_im[n]);
        if (fields != 2) begin
          $display("tb_fft: bad expected value %0d of frame %0d", n, index);
          $display("TEST FAILED");
          $fatal(1);
        end
      end
      model.clip_count = 0;
      model.transform(frame.in_re, frame.in_im, frame.inverse, frame.mag_bits, frame.model_re,
                      frame.model_im);
      if (model.clip_count != 0) begin
        fail($sformatf("model clipped %0d values in frame %0d", model.clip_count, index));
      end
      frames.push_back(frame);
    end
    $fclose(frames_fd);
    $fclose(expect_fd);
    $display("tb_fft: loaded %0d frames, largest stage value in the model %0d", count,
             model.largest);
    if (model.largest > LargestBound) begin
      fail($sformatf("model stage value %0d above %0d", model.largest, LargestBound));
    end
  endtask

  task automatic idle();
    @(negedge clk);
    in_valid = 1'b0;
    in_first = 1'b0;
    in_data  = fft_cplx_t'($urandom());
    in_tag   = fft_tag_t'({$urandom(), $urandom()});
  endtask

  // Release the reset just after a clock edge so that the next sample meets the first edge out of reset
  task automatic pulse_reset();
    $display("tb_fft: cycle %0d: reset", cycle);
    @(negedge clk);
    in_valid = 1'b0;
    in_first = 1'b0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Drive every frame with its gap and reset
  task automatic drive();
    fft_frame frame;
    for (int index = 0; index < frames.size(); index++) begin
      frame = frames[index];
      repeat (frame.gap) idle();
      drive_frame = index;
      for (int n = 0; n < Points; n++) begin
        if (frame.reset_after == n) begin
          break;
        end
        @(negedge clk);
        in_valid   = 1'b1;
        in_first   = (n == 0);
        in_data.re = 16'(frame.in_re[n]);
        in_data.im = 16'(frame.in_im[n]);
        if (n == 0) begin
          in_tag.inverse = frame.inverse;
          in_tag.mag_bits = 4'(frame.mag_bits);
          in_tag.exponent = 8'(frame.exponent);
          in_tag.user = 16'(frame.user);
        end else begin
          in_tag = fft_tag_t'({$urandom(), $urandom()});
        end
      end
      if (frame.reset_after >= Points) begin
        repeat (frame.reset_after - Points) idle();
      end
      if (frame.reset_after >= 0) begin
        pulse_reset();
      end
      if (index % 8 == 7) begin
        $display("tb_fft: cycle %0d: driven %0d of %0d frames", cycle, index + 1, frames.size());
      end
    end
    idle();
    driving_done = 1'b1;
  endtask

  // Check one output sample against the model and the float transform
  task automatic check_sample();
    fft_frame frame;
    int index;
    int error_re;
    int error_im;
    frame = frames[flight[0].frame];
    index = bit_reverse(out_pos);
    if (out_first !== (out_pos == 0) || out_last !== (out_pos == Points - 1)) begin
      fail(
          $sformatf(
          "frame %0d position %0d first %0b last %0b", flight[0].frame, out_pos, out_first, out_last
          ));
    end
    if (int'(out_index) != index) begin
      fail($sformatf(
           "frame %0d position %0d index %0d expected %0d",
           flight[0].frame,
           out_pos,
           out_index,
           index
           ));
    end
    if (out_pos == 0 && cycle - flight[0].first_cycle != Latency) begin
      fail($sformatf(
           "frame %0d latency %0d expected %0d",
           flight[0].frame,
           cycle - flight[0].first_cycle,
           Latency
           ));
    end
    if (out_tag.user != 16'(frame.user) || out_tag.inverse != frame.inverse ||
        int'(out_tag.mag_bits) != frame.mag_bits ||
        out_tag.exponent != 8'(frame.exponent + frame.mag_bits - 3)) begin
      fail($sformatf(
           "frame %0d tag user %h inverse %0b mag %0d exponent %0d",
           flight[0].frame,
           out_tag.user,
           out_tag.inverse,
           out_tag.mag_bits,
           int'(out_tag.exponent)
           ));
    end
    if (int'(out_data.re) != frame.model_re[out_pos] ||
        int'(out_data.im) != frame.model_im[out_pos]) begin
      fail($sformatf(
           "frame %0d position %0d data %0d %0d model %0d %0d",
           flight[0].frame,
           out_pos,
           int'(out_data.re),
           int'(out_data.im),
           frame.model_re[out_pos],
           frame.model_im[out_pos]
           ));
    end
    if (abs_int(
            int'(out_data.re)
        ) > LargestBound || abs_int(
            int'(out_data.im)
        ) > LargestBound) begin
      fail($sformatf(
           "frame %0d position %0d output above %0d", flight[0].frame, out_pos, LargestBound));
    end
    error_re = abs_int(int'(out_data.re) * ExpectScale - frame.expect_re[index]);
    error_im = abs_int(int'(out_data.im) * ExpectScale - frame.expect_im[index]);
    square_error += real'(error_re) ** 2 + real'(error_im) ** 2;
    if (error_re > worst_error) worst_error = error_re;
    if (error_im > worst_error) worst_error = error_im;
    if (error_re > ErrorBound * ExpectScale || error_im > ErrorBound * ExpectScale) begin
      fail($sformatf(
           "frame %0d index %0d error %0d/256 %0d/256 LSB above %0d",
           flight[0].frame,
           index,
           error_re,
           error_im,
           ErrorBound
           ));
    end
  endtask

  task automatic finish_frame();
    real rms;
    rms = $sqrt(square_error / real'(2 * Points)) / real'(ExpectScale);
    if (rms > worst_rms) worst_rms = rms;
    if (rms > RmsBound) begin
      fail($sformatf("frame %0d RMS error %f LSB above %f", flight[0].frame, rms, RmsBound));
    end
    checked++;
    $display("tb_fft: cycle %0d: frame %0d checked, inverse %0d mag_bits %0d, RMS error %.3f LSB",
             cycle, flight[0].frame, frames[flight[0].frame].inverse,
             frames[flight[0].frame].mag_bits, rms);
    void'(flight.pop_front());
    square_error = 0.0;
  endtask

  // Monitor the ports on every clock
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      dropped += flight.size();
      flight.delete();
      out_pos = 0;
      square_error = 0.0;
    end else begin
      if (busy !== (flight.size() != 0)) begin
        fail($sformatf("busy %0b with %0d frames inside", busy, flight.size()));
      end
      if (out_valid) begin
        if (flight.size() == 0) begin
          fail("output with no frame inside");
        end else begin
          check_sample();
          if (out_pos == Points - 1) begin
            finish_frame();
            out_pos = 0;
          end else begin
            out_pos++;
          end
        end
      end else if (out_pos != 0) begin
        fail($sformatf("output gap at position %0d", out_pos));
        out_pos = 0;
      end
      if (in_valid && in_first) begin
        flight.push_back('{frame: drive_frame, first_cycle: cycle});
      end
    end
  end

  initial begin
    model = new();
    cycle = 0;
    errors = 0;
    checked = 0;
    dropped = 0;
    out_pos = 0;
    square_error = 0.0;
    worst_error = 0;
    worst_rms = 0.0;
    driving_done = 1'b0;
    drive_frame = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_data = '0;
    in_tag = '0;
    load_frames();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_fft: driving %0d frames", frames.size());
    drive();
    wait (flight.size() == 0);
    repeat (10) @(negedge clk);
    if (busy !== 1'b0) begin
      fail("busy after the last frame");
    end
    $display(
        "tb_fft: %0d frames checked, %0d dropped by reset, worst error %.2f LSB, worst RMS %.3f LSB",
        checked, dropped, real'(worst_error) / real'(ExpectScale), worst_rms);
    if (checked + dropped != frames.size()) begin
      fail($sformatf("%0d frames checked and %0d dropped of %0d", checked, dropped, frames.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_fft: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(WatchdogCycles * 10);
    $display("tb_fft: watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $fatal(1);
  end

endmodule
