// =============================================================================
// tb_cpr_model.sv : behavioral model of dl_cpr from the specification
// =============================================================================

package tb_cpr_model;

  // ===========================================================================
  // Shared arithmetic
  // ===========================================================================
  function automatic longint round_shift(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint clip(longint value, int width);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic int bit_length(longint value);
    int length;
    length = 0;
    while (value != 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  function automatic longint quarter_cos(int index);
    return longint'($floor(1024.0 * $cos(2.0 * 3.14159265358979323846 * index / 1024.0) + 0.5));
  endfunction

  function automatic void trig(int phase, output longint c, output longint s);
    int     k;
    int     q;
    int     m;
    longint c0;
    longint s0;
    k  = ((phase + 32) >> 6) & 1023;
    q  = k >> 8;
    m  = k & 255;
    c0 = quarter_cos(m);
    s0 = quarter_cos(256 - m);
    case (q)
      0: begin
        c = c0;
        s = s0;
      end
      1: begin
        c = -s0;
        s = c0;
      end
      2: begin
        c = -c0;
        s = -s0;
      end
      default: begin
        c = s0;
        s = -c0;
      end
    endcase
  endfunction

  function automatic void derotate(longint xr, longint xi, int phase, output longint rr,
                                   output longint ri);
    longint c;
    longint s;
    trig(phase, c, s);
    rr = clip(round_shift(xr * c + xi * s, 10), 10);
    ri = clip(round_shift(xi * c - xr * s, 10), 10);
  endfunction

  function automatic int vector_angle(longint x, longint y);
    int     table_atan[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    longint u;
    longint v;
    int     b;
    longint a;
    u = (x < 0) ? -x - 1 : x;
    v = (y < 0) ? -y - 1 : y;
    b = bit_length(u | v);
    if (b > 16) begin
      x = x >>> (b - 16);
      y = y >>> (b - 16);
    end
    a = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      a = 32768;
    end
    for (int i = 0; i < 14; i++) begin
      longint nx;
      longint ny;
      if (y >= 0) begin
        nx = x + (y >>> i);
        ny = y - (x >>> i);
        a  = a + table_atan[i];
      end else begin
        nx = x - (y >>> i);
        ny = y + (x >>> i);
        a  = a - table_atan[i];
      end
      x = nx;
      y = ny;
    end
    return int'(a & 65535);
  endfunction

  // ===========================================================================
  // Fourth power of one symbol
  // ===========================================================================
  function automatic void fourth(longint xr, longint xi, output longint vr, output longint vi);
    longint sr;
    longint si;
    sr = round_shift(xr * xr - xi * xi, 5);
    si = round_shift(2 * xr * xi, 5);
    vr = round_shift(sr * sr - si * si, 10);
    vi = round_shift(2 * sr * si, 10);
  endfunction

  // ===========================================================================
  // Format grid
  // ===========================================================================
  // Levels are the ideal levels at the reference power 32768 rounded to the
  // nearest integer at each scale, thresholds the mean of neighbours rounded
  // up. A value is decided to the number of thresholds at or below it.
  function automatic int grid_levels(int fmt);
    return (fmt == 1) ? 4 : (fmt == 2) ? 8 : 2;
  endfunction

  function automatic real grid_step(int fmt);
    return (fmt == 1) ? $sqrt(32768.0 / 10.0) : (fmt == 2) ? $sqrt(32768.0 / 42.0) : 128.0;
  endfunction

  function automatic longint grid_level(int fmt, int index, int scale);
    real ideal;
    ideal = real'(2 * index - grid_levels(fmt) + 1) * grid_step(fmt) / real'(scale);
    return longint'($floor(ideal + 0.5));
  endfunction

  function automatic int grid_decide(longint value, int fmt, int scale);
    int index;
    index = 0;
    for (int k = 1; k < grid_levels(fmt); k++) begin
      longint sum;
      longint thresh;
      sum    = grid_level(fmt, k - 1, scale) + grid_level(fmt, k, scale);
      thresh = (sum >= 0) ? (sum + 1) / 2 : -((-sum) / 2);
      if (value >= thresh) index = k;
    end
    return index;
  endfunction

  function automatic int level_index(longint value, int fmt);
    return grid_decide(value, fmt, 1);
  endfunction

  // ===========================================================================
  // Blind phase search distance of one symbol and test phase
  // ===========================================================================
  function automatic longint reduce8(longint value);
    return clip(round_shift(value, 2), 8);
  endfunction

  function automatic int rail_distance(longint value, int fmt);
    longint error;
    error = value - grid_level(fmt, grid_decide(value, fmt, 4), 4);
    if (error < 0) error = -error;
    return (error > 31) ? 31 : int'(error);
  endfunction

  function automatic int bps_distance(longint xr, longint xi, int fmt, int b);
    int c_table[17] = '{
        128,
        128,
        127,
        127,
        126,
        124,
        122,
        121,
        118,
        116,
        113,
        110,
        106,
        103,
        99,
        95,
        91
    };
    int s_table[17] = '{0, 6, 13, 19, 25, 31, 37, 43, 49, 55, 60, 66, 71, 76, 81, 86, 91};
    longint zr;
    longint zi;
    longint sg;
    longint yr;
    longint yi;
    int k;
    int tr;
    int ti;
    zr = reduce8(xr);
    zi = reduce8(xi);
    k  = (b >= 16) ? b - 16 : 16 - b;
    sg = (b >= 16) ? 1 : -1;
    yr = round_shift(zr * c_table[k] + sg * zi * s_table[k], 7);
    yi = round_shift(zi * c_table[k] - sg * zr * s_table[k], 7);
    tr = rail_distance(yr, fmt);
    ti = rail_distance(yi, fmt);
    return tr * tr + ti * ti;
  endfunction

endpackage
