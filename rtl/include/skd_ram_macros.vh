// PDK macro table and footprint rule of the RAM wrappers.
// Included in a module body that defines DEPTH and WIDTH. Each wrapper
// searches its own range of kinds: single-port macros (the first four) for
// skd_ram_1rw and register files for skd_ram_1r1w. Dimensions are in units of 0.1 um, and
// the cost of a tiling counts a 2 um halo on each side of a macro and a
// fixed 400 um^2 a macro for the routing around it.
// The fakeregfile_128x64 is left out. Its own M4 supply stripes start
// 0.024 um from its signal pins (0.072 um on the fakeregfile_64x64), and
// the router leaves spacing violations there that no halo clears.

// KINDS
localparam MACRO_FAKERAM7_2048X39 = 0;
localparam MACRO_FAKERAM_256X64 = 1;
localparam MACRO_FAKERAM7_256X32 = 2;
localparam MACRO_FAKERAM7_64X21 = 3;
localparam MACRO_FAKEREGFILE_64X64 = 4;
localparam MACRO_FAKEREGFILE_32X46 = 5;

localparam MACRO_HALO = 40;
localparam MACRO_ROUTING_AREA = 40000;

// TABLE
function integer macro_depth(input integer kind);
  case (kind)
    MACRO_FAKERAM7_2048X39:   macro_depth = 2048;
    MACRO_FAKERAM_256X64:     macro_depth = 256;
    MACRO_FAKERAM7_256X32:    macro_depth = 256;
    MACRO_FAKERAM7_64X21:     macro_depth = 64;
    MACRO_FAKEREGFILE_64X64:  macro_depth = 64;
    MACRO_FAKEREGFILE_32X46:  macro_depth = 32;
    default:                  macro_depth = 1;
  endcase
endfunction

function integer macro_width(input integer kind);
  case (kind)
    MACRO_FAKERAM7_2048X39:   macro_width = 39;
    MACRO_FAKERAM_256X64:     macro_width = 64;
    MACRO_FAKERAM7_256X32:    macro_width = 32;
    MACRO_FAKERAM7_64X21:     macro_width = 21;
    MACRO_FAKEREGFILE_64X64:  macro_width = 64;
    MACRO_FAKEREGFILE_32X46:  macro_width = 46;
    default:                  macro_width = 1;
  endcase
endfunction

function integer macro_area(input integer kind);
  case (kind)
    MACRO_FAKERAM7_2048X39:   macro_area = (203 + MACRO_HALO) * (1666 + MACRO_HALO);
    MACRO_FAKERAM_256X64:     macro_area = (167 + MACRO_HALO) * (420 + MACRO_HALO);
    MACRO_FAKERAM7_256X32:    macro_area = (84 + MACRO_HALO) * (420 + MACRO_HALO);
    MACRO_FAKERAM7_64X21:     macro_area = (55 + MACRO_HALO) * (112 + MACRO_HALO);
    MACRO_FAKEREGFILE_64X64:  macro_area = (84 + MACRO_HALO) * (280 + MACRO_HALO);
    MACRO_FAKEREGFILE_32X46:  macro_area = (61 + MACRO_HALO) * (168 + MACRO_HALO);
    default:                  macro_area = 0;
  endcase
endfunction

// SELECTION
function integer macro_cost(input integer kind);
  macro_cost = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
      ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * (macro_area(kind) + MACRO_ROUTING_AREA);
endfunction

// The first kind of the range wins a tie.
function integer best_macro(input integer first, input integer last);
  integer kind;
  begin
    best_macro = first;
    for (kind = first + 1; kind <= last; kind = kind + 1) begin
      if (macro_cost(kind) < macro_cost(best_macro)) begin
        best_macro = kind;
      end
    end
  end
endfunction
