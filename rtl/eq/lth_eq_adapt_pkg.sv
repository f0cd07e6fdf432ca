// Formats inside the tap engine
package lth_eq_adapt_pkg;

  import lth_eq_pkg::*;

  // The rounded correlation keeps two bits above a tap. A larger value clamps
  // the update exactly as the full value would, so every tap clamp is still seen.
  localparam int STEP_W = HT_W + 2;

  typedef struct packed {
    logic signed [STEP_W-1:0] re;
    logic signed [STEP_W-1:0] im;
  } lth_eq_step_t;

endpackage
