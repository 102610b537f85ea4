module apz_crc32_step #(
    parameter int unsigned BITS = 8
) (
    input  logic [    31:0] i_crc,
    input  logic [BITS-1:0] i_data,
    output logic [    31:0] o_crc
);

  // bit-serial update, unrolled into an xor network
  always_comb begin
    logic [31:0] crc;
    crc = i_crc;
    for (int idx = int'(BITS) - 1; idx >= 0; idx--) begin
      if (crc[31] ^ i_data[idx]) crc = {crc[30:0], 1'b0} ^ apz_pkg::CRC_POLY;
      else crc = {crc[30:0], 1'b0};
    end
    o_crc = crc;
  end

endmodule
