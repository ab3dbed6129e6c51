// =============================================================================
// tb_deepfind.sv : find-next unit testbench
// =============================================================================

module tb_deepfind;
  import sdw_pkg::*;
  import deepfind_model_pkg::*;

  localparam int unsigned TagW  = 3;
  localparam int unsigned AddrW = BookSideW + LeafWordW;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                          find_valid;
  logic       [      TagW-1:0]   find_tag;
  book_side_t                    find_side;
  key_t                          find_key;
  key_t                          find_anchor;
  logic                          find_first;
  leaf_bits_t [NumBookSides-1:0] summary_q;
  logic                          write_q;
  book_side_t                    write_side_q;
  leaf_word_t                    write_word_q;
  leaf_bits_t                    write_value_q;
  logic                          leaf_read;
  logic       [     AddrW-1:0]   leaf_addr0;
  logic       [     AddrW-1:0]   leaf_addr1;
  leaf_bits_t                    leaf_data0;
  leaf_bits_t                    leaf_data1;
  logic                          result_valid;
  logic       [      TagW-1:0]   result_tag;
  logic       [           2:0]   result_num;
  logic                          result_exhausted;
  key_t       [           3:0]   result_keys;

  sdw_deep_find #(
      .TagW(TagW)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_find_valid_f0    (find_valid),
      .sched_find_tag_f0      (find_tag),
      .sched_find_side_f0     (find_side),
      .sched_find_key_f0      (find_key),
      .sched_find_anchor_f0   (find_anchor),
      .sched_find_first_f0    (find_first),
      .deep_find_summary      (summary_q),
      .deep_find_write_valid  (write_q),
      .deep_find_write_side   (write_side_q),
      .deep_find_write_word   (write_word_q),
      .deep_find_write_nonzero(write_value_q != '0),
      .find_leaf_read_f1      (leaf_read),
      .find_leaf_addr0_f1     (leaf_addr0),
      .find_leaf_addr1_f1     (leaf_addr1),
      .leaf_find_data0_f2     (leaf_data0),
      .leaf_find_data1_f2     (leaf_data1),
      .find_sched_valid_f3    (result_valid),
      .find_sched_tag_f3      (result_tag),
      .find_sched_num_f3      (result_num),
      .find_sched_exhausted_f3(result_exhausted),
      .find_sched_keys_f3     (result_keys)
  );

  // ---------------------------------------------------------------------------
  // Leaf store and summary
  // ---------------------------------------------------------------------------
  // The summary flops take an update at the end of its cycle. The leaf word
  // is written one cycle later from a register copy, which also drives the
  // write port, and a leaf read in that cycle returns the new word. Words
  // whose summary bit is clear hold random data, because the store is never
  // initialized and a summary clear leaves the word as it was.
  logic       update_write;
  book_side_t update_side;
  leaf_word_t update_word;
  leaf_bits_t update_value;
  logic       update_clear;
  book_side_t clear_side;
  leaf_bits_t clear_mask;

  leaf_bits_t leaf_ram[2**AddrW];

  initial begin
    foreach (leaf_ram[i]) leaf_ram[i] = {$urandom(), $urandom()};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= '0;
    end else begin
      if (update_write) summary_q[update_side][update_word] <= (update_value != '0);
      if (update_clear) summary_q[clear_side] <= summary_q[clear_side] & ~clear_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= update_write;
    end
  end

  always_ff @(posedge clk) begin
    if (update_write) begin
      write_side_q  <= update_side;
      write_word_q  <= update_word;
      write_value_q <= update_value;
    end
  end

  always @(posedge clk) begin
    if (write_q) leaf_ram[{write_side_q, write_word_q}] <= write_value_q;
    if (leaf_read) begin
      leaf_data0 <= (write_q && ({write_side_q, write_word_q} == leaf_addr0)) ? write_value_q :
          leaf_ram[leaf_addr0];
      leaf_data1 <= (write_q && ({write_side_q, write_word_q} == leaf_addr1)) ? write_value_q :
          leaf_ram[leaf_addr1];
    end else begin
      leaf_data0 <= {$urandom(), $urandom()};
      leaf_data1 <= {$urandom(), $urandom()};
    end
  end

  // ---------------------------------------------------------------------------
  // Model and expected results
  // ---------------------------------------------------------------------------
  // A search sees every update made up to its own request cycle. One that
  // meets an update emptying a word of its side in that cycle may stop short
  // at the emptied word, so it is held only to a prefix of the occupied keys.
  typedef struct {
    longint       due;
    int           tag;
    int           side;
    longint       key;
    longint       anchor;
    bit           first;
    bit           strict;
    int           case_index;
    find_expect_t outcome;
  } pending_t;

  deepfind_model model = new();
  pending_t      pending[$];

  string         case_names[$];
  int            case_checks[$];
  int            case_errors[$];
  int            case_now = 0;
  int            errors_shown = 0;
  bit            emptied_now[NumBookSides];
  int            next_tag = 0;
  longint        searches = 0;
  longint        emptied_searches = 0;
  longint        emptied_off_rule = 0;
  longint        result_mix[FindKeys+1][2];
  int            seed = 1;

  function automatic string key_list(longint keys[], int num);
    string text;
    text = "";
    for (int i = 0; i < num; i++) text = {text, $sformatf(" %0d", keys[i])};
    return (num == 0) ? " none" : text;
  endfunction

  function automatic void report_error(pending_t entry, string what);
    string wanted;
    case_errors[entry.case_index]++;
    if (entry.strict) begin
      wanted = $sformatf("expected num %0d exhausted %0d keys%s", entry.outcome.num,
                         entry.outcome.exhausted, key_list(entry.outcome.keys, entry.outcome.num));
    end else begin
      wanted = $sformatf("expected a prefix of%s%s, word emptied in the search cycle",
                         key_list(entry.outcome.after_keys, entry.outcome.after_count),
                         (entry.outcome.after_count > FindKeys) ? " ..." : "");
    end
    if (errors_shown < 30) begin
      errors_shown++;
      $display("ERROR cycle %0d %s: side %0d start %0d anchor %0d first %0d: %s, %s", cycle,
               case_names[entry.case_index], entry.side, entry.key, entry.anchor, entry.first,
               what, wanted);
    end
  endfunction

  // Results are sampled in the middle of the cycle. The stimulus moves rst_n
  // at that edge too, so a result counts as one in reset only in a cycle that
  // began in reset.
  bit in_reset = 1'b1;

  always @(negedge clk) begin
    if (in_reset && !rst_n && result_valid) begin
      case_errors[case_now]++;
      $display("ERROR cycle %0d %s: result valid in reset", cycle, case_names[case_now]);
    end
    if (rst_n) begin
      if (result_valid) begin
        pending_t entry;
        longint   got[FindKeys];
        bit       wrong;
        if (pending.size() == 0) begin
          case_errors[case_now]++;
          $display("ERROR cycle %0d %s: result with no search outstanding", cycle,
                   case_names[case_now]);
        end else begin
          entry = pending.pop_front();
          case_checks[entry.case_index]++;
          foreach (got[i]) got[i] = longint'($signed(result_keys[i]));
          wrong = 1'b0;
          if (entry.due != cycle) begin
            report_error(entry, $sformatf("result due in cycle %0d", entry.due));
            wrong = 1'b1;
          end
          if (!wrong && result_tag != TagW'(entry.tag)) begin
            report_error(entry, $sformatf("tag %0d, expected %0d", result_tag, entry.tag));
            wrong = 1'b1;
          end
          if (!wrong) begin
            bit two_word;
            bit prefix;
            two_word = (int'(result_num) == entry.outcome.num) &&
                (result_exhausted == entry.outcome.exhausted);
            for (int i = 0; i < entry.outcome.num && i < int'(result_num); i++) begin
              if (got[i] != entry.outcome.keys[i]) two_word = 1'b0;
            end
            prefix = (int'(result_num) <= FindKeys) &&
                (int'(result_num) <= entry.outcome.after_count) &&
                !(result_exhausted && int'(result_num) != entry.outcome.after_count);
            for (int i = 0; i < int'(result_num) && i < entry.outcome.after_count; i++) begin
              if (got[i] != entry.outcome.after_keys[i]) prefix = 1'b0;
            end
            if (!entry.strict && !two_word) emptied_off_rule++;
            if (int'(result_num) <= FindKeys) result_mix[result_num][result_exhausted]++;
            if (entry.strict ? !two_word : !prefix) begin
              report_error(entry, $sformatf("num %0d exhausted %0d keys%s", result_num,
                                            result_exhausted, key_list(got, int'(result_num))));
            end
          end
        end
      end
      if (pending.size() > 0 && pending[0].due < cycle) begin
        pending_t entry;
        entry = pending.pop_front();
        case_checks[entry.case_index]++;
        report_error(entry, "no result");
      end
    end
    in_reset = !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Every request is driven in the middle of its cycle. Updates of a cycle
  // are placed before its search, so the search sees them.
  task automatic next_cycle();
    @(negedge clk);
    find_valid   = 1'b0;
    update_write = 1'b0;
    update_clear = 1'b0;
    foreach (emptied_now[i]) emptied_now[i] = 1'b0;
  endtask

  function automatic void put_write(int side, int word, leaf_bits_t value);
    update_write = 1'b1;
    update_side  = book_side_t'(side);
    update_word  = leaf_word_t'(word);
    update_value = value;
    if (value == '0 && model.word_value(side, word) != '0) emptied_now[side] = 1'b1;
    model.write_word(side, word, value);
  endfunction

  function automatic void put_clear(int side, leaf_bits_t mask);
    update_clear = 1'b1;
    clear_side   = book_side_t'(side);
    clear_mask   = mask;
    for (int word = 0; word < LeafWords; word++) begin
      if (mask[word]) begin
        if (model.word_value(side, word) != '0) emptied_now[side] = 1'b1;
        model.write_word(side, word, '0);
      end
    end
  endfunction

  function automatic void put_search(int side, longint key, longint anchor, bit first);
    pending_t entry;
    entry.due        = cycle + 3;
    entry.tag        = next_tag;
    entry.side       = side;
    entry.key        = key;
    entry.anchor     = anchor;
    entry.first      = first;
    entry.strict     = !emptied_now[side];
    entry.case_index = case_names.size() - 1;
    entry.outcome     = model.search(side, key, anchor, first);
    pending.push_back(entry);
    searches++;
    if (!entry.strict) emptied_searches++;

    find_valid  = 1'b1;
    find_tag    = TagW'(next_tag);
    find_side   = book_side_t'(side);
    find_key    = key_t'(key);
    find_anchor = key_t'(anchor);
    find_first  = first;
    next_tag    = (next_tag + 1) % (2 ** TagW);
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) next_cycle();
  endtask

  task automatic drain();
    while (pending.size() > 0) next_cycle();
    idle(2);
  endtask

  task automatic begin_case(string name);
    case_names.push_back(name);
    case_checks.push_back(0);
    case_errors.push_back(0);
    case_now = case_names.size() - 1;
  endtask

  // Writes one word, then waits until it has reached the leaf store
  task automatic set_word(int side, int word, leaf_bits_t value);
    next_cycle();
    put_write(side, word, value);
    idle(2);
  endtask

  // Empties a side through the summary only, leaving its leaf words as they are
  task automatic empty_side(int side);
    next_cycle();
    put_clear(side, '1);
    idle(2);
  endtask

  // Sets the bit of one window key
  task automatic add_key(int side, longint anchor, longint key);
    longint rel;
    int     word;
    rel  = key - anchor;
    word = deepfind_model::physical_word(anchor, int'(rel >>> LeafBitW));
    set_word(side, word, model.word_value(side, word) | (leaf_bits_t'(1) << (rel & 63)));
  endtask

  // One search alone
  task automatic search_one(int side, longint key, longint anchor, bit first);
    next_cycle();
    put_search(side, key, anchor, first);
  endtask

  // Searches from every key of a list, with first clear and set
  task automatic search_each(int side, longint anchor, longint keys[$]);
    foreach (keys[i]) begin
      search_one(side, keys[i], anchor, 1'b0);
      search_one(side, keys[i], anchor, 1'b1);
    end
    drain();
  endtask

  `include "deepfind_cases.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int random_cycles;
    int passed;
    int failed;

    foreach (result_mix[i, j]) result_mix[i][j] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 200000;
    void'($urandom(seed));

    find_valid   = 1'b0;
    update_write = 1'b0;
    update_clear = 1'b0;
    begin_case("reset");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    run_directed();
    run_random(random_cycles);
    drain();

    passed = 0;
    failed = 0;
    foreach (case_names[i]) begin
      if (i == 0) continue;
      if (case_errors[i] == 0 && case_checks[i] > 0) begin
        passed++;
        $display("PASS %-20s %0d searches", case_names[i], case_checks[i]);
      end else begin
        failed++;
        $display("FAIL %-20s %0d searches, %0d wrong", case_names[i], case_checks[i],
                 case_errors[i]);
      end
    end
    if (case_errors[0] != 0) failed++;
    $display("deepfind: seed %0d, %0d searches, %0d met an emptied word, %0d of them off the two-word rule",
             seed, searches, emptied_searches, emptied_off_rule);
    for (int exhausted = 0; exhausted < 2; exhausted++) begin
      $display("deepfind: results with exhausted %0d by num 0 to 4: %0d %0d %0d %0d %0d",
               exhausted, result_mix[0][exhausted], result_mix[1][exhausted],
               result_mix[2][exhausted], result_mix[3][exhausted], result_mix[4][exhausted]);
    end
    $display("deepfind: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(64'd20_000_000);
    $display("ERROR watchdog: no end after 10,000,000 cycles");
    $display("deepfind: 0 passed, 1 failed");
    $finish;
  end

endmodule
