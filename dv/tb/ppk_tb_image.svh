// Image readers for placement-aware tests

  localparam int IMAGE_DECODER_BEATS = 64;
  localparam int IMAGE_PREFILTER_BEATS = 128;
  localparam int IMAGE_CLASSES = 4;
  localparam int REGION_COLUMNS = 64;

  function automatic bit [255:0] tb_image_header(input ppk_ruleset rs);
    return rs.image_beat(0);
  endfunction

  // Class layout fields of the header
  function automatic bit tb_class_present(input ppk_ruleset rs, input int c);
    bit [255:0] header;
    header = tb_image_header(rs);
    return header[192+16*c+15];
  endfunction

  function automatic int tb_class_rows_log2(input ppk_ruleset rs, input int c);
    bit [255:0] header;
    header = tb_image_header(rs);
    return int'(header[192+16*c+:4]);
  endfunction

  function automatic int tb_class_columns_log2(input ppk_ruleset rs, input int c);
    bit [255:0] header;
    header = tb_image_header(rs);
    return int'(header[192+16*c+4+:3]);
  endfunction

  function automatic int tb_class_first_column(input ppk_ruleset rs, input int c);
    bit [255:0] header;
    header = tb_image_header(rs);
    return int'(header[192+16*c+7+:6]);
  endfunction

  // First beat of the literal section, behind the header, tables and approximate literals
  function automatic int tb_lit_section_beat(input ppk_ruleset rs);
    bit [255:0] header;
    header = tb_image_header(rs);
    return 1 + IMAGE_DECODER_BEATS + IMAGE_PREFILTER_BEATS + 2 * int'(header[143:128]);
  endfunction

  function automatic bit [255:0] tb_lit_word(input ppk_ruleset rs, input int word);
    return rs.image_beat(tb_lit_section_beat(rs) + word);
  endfunction

  // Region word of index row r of class c, on the class's own columns
  function automatic int tb_index_word(input ppk_ruleset rs, input int c, input int row);
    int columns_log2;
    columns_log2 = tb_class_columns_log2(rs, c);
    return (row >> columns_log2) * REGION_COLUMNS + (tb_class_first_column(rs, c) | (row % (1 << columns_log2)));
  endfunction

  function automatic bit [63:0] tb_index_entry(input ppk_ruleset rs, input int c, input int row, input int slot);
    bit [255:0] word;
    word = tb_lit_word(rs, tb_index_word(rs, c, row));
    return word[64*slot+:64];
  endfunction

  // Literal byte at a byte offset from a granule of the literal region
  function automatic byte unsigned tb_region_byte(input ppk_ruleset rs, input int granule, input int offset);
    bit [255:0] word;
    int position;
    position = 8 * granule + offset;
    word = tb_lit_word(rs, position / 32);
    return word[8*(position%32)+:8];
  endfunction

  // Where tb_find_entry found the last entry. Icarus takes no output port of a function,
  // so the result is left here.
  int        found_class;
  int        found_row;
  bit [63:0] found_entry;

  // Find the index entry of an exact literal; returns 0 when the image has none
  function automatic bit tb_find_entry(input ppk_ruleset rs, input ppk_bytes bytes);
    bit [63:0] entry;
    int length;
    bit same;
    length = bytes.size();
    for (int c = 0; c < IMAGE_CLASSES; c++) begin
      if (!tb_class_present(rs, c)) continue;
      for (int row = 0; row < (1 << tb_class_rows_log2(rs, c)); row++)
        for (int slot = 0; slot < 4; slot++) begin
          entry = tb_index_entry(rs, c, row, slot);
          if (int'(entry[6:1]) != length - 1) continue;
          same = 1;
          if (length <= 3) begin
            for (int j = 0; j < length; j++)
              if (entry[8+8*j+:8] != bytes.get(length - 1 - j)) same = 0;
          end else begin
            for (int j = 0; j < length; j++)
              if (tb_region_byte(rs, int'(entry[45:32]), j) != bytes.get(j)) same = 0;
          end
          if (same) begin
            found_class = c;
            found_row = row;
            found_entry = entry;
            return 1;
          end
        end
    end
    return 0;
  endfunction

  // Region column of a literal's first word and of its first component record's word
  function automatic int tb_entry_word_column(input bit [63:0] entry);
    return (int'(entry[45:32]) / 4) % REGION_COLUMNS;
  endfunction

  function automatic int tb_entry_record_column(input bit [63:0] entry);
    return (int'(entry[60:46]) / 2) % REGION_COLUMNS;
  endfunction

  // Index row columns of every present class, as a mask over the region's columns
  function automatic bit [63:0] tb_share_columns(input ppk_ruleset rs);
    bit [63:0] mask;
    mask = '0;
    for (int c = 0; c < IMAGE_CLASSES; c++)
      if (tb_class_present(rs, c))
        for (int k = 0; k < (1 << tb_class_columns_log2(rs, c)); k++) mask[tb_class_first_column(rs, c) + k] = 1;
    return mask;
  endfunction

  function automatic ppk_bytes tb_bytes_of(input string text);
    ppk_bytes bytes;
    bytes = new();
    bytes.push_string(text);
    return bytes;
  endfunction
