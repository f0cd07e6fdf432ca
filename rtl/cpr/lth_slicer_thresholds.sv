// Slicer thresholds 2*j*DS for j = 1 to 5, by shift and add
module lth_slicer_thresholds #(
    parameter int DS_W = 16,
    parameter int TH_W = 20
) (
    input  logic [DS_W-1:0]           in_spacing,
    output logic [     4:0][TH_W-1:0] out_threshold
);

  logic [TH_W-1:0] twice;
  logic [TH_W-1:0] four_times;
  logic [TH_W-1:0] eight_times;

  assign twice = TH_W'(in_spacing) << 1;
  assign four_times = TH_W'(in_spacing) << 2;
  assign eight_times = TH_W'(in_spacing) << 3;

  assign out_threshold[0] = twice;
  assign out_threshold[1] = four_times;
  assign out_threshold[2] = four_times + twice;
  assign out_threshold[3] = eight_times;
  assign out_threshold[4] = eight_times + twice;

endmodule
