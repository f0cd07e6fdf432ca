// Formal harness: the stage-2 configuration banks hand every beat its own configuration
module stage2_copy_formal
  import lth_pkg::*;
#(
    parameter int LANES  = 4,
    parameter int GROUPS = 1,
    parameter int TH_W   = 20,
    parameter int HALF_W = 5
) (
    input logic clk,
    input logic rst_n,
    input lth_cfg_t cfg,
    input logic valid,
    input logic mark,
    input logic pick,
    input logic slice_read,
    input logic half_read,
    input logic joint_read,
    input logic slice_other,
    input logic half_other,
    input logic joint_other
);

  // Fields of one beat as the specification uses them
  typedef struct packed {
    lth_mod_e mod;
    logic joint;
    logic [N2_W-1:0] n2;
    logic [SPACING_W-1:0] spacing;
  } fields_t;

  // The specification resets N2 to min(15, NMAX2)
  localparam int N2_LIMIT = (2 * LANES - 1 < N2_MAX) ? 2 * LANES - 1 : N2_MAX;
  localparam fields_t FIELDS_RESET = '{
      mod: CFG_RESET.mod,
      joint: CFG_RESET.joint,
      n2: N2_W'((N2_LIMIT < 15) ? N2_LIMIT : 15),
      spacing: CFG_RESET.spacing
  };

  localparam int PRODUCT_W = SPACING_W + 15;

  function automatic logic [SCALED_SPACING_W-1:0] scaled_spacing(logic [SPACING_W-1:0] spacing);
    logic [PRODUCT_W-1:0] product;

    product = PRODUCT_W'(spacing) * PRODUCT_W'(KS12) + PRODUCT_W'(2 ** 11);
    return SCALED_SPACING_W'(product >> 12);
  endfunction

  function automatic logic [4:0][TH_W-1:0] expected_threshold(logic [SCALED_SPACING_W-1:0] scaled);
    logic [4:0][TH_W-1:0] threshold;

    for (int j = 1; j <= 5; j++) begin
      threshold[j-1] = TH_W'(2 * j) * TH_W'(scaled);
    end
    return threshold;
  endfunction

  // Start in reset
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Device under test
  logic out_epoch;
  logic slice_epoch;
  logic half_epoch;
  logic joint_epoch;
  logic [GROUPS-1:0][4:0][TH_W-1:0] slice_threshold;
  lth_mod_e [GROUPS-1:0] slice_mod;
  logic [HALF_W-1:0] half;
  logic joint;

  lth_stage2_cfg #(
      .LANES (LANES),
      .GROUPS(GROUPS),
      .TH_W  (TH_W),
      .HALF_W(HALF_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(cfg),
      .in_valid_s4(valid),
      .in_mark_s4(mark),
      .out_epoch_s4(out_epoch),
      .slice_epoch(slice_epoch),
      .slice_threshold(slice_threshold),
      .slice_mod(slice_mod),
      .half_epoch(half_epoch),
      .half(half),
      .joint_epoch(joint_epoch),
      .joint(joint)
  );

  // The mark only comes with a beat, and lth_regs commits legal fields only
  always_comb begin
    assume (!mark || valid);
    if (mark) begin
      assume (cfg.n2[0] && cfg.n2 <= N2_W'(N2_LIMIT));
    end
  end

  // Configurations of the latest two marked beats and the parity of the marks
  logic marked;
  logic parity;
  logic [2:1] marked_past;
  fields_t committed;
  fields_t previous;
  fields_t beat_fields;
  logic [SCALED_SPACING_W-1:0] committed_scaled;
  logic [SCALED_SPACING_W-1:0] previous_scaled;
  logic [SCALED_SPACING_W-1:0] beat_scaled;

  assign marked = valid && mark;
  assign beat_fields = marked ?
      '{mod: cfg.mod, joint: cfg.joint, n2: cfg.n2, spacing: cfg.spacing}
      : committed;
  assign beat_scaled = marked ? scaled_spacing(cfg.spacing) : committed_scaled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity <= 1'b0;
      marked_past <= '0;
      committed <= FIELDS_RESET;
      previous <= FIELDS_RESET;
      committed_scaled <= scaled_spacing(FIELDS_RESET.spacing);
      previous_scaled <= scaled_spacing(FIELDS_RESET.spacing);
    end else begin
      marked_past <= {marked_past[1], marked};
      if (marked) begin
        parity <= !parity;
        committed <= beat_fields;
        previous <= committed;
        committed_scaled <= beat_scaled;
        previous_scaled <= committed_scaled;
      end
    end
  end

  // One beat, picked by the solver, with its epoch and fields
  logic following;
  logic followed_epoch;
  fields_t followed;
  logic [SCALED_SPACING_W-1:0] followed_scaled;
  logic [1:0] age;
  logic later_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      following  <= 1'b0;
      age        <= '0;
      later_mark <= 1'b0;
    end else if (!following) begin
      if (valid && pick) begin
        following <= 1'b1;
      end
    end else begin
      if (age != 2'd3) begin
        age <= age + 2'd1;
      end
      if (marked) begin
        later_mark <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!following && valid && pick) begin
      followed_epoch <= out_epoch;
      followed <= beat_fields;
      followed_scaled <= beat_scaled;
    end
  end

  // A commit waits for the previous marked beat to leave the block, so a
  // second mark never arrives while the followed beat is still inside, and
  // marks are far more than two cycles apart
  always_comb begin
    if (following && later_mark) begin
      assume (!marked);
    end
    if (marked_past != '0) begin
      assume (!marked);
    end
  end

  // Reads at any later cycle, with other epochs in between
  assign slice_epoch = (following && slice_read) ? followed_epoch : slice_other;
  assign half_epoch  = (following && half_read) ? followed_epoch : half_other;
  assign joint_epoch = (following && joint_read) ? followed_epoch : joint_other;

  // Properties
  always_comb begin
    if (started && rst_n && following) begin
      if (half_read) begin
        assert (half == HALF_W'((followed.n2 - 1) >> 1));
      end
      if (joint_read) begin
        assert (joint == followed.joint);
      end
      if (slice_read && age == 2'd3) begin
        for (int g = 0; g < GROUPS; g++) begin
          assert (slice_mod[g] == followed.mod);
          assert (slice_threshold[g] == expected_threshold(followed_scaled));
        end
      end
    end
  end

  // Lemmas for the induction: the bank of the current parity holds the latest
  // configuration, the other bank the one before, and the followed beat owns one
  // of them
  function automatic logic bank_matches(logic [HALF_W-1:0] bank_half, logic bank_joint,
                                        fields_t fields);
    return bank_half == HALF_W'((fields.n2 - 1) >> 1) && bank_joint == fields.joint;
  endfunction

  always_comb begin
    if (started && rst_n) begin
      assert (dut.cfg_epoch == parity);
      assert (dut.load_s5 == marked_past[1] && dut.load_s6 == marked_past[2]);
      assert (bank_matches(dut.beat_cfg[parity].half, dut.beat_cfg[parity].joint, committed));
      assert (bank_matches(dut.beat_cfg[!parity].half, dut.beat_cfg[!parity].joint, previous));
      if (marked_past[1]) begin
        assert (dut.load_epoch_s5 == parity);
        assert (dut.load_mod_s5 == committed.mod && dut.spacing_s5 == committed.spacing);
        assert (committed_scaled == scaled_spacing(dut.spacing_s5));
      end
      if (marked_past[2]) begin
        assert (dut.load_epoch_s6 == parity && dut.load_mod_s6 == committed.mod);
        assert (dut.scaled_spacing_s6 == committed_scaled);
      end
      if (!following) begin
        assert (age == '0 && !later_mark);
      end
      if (following && !later_mark) begin
        assert (followed_epoch == parity && followed == committed);
        assert (followed_scaled == committed_scaled);
      end
      if (following && !later_mark && age != 2'd0) begin
        assert (!marked_past[1]);
      end
      if (following && !later_mark && age >= 2'd2) begin
        assert (!marked_past[2]);
      end
      if (following && later_mark) begin
        assert (followed_epoch != parity && followed == previous);
        assert (followed_scaled == previous_scaled);
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_lemma
    always_comb begin
      if (started && rst_n) begin
        if (!marked_past[1] && !marked_past[2]) begin
          assert (dut.g_group[g].slicer_cfg[parity].mod == committed.mod);
          assert (dut.g_group[g].slicer_cfg[parity].threshold == expected_threshold(
              committed_scaled
          ));
        end
        assert (dut.g_group[g].slicer_cfg[!parity].mod == previous.mod);
        assert (dut.g_group[g].slicer_cfg[!parity].threshold == expected_threshold(
            previous_scaled
        ));
      end
    end
  end

  // Reachability: a beat before a mark read after the mark took its bank
  always_comb begin
    if (started && rst_n) begin
      cover (following && later_mark && slice_read && age == 2'd3 && !marked);
    end
  end

endmodule
