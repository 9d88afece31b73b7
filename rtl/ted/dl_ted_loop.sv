// =============================================================================
// dl_ted_loop.sv : PI loop filter, step clamp and lock metric
// =============================================================================

module dl_ted_loop
  import dl_pkg::*;
  import dl_ted_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   step,
    input  ted_err_t               err,
    input  logic                   err_valid,
    input  logic                   run,
    input  logic                   freeze,
    input  logic     [SHIFT_W-1:0] kp_shift,
    input  logic     [SHIFT_W-1:0] ki_shift,
    input  logic     [  SPS_W-1:0] sps,
    output step_t                  step_size,
    output logic                   clamp,
    output logic     [ LOCK_W-1:0] lock
);

  typedef logic signed [INT_W-1:0] integ_t;
  typedef logic signed [ERR_WIDE_W-1:0] integ_sum_t;
  typedef logic signed [PROP_W-1:0] prop_t;
  typedef logic signed [INT_W+1:0] integ_inc_t;
  typedef logic signed [STEP_RAW_W-1:0] step_raw_t;
  typedef logic [LOCK_F_W-1:0] lock_f_t;
  typedef logic signed [LOCK_F_W:0] lock_diff_t;

  localparam integ_sum_t INT_MAX = integ_sum_t'(2 ** (INT_W - 1) - 1);
  localparam integ_sum_t INT_MIN = -integ_sum_t'(2 ** (INT_W - 1));
  localparam integ_sum_t INC_MAX = integ_sum_t'(2 ** (INT_W + 1) - 1);
  localparam integ_sum_t INC_MIN = -integ_sum_t'(2 ** (INT_W + 1));
  localparam integ_sum_t PROP_MAX = integ_sum_t'(2 ** (PROP_W - 1) - 1);
  localparam integ_sum_t PROP_MIN = -integ_sum_t'(2 ** (PROP_W - 1));
  localparam step_raw_t RAW_MIN = step_raw_t'(STEP_MIN);
  localparam step_raw_t RAW_MAX = step_raw_t'(STEP_MAX);
  localparam lock_f_t LOCK_TOP = '1;

  prop_t                      prop;
  prop_t                      prop_q9;
  integ_inc_t                 integ_inc;
  integ_t                     integ;
  lock_f_t                    magnitude;
  logic                       magnitude_valid;
  lock_f_t                    lock_filter;
  lock_f_t                    lock_filter_next;
  step_raw_t                  step_raw;
  logic                       clamp_high;
  logic                       clamp_low;
  logic                       integ_hold;
  logic       [TED_ERR_W-1:0] err_abs;

  // ===========================================================================
  // T8: shifted error terms and error magnitude
  // ===========================================================================
  assign err_abs = err[TED_ERR_W-1] ? TED_ERR_W'(-err) : err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prop            <= '0;
      integ_inc       <= '0;
      magnitude       <= '0;
      magnitude_valid <= 1'b0;
    end else if (step) begin
      if (run && !freeze) begin
        prop      <= prop_term(err, kp_shift);
        integ_inc <= integ_step(err, ki_shift);
      end else begin
        prop      <= '0;
        integ_inc <= '0;
      end
      magnitude       <= ((err_abs >> LOCK_PRE_SHR) > TED_ERR_W'(LOCK_TOP)) ? LOCK_TOP
          : lock_f_t'(err_abs >> LOCK_PRE_SHR);
      magnitude_valid <= err_valid;
    end
  end

  // ===========================================================================
  // T9: integrator and lock filter
  // ===========================================================================
  // The integrator holds while the step is clipped and the increment points
  // further out, so it cannot wind up at a limit. A stopped loop clears it, so
  // every acquisition restart begins at the nominal step.
  assign integ_hold = (clamp_high && !integ_inc[INT_W+1] && (integ_inc != '0))
      || (clamp_low && integ_inc[INT_W+1]);

  assign lock_filter_next = lock_f_t'(lock_diff_t'(lock_filter)
      + ((lock_diff_t'(magnitude) - lock_diff_t'(lock_filter)) >>> LOCK_LEAK));

  // The lock level is registered beside the filter, so the port leaves a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integ       <= '0;
      prop_q9     <= '0;
      lock_filter <= LOCK_TOP;
      lock        <= lock_level(LOCK_TOP);
    end else if (step) begin
      if (!run) integ <= '0;
      else if (!integ_hold) integ <= sat_integ(integ_sum_t'(integ) + integ_sum_t'(integ_inc));
      prop_q9 <= prop;
      if (magnitude_valid) begin
        lock_filter <= lock_filter_next;
        lock        <= lock_level(lock_filter_next);
      end
    end
  end

  // ===========================================================================
  // T10: raw step
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) step_raw <= step_raw_t'(1) <<< NCO_FRAC;
    else if (step) begin
      step_raw <= (step_raw_t'(sps) <<< SPS_SHL) + step_raw_t'(prop_q9)
          + step_raw_t'(integ >>> INT_EXTRA);
    end
  end

  // ===========================================================================
  // T11: clamp to the NCO range
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_size  <= step_t'(1) << NCO_FRAC;
      clamp_high <= 1'b0;
      clamp_low  <= 1'b0;
      clamp      <= 1'b0;
    end else if (step) begin
      if (step_raw < RAW_MIN) step_size <= step_t'(STEP_MIN);
      else if (step_raw > RAW_MAX) step_size <= step_t'(STEP_MAX);
      else step_size <= step_t'(step_raw);
      clamp_high <= step_raw > RAW_MAX;
      clamp_low  <= step_raw < RAW_MIN;
      clamp      <= (step_raw > RAW_MAX) || (step_raw < RAW_MIN);
    end
  end

  // The increment is clipped to two bits above the integrator, which cannot
  // change the saturated sum but keeps the T9 adder short.
  function automatic integ_inc_t integ_step(input ted_err_t value, input logic [SHIFT_W-1:0] shift);
    integ_sum_t wide;
    wide = (integ_sum_t'(value) <<< (ERR_GAIN_SHL + INT_EXTRA)) >>> shift;
    if (wide > INC_MAX) return integ_inc_t'(INC_MAX);
    if (wide < INC_MIN) return integ_inc_t'(INC_MIN);
    return integ_inc_t'(wide);
  endfunction

  function automatic prop_t prop_term(input ted_err_t value, input logic [SHIFT_W-1:0] shift);
    integ_sum_t wide;
    wide = (integ_sum_t'(value) <<< ERR_GAIN_SHL) >>> shift;
    if (wide > PROP_MAX) return prop_t'(PROP_MAX);
    if (wide < PROP_MIN) return prop_t'(PROP_MIN);
    return prop_t'(wide);
  endfunction

  function automatic integ_t sat_integ(input integ_sum_t value);
    if (value > INT_MAX) return integ_t'(INT_MAX);
    if (value < INT_MIN) return integ_t'(INT_MIN);
    return integ_t'(value);
  endfunction

  function automatic logic [LOCK_W-1:0] lock_level(input lock_f_t filter);
    if ((filter >> LOCK_OUT_SHR) > lock_f_t'(2 ** LOCK_W - 1)) return '1;
    return LOCK_W'(filter >> LOCK_OUT_SHR);
  endfunction

endmodule
