// Search scheduler

module bul_search_scheduler
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commands and control
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  command_t cmd_i,
    input  logic     abort_i,
    output logic     abort_done_o,
    output logic     cmd_done_o,
    output logic     active_o,

    // Search bank, taken when the host is ready and its fields valid two
    // clocks after the take
    input  search_cfg_t                  search_cfg_i,
    input  logic           [NumPrns-1:0] assist_enable_i,
    input  logic           [   GenW-1:0] search_generation_i,
    output logic                         search_take_o,
    input  logic                         search_ready_i,
    // Active assistance table, entry valid two clocks after the read
    output logic                         assist_read_o,
    output logic           [   PrnW-1:0] assist_prn_o,
    input  assist_entry_t                assist_entry_i,
    // Active data-bit table, entry valid two clocks after the read
    output logic                         databit_read_o,
    output logic           [   PrnW-1:0] databit_prn_o,
    input  databit_entry_t               databit_entry_i,
    // Only the ms count and the low bits of the sample count of the time status are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_status_t                 time_status_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Capture buffer ownership and the channel latch
    input  region_status_t [ NumRegions-1:0] region_status_i,
    input  logic           [ NumRegions-1:0] capture_done_i,
    output logic                             latch_request_o,
    input  logic           [   NumLanes-1:0] meas_valid_i,
    input  meas_entry_t    [   NumLanes-1:0] meas_entry_i,
    input  chan_status_t   [NumChannels-1:0] chan_status_i,
    output logic                             acquire_valid_o,
    output logic           [    RegionW-1:0] acquire_region_o,
    input  logic                             acquire_ok_i,
    output logic                             release_valid_o,
    output logic           [    RegionW-1:0] release_region_o,

    // Search datapath
    output logic                dp_abort_o,
    output logic                dp_op_valid_o,
    input  logic                dp_op_ready_i,
    output dp_op_t              dp_op_o,
    input  logic                dp_done_valid_i,
    input  dp_done_t            dp_done_i,
    input  logic                dp_idle_i,
    input  logic     [NcaW-1:0] dp_leak_power_i,

    // Accumulator
    output logic            nca_pass_valid_o,
    output nca_pass_t       nca_pass_o,
    input  logic            nca_result_valid_i,
    output logic            nca_result_ready_o,
    input  nca_bin_result_t nca_result_i,
    input  logic            nca_pass_done_i,
    input  logic            nca_idle_i,

    // Result records
    output logic           result_valid_o,
    input  logic           result_ready_i,
    output result_record_t result_o,

    // Capture-out
    output logic                 capout_valid_o,
    input  logic                 capout_ready_i,
    output logic [  RegionW-1:0] capout_region_o,
    output logic [WordAddrW-1:0] capout_word_offset_o,
    output logic [  WordAddrW:0] capout_words_o,
    output logic [         63:0] capout_address_o,
    input  logic                 capout_done_i,
    input  logic                 capout_error_i,
    output logic                 capout_abort_o,

    // Handoff
    output logic                       handoff_valid_o,
    input  logic                       handoff_ready_i,
    output handoff_t                   handoff_o,
    output logic     [NumChannels-1:0] pool_busy_o
);

  `include "bul_assert.svh"

  localparam int unsigned RecordW = $bits(result_record_t);

  // Command control
  cmd_state_e state_q;
  cmd_flags_t flags_q;
  // Only the record states of the inverted copy are used
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_flags_t flags_n_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // The host sequence and reserved words of a command are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  command_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_valid;
  command_t queue_data;
  logic queue_pop;
  result_status_e status_q;
  logic [GenW-1:0] generation_q;
  logic final_search_q;
  logic handoff_cmd_q;
  logic assisted_q;
  logic [NumPrns-1:0] prn_set_q;
  logic [NumPrns-1:0] refused_q;
  logic [NumPrns-1:0] refuse_pending_q;
  logic [NumPrns-1:0] refuse_pending_d;
  logic bits_verify_q;
  logic [NumPrns-1:0] bits_set;
  logic bits_start;
  logic run_start;
  logic cross_start;
  logic verify_start;
  logic verify_phase_q;
  logic clear_q;
  logic engine_started_q;
  logic [MsW-1:0] time_tag_q;
  logic [MsW-1:0] verify_time_tag_q;
  logic [15:0] search_kn;
  logic [15:0] verify_kn;
  logic latch_missing;
  logic release_wait;
  logic verify_select;
  search_cfg_t cfg_q;
  power_scale_t search_scale;
  power_scale_t verify_scale;
  power_scale_t search_scale_q;
  power_scale_t verify_scale_q;
  logic bits_done;
  databit_plan_t [NumPrns-1:0] databit_plan;
  logic [NumPrns-1:0] covered;
  logic [PrnW-1:0] refuse_prn;
  result_record_t refuse_record;
  result_record_t refuse_record_q;

  // Submodule links
  pass_desc_t [RingDepth-1:0] ring;
  logic [RingPtrW-1:0] write_ptr;
  logic [RingPtrW-1:0] result_ptr;
  logic [NcoW-1:0] step_word;
  logic planner_done;
  logic issue_idle;
  logic issue_op_valid;
  dp_op_t issue_op;
  logic issue_pass_valid;
  logic record_valid;
  bin_record_t bin_record;
  logic record_accept;
  logic detection_valid;
  logic detection_ready;
  detection_t detection;
  logic handoff_idle;
  logic signed [HzW-1:0] step_hz;
  result_record_t status_record;
  logic result_accept;

  // Phase links
  logic engine_run;
  logic table_ready;
  logic table_idle;
  logic table_read_valid;
  logic [PrnW-1:0] table_read_prn;
  logic [RankW-1:0] table_read_rank;
  logic table_read_done;
  candidate_t table_read_data;
  logic [NumPrns-1:0][RankCountW-1:0] table_counts;
  logic check_op_valid;
  dp_op_t check_op;
  logic check_pass_valid;
  nca_pass_t check_pass;
  logic check_result_ready;
  nca_pass_t issue_pass;
  logic results_ready;
  logic check_record_valid;
  logic check_record_ready;
  result_record_t check_record;
  logic check_done;
  logic [NumPrns-1:0] survivor_set;
  logic signed [NumPrns-1:0][HzW-1:0] survivor_doppler;
  logic [NumPrns-1:0][CellW-1:0] survivor_cell;
  logic latch_read_valid;
  logic [ChanW-1:0] latch_read_channel;
  logic latch_read_done;
  latch_entry_t latch_read_data;
  logic verify_bin_ready;
  logic verify_record_valid;
  logic verify_record_ready;
  result_record_t verify_record;
  logic verify_record_last;
  logic verify_idle;

  // Output stage
  logic in_valid;
  logic in_take;
  result_record_t in_record;
  logic output_room;
  logic output_idle;
  logic status_sent_q;
  result_record_t cross_record;
  logic status_pending;
  logic final_ready;

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------

  bul_search_scheduler_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_valid_i),
      .push_ready_o(cmd_ready_o),
      .push_data_i (cmd_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_data)
  );


  // ---------------------------------------------------------------------------
  // Command control
  // ---------------------------------------------------------------------------

  bul_search_scheduler_control u_control (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_valid_i        (queue_valid),
      .queue_data_i         (queue_data),
      .queue_pop_o          (queue_pop),
      .abort_i              (abort_i),
      .abort_done_o         (abort_done_o),
      .cmd_done_i           (cmd_done_o),
      .active_o             (active_o),
      .handoff_pool_i       (cfg_q.handoff_pool),
      .assist_enable_i      (assist_enable_i),
      .search_generation_i  (search_generation_i),
      .search_take_o        (search_take_o),
      .search_ready_i       (search_ready_i),
      .region_status_i      (region_status_i),
      .acquire_valid_o      (acquire_valid_o),
      .acquire_region_o     (acquire_region_o),
      .acquire_ok_i         (acquire_ok_i),
      .release_valid_o      (release_valid_o),
      .release_region_o     (release_region_o),
      .release_wait_i       (release_wait),
      .capout_valid_o       (capout_valid_o),
      .capout_ready_i       (capout_ready_i),
      .capout_region_o      (capout_region_o),
      .capout_word_offset_o (capout_word_offset_o),
      .capout_words_o       (capout_words_o),
      .capout_address_o     (capout_address_o),
      .capout_done_i        (capout_done_i),
      .capout_error_i       (capout_error_i),
      .capout_abort_o       (capout_abort_o),
      .covered_i            (covered),
      .bits_done_i          (bits_done),
      .survivor_set_i       (survivor_set),
      .record_take_i        (in_take),
      .refuse_prn_i         (refuse_record_q.prn),
      .search_end_i         (record_accept && bin_record.command_end),
      .table_idle_i         (table_idle),
      .check_done_i         (check_done),
      .verify_end_i         (verify_record_valid && verify_record_ready && verify_record_last),
      .dp_idle_i            (dp_idle_i),
      .nca_idle_i           (nca_idle_i),
      .handoff_busy_i       (handoff_valid_o),
      .dp_abort_o           (dp_abort_o),
      .pool_busy_o          (pool_busy_o),
      .state_o              (state_q),
      .flags_o              (flags_q),
      .flags_n_o            (flags_n_q),
      .cmd_o                (cmd_q),
      .status_o             (status_q),
      .generation_o         (generation_q),
      .final_search_o       (final_search_q),
      .handoff_cmd_o        (handoff_cmd_q),
      .assisted_o           (assisted_q),
      .prn_set_o            (prn_set_q),
      .refused_o            (refused_q),
      .refuse_pending_o     (refuse_pending_q),
      .refuse_pending_next_o(refuse_pending_d),
      .bits_verify_o        (bits_verify_q),
      .bits_set_o           (bits_set),
      .bits_start_o         (bits_start),
      .run_start_o          (run_start),
      .cross_start_o        (cross_start),
      .verify_start_o       (verify_start),
      .verify_phase_o       (verify_phase_q),
      .clear_o              (clear_q),
      .engine_started_o     (engine_started_q),
      .time_tag_o           (time_tag_q),
      .verify_time_tag_o    (verify_time_tag_q),
      .search_kn_o          (search_kn),
      .verify_kn_o          (verify_kn)
  );

  assign release_wait = !handoff_idle || detection_valid || !verify_idle;

  // Copy the search bank in the clock that it arrives, two clocks after the
  // take, and look up the power scales of the command's two coherent lengths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      search_scale_q <= '0;
      verify_scale_q <= '0;
    end else begin
      if (flags_q.check) begin
        cfg_q <= search_cfg_i;
      end
      search_scale_q <= search_scale;
      verify_scale_q <= verify_scale;
    end
  end

  // ---------------------------------------------------------------------------
  // Search engine
  // ---------------------------------------------------------------------------

  assign verify_select = verify_phase_q || verify_start;

  // Look up the power scales of the command's two coherent lengths
  bul_search_power_scale u_search_scale (
      .k_ms_i (cmd_q.k_ms),
      .scale_o(search_scale)
  );

  bul_search_power_scale u_verify_scale (
      .k_ms_i (cmd_q.verify_k_ms),
      .scale_o(verify_scale)
  );

  assign engine_run = flags_q.search || flags_q.cross_check || flags_q.verify;

  // Data bits of the search phase's PRNs, then of the candidates to verify

  bul_search_scheduler_databits u_databits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_q),
      .start_i        (bits_start),
      .set_i          (bits_set),
      .time_tag_i     (bits_verify_q ? verify_time_tag_q : time_tag_q),
      .span_ms_i      (bits_verify_q ? verify_kn : search_kn),
      .databit_read_o (databit_read_o),
      .databit_prn_o  (databit_prn_o),
      .databit_entry_i(databit_entry_i),
      .plan_o         (databit_plan),
      .covered_o      (covered),
      .done_o         (bits_done)
  );

  bul_search_scheduler_planner u_planner (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (run_start || verify_start),
      .clear_i         (clear_q),
      .assisted_i      (assisted_q),
      .prn_set_i       (prn_set_q & ~refused_q),
      .fine_steps_i    (cfg_q.fine_steps),
      .fine_step_hz_i  (cfg_q.fine_step_hz),
      .cold_range_hz_i (cfg_q.cold_range_hz),
      .assist_read_o   (assist_read_o),
      .assist_prn_o    (assist_prn_o),
      .assist_entry_i  (assist_entry_i),
      .databit_plan_i  (databit_plan),
      .verify_i        (verify_start),
      .verify_set_i    (survivor_set & ~refused_q),
      .verify_doppler_i(survivor_doppler),
      .verify_cell_i   (survivor_cell),
      .verify_step_hz_i(cfg_q.verify_step_hz),
      .verify_steps_i  (cfg_q.verify_steps),
      .result_ptr_i    (result_ptr),
      .ring_o          (ring),
      .write_ptr_o     (write_ptr),
      .fine_step_hz_o  (step_hz),
      .fine_step_word_o(step_word),
      .done_o          (planner_done)
  );

  bul_search_scheduler_issue u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_q),
      .start_i(run_start || verify_start),
      .ring_i(ring),
      .write_ptr_i(write_ptr),
      .region_i(verify_select ? cmd_q.verify_region : cmd_q.search_region),
      .span_offset_i(BufferAddrW'({
        verify_select ? cmd_q.verify_start_ms : cmd_q.search_start_ms, 11'd0
      })),
      .k_ms_i(verify_select ? cmd_q.verify_k_ms : cmd_q.k_ms),
      .power_scale_i(verify_select ? verify_scale_q : search_scale_q),
      .blocks_i(verify_select ? cmd_q.verify_n : cmd_q.n),
      .step_hz_i(step_hz),
      .step_word_i(step_word),
      .threshold_factor_i(cfg_q.threshold_factor),
      .generation_i(generation_q),
      .final_release_i(nca_result_valid_i && results_ready),
      .dp_op_valid_o(issue_op_valid),
      .dp_op_ready_i(dp_op_ready_i && !flags_q.cross_check),
      .dp_op_o(issue_op),
      .dp_done_valid_i(dp_done_valid_i && !flags_q.cross_check),
      .dp_done_i(dp_done_i),
      .nca_pass_valid_o(issue_pass_valid),
      .nca_pass_o(issue_pass),
      .nca_pass_done_i(nca_pass_done_i && !flags_q.cross_check),
      .nca_idle_i(nca_idle_i),
      .idle_o(issue_idle)
  );

  bul_search_scheduler_results u_results (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_q),
      .start_i           (verify_start),
      .enable_i          (flags_q.search || flags_q.verify),
      .ring_i            (ring),
      .result_ptr_o      (result_ptr),
      .step_hz_i         (step_hz),
      .command_id_i      (cmd_q.command_id),
      .generation_i      (generation_q),
      .time_tag_i        (verify_phase_q ? verify_time_tag_q : time_tag_q),
      .power_scale_i     (verify_phase_q ? verify_scale_q : search_scale_q),
      .nca_result_valid_i(nca_result_valid_i),
      .nca_result_ready_o(results_ready),
      .nca_result_i      (nca_result_i),
      .record_valid_o    (record_valid),
      .record_o          (bin_record),
      .record_accept_i   (record_accept)
  );

  // Search records go to the host and the table, verification bins to the verify unit
  assign record_accept = record_valid && (verify_phase_q ? verify_bin_ready :
      (in_take && flags_q.search));

  bul_search_scheduler_candidates u_candidates (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_q),
      .start_i         (run_start),
      .max_candidates_i(cfg_q.max_candidates),
      .offer_valid_i   (record_accept && !verify_phase_q),
      .offer_ready_o   (table_ready),
      .offer_i         (bin_record),
      .read_valid_i    (table_read_valid),
      .read_prn_i      (table_read_prn),
      .read_rank_i     (table_read_rank),
      .read_done_o     (table_read_done),
      .read_data_o     (table_read_data),
      .counts_o        (table_counts),
      .idle_o          (table_idle)
  );

  bul_search_leak_check u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_q),
      .start_i           (cross_start),
      .command_id_i      (cmd_q.command_id),
      .generation_i      (generation_q),
      .time_tag_i        (time_tag_q),
      .k_ms_i            (cmd_q.k_ms),
      .check_margin_i    (cfg_q.check_margin),
      .leak_margin_i     (cfg_q.leak_margin),
      .tolerance_hz_i    (cfg_q.doppler_tolerance_hz),
      .fine_steps_i      (cfg_q.fine_steps),
      .fine_step_hz_i    (cfg_q.fine_step_hz),
      .region_i          (cmd_q.search_region),
      .span_offset_i     (BufferAddrW'({cmd_q.search_start_ms, 11'd0})),
      .blocks_i          (cmd_q.n),
      .threshold_factor_i(cfg_q.threshold_factor),
      .power_scale_i     (search_scale_q),
      .plans_i           (databit_plan),
      .counts_i          (table_counts),
      .table_read_valid_o(table_read_valid),
      .table_read_prn_o  (table_read_prn),
      .table_read_rank_o (table_read_rank),
      .table_read_done_i (table_read_done),
      .table_read_data_i (table_read_data),
      .latch_read_valid_o(latch_read_valid),
      .latch_channel_o   (latch_read_channel),
      .latch_read_done_i (latch_read_done),
      .latch_data_i      (latch_read_data),
      .latch_missing_i   (latch_missing),
      .dp_op_valid_o     (check_op_valid),
      .dp_op_ready_i     (dp_op_ready_i && flags_q.cross_check),
      .dp_op_o           (check_op),
      .dp_done_valid_i   (dp_done_valid_i && flags_q.cross_check),
      .dp_done_i         (dp_done_i),
      .leak_power_i      (dp_leak_power_i),
      .nca_pass_valid_o  (check_pass_valid),
      .nca_pass_o        (check_pass),
      .nca_result_valid_i(nca_result_valid_i && flags_q.cross_check),
      .nca_result_ready_o(check_result_ready),
      .nca_result_i      (nca_result_i),
      .nca_pass_done_i   (nca_pass_done_i && flags_q.cross_check),
      .record_valid_o    (check_record_valid),
      .record_ready_i    (check_record_ready),
      .record_o          (check_record),
      .survivor_set_o    (survivor_set),
      .survivor_doppler_o(survivor_doppler),
      .survivor_cell_o   (survivor_cell),
      .done_o            (check_done)
  );

  bul_search_leak_latch u_latch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_q),
      .capture_done_i (capture_done_i),
      .latch_request_o(latch_request_o),
      .sample_count_i (time_status_i.sample_count[7:0]),
      .meas_valid_i   (meas_valid_i),
      .meas_entry_i   (meas_entry_i),
      .chan_status_i  (chan_status_i),
      .read_valid_i   (latch_read_valid),
      .read_region_i  (cmd_q.search_region),
      .read_channel_i (latch_read_channel),
      .read_done_o    (latch_read_done),
      .read_data_o    (latch_read_data),
      .read_missing_o (latch_missing)
  );

  bul_search_scheduler_verify u_verify (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_q),
      .step_hz_i        (cfg_q.verify_step_hz),
      .steps_i          (cfg_q.verify_steps),
      .margin_i         (cfg_q.verify_margin),
      .handoff_enable_i (handoff_cmd_q),
      .checked_cell_i   (survivor_cell),
      .bin_valid_i      (record_valid && verify_phase_q),
      .bin_ready_o      (verify_bin_ready),
      .bin_i            (bin_record),
      .record_valid_o   (verify_record_valid),
      .record_ready_i   (verify_record_ready),
      .record_o         (verify_record),
      .record_last_o    (verify_record_last),
      .detection_valid_o(detection_valid),
      .detection_ready_i(detection_ready),
      .detection_o      (detection),
      .idle_o           (verify_idle)
  );

  bul_search_scheduler_handoff u_handoff (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_q),
      .start_i          (run_start),
      .detection_valid_i(detection_valid),
      .detection_ready_o(detection_ready),
      .detection_i      (detection),
      .pool_i           (cfg_q.handoff_pool),
      .time_tag_i       (verify_time_tag_q),
      .ms_count_i       (time_status_i.ms_count),
      .handoff_valid_o  (handoff_valid_o),
      .handoff_ready_i  (handoff_ready_i),
      .handoff_o        (handoff_o),
      .idle_o           (handoff_idle)
  );

  // Operations leave from the issue streams or the check, never while aborting
  assign dp_op_valid_o = engine_run && (flags_q.cross_check ? check_op_valid : issue_op_valid);
  assign dp_op_o = flags_q.cross_check ? check_op : issue_op;
  assign nca_pass_valid_o = engine_run && (flags_q.cross_check ? check_pass_valid :
      issue_pass_valid);
  assign nca_pass_o = flags_q.cross_check ? check_pass : issue_pass;
  assign nca_result_ready_o = flags_q.cross_check ? check_result_ready : results_ready;

  // ---------------------------------------------------------------------------
  // Result records
  // ---------------------------------------------------------------------------

  always_comb begin
    status_record = '0;
    status_record.header.flags = status_q;
    status_record.header.record_type = RecordResult;
    status_record.header.generation = generation_q;
    status_record.command_id = cmd_q.command_id;
  end

  // Refusal for missing data bits, lowest PRN first. The record is formed from
  // the next pending set, so its register always shows the lowest pending PRN.
  always_comb begin
    refuse_prn = '0;
    for (int unsigned p = NumPrns; p > 0; p--) begin
      if (refuse_pending_d[p-1]) begin
        refuse_prn = PrnW'(p - 1);
      end
    end
    refuse_record = status_record;
    refuse_record.header.flags = ResultDataBitsMissing;
    refuse_record.prn = refuse_prn;
    refuse_record.phase = bits_verify_q ? 2'd2 : 2'd0;
    refuse_record.time_tag_ms = bits_verify_q ? verify_time_tag_q : time_tag_q;
  end

  always_ff @(posedge clk_i) begin
    refuse_record_q <= refuse_record;
  end

  // Pick the record source of the phase
  assign status_pending = flags_q.final_record && !final_search_q && !status_sent_q;
  assign in_valid = (flags_q.search && record_valid && !verify_phase_q) ||
      (flags_q.refuse && (refuse_pending_q != '0)) || (flags_q.cross_check && check_record_valid) ||
      (flags_q.verify && verify_record_valid) || status_pending;

  // Select the record with the inverted flags. A record outside these states
  // is never taken, so it may read as zero.
  always_comb begin
    cross_record = check_record;
    cross_record.power_scale = search_scale_q;
    in_record = ({RecordW{!flags_n_q.search}} & bin_record.record) |
        ({RecordW{!flags_n_q.refuse}} & refuse_record_q) |
        ({RecordW{!flags_n_q.cross_check}} & cross_record) |
        ({RecordW{!flags_n_q.verify}} & verify_record) |
        ({RecordW{!flags_n_q.final_record}} & status_record);
  end

  assign final_ready = flags_q.final_record && !status_pending;
  assign in_take = in_valid && output_room && (!flags_q.search || table_ready);
  assign check_record_ready = in_take && flags_q.cross_check;
  assign verify_record_ready = in_take && flags_q.verify;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_sent_q <= 1'b0;
    end else if (flags_q.final_record && in_take) begin
      status_sent_q <= 1'b1;
    end else if (state_q == CmdIdle) begin
      status_sent_q <= 1'b0;
    end
  end

  assign result_accept = result_valid_o && result_ready_i;
  assign cmd_done_o = result_accept && result_o.last_of_command;

  // Mark the last record one record ahead and queue the records for the port
  bul_search_scheduler_output u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_i        (in_take),
      .record_i      (in_record),
      .room_o        (output_room),
      .final_i       (final_ready),
      .result_valid_o(result_valid_o),
      .result_ready_i(result_ready_i),
      .result_o      (result_o),
      .idle_o        (output_idle)
  );

  `BUL_ASSERT(SchedNoOpWhileAborting, (state_q != CmdAbortDrain) || !dp_op_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(SchedResultStable, (result_valid_o && !result_ready_i) |=> (result_valid_o && $stable
                                 (result_o)), clk_i, rst_ni)
  `BUL_ASSERT(SchedCapoutStable, (capout_valid_o && !capout_ready_i) |=> capout_valid_o, clk_i,
              rst_ni)
  `BUL_ASSERT(SchedEngineDrained,
              !(cmd_done_o && final_search_q && engine_started_q) || (planner_done && issue_idle),
              clk_i, rst_ni)
  `BUL_ASSERT(SchedOutputEmptyIdle, (state_q != CmdIdle) || output_idle, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(SchedResultValidKnown, result_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(SchedOpValidKnown, dp_op_valid_o, clk_i, rst_ni)

endmodule
