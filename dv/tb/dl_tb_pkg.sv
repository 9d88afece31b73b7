// =============================================================================
// dl_tb_pkg.sv : testbench models of the world around dl_top
// =============================================================================

package dl_tb_pkg;

  typedef struct {
    real re;
    real im;
  } cplx_t;

  // Complementary error function, fractional error below 1.2e-7
  function automatic real erfc(real x);
    real t;
    real z;
    real r;
    z = x < 0.0 ? -x : x;
    t = 1.0 / (1.0 + 0.5 * z);
    r = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
        t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
        t * (-0.82215223 + t * 0.17087277)))))))));
    return x >= 0.0 ? r : 2.0 - r;
  endfunction

  // Gray QPSK bit error rate in AWGN
  function automatic real qpsk_ber(real ebn0_db);
    return 0.5 * erfc($sqrt(10.0 ** (ebn0_db / 10.0)));
  endfunction

  // Gray square QAM bit error rate in AWGN, exact (Cho and Yoon), m bits
  // per symbol and polarization
  function automatic real qam_ber(int bits, real ebn0_db);
    int  side;
    int  order;
    int  turns;
    real scale;
    real part;
    real total;
    if (bits <= 2) return qpsk_ber(ebn0_db);
    order = 1 << bits;
    side  = 1 << (bits / 2);
    scale = $sqrt(3.0 * real'(bits) * (10.0 ** (ebn0_db / 10.0)) / (2.0 * real'(order - 1)));
    total = 0.0;
    for (int k = 1; k <= bits / 2; k++) begin
      part = 0.0;
      for (int i = 0; i < side - side / (1 << k); i++) begin
        turns = (i << (k - 1)) / side;
        part += ((turns % 2 == 0) ? 1.0 : -1.0) *
            real'((1 << (k - 1)) - ((2 * (i << (k - 1)) + side) / (2 * side))) *
            erfc(
            real'(2 * i + 1) * scale
        );
      end
      total += part / real'(side);
    end
    return total / real'(bits / 2);
  endfunction

  `include "dl_tb_rng.svh"
  `include "dl_tb_tx.svh"
  `include "dl_tb_fiber.svh"
  `include "dl_tb_frontend.svh"
  `include "dl_tb_sink.svh"
  `include "dl_tb_apb.svh"
  `include "dl_tb_regmap.svh"
  `include "dl_tb_regdoc.svh"
  `include "dl_tb_writer.svh"

endpackage
