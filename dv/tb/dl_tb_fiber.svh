// =============================================================================
// dl_tb_fiber.svh : fiber impairments and sampling front end
// =============================================================================

class dl_fiber;
  localparam real PI = 3.14159265358979323846;
  localparam int CD_TAPS = 15;
  localparam int FD_TAPS = 17;
  localparam int ITP_TAPS = 24;
  localparam real LAMBDA = 1550.0e-9;
  localparam real LIGHT = 299792458.0;

  dl_tx   tx;
  dl_rng  rng;

  // ---------------------------------------------------------------------------
  // Link settings
  // ---------------------------------------------------------------------------
  // Rates are those of the build: the sample rate is LANES per clock at
  // 360 MHz and the symbol rate is that over sps, so the reduced build runs
  // at an eighth of the full symbol rate. The channel keeps two samples per
  // symbol and the ADC resamples it at sps.
  real    sps;
  real    symbol_rate;
  real    dispersion_ps_nm;
  real    dgd_symbols;
  real    dgd_angle;
  real    rotation_rad_s;
  real    rotation_start;
  real    rotation_phase;
  real    rotation_after;
  real    linewidth_hz;
  real    freq_offset;
  real    ebn0_db;
  bit     noise_on;
  real    clock_ppm;
  real    start_delay;
  real    full_scale_rms;
  real    phase_start;
  real    skew_samples;
  real    dc_offset          [      2] [      2];
  real    iq_gain            [      2];
  real    iq_angle           [      2];

  // Phase-noise burst and forced quarter turn, in channel samples
  real    burst_linewidth_hz;
  longint burst_from;
  longint burst_until;
  longint jump_at;
  int     jump_quarters;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  cplx_t  cd_taps            [CD_TAPS];
  real    fd_taps            [      2] [FD_TAPS];
  cplx_t  cd_line            [      2] [CD_TAPS];
  cplx_t  fd_line            [      2] [FD_TAPS];
  cplx_t  chan               [      2] [      $];
  longint chan_base;
  longint chan_count;
  real    laser_phase;
  real    rotation_angle;
  longint adc_count;
  longint rate_index;
  real    rate_time;
  real    noise_sigma;
  real    bits_per_pol;
  int     clip_count;

  function new(dl_tx source, int unsigned seed);
    tx                 = source;
    rng                = new(seed);
    sps                = 2.0;
    symbol_rate        = real'(dl_pkg::LANES) * 360.0e6 / sps;
    dispersion_ps_nm   = 0.0;
    dgd_symbols        = 0.0;
    dgd_angle          = PI / 6.0;
    rotation_rad_s     = 0.0;
    rotation_start     = 0.3;
    rotation_phase     = 0.0;
    rotation_after     = 0.0;
    linewidth_hz       = 0.0;
    freq_offset        = 0.0;
    ebn0_db            = 30.0;
    noise_on           = 0;
    clock_ppm          = 0.0;
    start_delay        = 0.0;
    full_scale_rms     = 32.0;
    phase_start        = 0.7;
    skew_samples       = 0.0;
    dc_offset          = '{'{0.0, 0.0}, '{0.0, 0.0}};
    iq_gain            = '{1.0, 1.0};
    iq_angle           = '{0.0, 0.0};
    clip_count         = 0;
    burst_linewidth_hz = 0.0;
    burst_from         = -1;
    burst_until        = -1;
    jump_at            = -1;
    jump_quarters      = 1;
  endfunction

  // Call after the settings and before the first sample
  function void start();
    chan_base    = 0;
    chan_count   = 0;
    adc_count    = 0;
    rate_index   = 0;
    rate_time    = start_delay;
    laser_phase  = phase_start;
    rotation_angle = rotation_start;
    symbol_rate  = real'(dl_pkg::LANES) * 360.0e6 / sps;
    bits_per_pol = real'(tx.bits_per_symbol);
    noise_sigma  = $sqrt(sps / (bits_per_pol * (10.0 ** (ebn0_db / 10.0))));
    foreach (cd_line[p, i]) cd_line[p][i] = '{0.0, 0.0};
    foreach (fd_line[p, i]) fd_line[p][i] = '{0.0, 0.0};
    make_cd();
    make_dgd();
  endfunction

  // ---------------------------------------------------------------------------
  // Residual dispersion all-pass, centred
  // ---------------------------------------------------------------------------
  // The response exp(j*b*w^2) is sampled on a 256-point grid and truncated
  // to CD_TAPS with a Hann window, which is accurate for a few tens of ps/nm.
  function void make_cd();
    localparam int GRID = 256;
    real beta_l;
    real curve;
    real omega;
    real angle;
    real window;
    int  offset;
    beta_l = -dispersion_ps_nm * 1.0e-3 * LAMBDA * LAMBDA / (2.0 * PI * LIGHT);
    curve  = beta_l * (2.0 * symbol_rate) ** 2 / 2.0;
    for (int n = 0; n < CD_TAPS; n++) begin
      offset = n - CD_TAPS / 2;
      cd_taps[n] = '{0.0, 0.0};
      for (int k = 0; k < GRID; k++) begin
        omega = 2.0 * PI * real'(k - GRID / 2) / real'(GRID);
        angle = curve * omega * omega + omega * real'(offset);
        cd_taps[n].re += $cos(angle) / real'(GRID);
        cd_taps[n].im += $sin(angle) / real'(GRID);
      end
      window = 0.5 + 0.5 * $cos(2.0 * PI * real'(offset) / real'(CD_TAPS + 1));
      cd_taps[n].re *= window;
      cd_taps[n].im *= window;
    end
  endfunction

  // Half the DGD on each principal axis, windowed-sinc fractional delay
  function void make_dgd();
    real delay;
    real arg;
    for (int p = 0; p < 2; p++) begin
      delay = (p == 0 ? 1.0 : -1.0) * dgd_symbols;
      for (int n = 0; n < FD_TAPS; n++) begin
        arg = real'(n - FD_TAPS / 2) - delay;
        fd_taps[p][n] = sinc(arg) * (0.42 + 0.5 * $cos(PI * arg / real'(FD_TAPS / 2 + 1)) +
                                     0.08 * $cos(2.0 * PI * arg / real'(FD_TAPS / 2 + 1)));
      end
    end
  endfunction

  static function real sinc(real arg);
    if (arg < 1e-12 && arg > -1e-12) return 1.0;
    return $sin(PI * arg) / (PI * arg);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel sample k at two samples per symbol
  // ---------------------------------------------------------------------------
  function void channel_sample();
    cplx_t sample[2];
    cplx_t tmp[2];
    real angle;
    real cs;
    real sn;
    real mix_re;
    real mix_im;
    tx.next_sample(sample);

    // Residual dispersion
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < CD_TAPS - 1; i++) cd_line[p][i] = cd_line[p][i+1];
      cd_line[p][CD_TAPS-1] = sample[p];
      tmp[p] = '{0.0, 0.0};
      for (int i = 0; i < CD_TAPS; i++) begin
        tmp[p].re += cd_line[p][CD_TAPS-1-i].re * cd_taps[i].re -
                     cd_line[p][CD_TAPS-1-i].im * cd_taps[i].im;
        tmp[p].im += cd_line[p][CD_TAPS-1-i].re * cd_taps[i].im +
                     cd_line[p][CD_TAPS-1-i].im * cd_taps[i].re;
      end
    end

    // DGD on axes rotated by dgd_angle
    cs = $cos(dgd_angle);
    sn = $sin(dgd_angle);
    sample[0] = '{cs * tmp[0].re + sn * tmp[1].re, cs * tmp[0].im + sn * tmp[1].im};
    sample[1] = '{-sn * tmp[0].re + cs * tmp[1].re, -sn * tmp[0].im + cs * tmp[1].im};
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < FD_TAPS - 1; i++) fd_line[p][i] = fd_line[p][i+1];
      fd_line[p][FD_TAPS-1] = sample[p];
      tmp[p] = '{0.0, 0.0};
      for (int i = 0; i < FD_TAPS; i++) begin
        tmp[p].re += fd_line[p][FD_TAPS-1-i].re * fd_taps[p][i];
        tmp[p].im += fd_line[p][FD_TAPS-1-i].im * fd_taps[p][i];
      end
    end
    sample[0] = '{cs * tmp[0].re - sn * tmp[1].re, cs * tmp[0].im - sn * tmp[1].im};
    sample[1] = '{sn * tmp[0].re + cs * tmp[1].re, sn * tmp[0].im + cs * tmp[1].im};

    // Rotation about S3, accumulated so that the speed may change in a run.
    // A rotation_phase p gives the Jones matrix [c, -s*e^-jp; s*e^jp, c],
    // so p = pi/2 at an angle of pi/4 is the even mix [1, j; j, 1]/sqrt(2).
    // At p = 0 the products with the zero sine are exact, and the runs
    // without the phase keep their samples.
    angle     = rotation_angle;
    rotation_angle += rotation_rad_s / (2.0 * symbol_rate);
    cs = $cos(angle);
    sn = $sin(angle);
    mix_re = sn * $cos(rotation_phase);
    mix_im = sn * $sin(rotation_phase);
    tmp[0] = '{
        cs * sample[0].re - (mix_re * sample[1].re + mix_im * sample[1].im),
        cs * sample[0].im - (mix_re * sample[1].im - mix_im * sample[1].re)
    };
    tmp[1] = '{
        (mix_re * sample[0].re - mix_im * sample[0].im) + cs * sample[1].re,
        (mix_re * sample[0].im + mix_im * sample[0].re) + cs * sample[1].im
    };

    // Fixed real rotation after the mix, skipped at 0 so that other runs
    // keep their samples
    if (rotation_after != 0.0) begin
      cs = $cos(rotation_after);
      sn = $sin(rotation_after);
      sample[0] = tmp[0];
      sample[1] = tmp[1];
      tmp[0] = '{cs * sample[0].re - sn * sample[1].re, cs * sample[0].im - sn * sample[1].im};
      tmp[1] = '{sn * sample[0].re + cs * sample[1].re, sn * sample[0].im + cs * sample[1].im};
    end

    // Laser phase noise and frequency offset
    cs = $cos(laser_phase);
    sn = $sin(laser_phase);
    for (int p = 0; p < 2; p++) begin
      sample[p] = '{cs * tmp[p].re - sn * tmp[p].im, sn * tmp[p].re + cs * tmp[p].im};
      chan[p].push_back(sample[p]);
    end
    laser_phase += PI * freq_offset;
    if (linewidth_hz > 0.0) laser_phase += $sqrt(PI * linewidth_hz / symbol_rate) * rng.gauss();

    // Burst and quarter turn. The burst draws on the noise generator only
    // while it is active, so runs without it keep their noise.
    if (chan_count >= burst_from && chan_count < burst_until)
      laser_phase += $sqrt(PI * burst_linewidth_hz / symbol_rate) * rng.gauss();
    if (chan_count == jump_at) laser_phase += real'(jump_quarters) * PI / 2.0;
    chan_count++;
  endfunction

  // ---------------------------------------------------------------------------
  // ADC sample n, with clock offset, AWGN and 8-bit quantization
  // ---------------------------------------------------------------------------
  // The filters are centred, so symbol c sits at channel time 2c plus the
  // sampling phase; ADC sample n is taken at start_delay + n*spacing. The
  // noise is white over the sample rate, so its variance per sample grows
  // with sps at a given Eb/N0.
  function real adc_spacing();
    return (2.0 / sps) * (1.0 + clock_ppm * 1.0e-6);
  endfunction

  function real adc_time(longint index);
    return rate_time + real'(index - rate_index) * adc_spacing();
  endfunction

  // First ADC sample taken at or after a channel time
  function longint first_sample_at(real channel_time);
    return rate_index + longint'($ceil((channel_time - rate_time) / adc_spacing()));
  endfunction

  // New rate from the next ADC sample on, without a jump in time. The time
  // goes through a local because Verilator 5.052 passes rate_time itself as
  // the result of adc_time and clears it before adc_time reads it, which
  // moved the stream back by the length of the previous rate.
  function void set_rate(real new_sps);
    real now;
    now         = adc_time(adc_count);
    rate_time   = now;
    rate_index  = adc_count;
    sps         = new_sps;
    symbol_rate = real'(dl_pkg::LANES) * 360.0e6 / sps;
    noise_sigma = $sqrt(sps / (bits_per_pol * (10.0 ** (ebn0_db / 10.0))));
  endfunction

  // Noise for the Eb/N0 of the format on the line. A format change in traffic
  // therefore keeps the Eb/N0 of the run, as the BER bound of every format
  // assumes, where the level set at the start would hold Es/N0 instead.
  function real line_noise(int bits);
    return $sqrt(sps / (real'(bits) * (10.0 ** (ebn0_db / 10.0))));
  endfunction

  // The Y path lags X by skew_samples. The receiver IQ imbalance scales
  // Q by iq_gain and leaks I into it by iq_angle, and DC adds per rail.
  function void adc_sample(output logic signed [7:0] value[2][2]);
    real    when [2];
    longint first[2];
    longint low;
    real    frac;
    real    weight;
    real    arg;
    cplx_t  acc;
    real    rail_i;
    real    rail_q;
    real    scale;
    real    sigma;

    for (int p = 0; p < 2; p++) begin
      when[p] = adc_time(adc_count) + real'(CD_TAPS / 2 + FD_TAPS / 2) +
          (p == 1 ? -skew_samples : 0.0);
      first[p] = longint'($floor(when[p])) - ITP_TAPS / 2 + 1;
    end
    low = first[0] < first[1] ? first[0] : first[1];
    while (chan_count < first[0] + ITP_TAPS || chan_count < first[1] + ITP_TAPS) channel_sample();
    while (chan_base < low) begin
      void'(chan[0].pop_front());
      void'(chan[1].pop_front());
      chan_base++;
    end

    scale = full_scale_rms * $sqrt(2.0);
    for (int p = 0; p < 2; p++) begin
      frac = when[p] - $floor(when[p]);
      acc  = '{0.0, 0.0};
      for (int i = 0; i < ITP_TAPS; i++) begin
        arg = real'(i - ITP_TAPS / 2 + 1) - frac;
        weight = sinc(arg) * (0.42 + 0.5 * $cos(PI * arg / real'(ITP_TAPS / 2 + 1)) +
                              0.08 * $cos(2.0 * PI * arg / real'(ITP_TAPS / 2 + 1)));
        acc.re += chan[p][first[p]-chan_base+i].re * weight;
        acc.im += chan[p][first[p]-chan_base+i].im * weight;
      end
      if (noise_on) begin
        sigma = line_noise(tx.line_bits(p, longint'($floor(adc_time(adc_count) / 2.0 + 0.5))));
        acc.re += sigma * $sqrt(0.5) * rng.gauss();
        acc.im += sigma * $sqrt(0.5) * rng.gauss();
      end
      rail_i = acc.re;
      rail_q = iq_gain[p] * (acc.im * $cos(iq_angle[p]) + acc.re * $sin(iq_angle[p]));
      value[p][0] = quantize(rail_i * scale + dc_offset[p][0]);
      value[p][1] = quantize(rail_q * scale + dc_offset[p][1]);
    end
    adc_count++;
  endfunction

  function logic signed [7:0] quantize(real rail);
    int level;
    level = int'($floor(rail + 0.5));
    if (level > 127 || level < -128) clip_count++;
    if (level > 127) level = 127;
    if (level < -128) level = -128;
    return 8'(level);
  endfunction
endclass
