// Liberty flop of the simulation netlist in Verilator, replaying the platform model's trace from Icarus
`timescale 1ns / 1ps

module lth_gate_flop_replay;

  localparam int INPUTS = `LTH_FLOP_INPUTS;
  localparam int OUTPUTS = `LTH_FLOP_OUTPUTS;

  logic [ INPUTS-1:0] pins;
  wire  [OUTPUTS-1:0] sim_outputs;

  lth_gate_flop_sim u_sim (
      .pins(pins),
      .outputs(sim_outputs)
  );

  task automatic fail(input string reason);
    $display("REPLAY FAIL %s: %s", `LTH_FLOP_CELL, reason);
    $fatal(1);
  endtask

  initial begin
    string trace_file;
    int trace;
    int fields;
    int lines;
    int compared;
    logic [INPUTS-1:0] vector;
    logic [OUTPUTS-1:0] expected;
    int known;

    if (!$value$plusargs("TRACE=%s", trace_file)) fail("no +TRACE file");
    trace = $fopen(trace_file, "r");
    if (trace == 0) fail($sformatf("cannot read %s", trace_file));
    lines = 0;
    compared = 0;

    // The first line holds the levels at time 0, reached from X in Icarus and
    // from random values here, and a control asserted from time 0 is no edge
    // for Verilator. That line and any unknown model output are not compared.
    forever begin
      fields = $fscanf(trace, "%h %h %d\n", vector, expected, known);
      if (fields == -1) break;
      if (fields != 3) fail($sformatf("line %0d of %s unparsed", lines + 1, trace_file));
      lines++;
      pins = vector;
      #1;
      if (lines > 1 && known != 0) begin
        if (sim_outputs !== expected) begin
          fail($sformatf("line %0d: model %b, liberty flop %b", lines, expected, sim_outputs));
        end
        compared++;
      end
    end
    $fclose(trace);
    if (compared == 0) fail("nothing compared");
    $display("REPLAY PASS %s: %0d of %0d steps compared", `LTH_FLOP_CELL, compared, lines);
    $finish;
  end

endmodule
