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
  logic [CHIP_W-7:0]      word_q;
  logic                   word_loaded_q;
  logic [63:0]            bits_q;
  logic                   have_chip;
  logic                   emit;

  assign have_chip     = word_loaded_q && (word_q == chip_q[CHIP_W-1:6]);
  assign emit          = running_q && have_chip && ready_i;
  assign fraction_next = {1'b0, fraction_q} + {1'b0, job_i.code_rate};
  // The wrap test does not wait for the carry
  logic chip_last;

  assign chip_last = (chip_q == job_i.code_length - CHIP_W'(1));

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
  logic pending_q;
  logic waiting_q;
  logic held_q;
  logic error_q;

  // A request left waiting for its slot stays up through an abort. Its
  // payload holds because the engine starts no job before code_busy_o falls.
  assign code_req_o.valid = (running_q && !abort_i && !have_chip && !pending_q && !waiting_q) ||
                            held_q;
  assign code_req_o.pilot = job_i.code_pilot;
  assign code_req_o.part  = part_i;
  assign code_req_o.addr  = job_i.code_addr + CODE_ADDR_W'(chip_q[CHIP_W-1:6]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      waiting_q     <= 1'b0;
      word_loaded_q <= 1'b0;
      word_q        <= '0;
      error_q       <= 1'b0;
    end else begin
      if (start_i || abort_i) begin
        word_loaded_q <= 1'b0;
        error_q       <= 1'b0;
      end else if (code_rsp_i.rvalid && pending_q && code_rsp_i.error) begin
        error_q <= 1'b1;
      end
      if (code_req_o.valid && code_rsp_i.ready) begin
        pending_q     <= 1'b1;
        word_loaded_q <= 1'b0;
        word_q        <= chip_q[CHIP_W-1:6];
      end
      if (code_rsp_i.rvalid && pending_q) begin
        pending_q     <= 1'b0;
        word_loaded_q <= running_q && !(start_i || abort_i);
      end
      waiting_q <= code_req_o.valid && code_rsp_i.ready;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= code_req_o.valid && !code_rsp_i.ready;
    end
  end

  assign code_busy_o = code_req_o.valid || pending_q;

  always_ff @(posedge clk_i) begin
    if (code_rsp_i.rvalid && pending_q) begin
      bits_q <= code_rsp_i.rdata;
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

  assign chip_negative   = bits_q[chip_q[5:0]];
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

  `SN_ASSERT(CodeRateInRange, running_q |-> (job_i.code_rate <= 32'h8000_0000))
  `SN_ASSERT(ChipInCode, running_q |-> (chip_q < job_i.code_length))
  `SN_ASSERT_HANDSHAKE(CodeRequestHeld, code_req_o.valid, code_rsp_i.ready, code_req_o)
  `SN_ASSERT(NoStartWhileCodeBusy, start_i |-> !code_busy_o)

endmodule
