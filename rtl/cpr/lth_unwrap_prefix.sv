// Inclusive prefix sum modulo 4 over the lanes of one beat
module lth_unwrap_prefix #(
    parameter int LANES = 128
) (
    input  logic [LANES-1:0][1:0] in_step,
    output logic [LANES-1:0][1:0] out_sum
);

  localparam int LEVELS = $clog2(LANES);

  logic [LEVELS:0][LANES-1:0][1:0] level_sum;

  assign level_sum[0] = in_step;

  // Kogge-Stone levels
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (lane >= (1 << level)) begin : g_add
        assign level_sum[level+1][lane] =
            level_sum[level][lane] + level_sum[level][lane-(1<<level)];
      end else begin : g_pass
        assign level_sum[level+1][lane] = level_sum[level][lane];
      end
    end
  end

  assign out_sum = level_sum[LEVELS];

endmodule
