// =============================================================================
// dl_demap_fifo.sv : output FIFO with closing-beat reserve
// =============================================================================

module dl_demap_fifo
  import dl_pkg::*;
#(
    localparam int S      = SYMBOLS,
    localparam int DEPTH  = 16,
    localparam int AW     = $clog2(DEPTH),
    localparam int BEAT_W = S * SLOT_W,
    localparam int WORD_W = BEAT_W + S + 1 + TUSER_W
) (
    input logic clk,
    input logic rst_n,
    input logic dp_rst_n,

    // Beats from the packer
    input logic               offer_valid,
    input logic [ BEAT_W-1:0] offer_data,
    input logic [      S-1:0] offer_keep,
    input logic               offer_last,
    input logic [TUSER_W-1:0] offer_user,

    // AXI4-Stream
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,
    output logic [ BEAT_W-1:0] m_axis_tdata,
    output logic [      S-1:0] m_axis_tkeep,
    output logic               m_axis_tlast,
    output logic [TUSER_W-1:0] m_axis_tuser,

    output logic fifo_drop
);

  localparam int USER_START = 0;
  localparam int USER_DISC = 1;
  localparam int USER_ABORT = 2;

  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [S-1:0]       keep;
    logic               last;
    logic [TUSER_W-1:0] user;
  } word_t;

  // ===========================================================================
  // Writer
  // ===========================================================================
  logic  [  AW:0] count;
  logic  [AW-1:0] wr_ptr;
  logic  [AW-1:0] rd_ptr;
  logic           wr_open;
  logic           disc_pend;

  logic           we;
  word_t          wr_word;
  logic           open_d;
  logic           disc_d;
  logic           drop;
  logic           room_body;
  logic           room_last;
  word_t          close_word;

  assign room_body = count < (AW + 1)'(DEPTH - 1);
  assign room_last = count < (AW + 1)'(DEPTH);

  always_comb begin
    close_word                  = '0;
    close_word.last             = 1'b1;
    close_word.user[USER_ABORT] = 1'b1;
  end

  always_comb begin
    we      = 1'b0;
    wr_word = '{data: offer_data, keep: offer_keep, last: offer_last, user: offer_user};
    open_d  = wr_open;
    disc_d  = disc_pend;
    drop    = 1'b0;

    if (!dp_rst_n) begin
      // Close what the reset cut off, in the reserved entry
      if (wr_open) begin
        we      = 1'b1;
        wr_word = close_word;
      end
      open_d = 1'b0;
    end else if (offer_valid) begin
      if (offer_user[USER_START]) begin
        if (room_body || (offer_last && room_last)) begin
          we     = 1'b1;
          open_d = !offer_last;
        end else begin
          drop   = 1'b1;
          disc_d = 1'b1;
        end
      end else if (wr_open && (room_body || offer_last)) begin
        we     = 1'b1;
        open_d = !offer_last;
      end else if (wr_open) begin
        drop    = 1'b1;
        we      = 1'b1;
        wr_word = close_word;
        open_d  = 1'b0;
        disc_d  = 1'b1;
      end
    end

    if (we && (disc_pend || drop)) wr_word.user[USER_DISC] = 1'b1;
    if (we && wr_word.user[USER_START]) disc_d = 1'b0;
  end

  // ===========================================================================
  // Reader
  // ===========================================================================
  logic  rd_valid;
  logic  re;
  word_t rd_word;

  assign re = (count != '0) && (!rd_valid || m_axis_tready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count     <= '0;
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      rd_valid  <= 1'b0;
      wr_open   <= 1'b0;
      disc_pend <= 1'b0;
    end else begin
      count     <= count + (AW + 1)'(we) - (AW + 1)'(re);
      wr_open   <= open_d;
      disc_pend <= disc_d;
      if (we) wr_ptr <= wr_ptr + 1'b1;
      if (re) rd_ptr <= rd_ptr + 1'b1;
      if (re) rd_valid <= 1'b1;
      else if (m_axis_tready) rd_valid <= 1'b0;
    end
  end

  dl_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(wr_ptr),
      .wdata(wr_word),
      .re   (re),
      .raddr(rd_ptr),
      .rdata(rd_word)
  );

  // The port shows nothing while the full reset is asserted, including its
  // first cycle, so the valid is gated and not only reset.
  assign m_axis_tvalid = rd_valid && rst_n;
  assign m_axis_tdata  = rd_word.data;
  assign m_axis_tkeep  = rd_word.keep;
  assign m_axis_tlast  = rd_word.last;
  assign m_axis_tuser  = rd_word.user;
  assign fifo_drop     = drop && rst_n;

endmodule
