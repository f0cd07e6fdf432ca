// Stage-2 configuration banks. A commit may only be taken once the previous
// marked beat has left, so at most two configurations are ever in flight. We
// keep one bank for each, hand every beat the index of its own at the input,
// and read the bank back at each point where a field is used. The scaled
// spacing and its thresholds are computed once per commit.
module lth_stage2_cfg #(
    parameter int LANES  = 128,
    parameter int GROUPS = 8,
    parameter int TH_W   = 20,
    parameter int HALF_W = 5
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only MOD, JOINT, N2 and SPACING matter here
    input lth_pkg::lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic in_valid_s4,
    input logic in_mark_s4,
    output logic out_epoch_s4,  // bank of the beat at s4
    input logic slice_epoch,
    output logic [GROUPS-1:0][4:0][TH_W-1:0] slice_threshold,
    output lth_pkg::lth_mod_e [GROUPS-1:0] slice_mod,
    input logic half_epoch,
    output logic [HALF_W-1:0] half,
    input logic joint_epoch,
    output logic joint
);

  import lth_pkg::*;

  localparam int SPACING_PRODUCT_W = SPACING_W + 15;

  typedef logic [4:0][TH_W-1:0] threshold_t;

  typedef struct packed {
    lth_mod_e   mod;
    threshold_t threshold;
  } slicer_cfg_t;

  typedef struct packed {
    logic joint;
    logic [HALF_W-1:0] half;
  } beat_cfg_t;

  localparam int RESET_SCALED_SPACING = (int'(CFG_RESET.spacing) * KS12 + 2 ** 11) >>> 12;
  localparam slicer_cfg_t SLICER_CFG_RESET = '{
      mod: CFG_RESET.mod,
      threshold: {
        TH_W'(10 * RESET_SCALED_SPACING),
        TH_W'(8 * RESET_SCALED_SPACING),
        TH_W'(6 * RESET_SCALED_SPACING),
        TH_W'(4 * RESET_SCALED_SPACING),
        TH_W'(2 * RESET_SCALED_SPACING)
      }
  };

  // CFG_RESET holds N2 = 15, which is longer than two beats at LANES 4, so the
  // reset banks take the clamped reset value of WINDOW, as the registers do.
  localparam int N2_RESET = window_reset(LANES, N2_MAX, int'(CFG_RESET.n2));
  localparam beat_cfg_t BEAT_CFG_RESET = '{joint: CFG_RESET.joint, half: HALF_W'(N2_RESET >> 1)};

  // Bank index and per-beat fields
  logic cfg_epoch;
  logic capture_s4;
  beat_cfg_t beat_cfg[2];

  assign capture_s4   = in_valid_s4 & in_mark_s4;
  assign out_epoch_s4 = cfg_epoch ^ capture_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_epoch   <= 1'b0;
      beat_cfg[0] <= BEAT_CFG_RESET;
      beat_cfg[1] <= BEAT_CFG_RESET;
    end else if (capture_s4) begin
      cfg_epoch <= out_epoch_s4;
      beat_cfg[out_epoch_s4] <= '{joint: regs_all_cfg.joint, half: regs_all_cfg.n2[N2_W-1:1]};
    end
  end

  assign half  = beat_cfg[half_epoch].half;
  assign joint = beat_cfg[joint_epoch].joint;

  // Scaled spacing and thresholds
  logic load_s5;
  logic load_s6;
  logic load_epoch_s5;
  logic load_epoch_s6;
  lth_mod_e load_mod_s5;
  lth_mod_e load_mod_s6;
  logic [SPACING_W-1:0] spacing_s5;
  logic [SPACING_PRODUCT_W-1:0] spacing_product;
  logic [SCALED_SPACING_W-1:0] scaled_spacing_s6;
  threshold_t threshold_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_s5 <= 1'b0;
      load_s6 <= 1'b0;
    end else begin
      load_s5 <= capture_s4;
      load_s6 <= load_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_s4) begin
      load_epoch_s5 <= out_epoch_s4;
      load_mod_s5 <= regs_all_cfg.mod;
      spacing_s5 <= regs_all_cfg.spacing;
    end
  end

  assign spacing_product = SPACING_PRODUCT_W'(spacing_s5) * SPACING_PRODUCT_W'(KS12) +
      SPACING_PRODUCT_W'(2 ** 11);

  always_ff @(posedge clk) begin
    if (load_s5) begin
      load_epoch_s6 <= load_epoch_s5;
      load_mod_s6 <= load_mod_s5;
      scaled_spacing_s6 <= SCALED_SPACING_W'(spacing_product >> 12);
    end
  end

  lth_slicer_thresholds #(
      .DS_W(SCALED_SPACING_W),
      .TH_W(TH_W)
  ) u_thresholds (
      .in_spacing(scaled_spacing_s6),
      .out_threshold(threshold_s6)
  );

  // One registered copy per lane group keeps the slicer fanout local
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    slicer_cfg_t slicer_cfg[2];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slicer_cfg[0] <= SLICER_CFG_RESET;
        slicer_cfg[1] <= SLICER_CFG_RESET;
      end else if (load_s6) begin
        slicer_cfg[load_epoch_s6] <= '{mod: load_mod_s6, threshold: threshold_s6};
      end
    end

    assign slice_threshold[g] = slicer_cfg[slice_epoch].threshold;
    assign slice_mod[g] = slicer_cfg[slice_epoch].mod;
  end

endmodule
