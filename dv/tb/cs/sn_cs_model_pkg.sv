// =============================================================================
// sn_cs_model_pkg.sv : bit-serial reference model of the code engine
// =============================================================================
package sn_cs_model_pkg;

  localparam int unsigned GENS      = 4;
  localparam int unsigned WINDOW    = 16;
  localparam int unsigned GEN_WORDS = 12;
  localparam int unsigned MAX_WORDS = 8192;

  localparam int unsigned MODE_OFF    = 0;
  localparam int unsigned MODE_LFSR   = 1;
  localparam int unsigned MODE_MEMORY = 2;

  // ---------------------------------------------------------------------------
  // Code SRAM contents as the host wrote them
  // ---------------------------------------------------------------------------
  class cs_memory;
    bit [63:0] word[2][MAX_WORDS];

    function bit chip(int unsigned sram, int unsigned base, int unsigned k);
      bit [63:0] w;
      w = word[sram][base+k/64];
      return w[k%64];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Settings of one generator, as written in its twelve words
  // ---------------------------------------------------------------------------
  class cs_gen_setup;
    int unsigned        mode;
    int unsigned        sec_length;
    int unsigned        period;
    bit          [26:0] taps_a;
    bit          [26:0] start_a;
    bit          [26:0] taps_b;
    bit          [26:0] start_b;
    int unsigned        restart_a;
    int unsigned        restart_b;
    int unsigned        base;
    bit          [99:0] sec_bits;

    function void to_words(ref bit [31:0] words[GEN_WORDS], input bit interleave);
      foreach (words[i]) words[i] = '0;
      words[0][1:0]  = mode[1:0];
      words[0][14:8] = sec_length[6:0];
      words[0][31]   = interleave;
      words[1][19:0] = period[19:0];
      if (mode == MODE_MEMORY) begin
        words[2][12:0] = base[12:0];
      end else begin
        words[2][26:0] = taps_a;
        words[3][26:0] = start_a;
        words[4][26:0] = taps_b;
        words[5][26:0] = start_b;
        words[6][19:0] = restart_a[19:0];
        words[7][19:0] = restart_b[19:0];
      end
      for (int k = 0; k < 100; k++) begin
        words[8+k/32][k%32] = sec_bits[k];
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One generator, stepped one chip at a time
  // ---------------------------------------------------------------------------
  class cs_gen_model;
    cs_gen_setup        setup;
    cs_memory           memory;
    int unsigned        sram;
    int unsigned        c;
    int unsigned        index;
    bit          [26:0] a;
    bit          [26:0] b;

    function new(cs_gen_setup setup, cs_memory memory, int unsigned sram);
      this.setup  = setup;
      this.memory = memory;
      this.sram   = sram;
      c           = 0;
      index       = 0;
      a           = setup.start_a;
      b           = setup.start_b;
    endfunction

    function cs_gen_model copy();
      cs_gen_model other;
      other       = new(setup, memory, sram);
      other.c     = c;
      other.index = index;
      other.a     = a;
      other.b     = b;
      return other;
    endfunction

    static function bit [26:0] galois(bit [26:0] s, bit [26:0] taps);
      return (s >> 1) ^ (s[0] ? taps : 27'd0);
    endfunction

    function bit chip();
      bit primary;
      if (setup.mode == MODE_OFF) begin
        return 1'b0;
      end
      primary = (setup.mode == MODE_LFSR) ? (a[0] ^ b[0]) : memory.chip(sram, setup.base, c);
      return primary ^ setup.sec_bits[index];
    endfunction

    function bit primary_start();
      return (setup.mode != MODE_OFF) && (c == 0);
    endfunction

    function bit secondary_start();
      return (setup.mode != MODE_OFF) && (c == 0) && (index == 0);
    endfunction

    function void step();
      if (setup.mode == MODE_OFF) begin
        return;
      end
      a = galois(a, setup.taps_a);
      b = galois(b, setup.taps_b);
      c++;
      if (c == setup.period) begin
        c     = 0;
        index = (index + 1 >= setup.sec_length) ? 0 : index + 1;
      end
      if (c == 0) begin
        a = setup.start_a;
        b = setup.start_b;
      end
      if ((setup.restart_a != 0) && (c == setup.restart_a)) a = setup.start_a;
      if ((setup.restart_b != 0) && (c == setup.restart_b)) b = setup.start_b;
    endfunction

    // Saved record as the context layout gives it
    function bit [127:0] record(bit slot);
      bit [127:0] r;
      r = '0;
      if (setup.mode == MODE_OFF) begin
        return r;
      end
      r[0]     = 1'b1;
      r[1]     = slot;
      r[14:8]  = index[6:0];
      r[35:16] = c[19:0];
      if (setup.mode == MODE_LFSR) begin
        r[90:64]  = a;
        r[122:96] = b;
      end
      return r;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One window chip with its flags
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bit chip;
    bit zero;
    bit primary_start;
    bit secondary_start;
  } cs_entry_t;

  // ---------------------------------------------------------------------------
  // Channel: four generators, position and window lookahead
  // ---------------------------------------------------------------------------
  class cs_channel;
    int unsigned             id;
    cs_gen_setup             setup           [GENS];
    bit                      interleave;
    bit              [ 31:0] cfg_words       [  48];
    bit              [511:0] context_bits;
    longint unsigned         position;
    // Base states at the current position and lookahead cursors
    cs_gen_model             base            [GENS];
    cs_gen_model             cursor          [GENS];
    cs_entry_t               ahead           [GENS] [$];
    longint unsigned         cursor_position;

    function new(int unsigned id, cs_gen_setup setup[GENS], bit interleave, cs_memory memory);
      bit [31:0] gen_words[GEN_WORDS];
      this.id         = id;
      this.setup      = setup;
      this.interleave = interleave;
      for (int g = 0; g < GENS; g++) begin
        setup[g].to_words(gen_words, interleave && (g == 0));
        for (int w = 0; w < GEN_WORDS; w++) cfg_words[g*GEN_WORDS+w] = gen_words[w];
        base[g] = new(setup[g], memory, (g == 1) ? 1 : 0);
      end
      context_bits = '0;
      position     = 0;
      reset_cursor();
    endfunction

    function void reset_cursor();
      for (int g = 0; g < GENS; g++) begin
        cursor[g] = base[g].copy();
        ahead[g].delete();
      end
      cursor_position = position;
    endfunction

    // Produce the entries of one more combined chip
    function void extend();
      if (interleave) begin
        bit cm;
        cm = (cursor_position % 2) == 0;
        for (int g = 0; g < 2; g++) begin
          cs_entry_t e;
          e = '0;
          if (cm == (g == 0)) begin
            e.chip            = cursor[g].chip();
            e.primary_start   = cursor[g].primary_start();
            e.secondary_start = cursor[g].secondary_start();
            cursor[g].step();
          end else begin
            e.zero = 1'b1;
          end
          ahead[g].push_back(e);
        end
        for (int g = 2; g < GENS; g++) ahead[g].push_back('0);
      end else begin
        for (int g = 0; g < GENS; g++) begin
          cs_entry_t e;
          e.chip            = cursor[g].chip();
          e.zero            = 1'b0;
          e.primary_start   = cursor[g].primary_start();
          e.secondary_start = cursor[g].secondary_start();
          cursor[g].step();
          ahead[g].push_back(e);
        end
      end
      cursor_position++;
    endfunction

    function cs_entry_t window_entry(int unsigned g, int unsigned i);
      while (ahead[g].size() <= i) extend();
      return ahead[g][i];
    endfunction

    function void advance(int unsigned n);
      for (int k = 0; k < n; k++) begin
        void'(window_entry(0, 0));
        for (int g = 0; g < GENS; g++) void'(ahead[g].pop_front());
        if (interleave) begin
          if ((position % 2) == 0) base[0].step();
          else base[1].step();
        end else begin
          for (int g = 0; g < GENS; g++) base[g].step();
        end
        position++;
      end
    endfunction

    // Lane context beats 3 and 4 of the current position
    function bit [511:0] expected_save();
      bit [511:0] s;
      for (int g = 0; g < GENS; g++) begin
        s[128*g+:128] = base[g].record(interleave && (g == 0) && (position % 2 == 1));
      end
      return s;
    endfunction

    // Move the channel forward by stepping its base states only
    function void seek(longint unsigned chips);
      for (longint unsigned k = 0; k < chips; k++) begin
        if (interleave) begin
          if ((position % 2) == 0) base[0].step();
          else base[1].step();
        end else begin
          for (int g = 0; g < GENS; g++) base[g].step();
        end
        position++;
      end
      reset_cursor();
    endfunction
  endclass

endpackage
