// =============================================================================
// dl_tb_rng.svh : seeded random source for testbench models
// =============================================================================

// Each model owns one generator, so adding draws to one model never shifts
// the stream of another.
class dl_rng;
  local longint unsigned state;
  local bit              have_spare;
  local real             spare;

  function new(int unsigned seed);
    state      = 64'h9E3779B97F4A7C15 ^ {32'h0, seed};
    have_spare = 0;
    repeat (4) void'(next64());
  endfunction

  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  function int unsigned next32();
    longint unsigned value;
    value = next64();
    return value[63:32];
  endfunction

  // Uniform in (0, 1)
  function real uniform();
    longint unsigned value;
    value = next64() >> 11;
    return (real'(value) + 0.5) / 9007199254740992.0;
  endfunction

  function int range(int low, int high);
    return low + int'(next32() % (high - low + 1));
  endfunction

  // Unit-variance normal, Box-Muller
  function real gauss();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    radius     = $sqrt(-2.0 * $ln(uniform()));
    angle      = 2.0 * 3.14159265358979323846 * uniform();
    spare      = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction
endclass
