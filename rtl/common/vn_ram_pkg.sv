package vn_ram_pkg;

  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam int unsigned TILE_OVERHEAD = 100;

  typedef enum logic {
    PORTS_1RW  = 1'b0,
    PORTS_1R1W = 1'b1
  } vn_ram_ports_e;

  typedef enum logic [2:0] {
    RAM_64X28      = 3'd0,
    RAM_128X64     = 3'd1,
    RAM_256X256    = 3'd2,
    RAM_2048X39    = 3'd3,
    REGFILE_32X46  = 3'd4,
    REGFILE_64X64  = 3'd5,
    REGFILE_128X64 = 3'd6
  } vn_ram_macro_e;

  typedef struct packed {
    vn_ram_ports_e ports;
    int unsigned   depth;
    int unsigned   width;
    int unsigned   area;
  } vn_ram_macro_t;

  localparam int unsigned MACRO_COUNT = 7;

  // indexed by vn_ram_macro_e, with the Liberty cell area in um2 rounded up
  localparam vn_ram_macro_t MACROS[MACRO_COUNT] = '{
      '{ports: PORTS_1RW, depth: 64, width: 28, area: 76},
      '{ports: PORTS_1RW, depth: 128, width: 64, area: 344},
      '{ports: PORTS_1RW, depth: 256, width: 256, area: 2752},
      '{ports: PORTS_1RW, depth: 2048, width: 39, area: 3354},
      '{ports: PORTS_1R1W, depth: 32, width: 46, area: 83},
      '{ports: PORTS_1R1W, depth: 64, width: 64, area: 230},
      '{ports: PORTS_1R1W, depth: 128, width: 64, area: 276}
  };

  function automatic bit use_macros(int unsigned width, int unsigned depth);
    return width * depth > MAX_FLOP_BITS;
  endfunction

  function automatic int unsigned tile_count(vn_ram_macro_e macro, int unsigned width,
                                             int unsigned depth);
    return ((depth + MACROS[macro].depth - 1) / MACROS[macro].depth) *
        ((width + MACROS[macro].width - 1) / MACROS[macro].width);
  endfunction

  // least total area over the macros with these ports, counting 100 um2 a tile for halo and pin
  // access, and the earlier table entry on a tie
  function automatic vn_ram_macro_e pick_macro(vn_ram_ports_e ports, int unsigned width,
                                               int unsigned depth);
    vn_ram_macro_e best = RAM_64X28;
    int unsigned best_cost = 0;
    bit found = 1'b0;
    for (int unsigned index = 0; index < MACRO_COUNT; index++) begin
      vn_ram_macro_e macro = vn_ram_macro_e'(index);
      int unsigned   cost = tile_count(macro, width, depth) * (MACROS[macro].area + TILE_OVERHEAD);
      if (MACROS[macro].ports == ports && (!found || cost < best_cost)) begin
        best = macro;
        best_cost = cost;
        found = 1'b1;
      end
    end
    return best;
  endfunction

endpackage
