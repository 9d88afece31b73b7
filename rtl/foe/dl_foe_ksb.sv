// =============================================================================
// dl_foe_ksb.sv : superframe position counters and known symbols
// =============================================================================

module dl_foe_ksb
  import dl_pkg::*;
#(
    localparam int LEN_W   = 17,
    localparam int PHASE_G = 10,
    localparam int COUNT_W = 9,
    localparam int INDEX_W = 7
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              step,
    input  logic                              live,
    input  seq_t                              seq,
    input  logic           [7:0]              period,
    input  logic           [7:0]              groups,
    input  logic                              bank_sel,
    input  logic                              bank_reset,
    input  logic                              frame_change,
           dl_map_if.foe                      map,
           dl_pilot_if.foe                    pilot,
    output ksb_blk_t                          ksb,
    output logic           [1:0][SYMBOLS-1:0] hdr_first,
    output logic           [1:0][SYMBOLS-1:0] hdr_last,
    output hdr_weight_t    [1:0][SYMBOLS-1:0] hdr_weight,
    output logic                              taken,
    output logic                              mapped
);

  localparam int DIV_STAGES = 3;
  localparam int DIV_BITS = COUNT_W / DIV_STAGES;
  localparam logic [POS_W-1:0] HDR = POS_W'(HDR_LEN);

  // ===========================================================================
  // Derived superframe sizes
  // ===========================================================================
  logic        [  LEN_W-1:0] length_q;
  logic signed [PHASE_G+1:0] period_ext;
  logic signed [PHASE_G+1:0] period2_ext;

  always_ff @(posedge clk) begin
    if (!rst_n) length_q <= '0;
    else length_q <= LEN_W'(HDR_LEN) + LEN_W'(groups) * LEN_W'(period);
  end

  assign period_ext  = $signed({4'b0000, period});
  assign period2_ext = $signed({3'b000, period, 1'b0});

  // ===========================================================================
  // Pilot count of the published position, by shift and subtract
  // ===========================================================================
  typedef struct packed {
    logic [POS_W-1:0]   rem;
    logic [COUNT_W-1:0] quot;
  } div_t;

  div_t div_q[2][DIV_STAGES];

  function automatic div_t div_part(input div_t value, input int top);
    div_t result;
    result = value;
    for (int k = 0; k < DIV_BITS; k++) begin
      int b;
      logic [POS_W+COUNT_W-1:0] trial;
      b = top - k;
      trial = (POS_W + COUNT_W)'(period) << b;
      if ((POS_W + COUNT_W)'(result.rem) >= trial) begin
        result.rem = result.rem - POS_W'(trial);
        result.quot[b] = 1'b1;
      end
    end
    return result;
  endfunction

  for (genvar o = 0; o < 2; o++) begin : g_div
    div_t start;

    assign start.rem  = (map.pos[o] >= HDR) ? map.pos[o] - HDR : '0;
    assign start.quot = '0;

    always_ff @(posedge clk) begin
      if (step) begin
        div_q[o][0] <= div_part(start, COUNT_W - 1);
        for (int s = 1; s < DIV_STAGES; s++) begin
          div_q[o][s] <= div_part(div_q[o][s-1], COUNT_W - 1 - s * DIV_BITS);
        end
      end
    end
  end

  // ===========================================================================
  // Mapping taken at its target block
  // ===========================================================================
  logic taken_q;
  seq_t taken_target_q;
  logic load;

  assign load = live && map.valid && (seq == map.target) && !(taken_q && (taken_target_q == map.target));
  assign taken = load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q        <= 1'b0;
      taken_target_q <= '0;
    end else if (step && load) begin
      taken_q        <= 1'b1;
      taken_target_q <= map.target;
    end
  end

  // A change of P or M keeps the mapping only in the header of both outputs,
  // where the counters read the same under either structure.
  logic [1:0] enter_header;
  logic       unmap;

  assign unmap = frame_change && !(&enter_header);

  always_ff @(posedge clk) begin
    if (!rst_n) mapped <= 1'b0;
    else if (step && unmap) mapped <= 1'b0;
    else if (step && load) mapped <= 1'b1;
  end

  // ===========================================================================
  // Position of lane 0 per output, for the block in stage 1
  // ===========================================================================
  logic        [  POS_W-1:0] first_q [2];
  logic signed [PHASE_G-1:0] phase_q [2];
  logic        [COUNT_W-1:0] count_q [2];
  logic                      select_q[2];

  for (genvar o = 0; o < 2; o++) begin : g_count
    logic        [  LEN_W-1:0] next_pos;
    logic signed [PHASE_G+1:0] next_phase;
    logic        [  POS_W-1:0] adv_first;
    logic signed [PHASE_G-1:0] adv_phase;
    logic        [COUNT_W-1:0] adv_count;
    div_t                      result;

    assign next_pos   = LEN_W'(first_q[o]) + LEN_W'(SYMBOLS);
    assign next_phase = (PHASE_G + 2)'(phase_q[o]) + (PHASE_G + 2)'(SYMBOLS);
    assign result     = div_q[o][DIV_STAGES-1];

    always_comb begin
      if (next_pos >= length_q) begin
        adv_first = POS_W'(next_pos - length_q);
        adv_phase = PHASE_G'(adv_first) - PHASE_G'(HDR_LEN);
        adv_count = '0;
      end else begin
        adv_first = POS_W'(next_pos);
        if (next_phase >= period2_ext) begin
          adv_phase = PHASE_G'(next_phase - period2_ext);
          adv_count = count_q[o] + COUNT_W'(2);
        end else if (next_phase >= period_ext) begin
          adv_phase = PHASE_G'(next_phase - period_ext);
          adv_count = count_q[o] + COUNT_W'(1);
        end else begin
          adv_phase = PHASE_G'(next_phase);
          adv_count = count_q[o];
        end
      end
    end

    assign enter_header[o] = load ? (map.pos[o] < HDR) : (adv_phase < 0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        first_q[o]  <= '0;
        phase_q[o]  <= '0;
        count_q[o]  <= '0;
        select_q[o] <= 1'b0;
      end else if (step) begin
        if (load) begin
          first_q[o]  <= map.pos[o];
          select_q[o] <= map.hdr_sel[o];
          if (map.pos[o] < HDR) begin
            phase_q[o] <= PHASE_G'(map.pos[o]) - PHASE_G'(HDR_LEN);
            count_q[o] <= '0;
          end else begin
            phase_q[o] <= PHASE_G'(result.rem);
            count_q[o] <= result.quot;
          end
        end else begin
          first_q[o] <= adv_first;
          phase_q[o] <= adv_phase;
          count_q[o] <= adv_count;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: mark and sequence index per lane
  // ===========================================================================
  mark_e               mark_q   [2] [SYMBOLS];
  logic  [INDEX_W-1:0] index_q  [2] [SYMBOLS];
  logic                seq_sel_q[2];
  logic                bank_q;
  logic                live_q;

  // The bank read after reset is the committed one, as in the active set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= bank_reset;
      live_q <= 1'b0;
    end else if (step) begin
      bank_q <= bank_sel;
      live_q <= live;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= '{default: MARK_DATA};
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        seq_sel_q[o] <= select_q[o];
        for (int i = 0; i < SYMBOLS; i++) begin
          logic        [  LEN_W-1:0] lane_pos;
          logic signed [PHASE_G+1:0] lane_phase;
          lane_pos   = LEN_W'(first_q[o]) + LEN_W'(i);
          lane_phase = (PHASE_G + 2)'(phase_q[o]) + (PHASE_G + 2)'(i);
          mark_q[o][i]  <= MARK_DATA;
          index_q[o][i] <= '0;
          if (!mapped || !live_q) begin
            mark_q[o][i] <= MARK_DATA;
          end else if (lane_pos >= length_q) begin
            mark_q[o][i]  <= MARK_HEADER;
            index_q[o][i] <= INDEX_W'(lane_pos - length_q);
          end else if (lane_phase < 0) begin
            mark_q[o][i]  <= MARK_HEADER;
            index_q[o][i] <= INDEX_W'(lane_pos);
          end else if (lane_phase == 0) begin
            mark_q[o][i]  <= MARK_PILOT;
            index_q[o][i] <= INDEX_W'(count_q[o]);
          end else if (lane_phase == period_ext) begin
            mark_q[o][i]  <= MARK_PILOT;
            index_q[o][i] <= INDEX_W'(count_q[o] + COUNT_W'(1));
          end else if (lane_phase == period2_ext) begin
            mark_q[o][i]  <= MARK_PILOT;
            index_q[o][i] <= INDEX_W'(count_q[o] + COUNT_W'(2));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: pilot bank read
  // ===========================================================================
  localparam int HDR_BITS = 2 * HDR_LEN;
  localparam int PIL_BITS = 2 * MAX_PILOTS;
  localparam int PIL_BASE = 2 * HDR_BITS;

  typedef logic [HDR_LEN-1:0][1:0] hdr_seq_t;
  typedef logic [MAX_PILOTS-1:0][1:0] pil_seq_t;

  logic     [PILOT_BITS-1:0] bank_bits;
  hdr_seq_t                  header_seq[2];
  pil_seq_t                  pilot_seq [2];

  assign bank_bits = pilot.bank[bank_q];
  assign pilot.foe_bank = bank_q;

  // Sequence of each output first, then one index mux per lane
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      header_seq[o] = seq_sel_q[o] ? bank_bits[HDR_BITS+:HDR_BITS] : bank_bits[0+:HDR_BITS];
      pilot_seq[o]  = seq_sel_q[o] ? bank_bits[PIL_BASE+PIL_BITS+:PIL_BITS]
                                   : bank_bits[PIL_BASE+:PIL_BITS];
    end
  end

  // Header edges and weights for the coarse estimate
  function automatic hdr_weight_t weight_of(input logic [5:0] index);
    logic [12:0] product;
    product = 13'(index) * (13'(HDR_LEN) - 13'(index));
    return hdr_weight_t'(product >> 4);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_first  <= '0;
      hdr_last   <= '0;
      hdr_weight <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int i = 0; i < SYMBOLS; i++) begin
          hdr_first[o][i] <= (mark_q[o][i] == MARK_HEADER) && (index_q[o][i] == '0);
          hdr_last[o][i]  <= (mark_q[o][i] == MARK_HEADER) &&
              (index_q[o][i] == INDEX_W'(HDR_LEN - 1));
          hdr_weight[o][i] <= (mark_q[o][i] == MARK_HEADER) ? weight_of(index_q[o][i][5:0]) : '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ksb <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int i = 0; i < SYMBOLS; i++) begin
          ksb[o][i].mark <= mark_q[o][i];
          unique case (mark_q[o][i])
            MARK_HEADER: ksb[o][i].known <= header_seq[o][index_q[o][i][5:0]];
            MARK_PILOT:  ksb[o][i].known <= pilot_seq[o][index_q[o][i]];
            default:     ksb[o][i].known <= 2'b00;
          endcase
        end
      end
    end
  end

endmodule
