// RAM macro table

package ppk_macro_pkg;

  // Wrapper kinds, each with its own macro list
  localparam int unsigned MACRO_SP = 0;
  localparam int unsigned MACRO_1R1W = 1;

  localparam int unsigned MACRO_SP_COUNT = 15;
  localparam int unsigned MACRO_1R1W_COUNT = 3;

  // Look up the depth, width and area (0.01 um2 units) of a candidate macro
  function automatic int unsigned macro_depth(int unsigned kind, int unsigned index);
    if (kind == MACRO_1R1W) begin
      case (index)
        0 : return 128;  // fakeregfile_128x64
        1 : return 64;  // fakeregfile_64x64
        2 : return 32;  // fakeregfile_32x46
        default: return 1;
      endcase
    end
    case (index)
      0 : return 256;  // fakeram7_256x256
      1 : return 64;  // fakeram7_64x256
      2 : return 128;  // fakeram7_128x64
      3 : return 2048;  // fakeram7_2048x39
      4 : return 256;  // fakeram7_256x32
      5 : return 256;  // fakeram7_256x34
      6 : return 64;  // fakeram7_64x21
      7 : return 64;  // fakeram7_64x25
      8 : return 64;  // fakeram7_64x28
      9 : return 256;  // fakeram_256x128
      10: return 256;  // fakeram_256x64
      11: return 32;  // fakeram_32x46
      12: return 512;  // fakeram_512x8
      13: return 64;  // fakeram_64x20
      14: return 64;  // fakeram_64x22
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind, int unsigned index);
    if (kind == MACRO_1R1W) begin
      case (index)
        0 : return 64;
        1 : return 64;
        2 : return 46;
        default: return 1;
      endcase
    end
    case (index)
      0 : return 256;
      1 : return 256;
      2 : return 64;
      3 : return 39;
      4 : return 32;
      5 : return 34;
      6 : return 21;
      7 : return 25;
      8 : return 28;
      9 : return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      14: return 22;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind, int unsigned index);
    if (kind == MACRO_1R1W) begin
      case (index)
        0 : return 28090;
        1 : return 23408;
        2 : return 10214;
        default: return 32'hffff_ffff;
      endcase
    end
    case (index)
      0 : return 279300;
      1 : return 155610;
      2 : return 36115;
      3 : return 338698;
      4 : return 35112;
      5 : return 37506;
      6 : return 6171;
      7 : return 7866;
      8 : return 8778;
      9 : return 140448;
      10: return 70224;
      11: return 6810;
      12: return 17556;
      13: return 5958;
      14: return 6597;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  // Pick the macro that leaves the fewest unused bits, then the least area,
  // then the fewest tiles
  function automatic int unsigned best_macro(int unsigned kind, int unsigned width,
                                             int unsigned depth);
    int unsigned     count;
    int unsigned     columns;
    int unsigned     rows;
    longint unsigned tiles;
    longint unsigned waste;
    longint unsigned area;
    longint unsigned best_waste;
    longint unsigned best_area;
    longint unsigned best_tiles;
    int unsigned     best;

    count = (kind == MACRO_SP) ? MACRO_SP_COUNT : MACRO_1R1W_COUNT;
    best = 0;
    best_waste = '1;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned index = 0; index < count; index++) begin
      columns = (width + macro_width(kind, index) - 1) / macro_width(kind, index);
      rows = (depth + macro_depth(kind, index) - 1) / macro_depth(kind, index);
      tiles = 64'(columns) * 64'(rows);
      waste = tiles * 64'(macro_depth(kind, index)) * 64'(macro_width(kind, index)) -
              64'(width) * 64'(depth);
      area = tiles * 64'(macro_area(kind, index));
      if ((waste < best_waste) ||
          (waste == best_waste && area < best_area) ||
          (waste == best_waste && area == best_area && tiles < best_tiles)) begin
        best = index;
        best_waste = waste;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
