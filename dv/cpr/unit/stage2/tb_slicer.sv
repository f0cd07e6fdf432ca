// Unit testbench of lth_slicer and lth_slicer_thresholds against the specification
module tb_slicer;
  import lth_pkg::*;
  import tb_stage2_model_pkg::*;

  parameter bit HAS_CROSS = 1'b1;

  localparam int IN_W = 16;
  localparam int DS_W = 16;
  localparam int TH_W = 20;
  localparam int TRIALS = 200000;
  localparam int MAX_SPACING = 44430;

  logic signed [IN_W-1:0] in_re;
  logic signed [IN_W-1:0] in_im;
  logic [DS_W-1:0] spacing;
  logic [4:0][TH_W-1:0] threshold;
  lth_mod_e modulation;
  lth_dec_t decision;

  lth_slicer_thresholds #(
      .DS_W(DS_W),
      .TH_W(TH_W)
  ) u_thresholds (
      .in_spacing(spacing),
      .out_threshold(threshold)
  );

  lth_slicer #(
      .HAS_CROSS(HAS_CROSS),
      .IN_W(IN_W),
      .TH_W(TH_W)
  ) u_slicer (
      .in_re(in_re),
      .in_im(in_im),
      .in_threshold(threshold),
      .in_mod(modulation),
      .out_dec(decision)
  );

  function automatic longint pick_value(longint ds);
    longint value;
    case ($urandom_range(
        3
    ))
      0: value = longint'($urandom_range(65535)) - 32768;
      1: value = 2 * (longint'($urandom_range(10)) - 5) * ds + longint'($urandom_range(2)) - 1;
      default:
      value = (2 * longint'($urandom_range(11)) - 11) * ds + longint'($urandom_range(64)) - 32;
    endcase
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return value;
  endfunction

  initial begin
    int seed;
    int errors = 0;
    int pulls = 0;
    int ties = 0;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int trial = 0; trial < TRIALS; trial++) begin
      longint ds, re, im, expect_re, expect_im;
      int mod_index;
      bit pulled;

      case ($urandom_range(
          15
      ))
        0: ds = 16;
        1: ds = MAX_SPACING;
        default: ds = longint'($urandom_range(MAX_SPACING - 16)) + 16;
      endcase
      mod_index = int'($urandom_range(3));
      if (!HAS_CROSS && (mod_index == 1 || mod_index == 3)) mod_index -= 1;
      re = pick_value(ds);
      im = pick_value(ds);
      if ($urandom_range(7) == 0) im = ($urandom_range(1) == 0) ? re : -re;
      if (im > 32767) im = 32767;

      spacing = DS_W'(ds);
      modulation = lth_mod_e'(mod_index);
      in_re = IN_W'(re);
      in_im = IN_W'(im);
      #1;

      for (int j = 1; j <= 5; j++) begin
        if (longint'(threshold[j-1]) != 2 * j * ds) begin
          errors++;
          if (errors < 20) $display("FAIL threshold %0d of %0d: %0d", j, ds, threshold[j-1]);
        end
      end

      slice(re, im, ds, mod_index, expect_re, expect_im, pulled);
      if (pulled) pulls++;
      if (pulled && (re == im || re == -im)) ties++;
      if (longint'(decision.re) != expect_re || longint'(decision.im) != expect_im) begin
        errors++;
        if (errors < 20) begin
          $display("FAIL mod %0d DS %0d in (%0d, %0d): got (%0d, %0d), expected (%0d, %0d)",
                   mod_index, ds, re, im, decision.re, decision.im, expect_re, expect_im);
        end
      end
    end

    $display("slicer HAS_CROSS %0d: %0d trials, %0d corner pulls, %0d of them ties", HAS_CROSS,
             TRIALS, pulls, ties);
    if (errors == 0 && (pulls > 0 || !HAS_CROSS)) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
