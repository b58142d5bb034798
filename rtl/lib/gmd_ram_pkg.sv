// Platform RAM macros and the choice of macro for the RAM wrappers.
package gmd_ram_pkg;

  typedef struct packed {
    bit          two_port;  // register file with one read and one write port
    int unsigned depth;
    int unsigned width;
    int unsigned x_nm;
    int unsigned y_nm;
  } ram_macro_t;

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned HALO_NM = 10000;

  // MACRO TABLE
  localparam int unsigned RAM_MACRO_KINDS = 12;
  localparam ram_macro_t RAM_MACROS[RAM_MACRO_KINDS] = '{
      '{two_port: 1'b0, depth: 64, width: 21, x_nm: 5510, y_nm: 11200},
      '{two_port: 1'b0, depth: 64, width: 25, x_nm: 13110, y_nm: 6000},
      '{two_port: 1'b0, depth: 64, width: 28, x_nm: 14630, y_nm: 6000},
      '{two_port: 1'b0, depth: 64, width: 256, x_nm: 33250, y_nm: 46800},
      '{two_port: 1'b0, depth: 128, width: 64, x_nm: 16720, y_nm: 21600},
      '{two_port: 1'b0, depth: 256, width: 32, x_nm: 8360, y_nm: 42000},
      '{two_port: 1'b0, depth: 256, width: 34, x_nm: 8930, y_nm: 42000},
      '{two_port: 1'b0, depth: 256, width: 256, x_nm: 33250, y_nm: 84000},
      '{two_port: 1'b0, depth: 2048, width: 39, x_nm: 20330, y_nm: 166600},
      '{two_port: 1'b1, depth: 32, width: 46, x_nm: 6080, y_nm: 16800},
      '{two_port: 1'b1, depth: 64, width: 64, x_nm: 8360, y_nm: 28000},
      '{two_port: 1'b1, depth: 128, width: 64, x_nm: 8360, y_nm: 33600}
  };

  // MACRO CHOICE
  function automatic int unsigned tiles(input int unsigned size, input int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // The macro is chosen by the area that its tiles take with their placement halos, so a few
  // large macros win over many small ones of the same bit area. The first of equal areas wins.
  function automatic ram_macro_t pick_macro(input bit two_port, input int unsigned width,
                                            input int unsigned depth);
    longint unsigned best_area = '1;
    ram_macro_t best = '0;
    for (int unsigned m = 0; m < RAM_MACRO_KINDS; m++) begin
      longint unsigned columns = longint'(tiles(width, RAM_MACROS[m].width));
      longint unsigned rows = longint'(tiles(depth, RAM_MACROS[m].depth));
      int unsigned x_nm = RAM_MACROS[m].x_nm + 2 * HALO_NM;
      int unsigned y_nm = RAM_MACROS[m].y_nm + 2 * HALO_NM;
      longint unsigned area = columns * rows * longint'(x_nm) * longint'(y_nm);
      if (RAM_MACROS[m].two_port == two_port && area < best_area) begin
        best_area = area;
        best = RAM_MACROS[m];
      end
    end
    return best;
  endfunction

endpackage
