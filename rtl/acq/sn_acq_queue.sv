// =============================================================================
// sn_acq_queue.sv : acquisition job queue of one partition
// =============================================================================
`include "sn_assert.svh"

module sn_acq_queue
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_acq_pkg::*;
#(
    parameter sn_part_e PART = PART_A
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic           [          CODE_ADDR_W-1:0] split_data_i,
    input  logic           [          CODE_ADDR_W-1:0] split_pilot_i,
    input  logic                                       soft_reset_i,
    input  logic                                       soft_reset_sampled_i,
    input  logic                                       job_valid_i,
    input  sn_acq_job_t                                job_i,
    output logic                                       job_accept_o,
    output logic                                       job_refuse_o,
    output sn_acq_refuse_e                             refuse_code_o,
    input  logic                                       pop_i,
    output logic                                       accepted_o,
    output logic                                       has_work_o,
    output logic           [$clog2(ACQ_QUEUE_DEPTH):0] count_o,
    output sn_acq_job_t                                head_job_o,
    output logic           [        ACQ_DEFICIT_W-1:0] cost_o,
    output logic           [          FFT_INDEX_W+5:0] points_o
);

  localparam int unsigned QUEUE_W = $clog2(ACQ_QUEUE_DEPTH);

  // ---------------------------------------------------------------------------
  // Submission checks
  // ---------------------------------------------------------------------------
  function automatic sn_acq_refuse_e check(input sn_acq_job_t job, input logic full,
                                           input sn_part_e part,
                                           input logic [CODE_ADDR_W-1:0] split);
    sn_acq_job_t unused_job;
    unused_job = job;
    if (full) return REFUSE_FULL;
    if (32'(job.log2_points) < FFT_LOG2_MIN || 32'(job.log2_points) > FFT_LOG2_MAX) begin
      return REFUSE_SIZE;
    end
    if (job.coherent == '0 || 32'(job.coherent) > ACQ_BLOCKS_MAX || job.noncoherent == '0 ||
        (32'(job.noncoherent) << job.log2_points) > FFT_POINTS) begin
      return REFUSE_BLOCKS;
    end
    if (job.resample_rate[31:ACQ_RATE_MIN_MSB] == '0 || job.code_rate > 32'h8000_0000) begin
      return REFUSE_RATE;
    end
    if (job.doppler_bins == '0 || job.code_length == '0) return REFUSE_BINS;
    if (!sn_cs_region_ok(job.code_addr, CS_CHIP_W'(job.code_length), part, split)) begin
      return REFUSE_REGION;
    end
    return REFUSE_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  sn_acq_job_t    [ACQ_QUEUE_DEPTH-1:0] queue_q;
  logic           [        QUEUE_W-1:0] head_q;
  logic           [        QUEUE_W-1:0] tail_q;
  logic           [          QUEUE_W:0] count_q;
  sn_acq_job_t                          head_job_q;
  sn_acq_refuse_e                       verdict;
  logic           [    CODE_ADDR_W-1:0] code_split;

  assign code_split = job_i.code_pilot ? split_pilot_i : split_data_i;
  assign verdict = check(job_i, 32'(count_q) == ACQ_QUEUE_DEPTH, PART, code_split);
  assign accepted_o = job_valid_i && (verdict == REFUSE_NONE) && !soft_reset_i &&
                      !soft_reset_sampled_i;
  assign has_work_o = (count_q != '0) && !soft_reset_sampled_i;

  // The head job and its bin cost are registered, so the turn decision sees
  // no job multiplexer
  always_ff @(posedge clk_i) begin
    head_job_q <= queue_q[head_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      job_accept_o  <= 1'b0;
      job_refuse_o  <= 1'b0;
      refuse_code_o <= REFUSE_NONE;
    end else if (soft_reset_sampled_i || soft_reset_i) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      job_accept_o <= 1'b0;
      job_refuse_o <= 1'b0;
    end else begin
      job_accept_o <= job_valid_i && (verdict == REFUSE_NONE);
      job_refuse_o <= job_valid_i && (verdict != REFUSE_NONE);
      if (job_valid_i && verdict != REFUSE_NONE) begin
        refuse_code_o <= verdict;
      end
      if (job_valid_i && verdict == REFUSE_NONE) begin
        tail_q <= tail_q + QUEUE_W'(1);
      end
      if (pop_i) begin
        head_q <= head_q + QUEUE_W'(1);
      end
      count_q <= count_q + (QUEUE_W + 1)'(job_valid_i && verdict == REFUSE_NONE) -
                 (QUEUE_W + 1)'(pop_i);
    end
  end

  // The free tail slot takes every submission, so the wide write enable
  // does not wait for the checks. Only an accepted job moves the tail.
  always_ff @(posedge clk_i) begin
    if (job_valid_i && (32'(count_q) != ACQ_QUEUE_DEPTH)) begin
      queue_q[tail_q] <= job_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Head job cost
  // ---------------------------------------------------------------------------
  // A Doppler bin costs its transform points in units of 1,024
  always_ff @(posedge clk_i) begin
    cost_o   <= ACQ_DEFICIT_W'(32'(head_job_q.noncoherent) <<
                               (32'(head_job_q.log2_points) - FFT_LOG2_MIN));
    points_o <= (FFT_INDEX_W + 6)'(32'(head_job_q.coherent) * 32'(head_job_q.noncoherent))
                << head_job_q.log2_points;
  end

  assign count_o    = count_q;
  assign head_job_o = head_job_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(CountInRange, 32'(count_q) <= ACQ_QUEUE_DEPTH)

endmodule
