// =============================================================================
// dl_tb_frontend.svh : upstream front end, valid gaps and lane packing
// =============================================================================

typedef enum int {
  GAP_NONE,
  GAP_RANDOM,
  GAP_BURSTY,
  GAP_LONG
} gap_e;

class dl_frontend;
  dl_fiber fiber;
  dl_rng   rng;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  gap_e    pattern;
  int      random_pct;
  int      burst_max;
  int      long_min;
  int      long_max;
  int      long_every;
  real     backlog_max;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  real     credit;
  int      gap_left;
  longint  block_count;
  longint  block_cycle [$];
  longint  cycle_base;

  function new(dl_fiber source, int unsigned seed);
    fiber       = source;
    rng         = new(seed);
    pattern     = GAP_NONE;
    random_pct  = 10;
    burst_max   = 8;
    long_min    = 50;
    long_max    = 200;
    long_every  = 2000;
    backlog_max = 2.0;
    credit      = 0.0;
    gap_left    = 0;
    block_count = 0;
    cycle_base  = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid decision for one cycle
  // ---------------------------------------------------------------------------
  // With a slow sample clock the ADC delivers LANES/(1+delta) samples per
  // cycle, so a block is ready in at most 1/(1+delta) of the cycles. Blocks
  // held back by a gap are sent later, up to backlog_max of them, and are
  // then sent in every cycle until the backlog is gone.
  function bit want_block();
    real rate;
    rate   = 1.0 / (1.0 + fiber.clock_ppm * 1.0e-6);
    credit = credit + (rate > 1.0 ? 1.0 : rate);
    if (credit > backlog_max) credit = backlog_max;
    if (gap_left > 0) begin
      gap_left--;
      return 0;
    end
    case (pattern)
      GAP_RANDOM: if (rng.range(0, 99) < random_pct) return 0;
      GAP_BURSTY:
      if (rng.range(0, 99) < 3) begin
        gap_left = rng.range(1, burst_max) - 1;
        return 0;
      end
      GAP_LONG:
      if (rng.range(1, long_every) == 1) begin
        gap_left = rng.range(long_min, long_max) - 1;
        return 0;
      end
      default: ;
    endcase
    if (credit < 1.0) return 0;
    credit -= 1.0;
    return 1;
  endfunction

  // Front-end stall of a given length
  function void stall(int cycles);
    gap_left = cycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Next input block, packed per the input block format
  // ---------------------------------------------------------------------------
  function logic [dl_pkg::IN_DATA_W-1:0] next_block(longint cycle);
    logic        [dl_pkg::IN_DATA_W-1:0] data;
    logic signed [                  7:0] value[2][2];
    for (int lane = 0; lane < dl_pkg::LANES; lane++) begin
      fiber.adc_sample(value);
      data[32*lane+:8]    = value[0][0];
      data[32*lane+8+:8]  = value[0][1];
      data[32*lane+16+:8] = value[1][0];
      data[32*lane+24+:8] = value[1][1];
    end
    block_cycle.push_back(cycle);
    block_count++;
    return data;
  endfunction

  // Cycle in which ADC sample n entered the block, or -1 if not yet sent
  function longint sample_cycle(longint index);
    longint block;
    block = index / dl_pkg::LANES - cycle_base;
    if (block < 0 || block >= block_cycle.size()) return -1;
    return block_cycle[block];
  endfunction
endclass
