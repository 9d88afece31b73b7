// =============================================================================
// dl_grad_sched.sv : block numbers from error input to coefficient tag
// =============================================================================

module dl_grad_sched
  import dl_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic step,
    input  seq_t err_seq,
    input  logic err_valid,
    input  logic read_ok,
    output seq_t read_seq,
    output seq_t upd_seq,
    output logic upd_valid,
    output seq_t tag,
    output logic tag_valid
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int ACC_STAGE = LAT_GRAD - 1;
  localparam int COUNT_W = 8;
  localparam int DL_DEPTH = 2 ** $clog2(UPD_DELAY - LAT_GRAD + 1);

  // ===========================================================================
  // Steps since reset
  // ===========================================================================
  logic [COUNT_W-1:0] since_reset;
  logic               primed;
  logic               filled;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (step && since_reset != '1) since_reset <= since_reset + 1'b1;
  end

  assign primed = since_reset >= COUNT_W'(DL_DEPTH);
  assign filled = since_reset >= COUNT_W'(UPD_DELAY);

  // ===========================================================================
  // Block number and gradient valid per stage
  // ===========================================================================
  seq_t seq_pipe  [ACC_STAGE];
  logic valid_pipe[ACC_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < ACC_STAGE; k++) seq_pipe[k] <= '0;
    end else if (step) begin
      seq_pipe[0] <= err_seq;
      for (int k = 1; k < ACC_STAGE; k++) seq_pipe[k] <= seq_pipe[k-1];
    end
  end

  // The delay-line check belongs to the stage that reads the RAM output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < ACC_STAGE; k++) valid_pipe[k] <= 1'b0;
    end else if (step) begin
      valid_pipe[0] <= err_valid;
      valid_pipe[1] <= valid_pipe[0] && read_ok && primed;
      for (int k = 2; k < ACC_STAGE; k++) valid_pipe[k] <= valid_pipe[k-1];
    end
  end

  assign read_seq  = seq_pipe[0];
  assign upd_seq   = seq_pipe[ACC_STAGE-1];
  assign upd_valid = valid_pipe[ACC_STAGE-1];

  // ===========================================================================
  // Tag of the bank formed at the accumulator stage
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
      tag       <= '0;
    end else if (step) begin
      tag_valid <= filled;
      tag       <= upd_seq + seq_t'(UPD_DELAY);
    end
  end

endmodule
