// Louth-EQ top: 2x2 frequency-domain MIMO equalizer with a polarization tracker.
// Each beat's overlap-save block goes through the forward transforms, the
// per-bin filter and fold, and the inverse transforms to the tracker, which
// rotates it by J and hands its errors to the tap engine. The engine adapts
// the time-domain taps and writes their transform into the idle bank.
module lth_eq
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    localparam int N = points(LANES),
    localparam int BIN_W = $clog2(N),
    localparam int SPAN = grad_span(LANES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  lth_eq_smp_t [POLS-1:0][2*LANES-1:0]    in_smp,
    output logic                                   out_valid,
    output lth_eq_smp_t [POLS-1:0][  LANES-1:0]    out_sym,
    input  logic        [    11:0]                 paddr,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic        [    31:0]                 pwdata,
    input  logic        [     3:0]                 pstrb,
    input  logic        [     2:0]                 pprot,
    output logic        [    31:0]                 prdata,
    output logic                                   pready,
    output logic                                   pslverr,
    output logic                                   irq
);

  if (LANES < 4 || LANES > 128 || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("lth_eq takes LANES as a power of two from 4 to 128");
  end

  localparam logic [31:0] FWD_SCALED = ((32'd1 << stages(LANES)) - 32'd1) &
      ~((32'd1 << FWD_GROW_STAGES) - 32'd1);
  localparam logic [31:0] INV_SCALED = (32'd1 << inv_scaled(LANES)) - 32'd1;

  // Configuration and mark
  lth_eq_cfg_t                                         regs_all_cfg;
  logic                                                regs_ingress_mark_s0;
  logic                                                regs_adapt_load_write;
  logic                     [                     1:0] regs_adapt_load_filter;
  logic                     [       TAP_INDEX_W-1:0]   regs_adapt_load_index;
  logic                                                regs_adapt_load_imag;
  logic signed              [              HT_W-1:0]   regs_adapt_load_value;
  logic                                                regs_adapt_tap_set;
  logic                     [                     1:0] regs_adapt_tap_filter;
  logic                     [       TAP_INDEX_W-1:0]   regs_adapt_tap_index;

  // Ingress
  logic                                                ingress_fft_valid_s1;
  logic                                                ingress_fft_mark_s1;
  lth_eq_smp_t              [POLS-1:0][N-1:0]          ingress_fft_block_s1;
  lth_eq_cplx_t             [POLS-1:0][N-1:0]          fft_in_s1;
  logic                                                ingress_adapt_valid;
  lth_eq_smp_t              [POLS-1:0][SPAN-1:0]       ingress_adapt_smp;

  // The two polarizations' transforms run in lockstep, so polarization 0's
  // valid and mark stand for both; the top's checker asserts that they agree.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     [POLS-1:0]                 fft_filter_valid;
  logic                     [POLS-1:0]                 fft_filter_mark;
  /* verilator lint_on UNUSEDSIGNAL */
  lth_eq_cplx_t             [POLS-1:0][N-1:0]          fft_filter_bins;

  // Filter
  logic                                                filter_ifft_valid;
  logic                                                filter_ifft_mark;
  lth_eq_cplx_t             [POLS-1:0][N/2-1:0]        filter_ifft_bins;

  // Inverse transforms
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     [POLS-1:0]                 ifft_tracker_valid;
  logic                     [POLS-1:0]                 ifft_tracker_mark;
  /* verilator lint_on UNUSEDSIGNAL */
  lth_eq_cplx_t             [POLS-1:0][N/2-1:0]        ifft_tracker_time;
  lth_eq_cplx_t             [POLS-1:0][LANES-1:0]      ifft_tracker_z;

  // Tracker
  logic                                                tracker_adapt_valid;
  logic                                                tracker_adapt_mark;
  lth_eq_err_t              [POLS-1:0][GRAD_LANES-1:0] tracker_adapt_err;
  lth_eq_j_t                                           tracker_adapt_j;
  lth_eq_j_t                                           tracker_regs_j;
  logic                     [POLS-1:0][$clog2(LANES+1)-1:0] tracker_regs_sat_count;
  logic                                                tracker_regs_out_sat;
  logic                                                tracker_regs_j_sat;
  logic                                                tracker_regs_mon_valid;
  logic                     [POLS-1:0][CNT_W-1:0]      tracker_regs_mon_pow;
  logic                     [POLS-1:0][CNT_W-1:0]      tracker_regs_mon_err;
  logic                     [CNT_W-1:0]                tracker_regs_mon_xcorr;
  logic                                                tracker_regs_xcorr_high;

  // Tap engine
  logic                                                adapt_filter_write;
  logic                     [BIN_W-1:0]                adapt_filter_write_bin;
  lth_eq_ftap_t             [FILTERS-1:0]              adapt_filter_write_taps;
  logic                                                adapt_filter_swap;
  logic                     [BEAT_W-1:0]               adapt_filter_swap_beat;
  logic                                                adapt_regs_init_pending;
  logic                                                adapt_regs_update;
  logic                                                adapt_regs_tap_sat;
  lth_eq_ttap_t                                        adapt_regs_tap;

  // Registers
  lth_eq_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_valid               (in_valid),
      .paddr                  (paddr),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .irq                    (irq),
      .regs_all_cfg           (regs_all_cfg),
      .regs_ingress_mark_s0   (regs_ingress_mark_s0),
      .regs_adapt_load_write  (regs_adapt_load_write),
      .regs_adapt_load_filter (regs_adapt_load_filter),
      .regs_adapt_load_index  (regs_adapt_load_index),
      .regs_adapt_load_imag   (regs_adapt_load_imag),
      .regs_adapt_load_value  (regs_adapt_load_value),
      .regs_adapt_tap_set     (regs_adapt_tap_set),
      .regs_adapt_tap_filter  (regs_adapt_tap_filter),
      .regs_adapt_tap_index   (regs_adapt_tap_index),
      .adapt_regs_tap         (adapt_regs_tap),
      .adapt_regs_init_pending(adapt_regs_init_pending),
      .adapt_regs_update      (adapt_regs_update),
      .adapt_regs_tap_sat     (adapt_regs_tap_sat),
      .tracker_regs_j         (tracker_regs_j),
      .tracker_regs_valid     (out_valid),
      .tracker_regs_sat_count (tracker_regs_sat_count),
      .tracker_regs_out_sat   (tracker_regs_out_sat),
      .tracker_regs_j_sat     (tracker_regs_j_sat),
      .tracker_regs_mon_valid (tracker_regs_mon_valid),
      .tracker_regs_mon_pow   (tracker_regs_mon_pow),
      .tracker_regs_mon_err   (tracker_regs_mon_err),
      .tracker_regs_mon_xcorr (tracker_regs_mon_xcorr),
      .tracker_regs_xcorr_high(tracker_regs_xcorr_high)
  );

  // Ingress and history
  lth_eq_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (in_valid),
      .in_mark             (regs_ingress_mark_s0),
      .in_smp              (in_smp),
      .ingress_fft_valid_s1(ingress_fft_valid_s1),
      .ingress_fft_mark_s1 (ingress_fft_mark_s1),
      .ingress_fft_block_s1(ingress_fft_block_s1),
      .ingress_adapt_valid (ingress_adapt_valid),
      .ingress_adapt_smp   (ingress_adapt_smp)
  );

  // Guard bits below the input LSB
  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int i = 0; i < N; i++) begin
        fft_in_s1[pol][i].re = FFT_W'(ingress_fft_block_s1[pol][i].re) <<< IN_GUARD;
        fft_in_s1[pol][i].im = FFT_W'(ingress_fft_block_s1[pol][i].im) <<< IN_GUARD;
      end
    end
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol

    // Forward transform, bit-reversed bins out
    lth_eq_fft #(
        .POINTS (N),
        .INVERSE(1'b0),
        .SCALED (FWD_SCALED)
    ) u_forward (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ingress_fft_valid_s1),
        .in_mark  (ingress_fft_mark_s1),
        .in_data  (fft_in_s1[pol]),
        .out_valid(fft_filter_valid[pol]),
        .out_mark (fft_filter_mark[pol]),
        .out_data (fft_filter_bins[pol])
    );

    // Inverse transform, natural order out
    lth_eq_fft #(
        .POINTS (N / 2),
        .INVERSE(1'b1),
        .SCALED (INV_SCALED)
    ) u_inverse (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (filter_ifft_valid),
        .in_mark  (filter_ifft_mark),
        .in_data  (filter_ifft_bins[pol]),
        .out_valid(ifft_tracker_valid[pol]),
        .out_mark (ifft_tracker_mark[pol]),
        .out_data (ifft_tracker_time[pol])
    );

    // Overlap-save keeps the last LANES points
    assign ifft_tracker_z[pol] = ifft_tracker_time[pol][N/2-1:LANES];
  end

  // Filter, fold and banks
  lth_eq_filter #(
      .LANES(LANES)
  ) u_filter (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_valid               (fft_filter_valid[0]),
      .in_mark                (fft_filter_mark[0]),
      .in_bins                (fft_filter_bins),
      .adapt_filter_write     (adapt_filter_write),
      .adapt_filter_write_bin (adapt_filter_write_bin),
      .adapt_filter_write_taps(adapt_filter_write_taps),
      .adapt_filter_swap      (adapt_filter_swap),
      .adapt_filter_swap_beat (adapt_filter_swap_beat),
      .out_valid              (filter_ifft_valid),
      .out_mark               (filter_ifft_mark),
      .out_bins               (filter_ifft_bins)
  );

  // Polarization tracker
  lth_eq_pol_tracker #(
      .LANES(LANES)
  ) u_pol_tracker (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (regs_all_cfg),
      .in_valid               (ifft_tracker_valid[0]),
      .in_mark                (ifft_tracker_mark[0]),
      .in_z                   (ifft_tracker_z),
      .out_valid              (out_valid),
      .out_sym                (out_sym),
      .tracker_adapt_valid    (tracker_adapt_valid),
      .tracker_adapt_mark     (tracker_adapt_mark),
      .tracker_adapt_err      (tracker_adapt_err),
      .tracker_adapt_j        (tracker_adapt_j),
      .tracker_regs_j         (tracker_regs_j),
      .tracker_regs_sat_count (tracker_regs_sat_count),
      .tracker_regs_out_sat   (tracker_regs_out_sat),
      .tracker_regs_j_sat     (tracker_regs_j_sat),
      .tracker_regs_mon_valid (tracker_regs_mon_valid),
      .tracker_regs_mon_pow   (tracker_regs_mon_pow),
      .tracker_regs_mon_err   (tracker_regs_mon_err),
      .tracker_regs_mon_xcorr (tracker_regs_mon_xcorr),
      .tracker_regs_xcorr_high(tracker_regs_xcorr_high)
  );

  // Tap engine
  lth_eq_adapt #(
      .LANES(LANES)
  ) u_adapt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (regs_all_cfg),
      .tracker_adapt_valid    (tracker_adapt_valid),
      .tracker_adapt_mark     (tracker_adapt_mark),
      .tracker_adapt_err      (tracker_adapt_err),
      .tracker_adapt_j        (tracker_adapt_j),
      .ingress_adapt_valid    (ingress_adapt_valid),
      .ingress_adapt_smp      (ingress_adapt_smp),
      .regs_adapt_load_write  (regs_adapt_load_write),
      .regs_adapt_load_filter (regs_adapt_load_filter),
      .regs_adapt_load_index  (regs_adapt_load_index),
      .regs_adapt_load_imag   (regs_adapt_load_imag),
      .regs_adapt_load_value  (regs_adapt_load_value),
      .regs_adapt_tap_set     (regs_adapt_tap_set),
      .regs_adapt_tap_filter  (regs_adapt_tap_filter),
      .regs_adapt_tap_index   (regs_adapt_tap_index),
      .adapt_regs_tap         (adapt_regs_tap),
      .adapt_filter_write     (adapt_filter_write),
      .adapt_filter_write_bin (adapt_filter_write_bin),
      .adapt_filter_write_taps(adapt_filter_write_taps),
      .adapt_filter_swap      (adapt_filter_swap),
      .adapt_filter_swap_beat (adapt_filter_swap_beat),
      .adapt_regs_init_pending(adapt_regs_init_pending),
      .adapt_regs_update      (adapt_regs_update),
      .adapt_regs_tap_sat     (adapt_regs_tap_sat)
  );

endmodule
