package apz_ram_pkg;

  // larger arrays go to macros in the ASAP7 build
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // one-port fakeram7 macros: words, bits, footprint in units of 10 nm
  localparam int unsigned N_FAKERAM = 9;
  localparam int unsigned FAKERAM_DEPTH[N_FAKERAM] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned FAKERAM_WIDTH[N_FAKERAM] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned FAKERAM_X[N_FAKERAM] = '{
      551,
      1311,
      1463,
      3325,
      1672,
      836,
      893,
      3325,
      2033
  };
  localparam int unsigned FAKERAM_Y[N_FAKERAM] = '{
      1120,
      600,
      600,
      4680,
      2160,
      4200,
      4200,
      8400,
      16660
  };

  // one-read one-write fakeregfile macros
  localparam int unsigned N_REGFILE = 3;
  localparam int unsigned REGFILE_DEPTH[N_REGFILE] = '{32, 64, 128};
  localparam int unsigned REGFILE_WIDTH[N_REGFILE] = '{46, 64, 64};
  localparam int unsigned REGFILE_X[N_REGFILE] = '{608, 836, 836};
  localparam int unsigned REGFILE_Y[N_REGFILE] = '{1680, 2800, 3360};

  // placement halo on each side, as set for macro placement
  localparam int unsigned HALO = 200;

  // the tables are indexed by whole integers, of which only the low bits select an entry
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint unsigned halo_area(input int unsigned x, input int unsigned y);
    return 64'(x + 2 * HALO) * 64'(y + 2 * HALO);
  endfunction

  // entries of WIDTH bits per macro word, a power of two so the lane is an address slice
  function automatic int unsigned regfile_pack(input int unsigned width, input int unsigned kind);
    int unsigned pack;
    pack = 1;
    while (2 * pack * width <= REGFILE_WIDTH[kind]) pack = 2 * pack;
    return pack;
  endfunction

  function automatic int unsigned regfile_rows(input int unsigned width, input int unsigned depth,
                                               input int unsigned kind);
    return ceil_div(ceil_div(depth, regfile_pack(width, kind)), REGFILE_DEPTH[kind]);
  endfunction

  function automatic int unsigned regfile_cols(input int unsigned width, input int unsigned kind);
    return ceil_div(width * regfile_pack(width, kind), REGFILE_WIDTH[kind]);
  endfunction

  function automatic int unsigned fakeram_rows(input int unsigned depth, input int unsigned kind);
    return ceil_div(depth, FAKERAM_DEPTH[kind]);
  endfunction

  function automatic int unsigned fakeram_cols(input int unsigned width, input int unsigned kind);
    return ceil_div(width, FAKERAM_WIDTH[kind]);
  endfunction

  // the tiling with the least placed area, halos included, so few large macros win over many
  // small ones of the same bit count
  function automatic int unsigned fakeram_kind(input int unsigned width, input int unsigned depth);
    int unsigned    best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = 0;
    for (int unsigned k = 0; k < N_FAKERAM; k++) begin
      area = 64'(fakeram_rows(depth, k) * fakeram_cols(width, k)) *
          halo_area(FAKERAM_X[k], FAKERAM_Y[k]);
      if (k == 0 || area < best_area) begin
        best      = k;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned regfile_kind(input int unsigned width, input int unsigned depth);
    int unsigned    best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = 0;
    for (int unsigned k = 0; k < N_REGFILE; k++) begin
      area = 64'(regfile_rows(width, depth, k) * regfile_cols(width, k)) *
          halo_area(REGFILE_X[k], REGFILE_Y[k]);
      if (k == 0 || area < best_area) begin
        best      = k;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic bit fakeram_tiled(input int unsigned width, input int unsigned depth);
    return width * depth > FLOP_MAX_BITS;
  endfunction

  // an array of exactly one macro's shape also takes the macro, because its masked write and
  // row read would cost more as flops than the macro
  function automatic bit regfile_tiled(input int unsigned width, input int unsigned depth);
    bit exact;
    exact = 1'b0;
    for (int unsigned k = 0; k < N_REGFILE; k++) begin
      if (width == REGFILE_WIDTH[k] && depth == REGFILE_DEPTH[k]) exact = 1'b1;
    end
    return exact || width * depth > FLOP_MAX_BITS;
  endfunction

  // entries that share one register-file word as apz_ram_1r1w maps the array, 1 for flops
  function automatic int unsigned regfile_entries(input int unsigned width,
                                                  input int unsigned depth);
    if (!regfile_tiled(width, depth)) return 1;
    return regfile_pack(width, regfile_kind(width, depth));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
