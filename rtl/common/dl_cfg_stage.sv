// =============================================================================
// dl_cfg_stage.sv : active configuration of one pipeline stage
// =============================================================================

module dl_cfg_stage
  import dl_pkg::*;
#(
    parameter bit SAMPLE = 1'b0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                step,
    input  seq_t                seq,
    input  logic          [1:0] start_cnt,
           dl_cfg_if.unit       cfg_if,
    output cfg_t                active,
    output logic                applied
);

  logic hit;

  // Symbol stages match their own block; sample stages match the block the
  // gearbox starts in this step.
  if (SAMPLE) begin : g_sample
    assign hit = cfg_if.smp_pend && seq_in(seq, start_cnt, cfg_if.target);
  end else begin : g_symbol
    assign hit = cfg_if.pend && (seq == cfg_if.target);
  end

  // A reset loads the committed set so that no stage keeps an older setting.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= cfg_if.cfg;
      applied <= 1'b0;
    end else begin
      applied <= 1'b0;
      if (step && hit) begin
        active  <= cfg_if.cfg;
        applied <= 1'b1;
      end
    end
  end

endmodule
