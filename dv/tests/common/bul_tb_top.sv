// Combined top of the top-level tests

module bul_tb_top;
  timeunit 1ns; timeprecision 1ps;

  // The one device, driven by the harness of the chosen test
  bul_tb_harness #(.Device(1'b1)) u_device ();

  // Top-level tests, one line each, instance named as its module
  tb_top_acq tb_top_acq ();
  tb_top_backdoor tb_top_backdoor ();
  tb_top_bank_reset tb_top_bank_reset ();
  tb_top_bitsync tb_top_bitsync ();
  tb_top_cn0 tb_top_cn0 ();
  tb_top_code_jitter tb_top_code_jitter ();
  tb_top_commit_window tb_top_commit_window ();
  tb_top_commits tb_top_commits ();
  tb_top_dfe_agc tb_top_dfe_agc ();
  tb_top_dfe_exact tb_top_dfe_exact ();
  tb_top_dfe_exact3 tb_top_dfe_exact3 ();
  tb_top_dfe_jammers tb_top_dfe_jammers ();
  tb_top_dfe_notch tb_top_dfe_notch ();
  tb_top_dfe_pulses tb_top_dfe_pulses ();
  tb_top_dfe_retune tb_top_dfe_retune ();
  tb_top_detection tb_top_detection ();
  tb_top_epoch24 tb_top_epoch24 ();
  tb_top_false_alarm tb_top_false_alarm ();
  tb_top_fft_busy tb_top_fft_busy ();
  tb_top_handoff tb_top_handoff ();
  tb_top_handoff_cold tb_top_handoff_cold ();
  tb_top_host tb_top_host ();
  tb_top_host_rings tb_top_host_rings ();
  tb_top_host_notch tb_top_host_notch ();
  tb_top_host_restart tb_top_host_restart ();
  tb_top_latch_queue tb_top_latch_queue ();
  tb_top_jitter tb_top_jitter ();
  tb_top_lock_hold tb_top_lock_hold ();
  tb_top_reassign tb_top_reassign ();
  tb_top_ring_rate tb_top_ring_rate ();
  tb_top_abort_queued tb_top_abort_queued ();
  tb_top_search tb_top_search ();
  tb_top_search_abort tb_top_search_abort ();
  tb_top_search_bits tb_top_search_bits ();
  tb_top_search_passes tb_top_search_passes ();
  tb_top_search_coarse tb_top_search_coarse ();
  tb_top_search_centre tb_top_search_centre ();
  tb_top_search_cold_centre tb_top_search_cold_centre ();
  tb_top_search_range tb_top_search_range ();
  tb_top_track tb_top_track ();
  tb_top_track_reset tb_top_track_reset ();
  tb_top_weak tb_top_weak ();
  tb_top_weak_commits tb_top_weak_commits ();
  tb_top_verify_handoff tb_top_verify_handoff ();
  tb_top_verify_bits tb_top_verify_bits ();
  tb_top_xcorr tb_top_xcorr ();

  // Fail a run whose +test names no test of this build
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      $display("bul_tb_top: no +test=<name> given");
      $display("TEST FAILED");
      $finish;
    end
    #1;
    if (bul_tb_harness_pkg::selected_count != 1) begin
      $display("bul_tb_top: %0d harnesses selected by +test=%s, expected one",
               bul_tb_harness_pkg::selected_count, name);
      $display("bul_tb_top: add the line 'tb_%s tb_%s ();' to this file", name, name);
      $display("TEST FAILED");
      $finish;
    end
  end
endmodule
