module apz_formal_codes #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned COUNT = 1,
    parameter logic [WIDTH*COUNT-1:0] CODES = '0
) ();
endmodule
