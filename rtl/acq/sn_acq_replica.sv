// =============================================================================
// sn_acq_replica.sv : code replica at the FFT rate from the code SRAM
// =============================================================================
`include "sn_assert.svh"

module sn_acq_replica
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   abort_i,
    input  sn_part_e               part_i,
    input  sn_acq_job_t            job_i,
    output sn_cs_acq_req_t         code_req_o,
    input  sn_cs_acq_rsp_t         code_rsp_i,
    input  logic                   ready_i,
    output logic                   valid_o,
    output sn_acq_cplx_t           point_o,
    output logic                   done_o,
    output logic                   code_busy_o,
    output logic                   error_o
);

  localparam int unsigned CHIP_W = 14;
  localparam int unsigned WORD_W = CHIP_W - 6;

  sn_acq_job_t unused_job;
  assign unused_job = job_i;

  // ---------------------------------------------------------------------------
  // Code phase
  // ---------------------------------------------------------------------------
  logic                   running_q;
  logic [FFT_INDEX_W:0]   left_q;
  logic [CHIP_W-1:0]      chip_q;
  logic [31:0]            fraction_q;
  logic [32:0]            fraction_next;
  logic [CHIP_W-1:0]      chip_next;
  logic [CHIP_W-1:0]      chip_end;
  logic [WORD_W-1:0]      last_word;
  logic                   chip_last;
  logic                   leave_word;
  logic                   have_chip;
  logic                   emit;

  assign chip_end      = job_i.code_length - CHIP_W'(1);
  assign last_word     = chip_end[CHIP_W-1:6];
  assign emit          = running_q && have_chip && ready_i;
  assign fraction_next = {1'b0, fraction_q} + {1'b0, job_i.code_rate};

  // The wrap and word tests do not wait for the carry
  assign chip_last  = (chip_q == chip_end);
  assign leave_word = fraction_next[32] &&
                      (chip_last ? (last_word != '0) : (chip_q[5:0] == 6'h3f));

  always_comb begin
    chip_next = chip_q;
    if (fraction_next[32]) begin
      chip_next = chip_last ? '0 : chip_q + CHIP_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      left_q     <= '0;
      chip_q     <= '0;
      fraction_q <= '0;
    end else if (abort_i) begin
      running_q <= 1'b0;
    end else if (start_i) begin
      running_q  <= 1'b1;
      left_q     <= (FFT_INDEX_W + 1)'(1) << job_i.log2_points;
      chip_q     <= '0;
      fraction_q <= '0;
    end else if (emit) begin
      chip_q     <= chip_next;
      fraction_q <= fraction_next[31:0];
      left_q     <= left_q - 1'b1;
      if (left_q == 1) begin
        running_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code words
  // ---------------------------------------------------------------------------
  // Two slots hold the word of the chip and the word after it. A code of two
  // words keeps both to the end of the job, and a code of one word reads it
  // once.
  sn_cs_acq_req_t            request_q;
  logic                      owed_q;
  logic [WORD_W-1:0]         fetch_word_q;
  logic                      fill_q;
  logic                      current_q;
  logic [1:0]                words_q;
  logic [1:0]                slot_held_q;
  logic [1:0]                slot_error_q;
  logic [1:0][CS_WORD_W-1:0] slot_bits_q;
  logic                      error_q;
  logic                      single_word;
  logic                      two_words;
  logic                      room;
  logic                      fetch;
  logic [WORD_W-1:0]         fetch_word;
  logic [WORD_W-1:0]         following_word;
  logic                      fill_slot;
  logic                      release_word;
  logic                      answer;
  logic                      store;

  assign single_word    = (last_word == '0);
  assign two_words      = (last_word == WORD_W'(1));
  assign room           = (words_q == 2'd0) || ((words_q == 2'd1) && !single_word);
  assign fetch          = !request_q.valid && !owed_q && !abort_i &&
                          (start_i || (running_q && room));
  assign fetch_word     = start_i ? '0 : fetch_word_q;
  assign following_word = (fetch_word == last_word) ? '0 : fetch_word + WORD_W'(1);
  assign fill_slot      = !start_i && (current_q ^ (words_q != 2'd0));
  assign release_word   = emit && leave_word && !two_words;
  assign answer         = code_rsp_i.rvalid && owed_q;
  assign store          = answer && running_q && !abort_i;
  assign have_chip      = slot_held_q[current_q];

  // Read request from flops, held until ready through abort and job end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else if (fetch) begin
      request_q.valid <= 1'b1;
      request_q.pilot <= job_i.code_pilot;
      request_q.part  <= part_i;
      request_q.addr  <= job_i.code_addr + CODE_ADDR_W'(fetch_word);
    end else if (request_q.valid && code_rsp_i.ready) begin
      request_q.valid <= 1'b0;
    end
  end

  assign code_req_o  = request_q;
  assign code_busy_o = request_q.valid || owed_q;

  // Slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= 1'b0;
      fetch_word_q <= '0;
      fill_q       <= 1'b0;
      current_q    <= 1'b0;
      words_q      <= '0;
      slot_held_q  <= '0;
      slot_error_q <= '0;
    end else begin
      if (request_q.valid && code_rsp_i.ready) begin
        owed_q <= 1'b1;
      end else if (answer) begin
        owed_q <= 1'b0;
      end

      if (fetch) begin
        fetch_word_q <= following_word;
        fill_q       <= fill_slot;
      end

      if (start_i || abort_i) begin
        current_q   <= 1'b0;
        words_q     <= {1'b0, fetch};
        slot_held_q <= '0;
      end else begin
        words_q <= words_q + {1'b0, fetch} - {1'b0, release_word};
        if (emit && leave_word) begin
          current_q <= !current_q;
        end
        if (release_word) begin
          slot_held_q[current_q] <= 1'b0;
        end
        if (store) begin
          slot_held_q[fill_q]  <= 1'b1;
          slot_error_q[fill_q] <= code_rsp_i.error;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      slot_bits_q[fill_q] <= code_rsp_i.rdata;
    end
  end

  // An error answer counts once the chip reaches its word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (start_i || abort_i) begin
      error_q <= 1'b0;
    end else if (running_q && have_chip && slot_error_q[current_q]) begin
      error_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Replica value
  // ---------------------------------------------------------------------------
  // Subcarrier signs from the chip fraction: BOC(1,1) changes sign at half a
  // chip and BOC(6,1) every twelfth.
  logic                    chip_negative;
  logic                    boc1_negative;
  logic                    boc6_negative;
  logic [35:0]             twelve_fraction;
  logic [34:0]             unused_fraction;
  logic signed [5:0]       boc1;
  logic signed [5:0]       boc6;
  logic signed [5:0]       weight;

  assign chip_negative   = slot_bits_q[current_q][chip_q[5:0]];
  assign boc1_negative   = fraction_q[31];
  assign twelve_fraction = {fraction_q, 3'b000} + {1'b0, fraction_q, 2'b00};
  assign boc6_negative   = twelve_fraction[32];
  assign unused_fraction = {twelve_fraction[35:33], twelve_fraction[31:0]};
  assign boc1            = boc1_negative ? -6'sd19 : 6'sd19;
  assign boc6            = boc6_negative ? -6'sd6 : 6'sd6;

  always_comb begin
    case (job_i.signal)
      SIGNAL_BPSK:       weight = 6'sd25;
      SIGNAL_BOC11:      weight = boc1_negative ? -6'sd25 : 6'sd25;
      SIGNAL_CBOC_DATA:  weight = boc1 + boc6;
      default:           weight = boc1 - boc6;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= emit && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      point_o.re <= (chip_negative ? -FFT_DATA_W'(weight) : FFT_DATA_W'(weight)) *
                    FFT_DATA_W'(ACQ_REPLICA_UNIT);
      point_o.im <= '0;
    end
  end

  assign done_o  = !running_q;
  assign error_o = error_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef SN_ASSERTIONS_ON
  logic                   first_word_q;
  logic [1:0][WORD_W-1:0] slot_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_word_q <= 1'b0;
      slot_word_q  <= '0;
    end else begin
      if (start_i || abort_i) begin
        first_word_q <= 1'b0;
      end else if (store) begin
        first_word_q <= 1'b1;
      end
      if (fetch) begin
        slot_word_q[fill_slot] <= fetch_word;
      end
    end
  end

  // Word 0 can still be late at the wrap, after a short last word
  `SN_ASSERT(NoWaitAfterFirstWord,
             running_q && first_word_q |-> have_chip || (chip_q[CHIP_W-1:6] == '0))
  `SN_ASSERT(SlotHoldsChipWord,
             running_q && have_chip |-> (slot_word_q[current_q] == chip_q[CHIP_W-1:6]))
`endif

  `SN_ASSERT(CodeRateInRange, running_q |-> (job_i.code_rate <= 32'h8000_0000))
  `SN_ASSERT(ChipInCode, running_q |-> (chip_q < job_i.code_length))
  `SN_ASSERT_HANDSHAKE(CodeRequestHeld, code_req_o.valid, code_rsp_i.ready, code_req_o)
  `SN_ASSERT(NoStartWhileCodeBusy, start_i |-> !code_busy_o)
  `SN_ASSERT(OneReadAtATime, !(request_q.valid && owed_q))
  `SN_ASSERT(AnswerOnlyWhenOwed, code_rsp_i.rvalid |-> owed_q)
  `SN_ASSERT(WordsBounded, running_q |-> (words_q <= (single_word ? 2'd1 : 2'd2)))
  `SN_ASSERT(NextWordRequested, emit && leave_word |-> (words_q == 2'd2))
  `SN_COVER(AnswerAfterJob, answer && !running_q)

endmodule
