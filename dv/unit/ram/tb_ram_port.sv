// =============================================================================
// tb_ram_port.sv : RAM wrapper checker against a reference array
// =============================================================================

module tb_ram_port #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    parameter bit ONE_PORT = 1'b0,
    parameter int SEED = 1,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic run,
    output int   checked,
    output int   failed
);

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic             we;
  logic             re;
  logic [   AW-1:0] waddr;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  if (ONE_PORT) begin : g_1p
    dl_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (we || re),
        .we   (we),
        .addr (we ? waddr : raddr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_1r1w
    dl_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end

  // ===========================================================================
  // Reference and traffic
  // ===========================================================================
  // Inputs change on the falling edge. There the read of the last rising
  // edge is compared, then its write is applied to the reference, then the
  // next operation is drawn. A fifth of the two-port reads aim at the
  // address being written, where the old word must come back.
  logic [WIDTH-1:0] ref_mem  [DEPTH];
  logic             ref_known[DEPTH];

  initial begin
    for (int i = 0; i < DEPTH; i++) ref_known[i] = 1'b0;
    checked = 0;
    failed  = 0;
    we      = 1'b0;
    re      = 1'b0;
    waddr   = '0;
    raddr   = '0;
    wdata   = '0;
    void'($urandom(SEED));
  end

  always @(negedge clk) begin
    logic [WIDTH+31:0] draw;

    // Read check
    if ((ONE_PORT ? re && !we : re) && ref_known[raddr]) begin
      checked++;
      if (rdata !== ref_mem[raddr]) begin
        failed++;
        if (failed < 10) $display("FAIL %m %0t: read %h expected %h", $time, rdata, ref_mem[raddr]);
      end
    end

    // Reference write
    if (we) begin
      ref_mem[waddr]   = wdata;
      ref_known[waddr] = 1'b1;
    end

    // Next operation
    we    = run && ($urandom() % 2) == 0;
    re    = run && ($urandom() % 3) != 0;
    waddr = AW'($urandom() % DEPTH);
    raddr = AW'($urandom() % DEPTH);
    if (!ONE_PORT && ($urandom() % 5) == 0) raddr = waddr;
    for (int w = 0; w < WIDTH; w += 32) draw[w+:32] = $urandom();
    wdata = draw[WIDTH-1:0];
  end

endmodule
