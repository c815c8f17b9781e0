// =============================================================================
// sn_cs_fetch.sv : memory-code word buffers for active and next contexts
// =============================================================================
`include "sn_assert.svh"

module sn_cs_fetch
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  sn_cs_gen_cfg_t                   active_cfg_i,
    input  sn_cs_gen_cfg_t                   next_cfg_i,
    input  logic             [CS_CHIP_W-1:0] next_chip_i,
    input  logic                             arm_i,
    input  logic                             start_i,
    input  logic                             pop_i,
    output sn_cs_fetch_req_t                 fetch_req_o,
    input  sn_cs_fetch_rsp_t                 fetch_rsp_i,
    output logic             [CS_WORD_W-1:0] word_current_o,
    output logic             [CS_WORD_W-1:0] word_next_o,
    output logic             [          2:0] words_o
);

  localparam int unsigned WORD_INDEX_W = CS_CHIP_W - CS_OFFSET_W;
  localparam int unsigned SLOT_W       = $clog2(CS_FIFO_WORDS);
  localparam int unsigned COUNT_W      = 3;

  // ---------------------------------------------------------------------------
  // Two buffers, one active and one for the next context
  // ---------------------------------------------------------------------------
  logic                                                               active_q;
  logic           [            1:0]                                   armed_q;
  logic           [            1:0][       SLOT_W-1:0]                head_q;
  logic           [            1:0][      COUNT_W-1:0]                count_q;
  logic           [            1:0][ WORD_INDEX_W-1:0]                word_index_q;
  logic           [            1:0][CS_FIFO_WORDS-1:0][CS_WORD_W-1:0] data_q;
  logic                                                               inflight_q;
  logic                                                               inflight_buffer_q;
  logic                                                               inflight_drop_q;
  logic                                                               arrived_q;
  logic                                                               arrived_buffer_q;
  logic                                  [CS_WORD_W-1:0]              arrived_word;

  logic                                                               standby;

  // Only the base, the length, the mode and the word part of the position
  // concern the buffers
  logic           [CS_OFFSET_W-1:0]                                   unused_next_offset;
  sn_cs_gen_cfg_t                                                     unused_active_cfg;
  sn_cs_gen_cfg_t                                                     unused_next_cfg;

  assign unused_next_offset = next_chip_i[CS_OFFSET_W-1:0];
  assign unused_active_cfg  = active_cfg_i;
  assign unused_next_cfg    = next_cfg_i;

  assign standby            = !active_q;

  // ---------------------------------------------------------------------------
  // Request, active buffer first
  // ---------------------------------------------------------------------------
  logic                    want_active;
  logic                    want_standby;
  logic                    request_buffer;
  logic [ CODE_ADDR_W-1:0] request_base;
  logic [   CS_CHIP_W-1:0] request_period;
  logic [WORD_INDEX_W-1:0] last_word;
  logic [WORD_INDEX_W-1:0] request_word;

  assign want_active = armed_q[active_q] && (count_q[active_q] < COUNT_W'(CS_FIFO_WORDS)) &&
      !inflight_q && !arrived_q;
  assign want_standby = armed_q[standby] && (count_q[standby] < COUNT_W'(CS_FIFO_WORDS)) &&
      !inflight_q && !arrived_q;
  assign request_buffer = want_active ? active_q : standby;
  assign request_base = want_active ? active_cfg_i.base : next_cfg_i.base;
  assign request_period = want_active ? active_cfg_i.period : next_cfg_i.period;
  assign request_word = word_index_q[request_buffer];

  assign last_word = request_period[CS_CHIP_W-1:CS_OFFSET_W] -
      WORD_INDEX_W'(request_period[CS_OFFSET_W-1:0] == '0);

  always_comb begin
    fetch_req_o       = '0;
    fetch_req_o.valid = want_active || want_standby;
    fetch_req_o.addr  = request_base + CODE_ADDR_W'(request_word);
  end

  // ---------------------------------------------------------------------------
  // Buffer update
  // ---------------------------------------------------------------------------
  logic granted;
  logic returned;

  // A read granted in the clock of a start is let through and its word is
  // dropped. The start comes from the lane, which core reset clears as soon as
  // rst_ni falls, so it must not reach the SRAM request.
  assign granted  = fetch_req_o.valid && fetch_rsp_i.grant && !start_i;
  assign returned = inflight_q && !inflight_drop_q && !(arm_i && (inflight_buffer_q == standby)) &&
      !(start_i && (inflight_buffer_q == active_q));

  // The word arrives from the SRAM's bank flops a clock after the access and
  // enters its buffer a clock later, because the bank select leaves no room for
  // the buffer's write select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q        <= 1'b0;
      arrived_buffer_q <= 1'b0;
    end else begin
      arrived_q        <= returned;
      arrived_buffer_q <= inflight_buffer_q;
    end
  end

  assign arrived_word = fetch_rsp_i.rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q          <= 1'b0;
      armed_q           <= '0;
      head_q            <= '0;
      count_q           <= '0;
      word_index_q      <= '0;
      inflight_q        <= 1'b0;
      inflight_buffer_q <= 1'b0;
      inflight_drop_q   <= 1'b0;
    end else begin
      // Issued request
      inflight_q <= granted;
      if (granted) begin
        inflight_buffer_q <= request_buffer;
        inflight_drop_q <= 1'b0;
        word_index_q[request_buffer] <= (request_word == last_word) ? '0 :
            request_word + WORD_INDEX_W'(1);
      end

      // Arrived word and consumed word, each buffer counted on its own
      for (int b = 0; b < 2; b++) begin
        logic push;
        logic take;
        push = arrived_q && (arrived_buffer_q == 1'(b));
        take = pop_i && (active_q == 1'(b));
        count_q[b] <= count_q[b] + COUNT_W'(push) - COUNT_W'(take);
      end
      if (pop_i) begin
        head_q[active_q] <= head_q[active_q] + SLOT_W'(1);
      end

      // Next context armed
      if (arm_i) begin
        armed_q[standby]      <= (next_cfg_i.mode == CS_MODE_MEMORY);
        head_q[standby]       <= '0;
        count_q[standby]      <= '0;
        word_index_q[standby] <= next_chip_i[CS_CHIP_W-1:CS_OFFSET_W];
        if (inflight_q && (inflight_buffer_q == standby)) begin
          inflight_drop_q <= 1'b1;
        end
      end

      // Swap at start, the retiring buffer is emptied
      if (start_i) begin
        active_q          <= standby;
        armed_q[active_q] <= 1'b0;
        count_q[active_q] <= '0;
        head_q[active_q]  <= '0;
        if (inflight_q && (inflight_buffer_q == active_q)) begin
          inflight_drop_q <= 1'b1;
        end
      end
    end
  end

  // Word storage has no reset, count_q marks the valid entries
  always_ff @(posedge clk_i) begin
    if (arrived_q) begin
      data_q[arrived_buffer_q][head_q[arrived_buffer_q]+SLOT_W'(count_q[arrived_buffer_q])] <=
          arrived_word;
    end
  end

  // An arriving word already counts and is served from the SRAM's bank flops
  // until it is stored
  logic arriving;

  assign arriving = arrived_q && (arrived_buffer_q == active_q);

  // Stored words are read through one-hot selects, so the buffer and head
  // flops drive a few gates and each select drives one word
  (* keep *) logic [1:0][CS_FIFO_WORDS-1:0] read_current;
  (* keep *) logic [1:0][CS_FIFO_WORDS-1:0] read_next;
  logic [CS_WORD_W-1:0] stored_current;
  logic [CS_WORD_W-1:0] stored_next;

  for (genvar b = 0; b < 2; b++) begin : g_read
    for (genvar w = 0; w < CS_FIFO_WORDS; w++) begin : g_word
      assign read_current[b][w] = (active_q == 1'(b)) && (head_q[b] == SLOT_W'(w));
      assign read_next[b][w] = (active_q == 1'(b)) && (head_q[b] + SLOT_W'(1) == SLOT_W'(w));
    end
  end

  always_comb begin
    stored_current = '0;
    stored_next    = '0;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < CS_FIFO_WORDS; w++) begin
        stored_current |= {CS_WORD_W{read_current[b][w]}} & data_q[b][w];
        stored_next |= {CS_WORD_W{read_next[b][w]}} & data_q[b][w];
      end
    end
  end

  // Each output word takes the arriving word on its own copy of arrived_q
  logic [1:0] arrived_copy_q;
  logic [1:0] bypass;

  for (genvar c = 0; c < 2; c++) begin : g_arrived_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrived_copy_q[c] <= 1'b0;
      end else begin
        arrived_copy_q[c] <= returned;
      end
    end

    assign bypass[c] = arrived_copy_q[c] && (arrived_buffer_q == active_q) &&
        (count_q[active_q] == COUNT_W'(c));
  end

  assign word_current_o = bypass[0] ? arrived_word : stored_current;
  assign word_next_o    = bypass[1] ? arrived_word : stored_next;
  assign words_o = count_q[active_q] + COUNT_W'(arriving);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(NoPopWhenEmpty, pop_i |-> (words_o != '0))
  logic room;

  assign room = (count_q[arrived_buffer_q] < COUNT_W'(CS_FIFO_WORDS));

  `SN_ASSERT(NoOverflow, arrived_q |-> room)
  `SN_ASSERT(ArrivedCopies, arrived_copy_q == {2{arrived_q}})
  `SN_ASSERT(DataOnlyWhenAsked, fetch_rsp_i.rvalid |-> $past(inflight_q) || $past(start_i, 2))
  `SN_ASSERT(DataWithArrival, arrived_q |-> fetch_rsp_i.rvalid)
  `SN_ASSERT(GrantOnlyWhenAsked, fetch_rsp_i.grant |-> fetch_req_o.valid)
  `SN_ASSERT(NoArmAndStart, !(arm_i && start_i))
  `SN_ASSERT_KNOWN(RequestKnown, fetch_req_o.valid)
  `SN_STATIC_ASSERT(DepthPowerOfTwo, (1 << SLOT_W) == CS_FIFO_WORDS)
  `SN_STATIC_ASSERT(CountFits, (1 << COUNT_W) > CS_FIFO_WORDS)

endmodule
