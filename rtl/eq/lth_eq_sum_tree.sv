// Pipelined adder tree. Each level adds groups of four signed terms in one
// cycle and grows by two bits, so the PARTS sums over COUNT lanes are ready
// sum_levels(COUNT) cycles after their terms. A side word rides along with the
// beat through the levels.
module lth_eq_sum_tree
  import lth_eq_tracker_pkg::*;
#(
    parameter  int COUNT  = 4,
    parameter  int PARTS  = 1,
    parameter  int IN_W   = 8,
    parameter  int SIDE_W = 1,
    localparam int LEVELS = sum_levels(COUNT),
    localparam int OUT_W  = IN_W + 2 * LEVELS
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic [ COUNT-1:0][PARTS-1:0][IN_W-1:0] in_term,
    input  logic [SIDE_W-1:0]                      in_side,
    output logic                                   out_valid,
    output logic [ PARTS-1:0][OUT_W-1:0]           out_sum,
    output logic [SIDE_W-1:0]                      out_side
);

  function automatic int level_nodes(int level);
    int remaining;
    remaining = COUNT;
    for (int step = 0; step < level; step++) begin
      remaining = (remaining + SUM_FANIN - 1) / SUM_FANIN;
    end
    return remaining;
  endfunction

  if (COUNT < 2) begin : g_count_check
    $error("lth_eq_sum_tree needs at least two terms");
  end

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = level_nodes(level);
    localparam int NODE_W = IN_W + 2 * level;

    logic                                     valid;
    logic [ NODES-1:0][PARTS-1:0][NODE_W-1:0] node;
    logic [SIDE_W-1:0]                        side;

    if (level == 0) begin : g_input
      assign valid = in_valid;
      assign node  = in_term;
      assign side  = in_side;
    end else begin : g_add
      localparam int CHILDREN = level_nodes(level - 1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
        end else begin
          valid <= g_level[level-1].valid;
        end
      end

      always_ff @(posedge clk) begin
        if (g_level[level-1].valid) begin
          side <= g_level[level-1].side;
        end
      end

      for (genvar index = 0; index < NODES; index++) begin : g_node
        localparam int FIRST = SUM_FANIN * index;
        localparam int LAST = (FIRST + SUM_FANIN > CHILDREN) ? CHILDREN : FIRST + SUM_FANIN;

        logic [PARTS-1:0][NODE_W-1:0] sum;

        always_comb begin
          for (int part = 0; part < PARTS; part++) begin
            sum[part] = '0;
            for (int child = FIRST; child < LAST; child++) begin
              sum[part] = sum[part] + NODE_W'($signed(g_level[level-1].node[child][part]));
            end
          end
        end

        always_ff @(posedge clk) begin
          if (g_level[level-1].valid) begin
            node[index] <= sum;
          end
        end
      end
    end
  end

  assign out_valid = g_level[LEVELS].valid;
  assign out_sum   = g_level[LEVELS].node[0];
  assign out_side  = g_level[LEVELS].side;

endmodule
