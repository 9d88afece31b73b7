// =============================================================================
// dl_ingress_sf.sv : superframe zones and the DC restart flags
// =============================================================================

module dl_ingress_sf
  import dl_pkg::*;
  import dl_ingress_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       step,
    input  seq_t       start_seq,
    input  logic [1:0] start_cnt,
    input  logic       sf_valid,
    input  seq_t       sf_seq,
    input  logic [7:0] period,
    input  logic [7:0] groups,
    input  logic       apply,
    output logic       skip,
    output logic       restart,
    output logic       restart_clear
);

  logic sf_valid_q;
  logic rise;
  seq_t len_commit;
  seq_t len_commit_q;
  seq_t len_active_q;
  seq_t len_step;

  // Start search
  logic search_on;
  seq_t search_seq;
  seq_t search_bound;
  logic ready;
  seq_t ready_seq;

  // Running lattice
  logic lattice_on;
  seq_t distance_q;
  logic start_hit;
  logic active;
  seq_t distance;
  seq_t distance_next;
  logic in_zone;
  logic short_frame;
  logic known_q;
  logic known_prev_q;
  logic first_q;
  logic first_prev_q;
  logic clear_q;
  logic clear_prev_q;

  function automatic seq_t frame_blocks(input logic [7:0] pilot_period,
                                        input logic [7:0] pilot_groups);
    logic [16:0] symbols;
    symbols = 17'(HDR_LEN) + 17'(pilot_period) * 17'(pilot_groups);
    return seq_t'(symbols >> $clog2(SYMBOLS));
  endfunction

  assign len_commit = frame_blocks(period, groups);
  assign rise = sf_valid && !sf_valid_q;

  // ===========================================================================
  // Superframe length
  // ===========================================================================
  // The active length follows the settings of the sample domain, and a commit
  // that lands in this step already sets the wrap of this step.
  assign len_step = apply ? len_commit_q : len_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_commit_q <= len_commit;
      len_active_q <= len_commit;
    end else begin
      len_commit_q <= len_commit;
      if (step) len_active_q <= len_step;
    end
  end

  // ===========================================================================
  // Start search
  // ===========================================================================
  // A lock of dl_frame names one superframe start. The first start of that
  // lattice at least LEAD_K blocks past the confirming block is found by
  // adding the length once per cycle, well before the gearbox gets there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sf_valid_q   <= 1'b0;
      search_on    <= 1'b0;
      search_seq   <= '0;
      search_bound <= '0;
      ready        <= 1'b0;
      ready_seq    <= '0;
    end else begin
      sf_valid_q <= sf_valid;
      if (rise) begin
        search_on    <= 1'b1;
        search_seq   <= sf_seq;
        search_bound <= sf_seq + seq_t'(ZONE_START_LEAD);
        ready        <= 1'b0;
      end else if (search_on) begin
        if (seq_ge(search_seq, search_bound)) begin
          search_on <= 1'b0;
          ready     <= 1'b1;
          ready_seq <= search_seq;
        end else begin
          search_seq <= search_seq + len_active_q;
        end
      end else if (step && start_hit) begin
        ready <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Distance to the next superframe start
  // ===========================================================================
  assign start_hit = ready && seq_in(start_seq, start_cnt, ready_seq);
  assign active = lattice_on || start_hit;
  assign distance = start_hit ? ready_seq - start_seq : distance_q;
  assign distance_next = (distance < seq_t'(start_cnt)) ? distance - seq_t'(start_cnt) + len_step :
                     distance - seq_t'(start_cnt);

  // Blocks from one before to one after the first block of the write
  assign in_zone = (len_active_q > seq_t'(ZONE_BLOCKS)) &&
                   ((distance <= seq_t'(ZONE_LEAD + 1)) ||
                    (distance + seq_t'(HDR_BLOCKS + ZONE_TRAIL) >= len_active_q));

  // Zones in use that leave fewer than 64 samples of block positions
  assign short_frame = (len_active_q > seq_t'(ZONE_BLOCKS)) &&
                       (len_active_q < seq_t'(ZONE_BLOCKS + DC_CLEAR_SPAN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lattice_on   <= 1'b0;
      distance_q   <= '0;
      known_q      <= 1'b0;
      known_prev_q <= 1'b0;
      first_q      <= 1'b0;
      first_prev_q <= 1'b0;
      clear_q      <= 1'b0;
      clear_prev_q <= 1'b0;
    end else if (step) begin
      if (active) begin
        lattice_on <= 1'b1;
        distance_q <= distance_next;
      end
      known_q      <= active && in_zone;
      known_prev_q <= known_q;
      first_q      <= start_hit && !lattice_on;
      first_prev_q <= first_q;
      clear_q      <= start_hit && !lattice_on && short_frame;
      clear_prev_q <= clear_q;
    end
  end

  // A block is written over two steps, its own and the next
  assign skip          = known_q || known_prev_q;

  // The first lattice after reset restarts the DC leak gear at the update of
  // the block whose writes began in the step of the lattice start, and on a
  // short superframe clears the mean as well.
  assign restart       = first_prev_q;
  assign restart_clear = clear_prev_q;

endmodule
