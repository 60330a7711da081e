// Testbench memory images

package vmd_tb_pkg;

  localparam int BEAT_BYTES = 64;

  typedef bit [511:0] beat_t;
  typedef bit [63:0] beat_mask_t;

  // Sparse image of 64-byte beats, keyed by byte address / 64
  class hex_image;
    beat_t beats[longint unsigned];
    int    errors;

    function void clear();
      beats.delete();
    endfunction

    function beat_t get_beat(longint unsigned index);
      if (beats.exists(index)) return beats[index];
      return '0;
    endfunction

    function byte unsigned get_byte(longint unsigned address);
      beat_t beat;
      beat = get_beat(address >> 6);
      return beat[8*address[5:0]+:8];
    endfunction

    function void set_byte(longint unsigned address, byte unsigned value);
      beat_t beat;
      beat = get_beat(address >> 6);
      beat[8*address[5:0]+:8] = value;
      beats[address>>6] = beat;
    endfunction

    // Load a hex file; returns the number of beats read, or -1 on a bad line
    function int load(string path);
      int              file;
      int              line_number;
      int              count;
      string           line;
      string           text;
      longint unsigned address;
      beat_t           beat;

      file = $fopen(path, "r");
      if (file == 0) begin
        $display("FAIL: cannot open %s", path);
        return -1;
      end

      address = 0;
      count = 0;
      line_number = 0;
      while ($fgets(
          line, file
      ) != 0) begin
        line_number++;
        text = trim(line);
        if (text.len() == 0 || text[0] == "#") continue;

        // Set the address of the next beat
        if (text[0] == "@") begin
          if ($sscanf(
                  text.substr(1, text.len() - 1), "%h", address
              ) != 1 || address[5:0] != 0) begin
            $display("FAIL: %s:%0d: bad address line '%s'", path, line_number, text);
            $fclose(file);
            return -1;
          end
          continue;
        end

        // Store one beat
        if (text.len() != 2 * BEAT_BYTES || !all_hex(text) || $sscanf(text, "%h", beat) != 1) begin
          $display("FAIL: %s:%0d: bad beat line '%s'", path, line_number, text);
          $fclose(file);
          return -1;
        end
        beats[address>>6] = beat;
        address += BEAT_BYTES;
        count++;
      end
      $fclose(file);
      return count;
    endfunction

    // Write every beat, with an address line before each run of beats
    function void dump(string path);
      int              file;
      longint unsigned next_index;
      bit              first;

      file = $fopen(path, "w");
      if (file == 0) begin
        $display("FAIL: cannot write %s", path);
        return;
      end
      first = 1;
      next_index = 0;
      foreach (beats[index]) begin
        if (first || index != next_index) $fdisplay(file, "@%0h", index << 6);
        $fdisplay(file, "%0128h", beats[index]);
        next_index = index + 1;
        first = 0;
      end
      $fclose(file);
    endfunction

    static function string trim(string text);
      int first;
      int last;
      first = 0;
      last  = text.len() - 1;
      while (first <= last && is_space(text[first])) first++;
      while (last >= first && is_space(text[last])) last--;
      if (last < first) return "";
      return text.substr(first, last);
    endfunction

    static function bit is_space(byte character);
      return character == " " || character == "\t" || character == "\n" || character == 8'd13;
    endfunction

    static function bit all_hex(string text);
      foreach (text[i]) begin
        if (!((text[i] >= "0" && text[i] <= "9") || (text[i] >= "a" && text[i] <= "f") ||
              (text[i] >= "A" && text[i] <= "F")))
          return 0;
      end
      return 1;
    endfunction
  endclass

  // Seeded xorshift generator, independent of the simulator's own
  class random_source;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    // Return a value in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return next() % 100 < percent;
    endfunction
  endclass

endpackage
