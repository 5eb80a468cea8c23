// Block reference model

class bul_ref_model;
  bul_ref_dfe dfe;
  bul_ref_resampler resampler;
  bul_ref_search search;

  // Acquisition samples since reset, index ms x 2048 + j
  bit [3:0] acq_stream[$];
  longint dfe_count = 0;
  longint fe_consumed = 0;
  int errors = 0;

  function new();
    dfe = new();
    resampler = new();
    search = new();
  endfunction

  function void reset();
    dfe.reset();
    resampler.reset();
    acq_stream.delete();
    dfe_count   = 0;
    fe_consumed = 0;
  endfunction

  function void configure_dfe(bit three_bit, bit [31:0] if_freq, int requant_shift);
    dfe.three_bit = three_bit;
    dfe.if_freq = if_freq;
    dfe.requant_shift = requant_shift;
  endfunction

  // Run new front-end samples through the DFE, time base and resampler
  function void consume(const ref bit [2:0] samples[$]);
    while (fe_consumed < samples.size()) begin
      int dfe_i, dfe_q, full_i, full_q;
      bul_acq_out_t acq;
      if (dfe.push(samples[fe_consumed], dfe_i, dfe_q, full_i, full_q)) begin
        if (resampler.push(dfe_i, dfe_q, dfe_count % 8184 == 0, dfe_count / 8184, acq)) begin
          if (acq_stream.size() != acq.ms * 2048 + acq.index) begin
            errors++;
            $display("ERROR ref: acquisition stream out of step at ms %0d sample %0d", acq.ms,
                     acq.index);
          end
          acq_stream.push_back(acq.code);
        end
        dfe_count++;
      end
      fe_consumed++;
    end
  endfunction

  function longint complete_ms();
    return acq_stream.size() / 2048;
  endfunction

  // Load a snapshot region that starts at a receiver ms
  function bit load_region(longint first_ms, int num_segments);
    int length;
    length = 16384 * num_segments;
    if (acq_stream.size() < first_ms * 2048 + length) return 0;
    search.region_data.delete();
    for (int p = 0; p < length; p++) search.region_data.push_back(acq_stream[first_ms*2048+p]);
    return 1;
  endfunction

  // Return 64-bit word w of a snapshot region as the buffer stores it
  function bit [63:0] region_word(longint first_ms, int word);
    bit [63:0] value;
    for (int j = 0; j < 16; j++) value[4*j+:4] = acq_stream[first_ms*2048+word*16+j];
    return value;
  endfunction
endclass
