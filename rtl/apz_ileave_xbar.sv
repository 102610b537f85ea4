module apz_ileave_xbar #(
    parameter int unsigned LANES  = 16,
    parameter int unsigned BANKS  = 16,
    parameter int unsigned DATA_W = 8,
    parameter int unsigned BANK_W = $clog2(BANKS)
) (
    input  logic [LANES-1:0]             i_en,
    input  logic [LANES-1:0][BANK_W-1:0] i_bank,
    input  logic [LANES-1:0][DATA_W-1:0] i_data,
    output logic [BANKS-1:0]             o_en,
    output logic [BANKS-1:0][DATA_W-1:0] o_data,
    output logic                         o_conflict
);

  localparam int unsigned LEVELS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned SPAN = 1 << LEVELS;

  logic [BANKS-1:0][LANES-1:0] hit;
  logic [BANKS-1:0]            multiple;

  // one-hot and-or select per bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int n = 0; n < LANES; n++) begin
        hit[b][n] = i_en[n] && (i_bank[n] == BANK_W'(b));
      end
      o_en[b]   = |hit[b];
      o_data[b] = '0;
      for (int n = 0; n < LANES; n++) begin
        o_data[b] = o_data[b] | (i_data[n] & {DATA_W{hit[b][n]}});
      end
    end
  end

  // two or more hits in a bank, from a balanced tree of lane pairs that carry one and two hits
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [LEVELS-1:0][SPAN-1:0] one;
    logic [  LEVELS:0][SPAN-1:0] two;

    assign one[0] = SPAN'(hit[b]);
    assign two[0] = '0;

    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      localparam int unsigned PAIRS = SPAN >> (l + 1);

      for (genvar k = 0; k < PAIRS; k++) begin : g_pair
        assign two[l+1][k] = two[l][2*k] || two[l][2*k+1] || (one[l][2*k] && one[l][2*k+1]);
      end
      assign two[l+1][SPAN-1:PAIRS] = '0;

      if (l + 1 < LEVELS) begin : g_one
        for (genvar k = 0; k < PAIRS; k++) begin : g_pair
          assign one[l+1][k] = one[l][2*k] || one[l][2*k+1];
        end
        assign one[l+1][SPAN-1:PAIRS] = '0;
      end
    end

    assign multiple[b] = two[LEVELS][0];
  end

  assign o_conflict = |multiple;

endmodule
