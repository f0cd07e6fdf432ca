// Formal harness: the configuration commit of lth_regs against the rule of the
// specification. The rest of the block is replaced by a free environment that
// presents the marked beat at any later cycle, so the proof holds for every
// latency and gap pattern.
module commit_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic in_valid,
    input logic in_frame_start,
    input logic present_mark,
    input logic present_other,
    input logic [FREQ_W-1:0] freq,
    input logic lock,
    input logic trk_sat,
    input logic trk_unlock,
    input lth_pol_stats_t [POLS-1:0] stats
);

  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_MODE = 12'h014;
  localparam logic [11:0] ADDR_VOTE = 12'h02C;

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic dut_mark;
  lth_cfg_t dut_cfg;
  logic irq;

  lth_regs #(
      .LANES(LANES),
      .HAS_ML(1'b1),
      .HAS_CROSS(1'b1),
      .HAS_TRACKER(1'b1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .in_valid(in_valid),
      .in_frame_start(in_frame_start),
      .regs_ingress_mark_s0(dut_mark),
      .regs_all_cfg(dut_cfg),
      .tracker_regs_freq_s2(freq),
      .tracker_regs_lock_s2(lock),
      .tracker_regs_sat_s2(trk_sat),
      .tracker_regs_unlock_s2(trk_unlock),
      .slip_regs_valid_s52(present_mark | present_other),
      .slip_regs_mark_s52(present_mark),
      .slip_regs_stats_s52(stats),
      .irq(irq)
  );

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

  // Register writes as the specification decodes them
  logic write;
  logic write_ctrl;
  logic write_mode;
  logic write_vote;

  assign write = psel && penable && pwrite && pstrb == 4'b1111;
  assign write_ctrl = write && paddr == ADDR_CTRL;
  assign write_mode = write && paddr == ADDR_MODE;
  assign write_vote = write && paddr == ADDR_VOTE && pwdata[2:0] >= 3'd1 && pwdata[2:0] <= 3'd4;

  // Commit rule: pending request, marked beat in flight, taking beat
  logic pending;
  logic in_flight;
  logic take;

  assign take = in_valid && in_frame_start && pending && !in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      in_flight  <= 1'b0;
    end else begin
      if (write_ctrl && pwdata[0]) begin
        pending <= 1'b1;
      end else if (take) begin
        pending <= 1'b0;
      end
      if (take) begin
        in_flight <= 1'b1;
      end else if (present_mark) begin
        in_flight <= 1'b0;
      end
    end
  end

  // The marked beat leaves at some later cycle, after its acceptance
  always_comb begin
    if (!in_flight) begin
      assume (!present_mark);
    end
  end

  // Shadow and active copies of a few fields
  typedef struct packed {
    logic [1:0] mod;
    logic joint;
    logic preload_req;
    logic [VOTE_W-1:0] vote;
  } fields_t;

  localparam fields_t FIELDS_RESET = '{mod: 2'd0, joint: 1'b0, preload_req: 1'b0, vote: 3'd2};

  fields_t shadow;
  fields_t active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= FIELDS_RESET;
      active <= FIELDS_RESET;
    end else begin
      if (take) begin
        active <= shadow;
        shadow.preload_req <= 1'b0;
      end
      if (write_ctrl) begin
        shadow.preload_req <= pwdata[1];
      end
      if (write_mode) begin
        shadow.mod   <= pwdata[1:0];
        shadow.joint <= pwdata[4];
      end
      if (write_vote) begin
        shadow.vote <= pwdata[2:0];
      end
    end
  end

  // The whole active copy one cycle back
  lth_cfg_t past_cfg;
  logic past_take;

  always_ff @(posedge clk) begin
    past_cfg  <= dut_cfg;
    past_take <= take;
  end

  // Properties
  logic started_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_twice <= 1'b0;
    end else begin
      started_twice <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (dut_mark == take);
      assert (dut_cfg.vote == active.vote);
      assert (dut_cfg.mod == lth_mod_e'(active.mod));
      assert (dut_cfg.joint == active.joint);
      assert (dut_cfg.preload_req == active.preload_req);
      if (psel && penable && !pwrite && paddr == ADDR_CTRL) begin
        assert (prdata[0] == pending);
        assert (prdata[1] == shadow.preload_req);
      end
      if (started_twice && !past_take) begin
        assert (dut_cfg == past_cfg);
      end
    end
  end

  // Reachability: a second commit taken after the first marked beat left
  logic taken_once;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_once <= 1'b0;
    end else if (take) begin
      taken_once <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (take && taken_once && active.vote != shadow.vote);
    end
  end

endmodule
