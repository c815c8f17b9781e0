// =============================================================================
// sn_reg_acq.sv : acquisition job registers of a page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_acq
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  sn_reg_req_t                          bus_req_i,
    output sn_reg_block_rsp_t                    block_o,
    input  logic                [ACQ_CLEARS-1:0] soft_reset_i,
    output logic                                 job_valid_o,
    output sn_acq_job_t                          job_o,
    input  logic                                 job_accept_i,
    input  logic                                 job_refuse_i,
    input  sn_acq_refuse_e                       refuse_code_i,
    input  sn_acq_part_status_t                  status_i
);

  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;

  // ---------------------------------------------------------------------------
  // Job fields
  // ---------------------------------------------------------------------------
  sn_acq_job_t job_q;
  logic        submit_q;
  logic        pending_q;
  logic        accepted_q;
  logic        refused_q;
  logic [31:0] accept_count_q;
  logic [31:0] refuse_count_q;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  sn_reg_addr_t addr;
  logic         hit;
  logic         mapped;
  logic [31:0]  rdata;
  logic         write;
  logic [31:0]  wdata;

  assign addr  = bus_req_i.addr;
  assign wdata = bus_req_i.wdata;
  assign hit   = (addr[AXIL_ADDR_W-1:8] == REG_ACQ_BLOCK[AXIL_ADDR_W-1:8]);

  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    case (addr)
      REG_ACQ_TAG:            rdata = 32'(job_q.tag);
      REG_ACQ_SNAPSHOT_LO:    rdata = {job_q.snapshot_addr[31:3], 3'b000};
      REG_ACQ_SNAPSHOT_HI:    rdata = 32'(job_q.snapshot_addr[AXI_ADDR_W-1:32]);
      REG_ACQ_SNAPSHOT_BEATS: rdata = 32'(job_q.snapshot_beats);
      REG_ACQ_CODE: begin
        rdata = {job_q.code_pilot, 2'b00, 29'(job_q.code_addr)};
      end
      REG_ACQ_CODE_LENGTH:    rdata = 32'(job_q.code_length);
      REG_ACQ_MODE: begin
        rdata = {
          11'h000,
          job_q.noncoherent,
          3'b000,
          job_q.coherent,
          job_q.log2_points,
          2'b00,
          job_q.signal
        };
      end
      REG_ACQ_CARRIER_RATE:   rdata = job_q.carrier_rate;
      REG_ACQ_RESAMPLE_RATE:  rdata = job_q.resample_rate;
      REG_ACQ_CODE_RATE:      rdata = job_q.code_rate;
      REG_ACQ_DOPPLER: begin
        rdata = {8'h00, job_q.doppler_step, 2'b00, job_q.doppler_first};
      end
      REG_ACQ_BINS:           rdata = 32'(job_q.doppler_bins);
      REG_ACQ_THRESHOLD:      rdata = job_q.threshold;
      REG_ACQ_SUBMIT:         rdata = '0;
      REG_ACQ_STATUS: begin
        rdata = {
          17'h00000,
          refuse_code_i,
          1'b0,
          refused_q,
          accepted_q,
          pending_q,
          3'b000,
          status_i.active,
          1'b0,
          status_i.queued
        };
      end
      REG_ACQ_ACCEPTED:       rdata = accept_count_q;
      REG_ACQ_REFUSED:        rdata = refuse_count_q;
      REG_ACQ_BINS_SERVED:    rdata = status_i.bins_served;
      REG_ACQ_JOBS_DONE:      rdata = status_i.jobs_done;
      default:                mapped = 1'b0;
    endcase
  end

  assign block_o.hit    = hit;
  assign block_o.mapped = mapped;
  assign block_o.rdata  = rdata;

  // Read-only words ignore writes, as elsewhere on the page
  assign write = bus_req_i.valid && bus_req_i.write && bus_req_i.full_strobe && hit && mapped;

  // ---------------------------------------------------------------------------
  // Field update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else begin
      if (write) begin
        case (addr)
          REG_ACQ_TAG:            job_q.tag <= wdata[15:0];
          REG_ACQ_SNAPSHOT_LO:    job_q.snapshot_addr[31:0] <= {wdata[31:3], 3'b000};
          REG_ACQ_SNAPSHOT_HI:    job_q.snapshot_addr[AXI_ADDR_W-1:32] <= wdata[ADDR_HI_W-1:0];
          REG_ACQ_SNAPSHOT_BEATS: job_q.snapshot_beats <= wdata[23:0];
          REG_ACQ_CODE: begin
            job_q.code_pilot <= wdata[31];
            job_q.code_addr  <= wdata[CODE_ADDR_W-1:0];
          end
          REG_ACQ_CODE_LENGTH:    job_q.code_length <= wdata[13:0];
          REG_ACQ_MODE: begin
            job_q.signal      <= sn_acq_signal_e'(wdata[1:0]);
            job_q.log2_points <= wdata[7:4];
            job_q.coherent    <= wdata[12:8];
            job_q.noncoherent <= wdata[20:16];
          end
          REG_ACQ_CARRIER_RATE:   job_q.carrier_rate <= wdata;
          REG_ACQ_RESAMPLE_RATE:  job_q.resample_rate <= wdata;
          REG_ACQ_CODE_RATE:      job_q.code_rate <= wdata;
          REG_ACQ_DOPPLER: begin
            job_q.doppler_first <= wdata[13:0];
            job_q.doppler_step  <= wdata[23:16];
          end
          REG_ACQ_BINS:           job_q.doppler_bins <= wdata[ACQ_BINS_W-1:0];
          REG_ACQ_THRESHOLD:      job_q.threshold <= wdata;
          default:                ;
        endcase
      end

      // The soft reset clears the fields in three groups, each by its own copy
      if (soft_reset_i[0]) begin
        job_q.tag            <= '0;
        job_q.snapshot_addr  <= '0;
        job_q.snapshot_beats <= '0;
      end
      if (soft_reset_i[1]) begin
        job_q.signal        <= sn_acq_signal_e'(0);
        job_q.log2_points   <= '0;
        job_q.carrier_rate  <= '0;
        job_q.resample_rate <= '0;
        job_q.code_rate     <= '0;
        job_q.doppler_first <= '0;
        job_q.doppler_step  <= '0;
        job_q.doppler_bins  <= '0;
        job_q.coherent      <= '0;
        job_q.noncoherent   <= '0;
      end
      if (soft_reset_i[2]) begin
        job_q.code_pilot  <= '0;
        job_q.code_addr   <= '0;
        job_q.code_length <= '0;
        job_q.threshold   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Submission and answer
  // ---------------------------------------------------------------------------
  // The job fields drive the engine directly. No field can be written in the
  // clock of the submission, because the port takes nothing until the write
  // response of the submission has been accepted.
  logic submit;

  assign submit = write && !soft_reset_i[2] && (addr == REG_ACQ_SUBMIT) && wdata[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      submit_q       <= 1'b0;
      pending_q      <= 1'b0;
      accepted_q     <= 1'b0;
      refused_q      <= 1'b0;
      accept_count_q <= '0;
      refuse_count_q <= '0;
    end else if (soft_reset_i[2]) begin
      submit_q       <= 1'b0;
      pending_q      <= 1'b0;
      accepted_q     <= 1'b0;
      refused_q      <= 1'b0;
      accept_count_q <= '0;
      refuse_count_q <= '0;
    end else begin
      submit_q <= submit;
      if (submit) begin
        pending_q  <= 1'b1;
        accepted_q <= 1'b0;
        refused_q  <= 1'b0;
      end else if (job_accept_i || job_refuse_i) begin
        pending_q  <= 1'b0;
        accepted_q <= job_accept_i;
        refused_q  <= job_refuse_i;
      end
      if (job_accept_i && !(&accept_count_q)) begin
        accept_count_q <= accept_count_q + 32'd1;
      end
      if (job_refuse_i && !(&refuse_count_q)) begin
        refuse_count_q <= refuse_count_q + 32'd1;
      end
    end
  end

  assign job_valid_o = submit_q;
  assign job_o       = job_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(NoSubmitInSoftReset, soft_reset_i[2] |=> !job_valid_o)
  `SN_ASSERT(AnswerFollowsSubmit, (job_accept_i || job_refuse_i) |-> pending_q || soft_reset_i[2])
  `SN_ASSERT(ClearCopiesEqual, (soft_reset_i == '0) || (&soft_reset_i))
  `SN_ASSERT(OneAnswer, !(job_accept_i && job_refuse_i))
  `SN_ASSERT(NoWriteWhileSubmitting, job_valid_o |-> !write)
  `SN_ASSERT_KNOWN(SubmitKnown, job_valid_o)

endmodule
