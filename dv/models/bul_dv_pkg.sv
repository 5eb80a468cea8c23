// Verification models

package bul_dv_pkg;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;

  `include "bul_dv_rng.svh"
  `include "bul_ca_code.svh"
  `include "bul_fe_model.svh"
  `include "bul_ref_dfe.svh"
  `include "bul_ref_resampler.svh"
  `include "bul_ref_fft.svh"
  `include "bul_ref_search.svh"
  `include "bul_ref_model.svh"
  `include "bul_ref_loop.svh"
  `include "bul_ref_track_monitor.svh"
  `include "bul_ref_track.svh"
  `include "bul_ref_track_float.svh"
  `include "bul_axil_driver.svh"
  `include "bul_axi_mem.svh"
  `include "bul_host_model.svh"
  `include "bul_ref_track_env.svh"
  `include "bul_generation_check.svh"
  `include "bul_dfe_env.svh"
  `include "bul_scoreboard.svh"
  `include "bul_search_scenario.svh"
endpackage
