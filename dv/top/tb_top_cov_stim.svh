// =============================================================================
// tb_top_cov_stim.svh : cover points of the stimulus at the input port
// =============================================================================

// Rate and carrier offset classes of the fiber model, sampled at every input
// block. The range edge is 500 MHz at the sample rate of the full build
// (23.04 GS/s), 0.0434 of the symbol rate at 2.0 and 0.0543 at 2.5 samples per
// symbol. An offset within 2 % of the edge counts as at the edge, because the
// tests give it to four decimals.
localparam real EDGE_PER_SPS = 500.0e6 / 23.04e9;

int stim_rate;
int stim_offset;

function automatic int rate_class(real sps);
  if (sps < 2.0 - 1.0e-6) return 0;
  if (sps < 2.0 + 1.0e-6) return 1;
  if (sps < 2.5 - 1.0e-6) return 2;
  if (sps < 2.5 + 1.0e-6) return 3;
  return 4;
endfunction

// Sign times magnitude class: 0 zero, 1 small, 2 middle, 3 edge, 4 beyond
function automatic int offset_class(real offset, real sps);
  real limit;
  real size;
  int  magnitude;
  limit = EDGE_PER_SPS * sps;
  size  = (offset < 0.0) ? -offset : offset;
  if (size == 0.0) magnitude = 0;
  else if (size <= 0.5 * limit) magnitude = 1;
  else if (size < 0.9 * limit) magnitude = 2;
  else if (size <= 1.02 * limit) magnitude = 3;
  else magnitude = 4;
  return (offset < 0.0) ? -magnitude : magnitude;
endfunction

always @(posedge clk) begin
  if (fiber != null) begin
    stim_rate   = rate_class(fiber.sps);
    stim_offset = offset_class(fiber.freq_offset, fiber.sps);
  end
end

covergroup cg_stimulus @(posedge clk iff (rst_n === 1'b1 && in_valid === 1'b1 && stream_on));
  cp_rate: coverpoint stim_rate {
    bins sps_200 = {1}; bins sps_between = {2}; bins sps_250 = {3}; bins sps_above = {4};
  }
  cp_offset: coverpoint stim_offset {
    bins zero = {0};
    bins pos_small = {1};
    bins pos_edge = {3};
    bins pos_beyond = {4};
    bins neg_small = {-1};
    bins neg_edge = {-3};
    bins neg_beyond = {-4};
  }
endgroup

cg_stimulus stimulus_cov = new;
