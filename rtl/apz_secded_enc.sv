module apz_secded_enc #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned CODE_W = DATA_W + apz_pkg::secded_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int unsigned HAM_W = CODE_W - 1;

  // hamming positions 1..HAM_W, check bits at powers of two, overall parity at bit 0
  logic [HAM_W:0] ham;

  always_comb begin
    int unsigned data_idx;
    ham = '0;
    data_idx = 0;
    for (int unsigned pos = 1; pos <= HAM_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        ham[pos] = i_data[data_idx];
        data_idx++;
      end
    end
    for (int unsigned bit_idx = 0; (1 << bit_idx) <= HAM_W; bit_idx++) begin
      logic parity;
      parity = 1'b0;
      for (int unsigned pos = 1; pos <= HAM_W; pos++) begin
        if ((pos & (1 << bit_idx)) != 0 && (pos & (pos - 1)) != 0) parity ^= ham[pos];
      end
      ham[1<<bit_idx] = parity;
    end
    ham[0] = ^ham[HAM_W:1];
    o_code = ham;
  end

  if (CODE_W != DATA_W + apz_pkg::secded_check_w(DATA_W)) begin : g_bad_width
    $error("apz_secded_enc: CODE_W must be DATA_W plus the check bits");
  end

endmodule
