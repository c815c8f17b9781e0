// =============================================================================
// sn_acq_power.sv : power, noncoherent sum and peak tracking
// =============================================================================
`include "sn_assert.svh"

module sn_acq_power
  import sn_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  sn_acq_log2_t           log2_points_i,
    input  logic [4:0]             noncoherent_i,
    input  sn_part_e               part_i,
    input  logic                   turn_i,
    input  logic [ACQ_BINS_W-1:0]  first_bin_i,
    input  logic [1:0]             clear_i,
    input  logic                   fft_valid_i,
    input  sn_acq_cplx_t           fft_data_i,
    input  logic [FFT_INDEX_W-1:0] fft_index_i,
    input  logic                   fft_last_i,
    output sn_acq_peaks_t [1:0]    peaks_o,
    output logic                   bin_done_o,
    output logic                   busy_o
);

  localparam int unsigned WORDS  = FFT_POINTS / 2;
  localparam int unsigned ADDR_W = $clog2(WORDS);

  // ---------------------------------------------------------------------------
  // Groups and bins of the arriving frames
  // ---------------------------------------------------------------------------
  logic [4:0]            group_q;
  logic [ACQ_BINS_W-1:0] bin_q;
  sn_part_e              part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      bin_q   <= '0;
      part_q  <= PART_A;
    end else if (turn_i) begin
      group_q <= '0;
      bin_q   <= first_bin_i;
      part_q  <= part_i;
    end else if (fft_valid_i && fft_last_i) begin
      if (group_q + 5'd1 == noncoherent_i) begin
        group_q <= '0;
        bin_q   <= bin_q + ACQ_BINS_W'(1);
      end else begin
        group_q <= group_q + 5'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  logic                   square_valid_q;
  logic [31:0]            square_re_q;
  logic [31:0]            square_im_q;
  logic [FFT_INDEX_W-1:0] square_index_q;
  logic                   square_first_q;
  logic                   square_final_q;
  logic                   square_last_q;
  logic [ACQ_BINS_W-1:0]  square_bin_q;
  logic                   cell_valid_q;
  logic [31:0]            power_q;
  logic [31:0]            cell_q;
  logic [FFT_INDEX_W-1:0] cell_index_q;
  logic                   cell_first_q;
  logic                   cell_final_q;
  logic                   cell_last_q;
  logic [ACQ_BINS_W-1:0]  cell_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      cell_valid_q   <= 1'b0;
    end else begin
      square_valid_q <= fft_valid_i;
      cell_valid_q   <= square_valid_q;
    end
  end

  // Squares are built from half-width parts, as in the transform
  function automatic logic [31:0] square(input logic signed [FFT_DATA_W-1:0] x);
    logic signed [FFT_DATA_W+7:0] high;
    logic signed [FFT_DATA_W+8:0] low;
    high = x * $signed(x[FFT_DATA_W-1:8]);
    low  = x * $signed({1'b0, x[7:0]});
    return 32'((34'(high) <<< 8) + 34'(low));
  endfunction

  always_ff @(posedge clk_i) begin
    square_re_q    <= square(fft_data_i.re);
    square_im_q    <= square(fft_data_i.im);
    square_index_q <= fft_index_i;
    square_first_q <= (group_q == '0);
    square_final_q <= (group_q + 5'd1 == noncoherent_i);
    square_last_q  <= fft_last_i;
    square_bin_q   <= bin_q;
    power_q        <= square_re_q + square_im_q;
    cell_index_q   <= square_index_q;
    cell_first_q   <= square_first_q;
    cell_final_q   <= square_final_q;
    cell_last_q    <= square_last_q;
    cell_bin_q     <= square_bin_q;
  end

  // The noise sum takes the power before the shift, so truncation does not bias
  // it low against the peaks
  assign cell_q = power_q >> ACQ_POWER_SHIFT;

  // ---------------------------------------------------------------------------
  // Noncoherent sum
  // ---------------------------------------------------------------------------
  // Two cells per word. Even cells read the next word, odd cells write theirs,
  // and the last group of a bin is only passed on, never written.
  logic              odd;
  logic [ADDR_W-1:0] word;
  logic [ADDR_W-1:0] next_word;
  logic [63:0]       rdata;
  logic [31:0]       stored_odd_q;
  logic [31:0]       even_sum_q;
  logic [31:0]       sum;
  logic [FFT_INDEX_W-1:0] point_mask;

  assign point_mask = FFT_INDEX_W'((1 << log2_points_i) - 1);
  assign odd        = cell_index_q[0];
  assign word       = ADDR_W'(cell_index_q >> 1);
  assign next_word  = (cell_index_q == (point_mask - FFT_INDEX_W'(1))) ? '0 : word + ADDR_W'(1);

  always_comb begin
    sum = cell_q;
    if (!cell_first_q) begin
      sum = cell_q + (odd ? stored_odd_q : rdata[31:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_valid_q && !odd) begin
      stored_odd_q <= rdata[63:32];
      even_sum_q   <= sum;
    end
  end

  sn_acq_ram #(
      .WORDS(WORDS)
  ) u_sum (
      .clk_i  (clk_i),
      .req_i  (cell_valid_q && !(odd && cell_final_q)),
      .we_i   (odd),
      .addr_i (odd ? word : next_word),
      .wdata_i({sum, even_sum_q}),
      .wmask_i('1),
      .rdata_o(rdata)
  );

  // ---------------------------------------------------------------------------
  // Peak trackers, one per partition
  // ---------------------------------------------------------------------------
  logic                   track_valid_q;
  logic [31:0]            track_value_q;
  logic                   noise_valid_q;
  logic [31:0]            noise_power_q;
  logic [FFT_INDEX_W-1:0] track_cell_q;
  logic [ACQ_BINS_W-1:0]  track_bin_q;
  logic                   track_bin_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q   <= 1'b0;
      track_bin_end_q <= 1'b0;
      noise_valid_q   <= 1'b0;
    end else begin
      noise_valid_q   <= cell_valid_q;
      track_valid_q   <= cell_valid_q && cell_final_q;
      track_bin_end_q <= cell_valid_q && cell_final_q && cell_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    track_value_q <= sum;
    noise_power_q <= power_q;
    track_cell_q  <= bit_reverse(cell_index_q, log2_points_i);
    track_bin_q   <= cell_bin_q;
  end

  sn_acq_peaks_t [1:0] peaks_q;

  for (genvar p = 0; p < 2; p++) begin : g_tracker
    logic take;
    logic noise_take;

    assign take       = track_valid_q && (part_q == sn_part_e'(p));
    assign noise_take = noise_valid_q && (part_q == sn_part_e'(p));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        peaks_q[p].valid <= '0;
        peaks_q[p].noise <= '0;
      end else if (clear_i[p]) begin
        peaks_q[p].valid <= '0;
        peaks_q[p].noise <= '0;
      end else begin
        if (noise_take) begin
          peaks_q[p].noise <= peaks_q[p].noise + ACQ_NOISE_W'(noise_power_q);
        end
        if (take) begin
          for (int unsigned i = 0; i < ACQ_PEAKS; i++) begin
            if (i == 0 || peaks_q[p].valid[i-1]) begin
              logic above_here;
              logic above_previous;
              above_here     = !peaks_q[p].valid[i] || (track_value_q > peaks_q[p].peak[i].value);
              above_previous = (i != 0) && (track_value_q > peaks_q[p].peak[(i == 0) ? 0 : i-1].value);
              if (above_here && !above_previous) begin
                peaks_q[p].valid[i]      <= 1'b1;
                peaks_q[p].peak[i].value <= track_value_q;
                peaks_q[p].peak[i].delay  <= track_cell_q;
                peaks_q[p].peak[i].bin   <= track_bin_q;
              end else if (above_previous) begin
                peaks_q[p].valid[i] <= 1'b1;
                peaks_q[p].peak[i]  <= peaks_q[p].peak[(i == 0) ? 0 : i-1];
              end
            end
          end
        end
      end
    end
  end

  assign peaks_o    = peaks_q;
  assign bin_done_o = track_bin_end_q;
  assign busy_o     = square_valid_q || cell_valid_q || track_valid_q || noise_valid_q;

  // Checked only on arriving frames, because a job cut short leaves its count
  // until the next turn while the job register may already hold the next job.
  `SN_ASSERT(GroupsInRange, fft_valid_i |-> (group_q < noncoherent_i))

endmodule
