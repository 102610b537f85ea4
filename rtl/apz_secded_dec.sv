module apz_secded_dec #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned CODE_W = DATA_W + apz_pkg::secded_check_w(DATA_W)
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_sec,
    output logic              o_ded
);

  localparam int unsigned HAM_W = CODE_W - 1;
  localparam int unsigned SYN_W = $clog2(HAM_W + 1);

  logic [SYN_W-1:0] syndrome;
  logic             parity_err;
  logic [  HAM_W:0] fixed;

  always_comb begin
    int unsigned data_idx;
    syndrome = '0;
    for (int unsigned pos = 1; pos <= HAM_W; pos++) begin
      if (i_code[pos]) syndrome ^= SYN_W'(pos);
    end
    parity_err = ^i_code;

    // a syndrome with even overall parity is a double error
    fixed = i_code;
    o_sec = 1'b0;
    o_ded = 1'b0;
    if (parity_err) begin
      o_sec = 1'b1;
      if (syndrome == '0) fixed[0] = ~i_code[0];
      else if (int'(syndrome) <= HAM_W) fixed[syndrome] = ~i_code[syndrome];
      else begin
        o_sec = 1'b0;
        o_ded = 1'b1;
      end
    end else if (syndrome != '0) begin
      o_ded = 1'b1;
    end

    o_data   = '0;
    data_idx = 0;
    for (int unsigned pos = 1; pos <= HAM_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        o_data[data_idx] = fixed[pos];
        data_idx++;
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert ($isunknown(i_code) || !(o_sec && o_ded))
    else $error("apz_secded_dec: correction and detection together");
  end
`endif

endmodule
