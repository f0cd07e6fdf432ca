// Valid pipeline and stage registers shared by the pipelined CORDICs. Stage s
// loads its result when its input is valid, so the data flops hold between
// symbols and only the valid bits are reset.
module lth_cordic_stages #(
    parameter type state_t   = logic,
    parameter int  LATENCY   = 2,
    parameter int  REGISTERS = LATENCY
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  state_t               in_after [REGISTERS],
    output state_t               out_stage[REGISTERS],
    output logic   [LATENCY-1:0] out_valid              // bit s is in_valid delayed by s + 1
);

  logic [LATENCY-1:0] valid_q;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q << 1) | LATENCY'(in_valid);
    end
  end

  // Stage registers
  for (genvar s = 0; s < REGISTERS; s++) begin : g_register
    logic enable;

    if (s == 0) begin : g_first
      assign enable = in_valid;
    end else begin : g_next
      assign enable = valid_q[s-1];
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        out_stage[s] <= in_after[s];
      end
    end
  end

  if (REGISTERS > LATENCY) begin : g_registers_check
    $error("lth_cordic_stages has more registers than valid stages");
  end

  assign out_valid = valid_q;

endmodule
