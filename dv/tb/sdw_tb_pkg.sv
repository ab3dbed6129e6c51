// =============================================================================
// sdw_tb_pkg.sv : testbench model imports, scoreboard and sequences
// =============================================================================

package sdw_tb_pkg;

  import sdw_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model and generator
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sdw_model_reset();
  import "DPI-C" function int sdw_model_apply(
    input  bit [BeatW-1:0] beat,
    output bit [BeatW-1:0] rec0,
    output bit [BeatW-1:0] rec1
  );
  import "DPI-C" function int sdw_model_stale(input int book);
  import "DPI-C" function int sdw_model_epoch(input int book);
  import "DPI-C" function int unsigned sdw_model_err_count(input int bit_index);
  import "DPI-C" function int unsigned sdw_model_err_status();
  import "DPI-C" function int unsigned sdw_model_counter(input int offset);
  import "DPI-C" function int sdw_model_live_orders();
  import "DPI-C" function void sdw_model_err_clear(input int unsigned mask);
  import "DPI-C" function void sdw_model_counter_clear();
  import "DPI-C" function int sdw_model_audit();
  import "DPI-C" function void sdw_model_set_sliding(input int on);
  import "DPI-C" function void sdw_model_hash(
    input  int              book,
    input  longint unsigned order_id,
    output int unsigned     set0,
    output int unsigned     set1
  );
  import "DPI-C" function void sdw_gen_init(input int unsigned seed, input int profile);
  import "DPI-C" function void sdw_gen_next(output bit [BeatW-1:0] beat);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int GenMixed        = 0;
  localparam int GenDrain        = 1;
  localparam int GenModifyStream = 2;
  localparam int GenErrors       = 3;
  localparam int GenCrossed      = 4;
  localparam int GenFill         = 5;

  localparam int LatencyLimit    = 10;
  localparam int MaxLiveOrders   = 32768;
  localparam int CaseReportLimit = 8;

  localparam logic [ApbAddrW-1:0] RegId           = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion      = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus       = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStale        = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegErrStatus    = 12'h010;
  localparam logic [ApbAddrW-1:0] RegIrqEnable    = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqStatus    = 12'h018;
  localparam logic [ApbAddrW-1:0] RegCounterClear = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegEpochLo      = 12'h034;
  localparam logic [ApbAddrW-1:0] RegEpochHi      = 12'h038;
  localparam logic [ApbAddrW-1:0] RegCntEvents    = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCntErrBase   = 12'h060;
  localparam logic [ApbAddrW-1:0] RegUnmapped     = 12'h0FC;

  localparam int unsigned         Unmodeled       = 32'hFFFF_FFFF;

  localparam logic [ApbDataW-1:0] IdValue         = 32'h5344_5742;
  localparam logic [ApbDataW-1:0] VersionValue    = 32'h0001_0000;

  // Error rows that exist today; the snapshot is not built and ERR_WINDOW is
  // never raised once the overflow store is connected
  localparam logic [NumErrors-1:0] BuiltErrors    = 12'b0011_1111_1110;

  // ---------------------------------------------------------------------------
  // Field views
  // ---------------------------------------------------------------------------
  function automatic string describe_event(bit [BeatW-1:0] beat);
    in_beat_t ev;
    ev = in_beat_t'(beat);
    return $sformatf("type=%0d book=%0d side=%0d id=%h price=%0d qty=%0d seq=%0d",
                     ev.event_type[2:0], ev.book[3:0], ev.side[0], ev.order_id,
                     $signed(ev.price), ev.quantity, ev.seq_num);
  endfunction

  function automatic string describe_beat(bit [BeatW-1:0] beat);
    top_record_t   top;
    delta_record_t delta;
    case (beat[2:0])
      RecTop: begin
        top = top_record_t'(beat);
        return $sformatf("top book=%0d type=%0d side=%0d stale=%0d crossed=%0d rejected=%0d count=%0d seq=%0d bid=%0d:%0d@%0d ask=%0d:%0d@%0d",
                         top.book, top.event_type, top.side, top.stale, top.crossed,
                         top.rejected, top.best_count, top.seq_num, top.bid_valid,
                         top.bid_qty, $signed(top.bid_price), top.ask_valid, top.ask_qty,
                         $signed(top.ask_price));
      end
      RecDelta: begin
        delta = delta_record_t'(beat);
        return $sformatf("delta book=%0d side=%0d levels=%0d seq=%0d l0=%0d:%0d@%0d l1=%0d:%0d@%0d",
                         delta.book, delta.side, delta.num_levels, delta.seq_num,
                         delta.level0.count, delta.level0.qty, $signed(delta.level0.price),
                         delta.level1.count, delta.level1.qty, $signed(delta.level1.price));
      end
      default: return $sformatf("kind=%0d", beat[2:0]);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Order table hashes
  // ---------------------------------------------------------------------------
  // Written out again from the hash definition so that crafted collisions do
  // not depend on the package helpers under test.
  function automatic bit [OrdSetW-1:0] hash_fold(bit [OrderIdW-1:0] value);
    return value[12:0] ^ value[25:13] ^ value[38:26] ^ value[51:39] ^ {1'b0, value[63:52]};
  endfunction

  function automatic bit [OrderIdW-1:0] hash_mix(bit [OrderIdW-1:0] value);
    return value ^ (value << 23) ^ (value >> 17);
  endfunction

  function automatic bit [OrdSetW-1:0] hash_set0(bit [BookW-1:0] book, bit [OrderIdW-1:0] id);
    return hash_fold(id) ^ {book, 9'd0};
  endfunction

  function automatic bit [OrdSetW-1:0] hash_set1(bit [BookW-1:0] book, bit [OrderIdW-1:0] id);
    return hash_fold(hash_mix(id)) ^ {book[0], book[1], book[2], book[3], 9'd0} ^ 13'h1A5B;
  endfunction

  // Both hashes are linear over GF(2), so IDs that differ by a null-space
  // vector share h0 and h1. Gaussian elimination finds that null space.
  function automatic void hash_null_space(ref bit [OrderIdW-1:0] basis[$]);
    bit [2*OrdSetW-1:0] pivot_image[$];
    bit [OrderIdW-1:0]  pivot_combo[$];
    int                 pivot_bit[$];
    bit [2*OrdSetW-1:0] image;
    bit [OrderIdW-1:0]  combo;
    int                 top;
    basis.delete();
    for (int i = 0; i < OrderIdW; i++) begin
      combo = 64'd1 << i;
      image = {hash_fold(combo), hash_fold(hash_mix(combo))};
      foreach (pivot_image[j]) begin
        if (image[pivot_bit[j]]) begin
          image ^= pivot_image[j];
          combo ^= pivot_combo[j];
        end
      end
      if (image == '0) begin
        basis.push_back(combo);
      end else begin
        top = 0;
        for (int b = 0; b < 2 * OrdSetW; b++) if (image[b]) top = b;
        pivot_image.push_back(image);
        pivot_combo.push_back(combo);
        pivot_bit.push_back(top);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected record
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [BeatW-1:0] event_beat;
    bit [BeatW-1:0] beat0;
    bit [BeatW-1:0] beat1;
    int             beats;
    longint         accept_cycle;
    longint         index;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class sdw_scoreboard;

    expect_t     pending[NumBooks][$];
    int unsigned seed;
    bit          check_latency;
    int          failures;
    int          max_latency;
    longint      records;

    function new(int unsigned seed_value);
      seed          = seed_value;
      check_latency = 1'b1;
      flush();
      failures      = 0;
      max_latency   = 0;
      records       = 0;
    endfunction

    function void flush();
      for (int b = 0; b < NumBooks; b++) pending[b].delete();
    endfunction

    function int outstanding();
      int total = 0;
      for (int b = 0; b < NumBooks; b++) total += pending[b].size();
      return total;
    endfunction

    function void fail(string reason);
      failures++;
      if (failures <= CaseReportLimit) $display("FAIL seed=%0d %s", seed, reason);
    endfunction

    // Model step on every accepted input beat
    function void accept(bit [BeatW-1:0] beat, longint cycle, longint index);
      expect_t entry;
      entry.event_beat   = beat;
      entry.beats        = sdw_model_apply(beat, entry.beat0, entry.beat1);
      entry.accept_cycle = cycle;
      entry.index        = index;
      if (entry.beats != 1 && entry.beats != 2) begin
        fail($sformatf("event=%0d model returned %0d beats", index, entry.beats));
        entry.beats = 1;
      end
      pending[beat[11:8]].push_back(entry);
    endfunction

    function void report_case(string reason, expect_t entry, bit [BeatW-1:0] actual[$]);
      failures++;
      if (failures > CaseReportLimit) return;
      $display("FAIL seed=%0d event=%0d book=%0d %s", seed, entry.index,
               entry.event_beat[11:8], reason);
      $display("  event    %h  %s", entry.event_beat, describe_event(entry.event_beat));
      $display("  expect 0 %h  %s", entry.beat0, describe_beat(entry.beat0));
      if (entry.beats == 2) $display("  expect 1 %h  %s", entry.beat1, describe_beat(entry.beat1));
      foreach (actual[i]) $display("  actual %0d %h  %s", i, actual[i], describe_beat(actual[i]));
    endfunction

    // Output side: one whole record with the cycle its first beat was valid
    function void record(bit [BeatW-1:0] beats[$], longint first_valid_cycle);
      expect_t entry;
      int      book;
      int      latency;
      bit      same;
      records++;
      if (beats[0][2:0] != RecTop) begin
        fail($sformatf("record kind %0d where an event record was due: %h", beats[0][2:0],
                       beats[0]));
        return;
      end
      book = int'(beats[0][10:7]);
      if (pending[book].size() == 0) begin
        fail($sformatf("book=%0d unexpected record: %s", book, describe_beat(beats[0])));
        return;
      end
      entry = pending[book].pop_front();

      same = beats.size() == entry.beats && beats[0] == entry.beat0;
      if (same && entry.beats == 2) same = beats[1] == entry.beat1;
      if (!same) report_case("record mismatch", entry, beats);

      latency = int'(first_valid_cycle - entry.accept_cycle);
      if (latency > max_latency) max_latency = latency;
      if (check_latency && latency > LatencyLimit)
        report_case($sformatf("latency %0d cycles", latency), entry, beats);
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Directed event builder
  // ---------------------------------------------------------------------------
  class sdw_sequence;

    bit [BeatW-1:0] beats[$];
    bit [SeqW-1:0]  next_seq[NumBooks];
    longint         stamp;

    function new();
      for (int b = 0; b < NumBooks; b++) next_seq[b] = 32'd1000 * (b + 1);
      stamp = 64'd1;
    endfunction

    function void push(int kind, int book, int side, bit [OrderIdW-1:0] id, int price,
                       int unsigned qty);
      in_beat_t ev;
      ev            = '0;
      ev.event_type = 8'(kind);
      ev.book       = 8'(book);
      ev.side       = 8'(side);
      ev.order_id   = id;
      ev.price      = price;
      ev.quantity   = qty;
      ev.seq_num    = next_seq[book];
      ev.timestamp  = stamp;
      next_seq[book]++;
      stamp += 3;
      beats.push_back(BeatW'(ev));
    endfunction

    function void add(int book, int side, bit [OrderIdW-1:0] id, int price, int unsigned qty);
      push(EvAdd, book, side, id, price, qty);
    endfunction

    function void modify(int book, bit [OrderIdW-1:0] id, int price, int unsigned qty);
      push(EvModify, book, 0, id, price, qty);
    endfunction

    function void delete_order(int book, bit [OrderIdW-1:0] id);
      push(EvDelete, book, 0, id, 0, 0);
    endfunction

    function void execute(int book, bit [OrderIdW-1:0] id, int unsigned qty);
      push(EvExecute, book, 0, id, 0, qty);
    endfunction

    function void clear(int book);
      push(EvClear, book, 0, '0, 0, 0);
    endfunction

    function void skip_sequence(int book, int amount);
      next_seq[book] += amount;
    endfunction

  endclass

endpackage
