module apz_maxstar #(
    parameter int unsigned W = 16
) (
    input  logic signed [W-1:0] i_a,
    input  logic signed [W-1:0] i_b,
    output logic signed [W-1:0] o_y
);

  logic signed [  W:0] diff;
  logic        [  W:0] distance;
  logic signed [W-1:0] larger;
  logic        [  2:0] correction;

  // callers size W so that the correction never overflows
  always_comb begin
    diff = {i_a[W-1], i_a} - {i_b[W-1], i_b};
    distance = diff[W] ? -diff : diff;
    larger = diff[W] ? i_b : i_a;
    correction = (distance > (W + 1)'(20)) ? 3'd0 : apz_pkg::maxstar_lut(int'(distance[4:0]));
    o_y = larger + W'(correction);
  end

endmodule
