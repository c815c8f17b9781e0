// =============================================================================
// sn_top_tb_pkg.sv : top-level testbench random source and records
// =============================================================================
`timescale 1ns / 1ps

package sn_top_tb_pkg;

  import sn_pkg::*;

  localparam realtime         CLK_PERIOD_NS = 10.183;
  localparam longint unsigned DUMP_LATENCY  = 196_416;

  // ---------------------------------------------------------------------------
  // Named random streams
  // ---------------------------------------------------------------------------
  // Every bench component draws from its own stream, named by the seed name and
  // the component, so adding a component never shifts another one's draws.
  class sn_rng;
    longint unsigned state;

    function new(string name);
      longint unsigned hash;
      hash = 64'hcbf2_9ce4_8422_2325;
      for (int i = 0; i < name.len(); i++) begin
        hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
      end
      state = (hash == 0) ? 64'h9e37_79b9_7f4a_7c15 : hash;
    endfunction

    // xorshift64*
    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : int'((next64() >> 32) % longint'(bound));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  // Seed name from +seed_name=, with a default per test
  function automatic string seed_name(string fallback);
    string name;
    if (!$value$plusargs("seed_name=%s", name)) begin
      name = fallback;
    end
    return name;
  endfunction

  // The bench of the shared build that +bench= names
  function automatic bit bench_selected(string name);
    string bench;
    return $value$plusargs("bench=%s", bench) && bench == name;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4 protocol rules checked on the memory port
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    AW_STABLE,
    W_STABLE,
    AR_STABLE,
    B_STABLE,
    R_STABLE,
    AW_BOUNDARY,
    AR_BOUNDARY,
    AW_FORM,
    AR_FORM,
    W_STROBE,
    W_LAST,
    UNKNOWN,
    AXI_RULES
  } sn_axi_rule_e;

  // ---------------------------------------------------------------------------
  // Memory model queue entries
  // ---------------------------------------------------------------------------
  // They are declared here and not in the model, because Verilator 5.052 emits
  // a module's own struct twice in C++ when the model is placed in more than one
  // bench of a build.
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } sn_w_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    int unsigned           sent;
    logic [1:0]            resp;
    longint unsigned       due;
  } sn_read_t;

  // ---------------------------------------------------------------------------
  // Completed AXI write bursts
  // ---------------------------------------------------------------------------
  class sn_axi_burst;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic [AXI_DATA_W-1:0] data[$];
    logic [1:0]            resp;
    longint unsigned       aw_cycle;
    longint unsigned       last_w_cycle;
    longint unsigned       b_cycle;
  endclass

  // ---------------------------------------------------------------------------
  // Record scoreboard
  // ---------------------------------------------------------------------------
  // An expected record names its partition, stream (channel or other source),
  // order (epoch) and the tick of the sample that ends it. Observed records
  // come from completed write bursts dated with the tick of their B handshake,
  // decoded by a subclass that knows the record layout and the ring placement.
  class sn_record;
    sn_part_e              part;
    int unsigned           stream;
    longint unsigned       order;
    longint unsigned       end_cycle;
    logic [RECORD_W-1:0]   data;
    longint unsigned       b_cycle;
  endclass

  class sn_record_board;
    string           name;
    bit              quiet;
    longint unsigned latency_limit;
    int unsigned     checks;
    int unsigned     errors;
    sn_record        expected[string][$];
    longint unsigned last_order[string];

    function new(string name, longint unsigned latency_limit);
      this.name          = name;
      this.latency_limit = latency_limit;
    endfunction

    function string key(sn_part_e part, int unsigned stream);
      return $sformatf("%s/%0d", (part == PART_A) ? "A" : "B", stream);
    endfunction

    // Layout knowledge lives in subclasses
    virtual function bit decode(sn_axi_burst burst, output sn_record record);
      record = null;
      return 1'b0;
    endfunction

    function void expect_record(sn_record record);
      expected[key(record.part, record.stream)].push_back(record);
    endfunction

    // A self-test sets quiet to count provoked failures without reporting them
    function void fail(string text);
      errors++;
      if (!quiet) begin
        $error("%s: %s", name, text);
      end
    endfunction

    // Exactly once, in order, on time, bit for bit
    function void observe(sn_axi_burst burst);
      sn_record seen;
      sn_record want;
      string    stream_key;

      if (!decode(burst, seen)) begin
        fail($sformatf("undecodable burst at 0x%010x, %0d beats", burst.addr, burst.beats));
        return;
      end
      seen.b_cycle = burst.b_cycle;
      stream_key   = key(seen.part, seen.stream);
      checks++;

      if (last_order.exists(stream_key) && seen.order <= last_order[stream_key]) begin
        fail($sformatf("%s epoch %0d after %0d (duplicate or out of order)", stream_key,
                       seen.order, last_order[stream_key]));
        return;
      end
      last_order[stream_key] = seen.order;

      if (!expected.exists(stream_key) || expected[stream_key].size() == 0) begin
        fail($sformatf("%s epoch %0d not expected", stream_key, seen.order));
        return;
      end
      while (expected[stream_key].size() != 0 &&
             expected[stream_key][0].order < seen.order) begin
        want = expected[stream_key].pop_front();
        fail($sformatf("%s epoch %0d missing", stream_key, want.order));
      end
      if (expected[stream_key].size() == 0 || expected[stream_key][0].order != seen.order) begin
        fail($sformatf("%s epoch %0d not expected", stream_key, seen.order));
        return;
      end
      want = expected[stream_key].pop_front();

      if (seen.data !== want.data) begin
        fail($sformatf("%s epoch %0d data differs from the model", stream_key, seen.order));
      end
      if (seen.b_cycle > want.end_cycle + latency_limit) begin
        fail($sformatf("%s epoch %0d late: %0d cycles after its last sample (limit %0d)",
                       stream_key, seen.order, seen.b_cycle - want.end_cycle, latency_limit));
      end
    endfunction

    // Records still expected whose deadline has passed
    function void check_overdue(longint unsigned now);
      foreach (expected[k]) begin
        while (expected[k].size() != 0 && now > expected[k][0].end_cycle + latency_limit) begin
          fail($sformatf("%s epoch %0d never arrived", k, expected[k][0].order));
          void'(expected[k].pop_front());
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Dump records: one stream per partition and channel, ordered by epoch
  // ---------------------------------------------------------------------------
  class sn_dump_board extends sn_record_board;
    logic [AXI_ADDR_W-1:0] ring_base[2];
    longint unsigned       ring_records[2];

    function new();
      super.new("dump records", DUMP_LATENCY);
      ring_records = '{0, 0};
    endfunction

    function void set_ring(sn_part_e part, logic [AXI_ADDR_W-1:0] base, longint unsigned records);
      ring_base[part]    = base;
      ring_records[part] = records;
    endfunction

    // Header word: type 3:0, channel 14:8, partition 15, epoch 63:32
    virtual function bit decode(sn_axi_burst burst, output sn_record record);
      logic [63:0]     header;
      longint unsigned offset;
      record = null;
      if (burst.beats != RECORD_BEATS || burst.resp != RESP_OKAY) return 1'b0;
      header = burst.data[0];
      if (header[3:0] != REC_DUMP) return 1'b0;

      record        = new();
      record.part   = sn_part_e'(header[15]);
      record.stream = header[14:8];
      record.order  = header[63:32];
      foreach (burst.data[i]) record.data[64*i+:64] = burst.data[i];

      // The record must sit on a record boundary inside its partition's ring
      offset = longint'(burst.addr - ring_base[record.part]);
      return ring_records[record.part] != 0 && burst.addr >= ring_base[record.part] &&
             offset % (RECORD_W / 8) == 0 && offset / (RECORD_W / 8) < ring_records[record.part];
    endfunction
  endclass

endpackage
