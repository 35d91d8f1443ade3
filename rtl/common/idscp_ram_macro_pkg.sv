// idscp_ram_macro_pkg: SRAM macro table of the ASAP7 platform and tile selection for the RAM
// wrappers (idscp_ram_1p, idscp_ram_1r1w) when IDSCP_ASAP7_MACROS is defined.
// Each macro has a depth, a width and a footprint (LEF size in units of 10 nm). An array of
// Width x Depth bits is built from ceil(Width / macro width) columns times ceil(Depth / macro
// depth) rows of one macro type; the type with the smallest total footprint, placement halo
// included, is chosen. Arrays of FlopArrayMaxBits or less stay in flops.
package idscp_ram_macro_pkg;

  localparam int unsigned FlopArrayMaxBits = 4096;
  // Largest number of macros one array may use.
  localparam int unsigned MaxTiles = 64;
  // Placement halo on each side of a macro (2 um in units of 10 nm).
  localparam int unsigned HaloUnits = 200;
  // Narrowest macro used (6 um in units of 10 nm): the platform's power grid reaches a macro's
  // M4 power pins through M5 stripes at a 5.4 um pitch, so a narrower macro can sit between two
  // stripes and get no power connection (the layout's grid generation fails).
  localparam int unsigned MinSizeXUnits = 600;

  // One-port macros (fakeram*): one address, no write mask.
  localparam int unsigned NumMacros1p = 15;
  localparam int unsigned Macro1pDepth[NumMacros1p] = '{
      2048,
      256,
      256,
      128,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned Macro1pWidth[NumMacros1p] = '{
      39,
      32,
      34,
      64,
      256,
      256,
      21,
      25,
      28,
      64,
      128,
      46,
      8,
      20,
      22
  };
  localparam int unsigned Macro1pSizeX[NumMacros1p] = '{
      2033,
      836,
      893,
      1672,
      3325,
      3325,
      551,
      1311,
      1463,
      1672,
      1672,
      608,
      418,
      532,
      589
  };
  localparam int unsigned Macro1pSizeY[NumMacros1p] = '{
      16660,
      4200,
      4200,
      2160,
      8400,
      4680,
      1120,
      600,
      600,
      4200,
      8400,
      1120,
      4200,
      1120,
      1120
  };

  // One-read one-write macros (fakeregfile*): separate read and write ports with write mask.
  localparam int unsigned NumMacros1r1w = 3;
  localparam int unsigned Macro1r1wDepth[NumMacros1r1w] = '{128, 64, 32};
  localparam int unsigned Macro1r1wWidth[NumMacros1r1w] = '{64, 64, 46};
  localparam int unsigned Macro1r1wSizeX[NumMacros1r1w] = '{836, 836, 608};
  localparam int unsigned Macro1r1wSizeY[NumMacros1r1w] = '{3360, 2800, 1680};

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned num_tiles(int unsigned width, int unsigned depth,
                                            int unsigned macro_width, int unsigned macro_depth);
    return ceil_div(width, macro_width) * ceil_div(depth, macro_depth);
  endfunction

  function automatic longint unsigned footprint(int unsigned tiles, int unsigned size_x,
                                                int unsigned size_y);
    return longint'(tiles) * (longint'(size_x) + longint'(2 * HaloUnits)) *
           (longint'(size_y) + longint'(2 * HaloUnits));
  endfunction

  // Index of the cheapest one-port macro, NumMacros1p when none fits within MaxTiles.
  function automatic int unsigned select_1p(int unsigned width, int unsigned depth);
    int unsigned     best;
    int unsigned     tiles;
    longint unsigned best_cost;
    longint unsigned cost;
    best      = NumMacros1p;
    best_cost = '1;
    for (int unsigned m = 0; m < NumMacros1p; m++) begin
      tiles = num_tiles(width, depth, Macro1pWidth[m], Macro1pDepth[m]);
      cost  = footprint(tiles, Macro1pSizeX[m], Macro1pSizeY[m]);
      if ((tiles <= MaxTiles) && (Macro1pSizeX[m] >= MinSizeXUnits) && (cost < best_cost)) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Index of the cheapest one-read one-write macro, NumMacros1r1w when none fits.
  function automatic int unsigned select_1r1w(int unsigned width, int unsigned depth);
    int unsigned     best;
    int unsigned     tiles;
    longint unsigned best_cost;
    longint unsigned cost;
    best      = NumMacros1r1w;
    best_cost = '1;
    for (int unsigned m = 0; m < NumMacros1r1w; m++) begin
      tiles = num_tiles(width, depth, Macro1r1wWidth[m], Macro1r1wDepth[m]);
      cost  = footprint(tiles, Macro1r1wSizeX[m], Macro1r1wSizeY[m]);
      if ((tiles <= MaxTiles) && (cost < best_cost)) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
