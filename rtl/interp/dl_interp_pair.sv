// =============================================================================
// dl_interp_pair.sv : pairs interpolants into on-time and midpoint symbols
// =============================================================================

module dl_interp_pair
  import dl_pkg::*;
#(
    localparam int IN_SYMS   = SYMBOLS + 1,
    localparam int SYM_CNT_W = $clog2(SYMBOLS + 3)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               step,
    input  logic     [    CNT_W-1:0]           itp_count,
    input  logic                               itp_on_time,
    input  itp_blk_t                           itp_data,
    input  logic                               flag,
    output smp_t     [  IN_SYMS-1:0][1:0][1:0] sym,
    output logic     [SYM_CNT_W-1:0]           sym_count,
    output logic                               first_new,
    output logic                               step_new,
    output logic                               held_valid,
    output logic                               held_lost,
    output logic                               lead_lost
);

  localparam int LIST_LEN = ITP_LANES + 1;
  localparam int LEN_W = $clog2(LIST_LEN + 1);

  typedef enum logic [1:0] {
    LIST_DIRECT = 2'd0,
    LIST_CARRY  = 2'd1,
    LIST_SKIP   = 2'd2
  } list_e;

  smp_t  [         1:0]      held;
  logic                      held_new;
  logic                      started;
  list_e                     mode;
  logic                      any;
  logic  [   LEN_W-1:0]      length;
  smp_t  [LIST_LEN-1:0][1:0] list;
  smp_t  [         1:0]      last_lane;

  // ===========================================================================
  // Sample list of this step
  // ===========================================================================
  assign any = (itp_count != '0);

  always_comb begin
    if (itp_on_time) mode = LIST_DIRECT;
    else if (held_valid) mode = LIST_CARRY;
    else mode = LIST_SKIP;
  end

  always_comb begin
    unique case (mode)
      LIST_CARRY: length = LEN_W'(itp_count) + LEN_W'(1);
      LIST_SKIP:  length = any ? LEN_W'(itp_count) - LEN_W'(1) : '0;
      default:    length = LEN_W'(itp_count);
    endcase
  end

  always_comb begin
    for (int p = 0; p < LIST_LEN; p++) begin
      for (int pol = 0; pol < 2; pol++) begin
        unique case (mode)
          LIST_CARRY: list[p][pol] = (p == 0) ? held[pol] : itp_data[pol][p-1];
          LIST_SKIP:  list[p][pol] = (p + 1 < ITP_LANES) ? itp_data[pol][p+1] : '0;
          default:    list[p][pol] = (p < ITP_LANES) ? itp_data[pol][p] : '0;
        endcase
      end
    end
  end

  // The sample left over by an odd list is always the last lane of the step
  always_comb begin
    last_lane = '0;
    for (int m = 0; m < ITP_LANES; m++) begin
      if (CNT_W'(m + 1) == itp_count) begin
        for (int pol = 0; pol < 2; pol++) last_lane[pol] = itp_data[pol][m];
      end
    end
  end

  // ===========================================================================
  // Symbols and held sample
  // ===========================================================================
  // The pair registers load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int i = 0; i < IN_SYMS; i++) begin
        for (int pol = 0; pol < 2; pol++) begin
          sym[i][pol][0] <= list[2*i][pol];
          sym[i][pol][1] <= list[2*i+1][pol];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_count  <= '0;
      first_new  <= 1'b0;
      step_new   <= 1'b0;
      held_valid <= 1'b0;
      held_new   <= 1'b0;
      held       <= '0;
      started    <= 1'b0;
    end else if (step) begin
      sym_count <= any ? SYM_CNT_W'(length >> 1) : '0;
      first_new <= (mode == LIST_CARRY) ? held_new && !flag : !flag;
      step_new  <= !flag;
      if (any) begin
        held_valid <= length[0];
        held_new   <= !flag;
        held       <= last_lane;
        if (length != '0) started <= 1'b1;
      end else begin
        held_new <= held_new && !flag;
      end
    end
  end

  // Contract breaches, watched by the checker
  assign held_lost = step && any && itp_on_time && held_valid;
  assign lead_lost = step && any && !itp_on_time && !held_valid && started;

endmodule
