// =============================================================================
// dl_top.sv : Dalian-DSP subcarrier receiver top level
// =============================================================================

module dl_top
  import dl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample input
    input logic                 s_axis_tvalid,
    input logic [IN_DATA_W-1:0] s_axis_tdata,

    // Soft-bit output
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic [SYMBOLS*SLOT_W-1:0] m_axis_tdata,
    output logic [       SYMBOLS-1:0] m_axis_tkeep,
    output logic                      m_axis_tlast,
    output logic [       TUSER_W-1:0] m_axis_tuser,

    // APB4 register port
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [PADDR_W-1:0] paddr,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,

    output logic irq
);

  // ===========================================================================
  // Resets and block steps
  // ===========================================================================
  localparam int SMP_COPIES = 4;
  localparam int SYM_COPIES = 6;

  logic                  dp_reset;
  logic                  dp_rst_n;
  logic                  step_rst_n;
  logic                  rel_next;
  logic [SMP_COPIES-1:0] smp_step;
  logic [SYM_COPIES-1:0] sym_step;

  // Datapath reset, registered once ahead of its fanout
  (* keep *)
  always_ff @(posedge clk) begin
    dp_rst_n <= rst_n && !dp_reset;
  end

  // The step flops take their reset from a copy of their own, because the
  // datapath reset net is unbuffered before placement and would otherwise
  // reach their data pins. Both flops are kept so that synthesis does not
  // merge the copy back into the datapath reset.
  (* keep *)
  always_ff @(posedge clk) begin
    step_rst_n <= rst_n && !dp_reset;
  end

  dl_step_rep #(
      .COPIES(SMP_COPIES)
  ) u_smp_step (
      .clk      (clk),
      .rst_n    (step_rst_n),
      .step_next(s_axis_tvalid),
      .step     (smp_step)
  );

  dl_step_rep #(
      .COPIES(SYM_COPIES)
  ) u_sym_step (
      .clk      (clk),
      .rst_n    (step_rst_n),
      .step_next(rel_next),
      .step     (sym_step)
  );

  // ===========================================================================
  // Unit links
  // ===========================================================================
  dl_smp_if smp_link ();
  dl_nco_if nco_link ();
  dl_itp_if itp_link ();
  dl_form_if form_link ();
  dl_blk_if blk_link ();
  dl_sym_if sym_link ();
  dl_ksym_if ksym_link ();
  dl_cpr_if cpr_link ();
  dl_err_if err_link ();
  dl_frm_if frm_link ();
  dl_coef_if coef_link ();
  dl_shift_if shift_frame ();
  dl_shift_if shift_eq ();
  dl_map_if map_link ();
  dl_pilot_if pilot_link ();
  dl_tap_if tap_link ();
  dl_cfg_if cfg_link ();
  dl_ctl_if ctl_link ();
  dl_stat_if stat_link ();
  dl_mon_if mon_link ();
  dl_sfs_if sfs_link ();

  assign smp_link.step  = smp_step[0];
  assign nco_link.step  = smp_step[1];
  assign itp_link.step  = smp_step[2];
  assign form_link.step = smp_step[3];
  assign blk_link.step  = sym_step[0];
  assign sym_link.step  = sym_step[1];
  assign ksym_link.step = sym_step[2];
  assign cpr_link.step  = sym_step[3];
  assign err_link.step  = sym_step[4];
  assign frm_link.step  = sym_step[5];

  // ===========================================================================
  // Sample domain
  // ===========================================================================
  dl_ingress u_ingress (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_valid(s_axis_tvalid),
      .in_data (s_axis_tdata),
      .out     (smp_link),
      .form    (form_link),
      .cfg_if  (cfg_link),
      .ctl     (ctl_link),
      .stat    (stat_link)
  );

  dl_ted u_ted (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .itp   (itp_link),
      .nco   (nco_link),
      .form  (form_link),
      .cfg_if(cfg_link),
      .ctl   (ctl_link),
      .stat  (stat_link)
  );

  dl_interp u_interp (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .in         (smp_link),
      .nco        (nco_link),
      .itp        (itp_link),
      .out        (blk_link),
      .rel_next   (rel_next),
      .shift_frame(shift_frame),
      .shift_eq   (shift_eq),
      .form       (form_link),
      .cfg_if     (cfg_link),
      .stat       (stat_link)
  );

  // ===========================================================================
  // Equalizer
  // ===========================================================================
  dl_mimo u_mimo (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .in    (blk_link),
      .coef  (coef_link),
      .out   (sym_link),
      .cfg_if(cfg_link)
  );

  dl_err u_err (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .cpr   (cpr_link),
      .err   (err_link),
      .cfg_if(cfg_link),
      .sfs   (sfs_link),
      .ctl   (ctl_link)
  );

  dl_grad u_grad (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .in    (blk_link),
      .err   (err_link),
      .coef  (coef_link),
      .shift (shift_eq),
      .tap   (tap_link),
      .cfg_if(cfg_link),
      .ctl   (ctl_link),
      .stat  (stat_link)
  );

  // ===========================================================================
  // Carrier recovery, framing and output
  // ===========================================================================
  dl_foe u_foe (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .in    (sym_link),
      .out   (ksym_link),
      .map   (map_link),
      .pilot (pilot_link),
      .cfg_if(cfg_link),
      .ctl   (ctl_link),
      .stat  (stat_link)
  );

  dl_cpr u_cpr (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .in    (ksym_link),
      .out   (cpr_link),
      .cfg_if(cfg_link),
      .sfs   (sfs_link),
      .ctl   (ctl_link)
  );

  dl_frame u_frame (
      .clk   (clk),
      .rst_n (dp_rst_n),
      .search(ksym_link),
      .in    (cpr_link),
      .out   (frm_link),
      .map   (map_link),
      .pilot (pilot_link),
      .shift (shift_frame),
      .cfg_if(cfg_link),
      .ctl   (ctl_link),
      .stat  (stat_link),
      .sfs   (sfs_link)
  );

  dl_demap u_demap (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .in           (frm_link),
      .cfg_if       (cfg_link),
      .ctl          (ctl_link),
      .stat         (stat_link),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

  // ===========================================================================
  // Control
  // ===========================================================================
  dl_mon u_mon (
      .clk     (clk),
      .rst_n   (rst_n),
      .dp_rst_n(dp_rst_n),
      .frm     (frm_link),
      .err     (err_link),
      .cpr     (cpr_link),
      .stat    (stat_link),
      .ctl     (ctl_link),
      .cfg_if  (cfg_link),
      .regs    (mon_link),
      .irq     (irq)
  );

  dl_csr u_csr (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .cfg_if  (cfg_link),
      .tap     (tap_link),
      .pilot   (pilot_link),
      .form    (form_link),
      .stat    (stat_link),
      .regs    (mon_link),
      .dp_reset(dp_reset)
  );

endmodule
