// =============================================================================
// sn_top_ring_tests.svh : dump ring activation and ring peek hold tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Offsets and memory layout
  // ---------------------------------------------------------------------------
  localparam sn_offset_t RING_DUMP_WIDX   = 18'h00310;
  localparam sn_offset_t RING_DUMP_RIDX   = 18'h00314;
  localparam sn_offset_t RING_DUMP_DROPS  = 18'h00318;
  localparam sn_offset_t RING_DUMP_STATUS = 18'h0031C;
  localparam sn_offset_t RING_DUMP_BASE_HI = 18'h00304;
  localparam sn_offset_t RING_LOCK_WINDOW = 18'h00030;
  localparam sn_offset_t RING_WINDOW_STEP = 18'h00010;

  localparam logic [AXI_ADDR_W-1:0] RING_WINDOW_BASE[2] = '{40'h00_0040_0000, 40'h00_0060_0000};
  localparam logic [AXI_ADDR_W-1:0] RING_WINDOW_SIZE    = 40'h00_0001_0000;
  localparam logic [AXI_ADDR_W-1:0] RING_OFFSET         = 40'h00_0000_1000;
  localparam int unsigned           RING_SIZE[2]        = '{14, 11};
  localparam int unsigned           RING_FIRST_MARKS    = 9;
  localparam int unsigned           RING_SECOND_MARKS   = 13;
  localparam int unsigned           MARK_STREAM         = 1000;
  localparam int unsigned           IRQ_DMA_RING_FULL   = 4;

  // ---------------------------------------------------------------------------
  // Checks that report and go on
  // ---------------------------------------------------------------------------
  // The run continues past a failed check, so that one run shows every index
  // and count that differs from the specification.
  function automatic void note(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $display("CHECK FAILED tick %0d: %s", tick, text);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Time-mark records in the dump rings
  // ---------------------------------------------------------------------------
  class sn_mark_board extends sn_dump_board;
    logic [AXI_ADDR_W-1:0] mark_base[2];
    int unsigned           mark_size[2];
    int unsigned           slots[2][$];

    virtual function bit decode(sn_axi_burst burst, output sn_record record);
      logic [63:0]     header;
      longint unsigned offset;
      int unsigned     part;
      record = null;
      if (burst.beats != RECORD_BEATS || burst.resp != RESP_OKAY) return 1'b0;
      header = burst.data[0];
      if (header[3:0] != REC_TIME_MARK) return 1'b0;
      part = header[15];
      if (burst.id != {1'b0, CLASS_DUMP, 1'(part)}) return 1'b0;

      record        = new();
      record.part   = sn_part_e'(part);
      record.stream = MARK_STREAM;
      record.order  = header[47:32];
      foreach (burst.data[i]) record.data[64*i+:64] = burst.data[i];

      offset = longint'(burst.addr - mark_base[part]);
      if (burst.addr < mark_base[part] || offset % (RECORD_W / 8) != 0 ||
          offset / (RECORD_W / 8) >= mark_size[part]) begin
        return 1'b0;
      end
      slots[part].push_back(int'(offset / (RECORD_W / 8)));
      return 1'b1;
    endfunction
  endclass

  sn_mark_board mark_board;

  function automatic logic [RECORD_W-1:0] mark_record(sn_mark_t mark, int part);
    logic [RECORD_W-1:0] data;
    data        = '0;
    data[3:0]   = REC_TIME_MARK;
    data[15]    = 1'(part);
    data[16]    = mark.rising;
    data[47:32] = mark.seq[15:0];
    data[127:64] = mark.tick;
    for (int b = 0; b < NB; b++) begin
      data[64*(2+b)+:48] = 48'(band_model[b].sample_at_tick(mark.tick));
    end
    return data;
  endfunction

  // One edge, and the records that the rings named in want_record must hold
  task automatic mark_edge(bit want_record[2]);
    sn_mark_t mark;
    int unsigned count;
    wait_ticks(300 + rng.below(101));
    count = time_model.marks.size();
    toggle_mark();
    wait_ticks(4);
    note(time_model.marks.size() == count + 1, "the time model missed an edge");
    mark = time_model.marks[time_model.marks.size() - 1];
    for (int p = 0; p < 2; p++) begin
      if (want_record[p]) begin
        sn_record record;
        record           = new();
        record.part      = sn_part_e'(p);
        record.stream    = MARK_STREAM;
        record.order     = mark.seq[15:0];
        record.end_cycle = mark.tick;
        record.data      = mark_record(mark, p);
        mark_board.expect_record(record);
      end
    end
  endtask

  task automatic ring_program(int part);
    logic [AXI_ADDR_W-1:0] base;
    base = RING_WINDOW_BASE[part] + RING_OFFSET;
    page_write(part, REG_DUMP_BASE_LO, base[31:0]);
    page_write(part, RING_DUMP_BASE_HI, {24'd0, base[39:32]});
    page_write(part, REG_DUMP_SIZE, RING_SIZE[part]);
    page_write(part, REG_DUMP_CTRL, 32'd1);
    mark_board.mark_base[part] = base;
    mark_board.mark_size[part] = RING_SIZE[part];
  endtask

  task automatic ring_window(int part, logic [AXI_ADDR_W-1:0] size);
    sn_offset_t window;
    window = RING_LOCK_WINDOW + sn_offset_t'(part) * RING_WINDOW_STEP;
    page_write(2, window + 18'h8, size[31:0]);
    page_write(2, window + 18'hC, {24'd0, size[39:32]});
  endtask

  task automatic ring_await_active(int part, bit want, string what);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      page_read(part, RING_DUMP_STATUS, status);
      polls++;
    end while (status[0] != want && polls < 100);
    note(status[0] == want, $sformatf("%s: page %s DUMP_STATUS 0x%x after %0d reads", what,
                                      page_name(part), status, polls));
  endtask

  // Slots taken since the last call, against the expected run from slot 0
  function automatic void ring_slots(int part, int unsigned count, string what);
    string seen;
    bit    ok;
    seen = "";
    ok   = mark_board.slots[part].size() == count;
    foreach (mark_board.slots[part][k]) begin
      seen = {seen, $sformatf(" %0d", mark_board.slots[part][k])};
      if (mark_board.slots[part][k] != k) ok = 1'b0;
    end
    note(ok, $sformatf("%s: page %s records in slots%s, expected slots 0 to %0d", what,
                       page_name(part), seen, count - 1));
    mark_board.slots[part].delete();
  endfunction

  // Both rings receive nine records and are read to the end, are made active
  // again by enable or by window, and then take size - 1 records
  task automatic ring_activation(bit by_window);
    string       what;
    logic [31:0] value;
    bit          both[2];
    int unsigned fit[2];

    what = by_window ? "window restored" : "enable set again";
    mark_board = new();
    dump_board = mark_board;
    assign_bands();
    for (int b = 0; b < NB; b++) band_setup(band_owner(b), b, ring_settings(b));
    for (int p = 0; p < 2; p++) begin
      page_write(2, RING_LOCK_WINDOW + sn_offset_t'(p) * RING_WINDOW_STEP,
                 RING_WINDOW_BASE[p][31:0]);
      page_write(2, RING_LOCK_WINDOW + sn_offset_t'(p) * RING_WINDOW_STEP + 18'h4,
                 {24'd0, RING_WINDOW_BASE[p][39:32]});
      ring_window(p, RING_WINDOW_SIZE);
      ring_program(p);
      page_write(p, REG_TM_CTRL, 32'd1);
    end
    start_bands(1'b1);
    wait_samples(0, 200);
    for (int p = 0; p < 2; p++) ring_await_active(p, 1'b1, "first activation");

    // Nine records, then every record read
    both = '{1'b1, 1'b1};
    for (int k = 0; k < RING_FIRST_MARKS; k++) mark_edge(both);
    wait_ticks(400);
    for (int p = 0; p < 2; p++) begin
      page_read(p, RING_DUMP_WIDX, value);
      note(value == RING_FIRST_MARKS, $sformatf("page %s DUMP_WIDX %0d after %0d records",
                                                page_name(p), value, RING_FIRST_MARKS));
      ring_slots(p, RING_FIRST_MARKS, "first run");
      page_write(p, RING_DUMP_RIDX, value);
      page_read(p, RING_DUMP_RIDX, value);
      note(value == RING_FIRST_MARKS, $sformatf("page %s DUMP_RIDX reads %0d, written %0d",
                                                page_name(p), value, RING_FIRST_MARKS));
    end

    // The rings leave the active state and return to it
    for (int p = 0; p < 2; p++) begin
      if (by_window) begin
        ring_window(p, RING_OFFSET + 40'(128 * (RING_SIZE[p] - 1)));
        ring_await_active(p, 1'b0, "window shrunk below the ring");
        page_read(p, RING_DUMP_STATUS, value);
        note(value[2], $sformatf("page %s DUMP_STATUS 0x%x without window error", page_name(p),
                                 value));
        ring_window(p, RING_WINDOW_SIZE);
      end else begin
        page_write(p, REG_DUMP_CTRL, 32'd0);
        ring_await_active(p, 1'b0, "enable cleared");
        page_write(p, REG_DUMP_CTRL, 32'd1);
      end
      ring_await_active(p, 1'b1, what);
      page_read(p, RING_DUMP_WIDX, value);
      note(value == 0, $sformatf("%s: page %s DUMP_WIDX %0d, expected 0", what, page_name(p),
                                 value));
      page_read(p, RING_DUMP_RIDX, value);
      note(value == 0, $sformatf("%s: page %s DUMP_RIDX %0d, expected 0", what, page_name(p),
                                 value));
    end

    // Size - 1 records fit: 13 of 13 on A, 10 of 13 on B with the last 3 dropped
    for (int p = 0; p < 2; p++) fit[p] = RING_SIZE[p] - 1;
    for (int k = 0; k < RING_SECOND_MARKS; k++) begin
      both = '{k < fit[0], k < fit[1]};
      mark_edge(both);
    end
    wait_ticks(400);
    for (int p = 0; p < 2; p++) begin
      int unsigned landed;
      landed = (fit[p] < RING_SECOND_MARKS) ? fit[p] : RING_SECOND_MARKS;
      page_read(p, RING_DUMP_WIDX, value);
      note(value == landed, $sformatf("%s: page %s DUMP_WIDX %0d after %0d records, expected %0d",
                                      what, page_name(p), value, RING_SECOND_MARKS, landed));
      page_read(p, RING_DUMP_DROPS, value);
      note(value == RING_SECOND_MARKS - landed,
           $sformatf("%s: page %s DUMP_DROPS %0d, expected %0d", what, page_name(p), value,
                     RING_SECOND_MARKS - landed));
      page_read(p, REG_IRQ_STATUS, value);
      note(value[IRQ_DMA_RING_FULL] == (landed < RING_SECOND_MARKS),
           $sformatf("%s: page %s IRQ_STATUS 0x%03x, dma_ring_full expected %0d", what,
                     page_name(p), value, landed < RING_SECOND_MARKS));
      page_read(p, RING_DUMP_STATUS, value);
      note(value[2:0] == 3'b001, $sformatf("%s: page %s DUMP_STATUS 0x%x, expected active only",
                                           what, page_name(p), value));
      ring_slots(p, landed, what);
    end
    $display("%s: %0d time-mark records checked against the model", what, mark_board.checks);
  endtask

  task automatic test_ring_enable();
    ring_activation(1'b0);
  endtask

  task automatic test_ring_window();
    ring_activation(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Ring peek: the word index moves while the peek is busy
  // ---------------------------------------------------------------------------
  longint unsigned b_tick[2];

  always @(posedge clk) begin
    if (active) begin
      if (host_a_rsp.bvalid && host_a_req.bready) b_tick[0] = tick;
      if (host_b_rsp.bvalid && host_b_req.bready) b_tick[1] = tick;
    end
  end

  // Straight to the BFM, so that the gap after the previous response is exact
  task automatic peek_write(int part, sn_offset_t addr, logic [31:0] data);
    logic [1:0] resp;
    if (part == 0) u_host_a.write(addr, data, resp);
    else u_host_b.write(addr, data, resp);
    note(resp == RESP_OKAY, $sformatf("page %s write 0x%05x answered %0d", page_name(part), addr,
                                      resp));
  endtask

  task automatic test_peek_hold();
    int unsigned busy_after[4];
    int unsigned gaps[int];

    assign_bands();
    for (int b = 0; b < NB; b++) band_setup(band_owner(b), b, ring_settings(b));
    start_bands(1'b1);
    for (int b = 0; b < NB; b++) wait_samples(b, 48 * RING_WORD_SAMPLES);
    u_host_a.no_delay = 1'b1;
    u_host_b.no_delay = 1'b1;

    // Every frame phase of the PEEK_CTRL write, with every extra delay
    for (int phase = 0; phase < 8; phase++) begin
      for (int extra = 0; extra < 4; extra++) begin
        int                     part;
        int                     band;
        longint unsigned        first;
        longint unsigned        second;
        longint unsigned        response;
        logic [31:0]            status;
        logic [31:0]            value;
        logic [RING_WORD_W-1:0] data;
        logic [RING_WORD_W-1:0] want;

        part = rng.below(2);
        band = rng.below(NB);
        do begin
          first  = band_model[band].words_complete - 3 - rng.below(30);
          second = band_model[band].words_complete - 3 - rng.below(30);
        end while (first == second ||
                   band_model[band].ring_word(first) == band_model[band].ring_word(second));

        peek_write(part, REG_PEEK_WORD_LO, first[31:0]);
        peek_write(part, REG_PEEK_WORD_HI, {23'd0, first[40:32]});
        while (tick % 8 != phase) @(posedge clk);
        @(negedge clk);
        peek_write(part, REG_PEEK_CTRL, band);
        response = b_tick[part];
        repeat (extra) @(negedge clk);
        peek_write(part, REG_PEEK_WORD_LO, second[31:0]);
        gaps[int'(aw_tick[part] - response)]++;

        page_read(part, REG_PEEK_STATUS, status);
        if (status[0]) busy_after[extra]++;
        for (int polls = 0; status[0] && polls < 100; polls++) begin
          page_read(part, REG_PEEK_STATUS, status);
        end
        note(status[3:0] == 4'b0010,
             $sformatf("peek band %0d word %0d: PEEK_STATUS 0x%x, expected valid only", band,
                       first, status));
        for (int k = 0; k < RING_WORD_W / 32; k++) begin
          page_read(part, REG_PEEK_DATA + sn_offset_t'(4 * k), value);
          data[32*k+:32] = value;
        end
        want = band_model[band].ring_word(first);
        note(data == want, $sformatf(
             "peek band %0d word %0d, index moved to %0d %0d clocks after the response: data %s",
             band, first, second, aw_tick[part] - response,
             (data == band_model[band].ring_word(second)) ? "of the second word" : "of neither word"));
        page_read(part, REG_PEEK_BLANK, value);
        note(value == 0, $sformatf("peek band %0d word %0d: PEEK_BLANK 0x%08x, model 0", band,
                                   first, value));
        page_read(part, REG_PEEK_WORD_LO, value);
        note(value == second[31:0], $sformatf("PEEK_WORD_LO reads %0d, written %0d", value,
                                              second));
      end
    end
    u_host_a.no_delay = 1'b0;
    u_host_b.no_delay = 1'b0;

    foreach (gaps[g]) $display("index write taken %0d clocks after the PEEK_CTRL response: %0d peeks", g, gaps[g]);
    for (int extra = 0; extra < 4; extra++) begin
      $display("extra delay %0d: PEEK_STATUS still busy after the index write in %0d of 8 peeks",
               extra, busy_after[extra]);
    end
    note(busy_after.sum() != 0, "no index write was seen to fall inside a busy peek");
  endtask
