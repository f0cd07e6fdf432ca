// Reset from X of the lth_cpr netlist at LANES = 4, for Icarus with the cell models
`timescale 1ns / 1ps

module lth_gate_reset_tb;

  localparam int LANES = 4;
  localparam int SYMBOLS = 2 * LANES;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  localparam int TRAFFIC_CYCLES = 600;
  localparam int FRAME_BEATS = 16;

  reg clk;
  reg rst_n;
  reg in_valid;
  reg [SYMBOLS*20-1:0] in_sym;
  reg [SYMBOLS-1:0] in_pilot;
  reg in_frame_start;
  wire out_valid;
  wire [SYMBOLS*20-1:0] out_sym;
  wire [SYMBOLS*10-1:0] out_dec;
  wire [SYMBOLS*14-1:0] out_phase;
  wire [SYMBOLS-1:0] out_pilot;
  wire out_frame_start;
  reg [11:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  lth_cpr_netlist dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_sym(in_sym),
      .in_pilot(in_pilot),
      .in_frame_start(in_frame_start),
      .out_valid(out_valid),
      .out_sym(out_sym),
      .out_dec(out_dec),
      .out_phase(out_phase),
      .out_pilot(out_pilot),
      .out_frame_start(out_frame_start),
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
      .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Control outputs
  wire [4:0] control = {out_valid, out_frame_start, irq, pready, pslverr};

  integer cycle;
  integer checked;
  integer unknown;
  integer valid_beats;
  integer frame_starts;
  integer irq_cycles;
  integer error_cycles;
  integer beats_sent;
  integer apb_phase;
  integer transfers;
  integer i;
  reg traffic;

  // Sampled mid-cycle, after the rising edge has settled. The first sample is
  // taken in the falling edge that releases reset.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle >= RESET_CYCLES) begin
      checked = checked + 1;
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10)
          $display("X at cycle %0d: out_valid=%b out_frame_start=%b irq=%b pready=%b pslverr=%b",
                   cycle, out_valid, out_frame_start, irq, pready, pslverr);
      end
      if (out_valid === 1'b1) valid_beats = valid_beats + 1;
      if (out_frame_start === 1'b1) frame_starts = frame_starts + 1;
      if (irq === 1'b1) irq_cycles = irq_cycles + 1;
      if (pslverr === 1'b1) error_cycles = error_cycles + 1;
    end
  end

  // Symbol stream with gaps, frames of FRAME_BEATS beats
  always @(negedge clk) begin
    if (traffic && ($random & 3) != 0) begin
      in_valid <= 1'b1;
      in_frame_start <= (beats_sent % FRAME_BEATS) == 0;
      beats_sent = beats_sent + 1;
    end else begin
      in_valid <= 1'b0;
      in_frame_start <= 1'b0;
    end
    for (i = 0; i < SYMBOLS; i = i + 1) begin
      in_sym[i*20+:20] <= traffic ? $random : 20'd0;
      in_pilot[i] <= traffic ? $random : 1'b0;
    end
  end

  // APB transfers over the register map, some of them illegal. The first one
  // unmasks every interrupt.
  always @(negedge clk) begin
    if (!traffic) begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_phase = 0;
    end else if (apb_phase == 1) begin
      penable <= 1'b1;
      apb_phase = 2;
    end else if (transfers == 0 || ($random & 1) != 0) begin
      psel <= 1'b1;
      penable <= 1'b0;
      pprot <= $random;
      if (transfers == 0) begin
        pwrite <= 1'b1;
        paddr <= 12'h034;
        pwdata <= 32'h1F;
        pstrb <= 4'hF;
      end else begin
        pwrite <= $random;
        paddr <= $random & 12'h23C;
        pwdata <= $random;
        pstrb <= (($random & 7) == 0) ? 4'h3 : 4'hF;
      end
      transfers = transfers + 1;
      apb_phase = 1;
    end else begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_phase = 0;
    end
  end

  // Every state element starts at X, the inputs are idle from the start
  initial begin
    cycle = 0;
    checked = 0;
    unknown = 0;
    valid_beats = 0;
    frame_starts = 0;
    irq_cycles = 0;
    error_cycles = 0;
    beats_sent = 0;
    transfers = 0;
    traffic = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_sym = 0;
    in_pilot = 0;
    in_frame_start = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n <= 1'b1;
    repeat (IDLE_CYCLES) @(negedge clk);
    $display("idle: %0d cycles checked, %0d with X or Z", checked, unknown);

    traffic = 1'b1;
    repeat (TRAFFIC_CYCLES) @(negedge clk);
    traffic = 1'b0;
    repeat (80) @(negedge clk);

    $display("traffic: %0d beats in, %0d out, %0d frame starts, %0d APB transfers, %0d irq cycles, %0d pslverr cycles",
             beats_sent, valid_beats, frame_starts, transfers, irq_cycles, error_cycles);
    // A beat leaves only once two more have entered, so the last two stay inside
    if (unknown == 0 && valid_beats > 0 && valid_beats == beats_sent - 2 && error_cycles > 0)
      $display("XCHECK PASS: %0d cycles checked from the release of reset, no X or Z", checked);
    else
      $display("XCHECK FAIL: %0d of %0d cycles with X or Z", unknown, checked);
    $finish;
  end

endmodule
