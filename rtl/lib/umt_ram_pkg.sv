package umt_ram_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // macro placement halo per side, in nm
  localparam longint unsigned HALO_NM = 2000;

  // one-port fakeram macros
  localparam int unsigned NUM_MACRO_1P = 12;
  localparam int unsigned MACRO_1P_DEPTH[NUM_MACRO_1P] = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      512,
      256,
      256
  };
  localparam int unsigned MACRO_1P_WIDTH[NUM_MACRO_1P] = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      8,
      64,
      128
  };
  localparam longint unsigned MACRO_1P_X_NM[NUM_MACRO_1P] = '{
      5510,
      13110,
      14630,
      33250,
      16720,
      8360,
      8930,
      33250,
      20330,
      4180,
      16720,
      16720
  };
  localparam longint unsigned MACRO_1P_Y_NM[NUM_MACRO_1P] = '{
      11200,
      6000,
      6000,
      46800,
      21600,
      42000,
      42000,
      84000,
      166600,
      42000,
      42000,
      84000
  };

  // 1r1w fakeregfile macros
  localparam int unsigned NUM_MACRO_2P = 3;
  localparam int unsigned MACRO_2P_DEPTH[NUM_MACRO_2P] = '{32, 64, 128};
  localparam int unsigned MACRO_2P_WIDTH[NUM_MACRO_2P] = '{46, 64, 64};
  localparam longint unsigned MACRO_2P_X_NM[NUM_MACRO_2P] = '{6080, 8360, 8360};
  localparam longint unsigned MACRO_2P_Y_NM[NUM_MACRO_2P] = '{16800, 28000, 33600};

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint unsigned tiled_area(int unsigned width, int unsigned depth,
                                                 int unsigned macro_width, int unsigned macro_depth,
                                                 longint unsigned x_nm, longint unsigned y_nm);
    longint unsigned tiles;
    tiles = longint'(ceil_div(width, macro_width)) * longint'(ceil_div(depth, macro_depth));
    return tiles * (x_nm + 2 * HALO_NM) * (y_nm + 2 * HALO_NM);
  endfunction

  // pick the macro whose tiling, halo included, takes the least area
  function automatic int unsigned pick_macro_1p(int unsigned width, int unsigned depth);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned i = 0; i < NUM_MACRO_1P; i++) begin
      area = tiled_area(width, depth, MACRO_1P_WIDTH[i], MACRO_1P_DEPTH[i], MACRO_1P_X_NM[i],
                        MACRO_1P_Y_NM[i]);
      if (area < best_area) begin
        best = i;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_macro_2p(int unsigned width, int unsigned depth);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned i = 0; i < NUM_MACRO_2P; i++) begin
      area = tiled_area(width, depth, MACRO_2P_WIDTH[i], MACRO_2P_DEPTH[i], MACRO_2P_X_NM[i],
                        MACRO_2P_Y_NM[i]);
      if (area < best_area) begin
        best = i;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
