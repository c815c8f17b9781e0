// =============================================================================
// sn_acq_record.sv : acquisition peak record
// =============================================================================
`include "sn_assert.svh"

module sn_acq_record
  import sn_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  sn_part_e                        part_i,
    input  sn_acq_job_t                     job_i,
    input  sn_acq_status_e                  status_i,
    input  sn_acq_peaks_t  [           1:0] peaks_i,
    input  logic                            saturated_i,
    input  logic                            clipped_i,
    input  logic           [ACQ_BINS_W-1:0] next_bin_i,
    input  logic           [           3:0] forward_exponent_i,
    input  logic           [           3:0] inverse_exponent_i,
    input  logic           [           4:0] product_shift_i,
    input  logic                            record_state_i,
    input  logic                            staying_i,
    input  logic           [           1:0] soft_reset_i,
    output sn_record_t     [           1:0] peak_o,
    output logic                            ready_o
);

  // ---------------------------------------------------------------------------
  // Record words
  // ---------------------------------------------------------------------------
  logic          [RECORD_BEATS-1:0][63:0] words;
  sn_acq_peaks_t                          result;
  logic          [             2:0]       passing;

  always_ff @(posedge clk_i) begin
    result <= peaks_i[part_i];
  end

  always_comb begin
    words   = '0;
    passing = '0;
    for (int unsigned i = 0; i < ACQ_PEAKS; i++) begin
      if (result.valid[i] && result.peak[i].value >= job_i.threshold && status_i == ACQ_DONE) begin
        passing = passing + 3'd1;
        words[3+i][31:0] = result.peak[i].value;
        words[3+i][45:32] = result.peak[i].delay;
        words[3+i][63:48] = 16'(job_i.doppler_first) +
                            16'(result.peak[i].bin) * 16'(job_i.doppler_step);
      end
    end
    words[0][3:0]   = REC_PEAK;
    words[0][15]    = part_i;
    words[0][31:16] = job_i.tag;
    words[0][34:32] = status_i;
    words[0][35]    = saturated_i;
    words[0][39]    = clipped_i;
    words[0][38:36] = passing;
    words[0][43:40] = job_i.log2_points;
    if (status_i == ACQ_DONE) begin
      words[1][ACQ_NOISE_W-1:0] = result.noise;
    end
    words[2][31:0]  = 32'(next_bin_i) << job_i.log2_points;
    words[2][41:32] = next_bin_i;
    words[2][47:44] = forward_exponent_i;
    words[2][51:48] = inverse_exponent_i;
    words[2][56:52] = product_shift_i;
  end

  // ---------------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------------
  // The peak list and the record are registered, and the record is offered
  // from the third clock of the record state, when both have settled.
  logic [RECORD_W-1:0] record_q;
  logic                record_settling_q;
  logic                record_ready_q;

  always_ff @(posedge clk_i) begin
    record_q <= words;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_settling_q <= 1'b0;
      record_ready_q    <= 1'b0;
    end else begin
      record_settling_q <= staying_i;
      record_ready_q    <= record_settling_q && staying_i;
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_record
    always_comb begin
      peak_o[p] = '0;
      peak_o[p].valid = record_state_i && record_ready_q && (part_i == sn_part_e'(p)) &&
                        !soft_reset_i[p];
      peak_o[p].part = sn_part_e'(p);
      peak_o[p].cls = CLASS_PEAK;
      peak_o[p].data = record_q;
    end
  end

  assign ready_o = record_ready_q;

  // Only the threshold, bin and label fields of the job go into the record
  logic unused_job;

  assign unused_job = ^job_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ReadyOnlyInRecord, record_ready_q |-> record_state_i)

endmodule
