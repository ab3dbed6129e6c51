// =============================================================================
// deepfind_model.sv : leaf occupancy model for find-next
// =============================================================================

package deepfind_model_pkg;
  import sdw_pkg::*;

  localparam int FindKeys = 4;

  // Expected outcome of one search
  typedef struct {
    int     num;
    longint keys[FindKeys];
    bit     exhausted;
    int     after_count;
    longint after_keys[FindKeys + 1];
  } find_expect_t;

  class deepfind_model;
    leaf_bits_t words[NumBookSides][LeafWords];

    function new();
      clear_all();
    endfunction

    function void clear_all();
      foreach (words[side, word]) words[side][word] = '0;
    endfunction

    function void write_word(int side, int word, leaf_bits_t value);
      words[side][word] = value;
    endfunction

    function leaf_bits_t word_value(int side, int word);
      return words[side][word];
    endfunction

    // Store word of a window word
    static function int physical_word(longint anchor, int rel_word);
      return int'(((anchor >>> LeafBitW) + longint'(rel_word)) & longint'(LeafWords - 1));
    endfunction

    // -------------------------------------------------------------------------
    // Search
    // -------------------------------------------------------------------------
    // Occupied window keys from lowest on, in key order, up to limit of them
    // and only within window words first_word to last_word
    function void collect(int side, longint anchor, longint lowest, int first_word, int last_word,
                          int limit, ref longint found[$]);
      leaf_bits_t bits;
      longint     key;
      found.delete();
      for (int rel_word = first_word; rel_word <= last_word; rel_word++) begin
        bits = words[side][physical_word(anchor, rel_word)];
        if (bits == '0) continue;
        for (int bit_index = 0; bit_index < LeafBits; bit_index++) begin
          if (!bits[bit_index]) continue;
          key = anchor + longint'(rel_word * LeafBits + bit_index);
          if (key < lowest) continue;
          found.push_back(key);
          if (found.size() >= limit) return;
        end
      end
    endfunction

    // The search reads the leaf word of the start key and the next word that
    // the summary marks, so it returns the first four keys of those two words.
    // A start key below the window searches from the anchor key on.
    function find_expect_t search(int side, longint key, longint anchor, bit first);
      find_expect_t result;
      longint       lowest;
      longint       rel;
      int           start_word;
      int           next_word;
      longint       window[$];
      longint       read[$];

      result.num         = 0;
      result.exhausted   = 1'b1;
      result.after_count = 0;
      foreach (result.keys[i]) result.keys[i] = 0;
      foreach (result.after_keys[i]) result.after_keys[i] = 0;

      rel    = key - anchor;
      lowest = first ? key : key + 1;
      if (rel < 0) begin
        lowest = anchor;
        rel    = 0;
      end
      if (lowest - anchor >= longint'(WindowKeys)) return result;

      // Every occupied key after the start
      collect(side, anchor, lowest, 0, LeafWords - 1, FindKeys + 1, window);
      result.after_count = window.size();
      foreach (window[i]) result.after_keys[i] = window[i];

      // Keys of the two words read
      start_word = int'(rel >>> LeafBitW);
      next_word  = -1;
      for (int rel_word = start_word + 1; rel_word < LeafWords; rel_word++) begin
        if (words[side][physical_word(anchor, rel_word)] != '0) begin
          next_word = rel_word;
          break;
        end
      end
      collect(side, anchor, lowest, start_word, start_word, FindKeys, read);
      if (next_word >= 0 && read.size() < FindKeys) begin
        longint more[$];
        collect(side, anchor, lowest, next_word, next_word, FindKeys - read.size(), more);
        foreach (more[i]) read.push_back(more[i]);
      end

      result.num = read.size();
      foreach (read[i]) result.keys[i] = read[i];
      result.exhausted = (result.after_count == result.num);
      return result;
    endfunction
  endclass

endpackage
