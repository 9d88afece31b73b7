// =============================================================================
// dl_tb_tx.svh : superframe transmitter with RRC shaping
// =============================================================================

class dl_tx;
  localparam int RRC_SPAN = 16;
  localparam int RRC_LEN = 4 * RRC_SPAN + 1;
  localparam real ROLLOFF = 0.25;
  localparam real PI = 3.14159265358979323846;

  dl_rng        rng;

  // ---------------------------------------------------------------------------
  // Framing setup
  // ---------------------------------------------------------------------------
  int           bits_per_symbol;
  int           pilot_period;
  int           pilot_groups;
  int           frame_len;
  int           data_per_frame;
  bit     [1:0] header          [      2] [   dl_pkg::HDR_LEN];
  bit     [1:0] pilots          [      2] [dl_pkg::MAX_PILOTS];

  // ---------------------------------------------------------------------------
  // Symbol state and log
  // ---------------------------------------------------------------------------
  longint       symbol_count;
  int           frame_pos;
  longint       frame_count;
  int           data_log        [      $];
  longint       data_index      [      $];
  longint       log_base;
  longint       frame_first     [      $];
  int           frame_size      [      $];
  int           frame_bits      [      $];
  longint       frame_symbol    [      $];
  int           next_period;
  int           next_groups;
  bit           next_pending;
  longint       next_frame;
  bit     [1:0] next_header     [      2] [   dl_pkg::HDR_LEN];
  bit     [1:0] next_pilots     [      2] [dl_pkg::MAX_PILOTS];
  int           next_bits;
  longint       next_bits_frame;

  // ---------------------------------------------------------------------------
  // Header corruption
  // ---------------------------------------------------------------------------
  int           corrupt_left;
  bit           corrupt_now;
  dl_rng        corrupt_rng;

  // ---------------------------------------------------------------------------
  // Shaping
  // ---------------------------------------------------------------------------
  real          rrc             [RRC_LEN];
  cplx_t        history         [      2] [      2*RRC_SPAN+1];
  int           pol_offset;
  cplx_t        lag_line        [                 $];
  cplx_t        out_queue       [      2] [                 $];
  longint       sample_count;

  function new(int unsigned seed, int bits = 2, int period = 16, int groups = 8);
    rng             = new(seed);
    bits_per_symbol = bits;
    set_frame(period, groups);
    symbol_count    = 0;
    frame_pos       = 0;
    frame_count     = 0;
    log_base        = 0;
    sample_count    = 0;
    next_pending    = 0;
    next_frame      = -1;
    next_bits       = bits;
    next_bits_frame = -1;
    corrupt_left = 0;
    corrupt_now  = 0;
    corrupt_rng  = new(seed ^ 32'h00C0_FFEE);
    pol_offset   = 0;
    foreach (header[p, i]) header[p][i] = 2'(rng.next32());
    foreach (pilots[p, i]) pilots[p][i] = 2'(rng.next32());
    foreach (history[p, i]) history[p][i] = '{0.0, 0.0};
    make_rrc();
  endfunction

  function void set_frame(int period, int groups);
    pilot_period   = period;
    pilot_groups   = groups;
    frame_len      = dl_pkg::HDR_LEN + period * groups;
    data_per_frame = groups * (period - 1);
  endfunction

  // Bits per symbol and polarization of an EQ_CTRL.FMT code, 3 being QPSK
  static function int format_bits(int fmt);
    case (fmt)
      1:       return 4;
      2:       return 6;
      default: return 2;
    endcase
  endfunction

  function void set_format(int fmt);
    bits_per_symbol = format_bits(fmt);
    next_bits       = bits_per_symbol;
  endfunction

  // Payload format from superframe at_frame on
  function void change_format(int fmt, longint at_frame);
    next_bits       = format_bits(fmt);
    next_bits_frame = at_frame;
  endfunction

  static function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Root raised cosine, sum of squares 2 for unit power at 2 samples per symbol
  // ---------------------------------------------------------------------------
  function void make_rrc();
    real time_sym;
    real energy;
    real denom;
    energy = 0.0;
    for (int n = 0; n < RRC_LEN; n++) begin
      time_sym = real'(n - 2 * RRC_SPAN) / 2.0;
      if (time_sym == 0.0) begin
        rrc[n] = 1.0 - ROLLOFF + 4.0 * ROLLOFF / PI;
      end else if (magnitude(magnitude(time_sym) - 1.0 / (4.0 * ROLLOFF)) < 1e-9) begin
        rrc[n] = ROLLOFF / $sqrt(2.0) * ((1.0 + 2.0 / PI) * $sin(PI / (4.0 * ROLLOFF)) +
                                         (1.0 - 2.0 / PI) * $cos(PI / (4.0 * ROLLOFF)));
      end else begin
        denom = PI * time_sym * (1.0 - (4.0 * ROLLOFF * time_sym) ** 2);
        rrc[n] = ($sin(PI * time_sym * (1.0 - ROLLOFF)) +
                  4.0 * ROLLOFF * time_sym * $cos(PI * time_sym * (1.0 + ROLLOFF))) / denom;
      end
      energy += rrc[n] * rrc[n];
    end
    for (int n = 0; n < RRC_LEN; n++) rrc[n] *= $sqrt(2.0 / energy);
  endfunction

  // ---------------------------------------------------------------------------
  // Gray mapping
  // ---------------------------------------------------------------------------
  // One dimension of a Gray-coded PAM: first bit is the sign (0 positive),
  // the rest select the magnitude ring from the outside in.
  static function int gray_pam(int bits, int count);
    int level;
    int ring;
    int gray;
    if (count == 1) return (bits & 1) ? -1 : 1;
    gray = 0;
    for (int b = 1; b < count; b++) gray = (gray << 1) | ((bits >> b) & 1);
    ring = gray;
    for (int shift = 1; shift < count; shift++) ring ^= gray >> shift;
    level = 2 * ((1 << (count - 1)) - 1 - ring) + 1;
    return (bits & 1) ? -level : level;
  endfunction

  static function real norm_scale(int bits);
    case (bits)
      2:       return 1.0 / $sqrt(2.0);
      4:       return 1.0 / $sqrt(10.0);
      default: return 1.0 / $sqrt(42.0);
    endcase
  endfunction

  // Bits [m/2-1:0] go to I and [m-1:m/2] to Q
  function cplx_t map_data(int bits);
    int half;
    cplx_t point;
    half     = bits_per_symbol / 2;
    point.re = real'(gray_pam(bits & ((1 << half) - 1), half)) * norm_scale(bits_per_symbol);
    point.im = real'(gray_pam(bits >> half, half)) * norm_scale(bits_per_symbol);
    return point;
  endfunction

  // Known symbols are QPSK points at the mean data power of every format
  function cplx_t map_known(bit [1:0] value);
    real   level;
    cplx_t point;
    level    = 1.0 / $sqrt(2.0);
    point.re = value[0] ? -level : level;
    point.im = value[1] ? -level : level;
    return point;
  endfunction

  // CMA radius of the sent superframe at the reference power, in units of
  // 64 LSB^2: R = round(512*(K + (L - K)*kappa)/L) with K known symbols in L
  // and kappa the data kurtosis of the ideal grid
  function int cma_radius(int bits);
    int  levels;
    int  known;
    real level_i;
    real level_q;
    real power;
    real second;
    real fourth;
    real kurtosis;
    levels = 1 << (bits / 2);
    second = 0.0;
    fourth = 0.0;
    for (int i = 0; i < levels; i++)
    for (int q = 0; q < levels; q++) begin
      level_i = real'(2 * i - levels + 1);
      level_q = real'(2 * q - levels + 1);
      power   = level_i * level_i + level_q * level_q;
      second += power;
      fourth += power * power;
    end
    kurtosis = fourth * real'(levels * levels) / (second * second);
    known    = frame_len - data_per_frame;
    return int'(512.0 * (real'(known) + real'(data_per_frame) * kurtosis) / real'(frame_len));
  endfunction

  // ---------------------------------------------------------------------------
  // Next symbol of both polarizations
  // ---------------------------------------------------------------------------
  function void next_symbol(output cplx_t symbol[2]);
    int pos;
    int bits;
    if (frame_pos == 0) begin
      if (next_pending && frame_count >= next_frame) begin
        set_frame(next_period, next_groups);
        header       = next_header;
        pilots       = next_pilots;
        next_pending = 0;
      end
      if (next_bits_frame >= 0 && frame_count >= next_bits_frame) begin
        bits_per_symbol = next_bits;
        next_bits_frame = -1;
      end
      frame_first.push_back(log_base + data_log.size());
      frame_size.push_back(data_per_frame);
      frame_bits.push_back(bits_per_symbol);
      frame_symbol.push_back(symbol_count);
      corrupt_now = corrupt_left > 0;
      if (corrupt_now) corrupt_left--;
    end
    pos = frame_pos - dl_pkg::HDR_LEN;
    if (frame_pos < dl_pkg::HDR_LEN) begin
      for (int p = 0; p < 2; p++) begin
        symbol[p] = map_known(corrupt_now ? 2'(corrupt_rng.next32()) : header[p][frame_pos]);
      end
    end else if (pos % pilot_period == 0) begin
      for (int p = 0; p < 2; p++) symbol[p] = map_known(pilots[p][pos/pilot_period]);
    end else begin
      bits = int'(rng.next32() & ((1 << (2 * bits_per_symbol)) - 1));
      symbol[0] = map_data(bits & ((1 << bits_per_symbol) - 1));
      symbol[1] = map_data(bits >> bits_per_symbol);
      data_log.push_back(bits);
      data_index.push_back(symbol_count);
    end
    symbol_count++;
    frame_pos++;
    if (frame_pos == frame_len) begin
      frame_pos = 0;
      frame_count++;
    end
  endfunction

  // Bits per symbol of the superframe that polarization p sends at symbol
  // time c on the line, after the offset between the polarizations
  function int line_bits(int p, longint c);
    longint sent;
    sent = c;
    if (pol_offset > 0 && p == 1) sent = c - pol_offset;
    if (pol_offset < 0 && p == 0) sent = c + pol_offset;
    for (int f = frame_symbol.size() - 1; f >= 0; f--) if (frame_symbol[f] <= sent) return frame_bits[f];
    return bits_per_symbol;
  endfunction

  // New structure and known symbols from superframe at_frame on, or from the
  // next superframe start when at_frame is negative
  function void change_frame(int period, int groups, int unsigned seed, longint at_frame = -1);
    dl_rng draw;
    draw        = new(seed);
    next_frame  = at_frame;
    next_period = period;
    next_groups = groups;
    foreach (next_header[p, i]) next_header[p][i] = 2'(draw.next32());
    foreach (next_pilots[p, i]) next_pilots[p][i] = 2'(draw.next32());
    next_pending = 1;
  endfunction

  // Random header symbols in the next count superframes, pilots unchanged
  function void corrupt_headers(int count);
    corrupt_left = count;
  endfunction

  // Bank image of the pilot memory layout
  function logic [dl_pkg::PILOT_BITS-1:0] bank_image(bit use_next);
    logic [dl_pkg::PILOT_BITS-1:0] image;
    for (int i = 0; i < dl_pkg::HDR_LEN; i++) begin
      image[2*i+:2]     = use_next ? next_header[0][i] : header[0][i];
      image[128+2*i+:2] = use_next ? next_header[1][i] : header[1][i];
    end
    for (int k = 0; k < dl_pkg::MAX_PILOTS; k++) begin
      image[256+2*k+:2] = use_next ? next_pilots[0][k] : pilots[0][k];
      image[512+2*k+:2] = use_next ? next_pilots[1][k] : pilots[1][k];
    end
    return image;
  endfunction

  // Drop logged data before a given data ordinal
  function void trim_log(longint keep_from);
    while (log_base < keep_from && data_log.size() > 0) begin
      void'(data_log.pop_front());
      void'(data_index.pop_front());
      log_base++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Offset between the polarizations at the transmitter
  // ---------------------------------------------------------------------------
  // Y is sent pol_offset symbols after X (X after Y when negative), ahead of
  // the fiber, so the equalizer still sees one channel per symbol and the
  // offset remains between its outputs. The lagging polarization starts
  // with silence.
  function void offset_pols(inout cplx_t symbol[2]);
    int lagging;
    if (pol_offset == 0) return;
    lagging = pol_offset > 0 ? 1 : 0;
    if (lag_line.size() == 0) repeat (pol_offset > 0 ? pol_offset : -pol_offset) lag_line.push_back('{0.0, 0.0});
    lag_line.push_back(symbol[lagging]);
    symbol[lagging] = lag_line.pop_front();
  endfunction

  // ---------------------------------------------------------------------------
  // Shaped output, two samples per symbol
  // ---------------------------------------------------------------------------
  // Sample 2c is the centre of symbol c, so the shaping adds no index offset.
  function void shape_symbol();
    cplx_t symbol[2];
    cplx_t acc;
    int    tap;
    next_symbol(symbol);
    offset_pols(symbol);
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 2 * RRC_SPAN; i++) history[p][i] = history[p][i+1];
      history[p][2*RRC_SPAN] = symbol[p];
      for (int phase = 0; phase < 2; phase++) begin
        acc = '{0.0, 0.0};
        for (int i = 0; i <= 2 * RRC_SPAN; i++) begin
          tap = 2 * RRC_SPAN + phase - 2 * (i - RRC_SPAN);
          if (tap >= 0 && tap < RRC_LEN) begin
            acc.re += history[p][i].re * rrc[tap];
            acc.im += history[p][i].im * rrc[tap];
          end
        end
        out_queue[p].push_back(acc);
      end
    end
  endfunction

  // Sample k of both polarizations, in order
  function void next_sample(output cplx_t sample[2]);
    if (out_queue[0].size() == 0) begin
      if (sample_count == 0) repeat (RRC_SPAN) shape_symbol_silent();
      shape_symbol();
    end
    sample[0] = out_queue[0].pop_front();
    sample[1] = out_queue[1].pop_front();
    sample_count++;
  endfunction

  // Prime the history so that output sample 0 is the centre of symbol 0
  local function void shape_symbol_silent();
    cplx_t symbol[2];
    next_symbol(symbol);
    offset_pols(symbol);
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 2 * RRC_SPAN; i++) history[p][i] = history[p][i+1];
      history[p][2*RRC_SPAN] = symbol[p];
    end
  endfunction
endclass
