// =============================================================================
// sn_acq_datapath.sv : acquisition snapshot, transform and power datapath
// =============================================================================
`include "sn_assert.svh"

module sn_acq_datapath
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  sn_part_e                        part_i,
    input  sn_acq_job_t                     job_i,
    input  logic                            launch_i,
    input  logic                            abort_i,
    input  logic                            reader_stop_i,
    input  logic                            prologue_i,
    input  logic                            signal_phase_i,
    input  logic                            points_pending_i,
    input  logic                            bins_i,
    input  logic                            flush_i,
    input  logic                            bin_start_i,
    input  logic           [ACQ_BINS_W-1:0] bin_i,
    input  logic           [           4:0] product_shift_i,
    input  sn_acq_scale_t                   inverse_scale_i,
    input  logic                            power_turn_i,
    input  logic           [           1:0] peaks_clear_i,
    output sn_acq_rd_req_t                  rd_req_o,
    input  logic                            rd_ready_i,
    input  sn_acq_rd_rsp_t                  rd_rsp_i,
    output sn_cs_acq_req_t                  code_req_o,
    input  sn_cs_acq_rsp_t                  code_rsp_i,
    output logic                            replica_valid_o,
    output logic                            replica_done_o,
    output logic                            replica_error_o,
    output logic                            reader_error_o,
    output logic                            reader_ended_o,
    output logic                            fft_valid_o,
    output logic                            fft_idle_o,
    output logic                            products_busy_o,
    output logic                            drained_o,
    output logic           [           4:0] signal_bits_o,
    output logic           [           4:0] code_bits_o,
    output logic                            saturated_o,
    output logic                            clipped_o,
    output logic                            bin_streaming_o,
    output logic                            product_valid_o,
    output sn_acq_peaks_t  [           1:0] peaks_o,
    output logic                            bin_done_o,
    output logic           [           3:0] forward_exponent_o,
    output logic           [           3:0] inverse_exponent_o
);

  // ---------------------------------------------------------------------------
  // Unit signals
  // ---------------------------------------------------------------------------
  sn_acq_cplx_t                    replica_point;
  logic                            sample_valid;
  sn_q2_sample_t                   sample;
  logic                            sample_take;
  logic                            reader_idle;
  logic                            mixer_valid;
  sn_acq_cplx_t                    mixer_point;
  sn_acq_cplx_t                    fft_data;
  sn_acq_frame_t                   fft_frame;
  logic                            fft_out_valid;
  sn_acq_cplx_t                    fft_out_data;
  logic          [FFT_INDEX_W-1:0] fft_out_index;
  logic                            fft_out_last;
  sn_acq_frame_t                   fft_out_frame;
  logic          [            3:0] fft_out_exponent;
  sn_acq_cplx_t                    product_point;
  logic                            power_busy;
  sn_acq_scale_t                   unused_scale;
  logic signed   [           15:0] bin_offset;
  logic                            code_busy;

  assign unused_scale = fft_out_frame.scale;

  // Input scale of the resampled signal, from the highest set bit of the rate
  sn_acq_scale_t signal_scale;
  assign signal_scale = sn_acq_scale_t'(ACQ_MIX_BITS + 33 - 32'(bit_length(job_i.resample_rate)));

  assign bin_offset   = 16'(job_i.doppler_first) + 16'(bin_i) * 16'(job_i.doppler_step);

  // ---------------------------------------------------------------------------
  // Code replica and snapshot
  // ---------------------------------------------------------------------------
  sn_acq_replica u_replica (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (launch_i),
      .abort_i    (abort_i),
      .part_i     (part_i),
      .job_i      (job_i),
      .code_req_o (code_req_o),
      .code_rsp_i (code_rsp_i),
      .ready_i    (1'b1),
      .valid_o    (replica_valid_o),
      .point_o    (replica_point),
      .done_o     (replica_done_o),
      .code_busy_o(code_busy),
      .error_o    (replica_error_o)
  );

  sn_acq_reader u_reader (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (launch_i),
      .stop_i        (reader_stop_i),
      .part_i        (part_i),
      .addr_i        (job_i.snapshot_addr),
      .beats_i       (job_i.snapshot_beats),
      .rd_req_o      (rd_req_o),
      .rd_ready_i    (rd_ready_i),
      .rd_rsp_i      (rd_rsp_i),
      .take_i        (sample_take),
      .sample_valid_o(sample_valid),
      .sample_o      (sample),
      .error_o       (reader_error_o),
      .ended_o       (reader_ended_o),
      .idle_o        (reader_idle)
  );

  assign sample_take = prologue_i && signal_phase_i && points_pending_i;

  sn_acq_mixer u_mixer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (launch_i),
      .carrier_rate_i (job_i.carrier_rate),
      .resample_rate_i(job_i.resample_rate),
      .valid_i        (sample_take && sample_valid),
      .sample_i       (sample),
      .valid_o        (mixer_valid),
      .point_o        (mixer_point)
  );

  // ---------------------------------------------------------------------------
  // Transform
  // ---------------------------------------------------------------------------
  // Transform input
  always_comb begin
    fft_valid_o = 1'b0;
    fft_data    = replica_point;
    fft_frame   = '{inverse: 1'b0, scale: sn_acq_scale_t'(ACQ_CODE_SCALE)};
    if (prologue_i && !signal_phase_i) begin
      fft_valid_o = replica_valid_o;
    end else if (prologue_i) begin
      fft_valid_o = mixer_valid && points_pending_i;
      fft_data    = mixer_point;
      fft_frame   = '{inverse: 1'b0, scale: signal_scale};
    end else if (bins_i) begin
      fft_valid_o = product_valid_o;
      fft_data    = product_point;
      fft_frame   = '{inverse: 1'b1, scale: inverse_scale_i};
    end
  end

  sn_acq_fft u_fft (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .size_i    (job_i.log2_points),
      .valid_i   (fft_valid_o),
      .data_i    (fft_data),
      .frame_i   (fft_frame),
      .flush_i   (flush_i),
      .valid_o   (fft_out_valid),
      .data_o    (fft_out_data),
      .index_o   (fft_out_index),
      .last_o    (fft_out_last),
      .frame_o   (fft_out_frame),
      .exponent_o(fft_out_exponent),
      .idle_o    (fft_idle_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_exponent_o <= '0;
      inverse_exponent_o <= '0;
    end else begin
      if (fft_out_valid && fft_out_last && !fft_out_frame.inverse) begin
        forward_exponent_o <= fft_out_exponent;
      end
      if (fft_out_valid && fft_out_last && fft_out_frame.inverse) begin
        inverse_exponent_o <= fft_out_exponent;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spectra and power
  // ---------------------------------------------------------------------------
  sn_acq_spectrum u_spectrum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .log2_points_i  (job_i.log2_points),
      .coherent_i     (job_i.coherent),
      .noncoherent_i  (job_i.noncoherent),
      .begin_i        (launch_i),
      .fft_valid_i    (fft_out_valid && !fft_out_frame.inverse),
      .fft_data_i     (fft_out_data),
      .fft_index_i    (fft_out_index),
      .fft_last_i     (fft_out_last),
      .signal_bits_o  (signal_bits_o),
      .code_bits_o    (code_bits_o),
      .saturated_o    (saturated_o),
      .clipped_o      (clipped_o),
      .bin_start_i    (bin_start_i),
      .bin_offset_i   (bin_offset),
      .product_shift_i(product_shift_i),
      .bin_streaming_o(bin_streaming_o),
      .products_busy_o(products_busy_o),
      .valid_o        (product_valid_o),
      .point_o        (product_point)
  );

  sn_acq_power u_power (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .log2_points_i(job_i.log2_points),
      .noncoherent_i(job_i.noncoherent),
      .part_i       (part_i),
      .turn_i       (power_turn_i),
      .first_bin_i  (bin_i),
      .clear_i      (peaks_clear_i),
      .fft_valid_i  (fft_out_valid && fft_out_frame.inverse),
      .fft_data_i   (fft_out_data),
      .fft_index_i  (fft_out_index),
      .fft_last_i   (fft_out_last),
      .peaks_o      (peaks_o),
      .bin_done_o   (bin_done_o),
      .busy_o       (power_busy)
  );

  assign drained_o = fft_idle_o && !products_busy_o && !power_busy && reader_idle && !code_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(ExponentsKnown, {forward_exponent_o, inverse_exponent_o})

endmodule
