// Scoreboards: tile lists and stored images against the reference model

package bkn_tb_scoreboard_pkg;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;
  import bkn_tb_model_pkg::*;

  typedef enum {
    UNIT_CHUNKS,
    UNIT_RECORDS
  } unit_use_e;

  // Kept in a class so that Verilator compiles each check once
  class scoreboard;
    // Figures of the last check
    static int unsigned lists_checked = 0;
    static int unsigned entries_checked = 0;
    static int unsigned large_entries_checked = 0;
    static int unsigned words_checked = 0;
    static int unsigned mismatches = 0;
    static int unsigned mismatch_limit = 10;

    // Pool units seen in the lists of the current pass, and their use
    static unit_use_e unit_use[int unsigned];
    static bit chunk_seen[int unsigned];

    static function void mismatch(string message);
      mismatches++;
      if (mismatches <= mismatch_limit) fail("scoreboard", message);
    endfunction

    static function void claim_unit(pass_config_t pass, int unsigned unit, unit_use_e kind,
                                    string what);
      if (unit_use.exists(unit) && unit_use[unit] != kind)
        mismatch($sformatf("%s: pool unit %0d holds both chunks and records", what, unit));
      unit_use[unit] = kind;
    endfunction

    static function void clear_pass();
      unit_use.delete();
      chunk_seen.delete();
      lists_checked = 0;
      entries_checked = 0;
      large_entries_checked = 0;
      words_checked = 0;
      mismatches = 0;
    endfunction

    // Follow one list from its header and compare each entry with the model's
    static function void check_list(pass_config_t pass, addr_t header, string what, bit is_large,
                                    int domain, int tile_x, int tile_y);
      logic [31:0] pointer = memory_read32(header);
      int unsigned count = memory_read32(header + 40'd4);
      int expected_count = is_large ? bkn_dpi_large_count(
          domain
      ) : bkn_dpi_tile_count(
          tile_x, tile_y
      );
      int unsigned index = 0;

      lists_checked++;
      if (count != expected_count) begin
        mismatch($sformatf("%s: %0d entries, expected %0d", what, count, expected_count));
        return;
      end
      if ((count == 0) != (pointer == 0)) begin
        mismatch($sformatf("%s: head pointer 0x%08h with %0d entries", what, pointer, count));
        return;
      end

      while (index < count) begin
        int unsigned chunk = pointer[30:0];
        addr_t chunk_address = pass.pool_base + addr_t'(chunk) * CHUNK_BYTES;
        int unsigned in_chunk = (count - index < ENTRIES_PER_CHUNK) ? count - index : ENTRIES_PER_CHUNK;
        if (!pointer[31] || chunk_address + CHUNK_BYTES > pass.pool_base + addr_t'(pass.pool_bytes)) begin
          mismatch($sformatf("%s: bad chunk pointer 0x%08h at entry %0d", what, pointer, index));
          return;
        end
        if (chunk_seen.exists(chunk)) begin
          mismatch($sformatf("%s: chunk %0d is used twice", what, chunk));
          return;
        end
        chunk_seen[chunk] = 1;
        claim_unit(pass, chunk / 4, UNIT_CHUNKS, what);

        for (int i = 0; i < in_chunk; i++) begin
          logic [31:0] entry = memory_read32(chunk_address + addr_t'(4 * i));
          int unsigned slot = entry[3:0];
          int unsigned block = entry[27:4];
          addr_t block_address = pass.pool_base + addr_t'(block) * RECORD_BLOCK_BYTES;
          logic [255:0] record;
          logic [255:0] expected_record;
          logic [31:0] prim_id;
          logic [31:0] expected_prim;
          if (entry[31:28] != 0 || slot >= RECORDS_PER_BLOCK ||
              block_address + RECORD_BLOCK_BYTES > pass.pool_base + addr_t'(pass.pool_bytes)) begin
            mismatch($sformatf("%s: bad entry 0x%08h at %0d", what, entry, index));
            return;
          end
          claim_unit(pass, block, UNIT_RECORDS, what);
          for (int w = 0; w < 8; w++)
          record[32*w+:32] = memory_read32(block_address + addr_t'(RECORD_BYTES * slot + 4 * w));
          prim_id = memory_read32(block_address + addr_t'(448 + 4 * slot));
          if (is_large) begin
            expected_prim = bkn_dpi_large_prim(domain, index);
            bkn_dpi_large_record(domain, index, expected_record);
          end else begin
            expected_prim = bkn_dpi_tile_prim(tile_x, tile_y, index);
            bkn_dpi_tile_record(tile_x, tile_y, index, expected_record);
          end
          if (prim_id != expected_prim) begin
            mismatch(
                $sformatf(
                "%s: entry %0d is primitive %0d, expected %0d", what, index, prim_id, expected_prim
                ));
            return;
          end
          if (record != expected_record) begin
            mismatch($sformatf(
                     "%s: entry %0d (primitive %0d) record 0x%064h, expected 0x%064h",
                     what,
                     index,
                     prim_id,
                     record,
                     expected_record
                     ));
            return;
          end
          index++;
          if (is_large) large_entries_checked++;
          else entries_checked++;
        end
        pointer = memory_read32(chunk_address + 40'd124);
      end
      if (pointer != 0) mismatch($sformatf("%s: last chunk points on to 0x%08h", what, pointer));
    endfunction

    // Every 32-byte line that holds a domain's headers, chunks or records, from its lists in memory
    static function void domain_lines(pass_config_t pass, int domain, ref bit lines[addr_t]);
      int unsigned tiles_x = tiles_x_of(pass);
      int unsigned rows = tiles_y_of(pass);
      int unsigned lists;
      addr_t area = pass.header_base;
      if (pass.strip_mode) begin
        int unsigned stride = (32 + 8 * tiles_x * pass.strip_rows + 255) / 256 * 256;
        int unsigned first_row = domain * pass.strip_rows;
        rows = (rows - first_row < pass.strip_rows) ? rows - first_row : pass.strip_rows;
        area = pass.header_base + addr_t'(domain * stride);
      end
      lists = 1 + rows * tiles_x;
      for (addr_t line = area; line < area + addr_t'(32 + 8 * (lists - 1)); line += 32)
      lines[line] = 1;
      for (int list = 0; list < lists; list++) begin
        addr_t header = (list == 0) ? area : area + addr_t'(32 + 8 * (list - 1));
        logic [31:0] pointer = memory_read32(header);
        int unsigned count = memory_read32(header + 40'd4);
        int unsigned index = 0;
        while (index < count && pointer[31]) begin
          addr_t chunk_address = pass.pool_base + addr_t'(pointer[30:0]) * CHUNK_BYTES;
          int unsigned in_chunk = (count - index < ENTRIES_PER_CHUNK) ? count - index : ENTRIES_PER_CHUNK;
          for (int line = 0; line < CHUNK_BYTES / 32; line++)
          lines[chunk_address+addr_t'(32*line)] = 1;
          for (int i = 0; i < in_chunk; i++) begin
            logic [31:0] entry = memory_read32(chunk_address + addr_t'(4 * i));
            addr_t block_address = pass.pool_base + addr_t'(entry[27:4]) * RECORD_BLOCK_BYTES;
            for (int line = 0; line < RECORD_BLOCK_BYTES / 32; line++)
            lines[block_address+addr_t'(32*line)] = 1;
          end
          index += in_chunk;
          pointer = memory_read32(chunk_address + 40'd124);
        end
      end
    endfunction

    // Times of the logged binning writes that touch a domain's lines
    static function void domain_write_times(ref write_record_t log[$], ref bit lines[addr_t],
                                            input addr_t header_low, input addr_t header_high,
                                            inout longint unsigned last_ack,
                                            inout longint unsigned last_entry_request,
                                            inout longint unsigned first_header_request);
      foreach (log[i]) begin
        if (log[i].id != AXI_ID_BIN && log[i].id != AXI_ID_FLUSH) continue;
        for (int beat = 0; beat <= log[i].len; beat++) begin
          addr_t line = log[i].addr + addr_t'(32 * beat);
          if (!lines.exists(line)) continue;
          if (log[i].response_cycle > last_ack) last_ack = log[i].response_cycle;
          if (line >= header_low && line < header_high) begin
            if (log[i].request_cycle < first_header_request)
              first_header_request = log[i].request_cycle;
          end else if (log[i].request_cycle > last_entry_request) begin
            last_entry_request = log[i].request_cycle;
          end
        end
      end
    endfunction

    // Every list of one ordering domain
    static function void check_domain(pass_config_t pass, int domain);
      int unsigned tiles_x = tiles_x_of(pass);
      int unsigned tiles_y = tiles_y_of(pass);
      int unsigned first_row = 0;
      int unsigned rows = tiles_y;
      addr_t area = pass.header_base;
      if (pass.strip_mode) begin
        int unsigned stride = (32 + 8 * tiles_x * pass.strip_rows + 255) / 256 * 256;
        first_row = domain * pass.strip_rows;
        rows = (tiles_y - first_row < pass.strip_rows) ? tiles_y - first_row : pass.strip_rows;
        area = pass.header_base + addr_t'(domain * stride);
      end
      check_list(pass, area, $sformatf("domain %0d large list", domain), 1, domain, 0, 0);
      for (int row = 0; row < rows; row++) begin
        for (int column = 0; column < tiles_x; column++) begin
          addr_t header = area + addr_t'(32 + 8 * (row * tiles_x + column));
          check_list(pass, header, $sformatf("tile (%0d, %0d)", column, first_row + row), 0, domain,
                     column, first_row + row);
        end
      end
    endfunction

    // Lists of a pass binned without an incremental render
    static function int unsigned check_lists(pass_config_t pass);
      int domains = bkn_dpi_domains();
      clear_pass();
      for (int domain = 0; domain < domains; domain++) check_domain(pass, domain);
      note("scoreboard", $sformatf(
           "lists: %0d domains, %0d lists, %0d tile entries and %0d large-list entries checked, %0d mismatches",
           domains,
           lists_checked,
           entries_checked,
           large_entries_checked,
           mismatches
           ));
      if (lists_checked == 0) fail("scoreboard", "no list checked");
      return mismatches;
    endfunction

    // Every word of a buffer, inside the render area or not, against the model's image
    static function void check_buffer(string what, addr_t base, int unsigned pitch,
                                      int unsigned height, int unsigned bytes_per_pixel,
                                      int unsigned tile_width, int unsigned tile_height,
                                      bit blocked = 0);
      int unsigned tile_mismatches[int unsigned];
      string tiles = "";
      for (int unsigned offset = 0; offset < surface_bytes(pitch, height, blocked); offset += 4) begin
        addr_t address = base + addr_t'(offset);
        logic [31:0] seen = memory_read32(address);
        logic [31:0] expected = bkn_dpi_mem_read32(longint'(address));
        words_checked++;
        if (seen !== expected) begin
          int unsigned x;
          int unsigned y;
          int unsigned tile;
          surface_pixel(offset, pitch, bytes_per_pixel, blocked, x, y);
          tile = (y / tile_height) * 1024 + x / tile_width;
          tile_mismatches[tile] = tile_mismatches.exists(tile) ? tile_mismatches[tile] + 1 : 1;
          mismatch($sformatf(
                   "%s pixel (%0d, %0d) word %0d: 0x%08h, expected 0x%08h",
                   what,
                   x,
                   y,
                   (offset % bytes_per_pixel) / 4,
                   seen,
                   expected
                   ));
        end
      end

      // Summarize the mismatches per tile, for the designers
      foreach (tile_mismatches[tile]) begin
        if (tiles.len() < 200)
          tiles = {tiles, $sformatf(" (%0d, %0d): %0d", tile % 1024, tile / 1024, tile_mismatches[tile])};
      end
      if (tile_mismatches.size() != 0)
        note("scoreboard", $sformatf(
             "%s: mismatching words in %0d tiles:%s", what, tile_mismatches.size(), tiles));
    endfunction

    static function int unsigned check_images(pass_config_t pass);
      mismatches = 0;
      words_checked = 0;

      // Buffers that the pass neither loads nor stores were not preloaded either
      for (int t = 0; t < pass.targets; t++) begin
        if (pass.color_load[t] || !pass.color_discard[t])
          check_buffer($sformatf("target %0d", t), pass.target_base[t], pass.target_pitch[t],
                       pass.height, format_bytes_of(pass.target_format[t]), tile_width_of(pass),
                       tile_height_of(pass), pass.target_layout[t]);
      end
      if (pass.depth_format != 0 && (pass.depth_load || !pass.depth_discard))
        check_buffer("depth", pass.depth_base, pass.depth_pitch, pass.height, depth_bytes_of(pass),
                     tile_width_of(pass), tile_height_of(pass), pass.depth_layout);
      note("scoreboard", $sformatf(
           "images: %0d words checked, %0d mismatches", words_checked, mismatches));
      if (words_checked == 0) fail("scoreboard", "no image word checked");
      return mismatches;
    endfunction
  endclass

  function automatic int unsigned check_lists(pass_config_t pass);
    return scoreboard::check_lists(pass);
  endfunction

  function automatic int unsigned check_images(pass_config_t pass);
    return scoreboard::check_images(pass);
  endfunction

endpackage
