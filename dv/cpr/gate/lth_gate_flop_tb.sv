// Liberty flop of the simulation netlist against the platform's flop model, for Icarus
`timescale 1ns / 1ps

module lth_gate_flop_tb;

  localparam int INPUTS = `LTH_FLOP_INPUTS;
  localparam int OUTPUTS = `LTH_FLOP_OUTPUTS;
  localparam int NODES = 1 << (INPUTS + OUTPUTS);
  localparam int EDGES = NODES * INPUTS;
  localparam int INIT_STEPS = 4 * INPUTS;

  reg [INPUTS-1:0] pins;
  wire [OUTPUTS-1:0] model_outputs;
  wire [OUTPUTS-1:0] sim_outputs;

  // Walk state, one node per input vector and model output
  reg seen[NODES];
  reg tried[EDGES];
  int target[EDGES];
  int previous[NODES];
  int queue[NODES];
  int path[NODES];
  int steps;
  int trace;
  logic walking;

  lth_gate_flop_model u_model (
      .pins(pins),
      .outputs(model_outputs)
  );

  lth_gate_flop_sim u_sim (
      .pins(pins),
      .outputs(sim_outputs)
  );

  function automatic string word(input string words, input int index);
    int start;
    int count;
    start = 0;
    count = 0;
    for (int position = 0; position <= words.len(); position++) begin
      if (position == words.len() || words[position] == " ") begin
        if (count == index) return words.substr(start, position - 1);
        count++;
        start = position + 1;
      end
    end
    return "?";
  endfunction

  function automatic string levels(input string names, input int count, input logic [31:0] values);
    string text;
    text = "";
    for (int index = 0; index < count; index++) begin
      text = {text, (index > 0) ? " " : "", $sformatf("%s=%b", word(names, index), values[index])};
    end
    return text;
  endfunction

  function automatic int current_node();
    return (int'(pins) << OUTPUTS) | int'(model_outputs);
  endfunction

  task automatic fail(input string reason);
    $display("FLOPCHECK FAIL %s: %s", `LTH_FLOP_CELL, reason);
    $fatal(1);
  endtask

  // Inputs and known model outputs for the Verilator replay
  task automatic record();
    logic known;
    known = ^model_outputs !== 1'bx;
    if (trace != 0) $fdisplay(trace, "%h %h %0d", pins, known ? model_outputs : '0, known);
  endtask

  // One input change, then both outputs compared
  task automatic change(input int pin);
    logic [INPUTS-1:0] before_pins;
    logic [OUTPUTS-1:0] before_outputs;
    string origin;
    string action;
    string outcome;
    before_pins = pins;
    before_outputs = model_outputs;
    pins[pin] = ~pins[pin];
    #1;
    steps++;
    record();
    if (^model_outputs === 1'bx) begin
      if (walking) fail($sformatf("model output unknown after step %0d", steps));
    end else if (model_outputs !== sim_outputs) begin
      origin  = levels(`LTH_FLOP_PIN_NAMES, INPUTS, before_pins);
      origin  = {origin, " with ", levels(`LTH_FLOP_OUTPUT_NAMES, OUTPUTS, before_outputs)};
      action  = {word(`LTH_FLOP_PIN_NAMES, pin), pins[pin] ? " rises" : " falls"};
      outcome = {"model ", levels(`LTH_FLOP_OUTPUT_NAMES, OUTPUTS, model_outputs)};
      outcome = {outcome, ", liberty flop ", levels(`LTH_FLOP_OUTPUT_NAMES, OUTPUTS, sim_outputs)};
      fail($sformatf("from %s, %s: %s", origin, action, outcome));
    end
  endtask

  // Shortest path over known changes to a node with an untried change
  function automatic int plan(input int start);
    int head;
    int tail;
    int node;
    int next;
    int length;
    for (int index = 0; index < NODES; index++) previous[index] = -2;
    previous[start] = -1;
    queue[0] = start;
    head = 0;
    tail = 1;
    while (head < tail) begin
      node = queue[head];
      head++;
      for (int pin = 0; pin < INPUTS; pin++) begin
        if (!tried[node*INPUTS+pin]) begin
          length = 0;
          while (previous[node] >= 0) begin
            path[length] = previous[node];
            length++;
            node = previous[node] / INPUTS;
          end
          return length;
        end
      end
      for (int pin = 0; pin < INPUTS; pin++) begin
        next = target[node*INPUTS+pin];
        if (previous[next] == -2) begin
          previous[next] = node * INPUTS + pin;
          queue[tail] = next;
          tail++;
        end
      end
    end
    return -1;
  endfunction

  initial begin
    string trace_file;
    int node;
    int untried;
    int length;
    int nodes;
    int edge_index;

    trace = 0;
    if ($value$plusargs("TRACE=%s", trace_file)) begin
      trace = $fopen(trace_file, "w");
      if (trace == 0) fail($sformatf("cannot write %s", trace_file));
    end
    for (int index = 0; index < NODES; index++) seen[index] = 1'b0;
    for (int index = 0; index < EDGES; index++) tried[index] = 1'b0;
    steps = 0;
    walking = 1'b0;

    // Out of X with every input low, then one input at a time. Outputs are
    // compared only once the model's are known, because a liberty flop can
    // load on a clock edge from X that the model ignores.
    pins = '0;
    #1;
    record();
    if (^model_outputs !== 1'bx && model_outputs !== sim_outputs)
      fail("outputs differ with every input low");
    while (^model_outputs === 1'bx && steps < INIT_STEPS) change(steps % INPUTS);
    if (^model_outputs === 1'bx)
      fail($sformatf("model output still unknown after %0d steps", steps));
    $display("start: %s with %s after %0d steps", levels(`LTH_FLOP_PIN_NAMES, INPUTS, pins),
             levels(`LTH_FLOP_OUTPUT_NAMES, OUTPUTS, model_outputs), steps);
    walking = 1'b1;

    // Every change of one input from every node the model reaches
    forever begin
      node = current_node();
      seen[node] = 1'b1;
      untried = -1;
      for (int pin = INPUTS - 1; pin >= 0; pin--) if (!tried[node*INPUTS+pin]) untried = pin;
      if (untried >= 0) begin
        change(untried);
        tried[node*INPUTS+untried]  = 1'b1;
        target[node*INPUTS+untried] = current_node();
      end else begin
        length = plan(node);
        if (length < 0) break;
        for (int index = length - 1; index >= 0; index--) begin
          edge_index = path[index];
          change(edge_index % INPUTS);
          if (current_node() != target[edge_index]) begin
            fail($sformatf("model not repeatable at step %0d", steps));
          end
        end
      end
    end

    nodes = 0;
    for (int index = 0; index < NODES; index++) if (seen[index]) nodes++;
    for (int index = 0; index < EDGES; index++) begin
      if (seen[index/INPUTS] && !tried[index]) fail($sformatf("change %0d not tried", index));
    end
    if (trace != 0) $fclose(trace);
    $display("FLOPCHECK PASS %s: %0d states reached, all %0d input changes from them, %0d steps",
             `LTH_FLOP_CELL, nodes, nodes * INPUTS, steps);
    $finish;
  end

endmodule
