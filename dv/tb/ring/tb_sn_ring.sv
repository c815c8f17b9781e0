// =============================================================================
// tb_sn_ring.sv : ring slots, flags, data and lane throughput
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_ring #(
    parameter int unsigned BAND = 0
);

  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 2_000_000;
  localparam int unsigned RATE = BAND_RATE_DIV[BAND];
  localparam int unsigned DEPTH = 1 << RING_WORDS_LOG2[BAND];
  localparam int unsigned PORTS = NUM_LANES + 2;
  localparam int unsigned SNAP_PORT = NUM_LANES;
  localparam int unsigned HOST_PORT = NUM_LANES + 1;
  localparam int unsigned CYCLES = 80_000 + (DEPTH + 300) * 128 * RATE;
  localparam int unsigned RATE_WINDOW = 80_000;
  localparam int unsigned MAX_SAMPLES = CYCLES / RATE + 1024;

  // Frame positions of the read ports and of the writer
  function automatic int unsigned port_slot(int unsigned port);
    if (port == SNAP_PORT) return 5;
    if (port == HOST_PORT) return 6;
    return port;
  endfunction

  localparam int unsigned WRITE_SLOT = 4;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  sn_im_stream_t                   stream;
  sn_ring_rd_req_t [NUM_LANES-1:0] lane_req;
  sn_ring_rd_rsp_t [NUM_LANES-1:0] lane_rsp;
  sn_ring_rd_req_t                 snap_req;
  sn_ring_rd_rsp_t                 snap_rsp;
  sn_ring_rd_req_t                 host_req;
  sn_ring_rd_rsp_t                 host_rsp;
  logic            [   SIDX_W-1:0] write_index;

  sn_ring #(
      .BAND(BAND)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stream_i     (stream),
      .lane_req_i   (lane_req),
      .lane_rsp_o   (lane_rsp),
      .snap_req_i   (snap_req),
      .snap_rsp_o   (snap_rsp),
      .host_req_i   (host_req),
      .host_rsp_o   (host_rsp),
      .write_index_o(write_index)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d clocks", WATCHDOG_LIMIT);
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef enum {
    PORT_IDLE,
    PORT_RANDOM,
    PORT_STREAM
  } port_mode_e;

  typedef struct {
    port_mode_e      mode;
    bit              valid;
    longint unsigned word;
    bit              taken;
    longint unsigned response_cycle;
    bit              expect_error;
    bit              expect_overrun;
    bit              done;
    longint unsigned free_at;
    longint unsigned stream_word;
    longint unsigned responses;
    longint unsigned first_response;
    longint unsigned last_response;
    longint unsigned stream_responses;
    longint unsigned stream_first;
    longint unsigned stream_last;
  } port_t;

  logic            [3:0] sample_mem    [MAX_SAMPLES];
  bit                    blank_mem     [MAX_SAMPLES];
  port_t                 port          [      PORTS];
  longint unsigned       model_tick;
  int unsigned           cycle_now;
  longint unsigned       next_index;
  longint unsigned       words;
  bit                    pending;
  longint unsigned       pending_word;
  int unsigned           pending_group;
  int unsigned           checks;
  int unsigned           errors;
  int unsigned           count_error;
  int unsigned           count_overrun;
  int unsigned           count_data;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("[%0t] mismatch: %s", $time, what);
    end
  endtask

  function automatic void model_reset();
    model_tick = 0;
    next_index = 0;
    words      = 0;
    pending    = 0;
    for (int p = 0; p < PORTS; p++) begin
      port[p].valid = 0;
      port[p].taken = 0;
      port[p].done  = 0;
    end
  endfunction

  function automatic sn_ring_rd_rsp_t response_of(int p);
    if (p == SNAP_PORT) return snap_rsp;
    if (p == HOST_PORT) return host_rsp;
    return lane_rsp[p];
  endfunction

  // ---------------------------------------------------------------------------
  // Response checks for the present cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    check(write_index == SIDX_W'(words * 128), $sformatf(
          "write index %0d, model %0d", write_index, words * 128));
    for (int p = 0; p < PORTS; p++) begin
      sn_ring_rd_rsp_t rsp;
      bit              due;
      rsp = response_of(p);
      due = port[p].taken && port[p].response_cycle == model_tick;
      check(rsp.valid == due, $sformatf(
            "port %0d response valid %0b, expected %0b", p, rsp.valid, due));
      if (due && rsp.valid) begin
        check(
            rsp.word == RING_WIDX_W'(port[p].word) && rsp.error == port[p].expect_error &&
              rsp.overrun == port[p].expect_overrun,
            $sformatf(
            "port %0d word %0d flags error %0b overrun %0b, expected %0b %0b",
            p,
            port[p].word,
            rsp.error,
            rsp.overrun,
            port[p].expect_error,
            port[p].expect_overrun
            ));
        if (port[p].expect_error || port[p].expect_overrun) begin
          check(rsp.data == '0 && rsp.blank == '0, "flagged response carries zeros");
        end else begin
          logic [ RING_WORD_W-1:0] data;
          logic [RING_BLANK_W-1:0] blank;
          for (int k = 0; k < RING_WORD_SAMPLES; k++) begin
            data[4*k+:4] = sample_mem[port[p].word*128+k];
          end
          for (int j = 0; j < RING_BLANK_W; j++) begin
            longint unsigned base;
            base     = port[p].word * 128 + 4 * j;
            blank[j] = blank_mem[base] | blank_mem[base+1] | blank_mem[base+2] | blank_mem[base+3];
          end
          check(rsp.data == data && rsp.blank == blank, $sformatf(
                "port %0d word %0d data and blank flags", p, port[p].word));
        end
      end
      if (due) begin
        if (port[p].expect_error) count_error++;
        else if (port[p].expect_overrun) count_overrun++;
        else count_data++;
        port[p].taken   = 0;
        port[p].done    = 1;
        port[p].free_at = model_tick + 1;
        if (port[p].mode == PORT_STREAM) begin
          if (port[p].stream_responses == 0) port[p].stream_first = model_tick;
          port[p].stream_last = model_tick;
          port[p].stream_responses++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic longint unsigned pick_word();
    longint signed choice;
    case ($urandom_range(
        9
    ))
      0: choice = longint'(words) + $urandom_range(3);
      1: choice = longint'(words) - DEPTH - $urandom_range(3);
      2: choice = longint'(words) - DEPTH + 1;
      3: choice = longint'(words) - 1;
      default: choice = longint'(words) - 1 - $urandom_range(DEPTH - 2);
    endcase
    if (choice < 0) choice = $urandom_range(3);
    return longint'(choice);
  endfunction

  task automatic drive_ports();
    for (int p = 0; p < PORTS; p++) begin
      if (p != 0 && (p >= NUM_LANES || cycle_now + RATE_WINDOW < CYCLES) && $urandom_range(
              19999
          ) == 0) begin
        port[p].mode = port_mode_e'($urandom_range(2));
        port[p].stream_word = (words > DEPTH / 2) ? words - DEPTH / 2 : 0;
      end

      // A request is held through its response cycle
      if (port[p].done && model_tick >= port[p].free_at) begin
        port[p].done  = 0;
        port[p].valid = 0;
      end
      if (!port[p].valid) begin
        case (port[p].mode)
          PORT_RANDOM: begin
            if ($urandom_range(7) == 0) begin
              port[p].valid = 1;
              port[p].word  = pick_word();
            end
          end
          PORT_STREAM: begin
            if (port[p].stream_word + 2 >= words) begin
              port[p].stream_word = (words > DEPTH / 2) ? words - DEPTH / 2 : 0;
            end
            port[p].valid = 1;
            port[p].word  = port[p].stream_word;
            port[p].stream_word++;
          end
          default: ;
        endcase
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_req[l].valid = port[l].valid;
      lane_req[l].word  = port[l].valid ? RING_WIDX_W'(port[l].word) : RING_WIDX_W'($urandom);
    end
    snap_req.valid = port[SNAP_PORT].valid;
    snap_req.word  = RING_WIDX_W'(port[SNAP_PORT].word);
    host_req.valid = port[HOST_PORT].valid;
    host_req.word  = RING_WIDX_W'(port[HOST_PORT].word);
  endtask

  task automatic drive_stream(bit in_reset);
    stream       = sn_im_stream_t'({$urandom, $urandom});
    stream.valid = 1'b0;
    if (model_tick % RATE == 0 || in_reset) begin
      stream.valid  = 1'b1;
      stream.index  = SIDX_W'(next_index);
      stream.sample = sn_q2_sample_t'($urandom);
      stream.blank  = $urandom_range(7) == 0;
    end
  endtask

  // Model step for the inputs of one cycle
  task automatic model_cycle();
    int unsigned frame;
    frame = int'(model_tick % 8);

    // Reads are taken in their own slot with the write index of this cycle
    for (int p = 0; p < PORTS; p++) begin
      if (frame == port_slot(p) && port[p].valid && !port[p].taken && !port[p].done) begin
        port[p].taken          = 1;
        port[p].response_cycle = model_tick + 2;
        port[p].expect_error   = port[p].word >= words;
        port[p].expect_overrun = !port[p].expect_error && (words - port[p].word >= DEPTH);
      end
    end

    // Writer slot, then the group completed this cycle
    if (frame == WRITE_SLOT && pending) begin
      pending = 0;
      if (pending_group == 15) words = pending_word + 1;
    end
    if (stream.valid) begin
      sample_mem[next_index] = stream.sample;
      blank_mem[next_index]  = stream.blank;
      if (next_index % 8 == 7) begin
        check(!pending, "group pending when the next completes");
        pending       = 1;
        pending_word  = next_index / 128;
        pending_group = int'((next_index % 128) / 8);
      end
      next_index++;
    end
    model_tick++;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    longint      reset_at[$];
    string       name;

    name = $sformatf("ring_band%0d", BAND);
    seed = seed_from_plusargs(name);
    void'($urandom(seed));
    checks        = 0;
    errors        = 0;
    count_error   = 0;
    count_overrun = 0;
    count_data    = 0;
    for (int p = 0; p < PORTS; p++) begin
      port[p].mode             = (p == 0) ? PORT_STREAM : port_mode_e'($urandom_range(2));
      port[p].stream_word      = 0;
      port[p].stream_responses = 0;
    end

    // Resets early, before the first wrap, and the last one after it
    reset_at.push_back($urandom_range(40000, 5000));
    reset_at.push_back($urandom_range(80000, 60000));

    rst_n    = 1'b0;
    stream   = '0;
    lane_req = '0;
    snap_req = '0;
    host_req = '0;
    model_reset();
    repeat (3) @(negedge clk);

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      cycle_now = c;
      if (reset_at.size() > 0 && c == reset_at[0]) begin
        void'(reset_at.pop_front());
        rst_n = 1'b0;
        #1;
        check(write_index == '0 && !lane_rsp[0].valid, "reset values");
        repeat ($urandom_range(
            5, 1
        )) begin
          drive_stream(1'b1);
          drive_ports();
          @(negedge clk);
        end

        // Lane 0 asks in the first cycle after reset and gets an error flag
        model_reset();
        port[0].valid            = 1;
        port[0].word             = 0;
        port[0].stream_word      = 1;
        port[0].stream_responses = 0;
        rst_n                    = 1'b1;
      end else begin
        if (c == 0) rst_n = 1'b1;
        check_outputs();
      end
      if (c == CYCLES - RATE_WINDOW) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          port[l].mode             = PORT_STREAM;
          port[l].stream_responses = 0;
        end
      end
      drive_ports();
      drive_stream(1'b0);
      model_cycle();
    end

    // Sustained lane rate, every lane streaming at once
    for (int l = 0; l < NUM_LANES; l++) begin
      real rate;
      rate = real'((port[l].stream_responses - 1) * 128) /
             real'(port[l].stream_last - port[l].stream_first);
      $display("lane %0d: %0d words streamed in %0d clocks, %0.3f samples per clock", l,
               port[l].stream_responses, port[l].stream_last - port[l].stream_first, rate);
      check(port[l].stream_responses > 1000 && rate >= 16.0, $sformatf(
            "lane %0d sustains 16 samples per clock", l));
    end
    $display("responses: %0d data, %0d error, %0d overrun", count_data, count_error, count_overrun);
    check(count_error > 0 && count_overrun > 0 && count_data > 0, "every flag case seen");
    $display("checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
