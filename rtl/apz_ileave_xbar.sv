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

  logic [BANKS-1:0][LANES-1:0] hit;

  // one-hot and-or select per bank
  always_comb begin
    o_conflict = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int n = 0; n < LANES; n++) begin
        hit[b][n] = i_en[n] && (i_bank[n] == BANK_W'(b));
      end
      o_en[b]   = |hit[b];
      o_data[b] = '0;
      for (int n = 0; n < LANES; n++) begin
        o_data[b] = o_data[b] | (i_data[n] & {DATA_W{hit[b][n]}});
      end
      if ((hit[b] & (hit[b] - 1'b1)) != '0) o_conflict = 1'b1;
    end
  end

endmodule
