// =============================================================================
// rdg_model_afe.svh : accuracy of AFE-level records through the DDC model
// =============================================================================

  // ---------------------------------------------------------------------------
  // Accuracy of a record made from ADC samples
  // ---------------------------------------------------------------------------
  // The ADC samples of dv/tests/cases/CASE.hex, scaled by ADC_GAIN / 256, go
  // through DC tracking and the FIR of the acquisition model, with the case's
  // taps times FIR_GAIN, then through the bit-exact migration.
  // gen_afe_speckle.py recomputes the record from the DDC datasheet and
  // writes the float64 migration of it into CASE_DIR.
  task automatic test_accuracy_afe(string case_name);
    rdg_mig_model model = new();
    rdg_acq_model acq = new();
    cplx16_t      record[NUM_CH][$];
    cplx16_t      channel_out[$];
    int           e[NUM_CH][$];
    int           adc[];
    string        case_file = {"dv/tests/cases/", case_name, ".hex"};
    string        case_dir = "build/cases";
    string        base;
    string        interp = "linear";
    string        line;
    int           gain = 256;
    int           fir_gain = 1;
    int           sinc = 0;
    int           file;
    int           status;
    int           angle;
    int           len;
    int           band_lo;
    int           band_hi;
    int           time_offset;
    int           dc_shift;
    int           size;
    int           head[10];
    int           tap;
    int           word;
    int           record_peak = 0;
    bit           dc_sat;
    int           dc_sat_count = 0;
    int           adc_clips = 0;
    real          ref_re[];
    real          ref_im[];
    real          scale;
    real          peak = 0.0;
    real          worst = 0.0;
    real          error_energy = 0.0;
    real          mag;
    string        dump_name;

    void'($value$plusargs("CASE_DIR=%s", case_dir));
    void'($value$plusargs("ADC_GAIN=%d", gain));
    void'($value$plusargs("FIR_GAIN=%d", fir_gain));
    void'($value$plusargs("SINC=%d", sinc));
    void'($value$plusargs("SCHED_P1=%h", model.sched[0]));
    void'($value$plusargs("SCHED_P2=%h", model.sched[1]));
    void'($value$plusargs("SCHED_P3=%h", model.sched[2]));
    void'($value$plusargs("SCHED_P4=%h", model.sched[3]));

    // Runs of one case at other settings may share CASE_DIR
    if (sinc != 0) interp = "sinc";
    base = $sformatf("%s/%s_g%0d_f%0d_%s_%h_%h_%h_%h", case_dir, case_name, gain, fir_gain, interp, model.sched[0],
                     model.sched[1], model.sched[2], model.sched[3]);

    // Case: job fields, FIR taps, ADC samples
    file = $fopen(case_file, "r");
    if (file == 0 || $fgets(line, file) == 0 ||
        $fscanf(file, "%d %d %d %d %d %d", angle, len, band_lo, band_hi, time_offset, dc_shift) != 6) begin
      fail($sformatf("case %s could not be read", case_file));
      return;
    end
    for (int k = 0; k < FIR_TAPS; k++) begin
      if ($fscanf(file, "%d", tap) != 1) fail("FIR tap could not be parsed");
      if (tap * fir_gain > 32767 || tap * fir_gain < -32768) fail($sformatf("FIR tap %0d times %0d leaves 16 bits", tap, fir_gain));
      acq.fir_coef[k] = shortint'(tap * fir_gain);
    end
    adc = new[4 * len * NUM_CH];
    foreach (adc[i]) begin
      if ($fscanf(file, "%h", word) != 1) begin
        fail($sformatf("ADC sample %0d of %s could not be parsed", i, case_file));
        return;
      end
      adc[i] = (word ^ 'h2000) - 'h2000;
    end
    $fclose(file);

    // Level, DC tracking and FIR of the acquisition model
    foreach (adc[i]) begin
      int scaled = (adc[i] * gain + 128) >>> 8;
      int channel = i % NUM_CH;
      adc_clips += int'(scaled > 8191 || scaled < -8192);
      scaled = (scaled > 8191) ? 8191 : ((scaled < -8192) ? -8192 : scaled);
      e[channel].push_back(acq.dc_correct(CH_W'(channel), scaled, dc_shift, dc_sat));
      dc_sat_count += int'(dc_sat);
    end
    acq.cnt_ddc_sat = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      acq.fir(CH_W'(ch), e[ch], len, len, channel_out);
      record[ch] = channel_out;
      foreach (channel_out[m]) begin
        record_peak = (channel_out[m].re > record_peak) ? channel_out[m].re : record_peak;
        record_peak = (-channel_out[m].re > record_peak) ? -channel_out[m].re : record_peak;
        record_peak = (channel_out[m].im > record_peak) ? channel_out[m].im : record_peak;
        record_peak = (-channel_out[m].im > record_peak) ? -channel_out[m].im : record_peak;
      end
    end
    file = $fopen({base, "_record.hex"}, "w");
    if (file == 0) begin
      fail($sformatf("%s_record.hex could not be written", base));
      return;
    end
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int m = 0; m < len; m++) $fdisplay(file, "%08h", record[ch][m]);
    $fclose(file);

    // Float64 migration of the same record
    status = $system($sformatf("python3 dv/py/gen_afe_speckle.py reference %s %s_record.hex %s_float.txt --gain %0d --fir-gain %0d --sinc %0d",
                               case_file, base, base, gain, fir_gain, sinc));
    if (status != 0) begin
      fail($sformatf("reference of %s could not be made (exit %0d)", case_name, status));
      return;
    end
    file = $fopen({base, "_float.txt"}, "r");
    if (file == 0 || $fscanf(file, "%d %d %d %d %d %d %d %d %d %d", head[0], head[1], head[2], head[3], size,
                             head[5], head[6], head[7], head[8], head[9]) != 10) begin
      fail($sformatf("reference of %s could not be read", case_name));
      return;
    end
    ref_re = new[size * LAT_SIZE];
    ref_im = new[size * LAT_SIZE];
    for (int i = 0; i < size * LAT_SIZE; i++)
      if ($fscanf(file, "%f %f", ref_re[i], ref_im[i]) != 2) begin
        fail($sformatf("reference pixel %0d could not be parsed", i));
        return;
      end
    $fclose(file);

    // Migration with OUT_EXP filling 15 bits
    model.angle       = angle;
    model.demod       = 16384;
    model.rec_len     = len;
    model.band_lo     = band_lo;
    model.band_hi     = band_hi;
    model.time_offset = time_offset;
    model.sinc        = sinc != 0;
    model.pick_out_exp(record);
    model.run(record);

    scale = real'(size) * LAT_SIZE / 4.0 / (2.0 ** (model.out_exp + 1 - rdg_mig_model::PASS1_EXP));
    foreach (ref_re[i]) begin
      mag = magnitude(ref_re[i] * scale, ref_im[i] * scale);
      peak = (mag > peak) ? mag : peak;
      mag = magnitude(model.image[i].re - ref_re[i] * scale, model.image[i].im - ref_im[i] * scale);
      worst = (mag > worst) ? mag : worst;
      error_energy += mag * mag;
    end

    // Matrices of passes 2 and 3 for stage_error.py
    if ($value$plusargs("DUMP_STAGES=%s", dump_name)) begin
      file = $fopen(dump_name, "w");
      $fdisplay(file, "%0d %0d %0d", model.band_w, size, model.out_exp);
      foreach (model.exp2[c]) $fdisplay(file, "%0d", model.exp2[c]);
      foreach (model.m2[i]) $fdisplay(file, "%0d %0d", model.m2[i].re, model.m2[i].im);
      foreach (model.exp3[q]) $fdisplay(file, "%0d", model.exp3[q]);
      foreach (model.m3[i]) $fdisplay(file, "%0d %0d", model.m3[i].re, model.m3[i].im);
      foreach (model.image[i]) $fdisplay(file, "%0d %0d", model.image[i].re, model.image[i].im);
      $fclose(file);
    end

    $display("ACCURACY %s gain %0d/256 FIR gain %0d schedules %h %h %h %h: ADC clips %0d, record peak %0d LSB, DC saturations %0d, DDC saturations %0d, OUT_EXP %0d, saturations fft %0d steer %0d stolt %0d align %0d, worst pixel error %.1f dB and RMS error %.1f dB below peak",
             case_name, gain, fir_gain, model.sched[0], model.sched[1], model.sched[2], model.sched[3], adc_clips,
             record_peak, dc_sat_count, acq.cnt_ddc_sat, model.out_exp, model.fft_sat, model.steer_sat, model.stolt_sat,
             model.align_sat, 20.0 * $log10(peak / worst),
             20.0 * $log10(peak / $sqrt(error_energy / (size * LAT_SIZE))));
    if (20.0 * $log10(peak / worst) < 60.0)
      fail($sformatf("%s: image error %.1f dB below peak, target 60 dB", case_name, 20.0 * $log10(peak / worst)));
  endtask

