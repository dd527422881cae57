// Macro tables and tile choice for the ASAP7 RAM wrappers.

package htd_ram_tile_pkg;

  typedef struct packed {
    int unsigned     depth;
    int unsigned     width;
    longint unsigned size_x;  // 10 nm
    longint unsigned size_y;  // 10 nm
  } tile_kind_t;

  // SINGLE-PORT SRAM MACROS
  localparam int unsigned SRAM_KINDS = 9;
  localparam tile_kind_t SRAM_KIND[SRAM_KINDS] = '{
      '{depth: 64, width: 21, size_x: 551, size_y: 1120},
      '{depth: 64, width: 25, size_x: 1311, size_y: 600},
      '{depth: 64, width: 28, size_x: 1463, size_y: 600},
      '{depth: 64, width: 256, size_x: 3325, size_y: 4680},
      '{depth: 128, width: 64, size_x: 1672, size_y: 2160},
      '{depth: 256, width: 32, size_x: 836, size_y: 4200},
      '{depth: 256, width: 34, size_x: 893, size_y: 4200},
      '{depth: 256, width: 256, size_x: 3325, size_y: 8400},
      '{depth: 2048, width: 39, size_x: 2033, size_y: 16660}
  };

  // ONE-READ ONE-WRITE REGISTER FILE MACROS
  localparam int unsigned REGFILE_KINDS = 3;
  localparam tile_kind_t REGFILE_KIND[REGFILE_KINDS] = '{
      '{depth: 32, width: 46, size_x: 608, size_y: 1680},
      '{depth: 64, width: 64, size_x: 836, size_y: 2800},
      '{depth: 128, width: 64, size_x: 836, size_y: 3360}
  };

  // Every tile is costed with a 4 um margin on each side, the 2 um placement halo plus room for
  // pin access and power straps, so that a few large macros win over many small ones of similar area.
  localparam longint unsigned MARGIN = 400;

  function automatic int unsigned tile_count(int unsigned depth, int unsigned width,
                                             int unsigned tile_depth, int unsigned tile_width);
    return ((depth + tile_depth - 1) / tile_depth) * ((width + tile_width - 1) / tile_width);
  endfunction

  function automatic longint unsigned tile_cost(int unsigned depth, int unsigned width,
                                                tile_kind_t kind);
    return longint'(tile_count(depth, width, kind.depth, kind.width)) * (kind.size_x + 2 * MARGIN) *
        (kind.size_y + 2 * MARGIN);
  endfunction

  // Index of the cheapest kind for a depth x width array, in the regfile or the SRAM table
  function automatic int unsigned best_kind(int unsigned depth, int unsigned width, bit regfile);
    longint unsigned cost;
    longint unsigned best_cost;
    int unsigned best;
    best = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < (regfile ? REGFILE_KINDS : SRAM_KINDS); kind++) begin
      cost = regfile ? tile_cost(depth, width, REGFILE_KIND[kind]) :
          tile_cost(depth, width, SRAM_KIND[kind]);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
