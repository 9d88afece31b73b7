// =============================================================================
// dl_interp_nco_sva.sv : timing NCO strobe contract checker
// =============================================================================

module dl_interp_nco_sva
  import dl_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             step,
    input logic [    CNT_W-1:0]             nco_count,
    input logic [ITP_LANES-1:0][BASE_W-1:0] nco_base
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_count_max :
  assert property (step |-> nco_count <= CNT_W'(ITP_LANES));

  for (genvar m = 0; m < ITP_LANES; m++) begin : g_lane
    localparam int LOW_RAW = (m > 0) ? m - 1 : 0;
    localparam int HIGH_RAW = m + m / 4 + 2;
    localparam int LOW = (LOW_RAW < LANES - 1) ? LOW_RAW : LANES - 1;
    localparam int HIGH = (HIGH_RAW < LANES - 1) ? HIGH_RAW : LANES - 1;

    a_base_range :
    assert property ((step && CNT_W'(m) < nco_count) |->
        (int'(nco_base[m]) >= LOW && int'(nco_base[m]) <= HIGH));
  end

endmodule

bind dl_interp_farrow dl_interp_nco_sva u_nco_sva (.*);
