// =============================================================================
// tb_sn_acq.sv : acquisition engine with memory and code SRAM models
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_acq;

  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_acq_pkg::*;
  import sn_tb_pkg::*;

  localparam longint unsigned SNAPSHOT_BASE = 64'h10_0000;
  localparam int unsigned     CODE_FRAME    = CS_FRAME;
  localparam int unsigned     NO_RECORD     = 7;
  localparam int unsigned     REFUSED       = 8;

  logic                        clk;
  logic                        rst_n;
  sn_lock_cfg_t                lock;
  logic                [1:0]   soft_reset;
  logic                [1:0]   job_valid;
  sn_acq_job_t         [1:0]   job;
  logic                [1:0]   job_accept;
  logic                [1:0]   job_refuse;
  sn_acq_refuse_e      [1:0]   refuse_code;
  sn_acq_part_status_t [1:0]   status;
  sn_acq_rd_req_t              rd_req;
  logic                        rd_ready;
  sn_acq_rd_rsp_t              rd_rsp;
  sn_cs_acq_req_t              code_req;
  sn_cs_acq_rsp_t              code_rsp;
  sn_record_t          [1:0]   peak;
  logic                [1:0]   peak_ready;
  logic                [1:0]   done;
  logic                [1:0]   bin_done;
  logic                [1:0]   soft_reset_idle;

  sn_acq u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .lock_i           (lock),
      .soft_reset_i     (soft_reset),
      .job_valid_i      (job_valid),
      .job_i            (job),
      .job_accept_o     (job_accept),
      .job_refuse_o     (job_refuse),
      .refuse_code_o    (refuse_code),
      .status_o         (status),
      .rd_req_o         (rd_req),
      .rd_ready_i       (rd_ready),
      .rd_rsp_i         (rd_rsp),
      .code_req_o       (code_req),
      .code_rsp_i       (code_rsp),
      .peak_o           (peak),
      .peak_ready_i     (peak_ready),
      .done_o           (done),
      .bin_done_o       (bin_done),
      .soft_reset_idle_o(soft_reset_idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint unsigned cycles;
  always @(posedge clk) cycles <= cycles + 1;

  // ---------------------------------------------------------------------------
  // Scenario files
  // ---------------------------------------------------------------------------
  logic [63:0]  snapshot[$];
  logic [63:0]  code_words[int unsigned];
  sn_acq_job_t  jobs[$];
  sn_part_e     job_parts[$];
  real          truth_delay;
  real          truth_doppler;
  int unsigned  expected_status[$];
  logic [63:0]  expected_noise[$];
  logic [63:0]  expected_peaks[$];

  task automatic load(string folder);
    int          file;
    logic [63:0] word;
    int unsigned part;
    int unsigned fields[17];
    file = $fopen({folder, "/snapshot.txt"}, "r");
    if (file == 0) $fatal(1, "no snapshot.txt in %s", folder);
    while ($fscanf(file, "%h\n", word) == 1) snapshot.push_back(word);
    $fclose(file);
    // Code words load from address 0 on, and a line @A moves on to word A
    file = $fopen({folder, "/code.txt"}, "r");
    if (file == 0) $fatal(1, "no code.txt in %s", folder);
    begin
      int unsigned address;
      string       line;
      address = 0;
      while ($fgets(line, file) != 0) begin
        if (line.len() > 1 && line[0] == "@") begin
          if ($sscanf(line.substr(1, line.len() - 1), "%h", address) != 1) begin
            $fatal(1, "code.txt: bad line %s", line);
          end
        end else if ($sscanf(line, "%h", word) == 1) begin
          code_words[address] = word;
          address++;
        end
      end
    end
    $fclose(file);
    file = $fopen({folder, "/jobs.txt"}, "r");
    if (file == 0) $fatal(1, "no jobs.txt in %s", folder);
    while ($fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", part,
                   fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[6],
                   fields[7], fields[8], fields[9], fields[10], fields[11], fields[12],
                   fields[13], fields[14], fields[15], fields[16]) == 18) begin
      sn_acq_job_t item;
      item.tag            = 16'(fields[0]);
      item.snapshot_addr  = AXI_ADDR_W'(fields[1]);
      item.snapshot_beats = 24'(fields[2]);
      item.code_pilot     = fields[3][0];
      item.code_addr      = CODE_ADDR_W'(fields[4]);
      item.code_length    = 14'(fields[5]);
      item.signal         = sn_acq_signal_e'(fields[6][1:0]);
      item.log2_points    = 4'(fields[7]);
      item.carrier_rate   = fields[8];
      item.resample_rate  = fields[9];
      item.code_rate      = fields[10];
      item.doppler_first  = 14'(fields[11]);
      item.doppler_step   = 8'(fields[12]);
      item.doppler_bins   = ACQ_BINS_W'(fields[13]);
      item.coherent       = 5'(fields[14]);
      item.noncoherent    = 5'(fields[15]);
      item.threshold      = fields[16];
      jobs.push_back(item);
      job_parts.push_back(sn_part_e'(part[0]));
    end
    $fclose(file);
    file = $fopen({folder, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "no expect.txt in %s", folder);
    foreach (jobs[j]) begin
      int unsigned status;
      logic [63:0] noise;
      logic [63:0] peak_words[ACQ_PEAKS];
      if ($fscanf(file, "%h %h %h %h %h %h\n", status, noise, peak_words[0], peak_words[1],
                  peak_words[2], peak_words[3]) != 6) begin
        $fatal(1, "short expect.txt");
      end
      expected_status.push_back(status);
      expected_noise.push_back(noise);
      for (int i = 0; i < ACQ_PEAKS; i++) expected_peaks.push_back(peak_words[i]);
    end
    $fclose(file);
    file = $fopen({folder, "/splits.txt"}, "r");
    if (file != 0) begin
      int          j;
      int unsigned data;
      int unsigned pilot;
      while ($fscanf(file, "%d %d %d\n", j, data, pilot) == 3) begin
        moved_data[j]  = data;
        moved_pilot[j] = pilot;
      end
      $fclose(file);
    end
    file = $fopen({folder, "/frames.txt"}, "r");
    if (file != 0) begin
      int          j;
      int unsigned frame;
      while ($fscanf(file, "%d %d\n", j, frame) == 2) job_frame[j] = frame;
      $fclose(file);
    end
    file = $fopen({folder, "/truth.txt"}, "r");
    if (file == 0 || $fscanf(file, "%f %f\n", truth_delay, truth_doppler) != 2) begin
      $fatal(1, "no truth.txt in %s", folder);
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  // Bursts are taken with random backpressure and answered in order after a
  // random latency, with random gaps between beats. As in the DMA read engine,
  // a burst is decided in the clock after it is taken, and one decided while
  // its partition is in soft reset is refused and answered with error beats.
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned due;
    sn_part_e        part;
    logic            refused;
  } burst_t;

  burst_t          bursts[$];
  burst_t          taken_burst;
  logic            taken_q = 1'b0;
  int unsigned     ready_permille;
  int unsigned     beat_index;
  sn_part_e        rsp_part;
  int unsigned     refused_bursts[2];

  always @(posedge clk) begin
    rd_ready <= rst_n && ($urandom_range(999) < ready_permille);
  end

  function automatic logic bursts_open(sn_part_e part);
    if (taken_q && taken_burst.part == part) return 1'b1;
    foreach (bursts[i]) if (bursts[i].part == part) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    rd_rsp.valid <= 1'b0;
    rd_rsp.last  <= 1'b0;
    rd_rsp.error <= 1'b0;
    rd_rsp.data  <= '0;
    if (taken_q) begin
      taken_burst.refused = soft_reset[taken_burst.part];
      if (taken_burst.refused) refused_bursts[taken_burst.part]++;
      bursts.push_back(taken_burst);
    end
    taken_q = rst_n && rd_req.valid && rd_ready;
    if (taken_q) begin
      if (32'(rd_req.addr[11:0]) + 8 * (32'(rd_req.len) + 1) > 4096) begin
        $error("burst at %h crosses a 4 KB page", rd_req.addr);
      end
      taken_burst = '{addr: rd_req.addr, beats: 32'(rd_req.len) + 1,
                      due: cycles + $urandom_range(30, 8), part: rd_req.part, refused: 1'b0};
    end
    if (bursts.size() != 0 && (bursts[0].refused || (cycles >= bursts[0].due &&
                                                     $urandom_range(9) != 0))) begin
      longint unsigned beat;
      beat = (bursts[0].addr - SNAPSHOT_BASE) / 8 + beat_index;
      rsp_part     <= bursts[0].part;
      rd_rsp.valid <= 1'b1;
      rd_rsp.data  <= (beat < snapshot.size() && !bursts[0].refused) ? snapshot[beat] : '0;
      rd_rsp.error <= (bursts[0].addr < SNAPSHOT_BASE) || (beat >= snapshot.size()) ||
                      bursts[0].refused;
      rd_rsp.last  <= (beat_index + 1 == bursts[0].beats);
      if (beat_index + 1 == bursts[0].beats) begin
        beat_index = 0;
        void'(bursts.pop_front());
      end else begin
        beat_index++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code SRAM acquisition slot
  // ---------------------------------------------------------------------------
  // The slot counter is 0 in the first clock after reset, and the acquisition
  // slot is the last of the frame. A request is accepted in the first
  // acquisition slot after it has been present for one clock, and its region
  // is checked against the split of the clock before that slot. A read errs
  // outside the SRAM or outside the region of its partition, and then returns
  // zeros. A test can lengthen the frame with code_frame to widen the wait.
  int unsigned            slot;
  int unsigned            code_frame = CODE_FRAME;
  logic                   code_present_q;
  logic                   code_fails_q;
  logic [1:0]             code_pending;
  logic [CODE_ADDR_W-1:0] code_addr_q [2];
  sn_part_e               code_part_q [2];
  logic [1:0]             code_error_q;

  function automatic logic code_read_fails(sn_cs_acq_req_t request);
    logic [CODE_ADDR_W-1:0] split;
    split = request.pilot ? lock.code_split_pilot : lock.code_split_data;
    if (32'(request.addr) >= CODE_WORDS) return 1'b1;
    return (request.part == PART_A) ? (request.addr >= split) : (request.addr < split);
  endfunction

  always @(posedge clk) begin
    slot           <= rst_n ? (slot + 1) % code_frame : 0;
    code_present_q <= rst_n && code_req.valid && !code_rsp.ready;
    code_fails_q   <= code_read_fails(code_req);
  end

  always @(posedge clk) begin
    code_pending   <= {code_pending[0], code_rsp.ready};
    code_addr_q[0] <= code_req.addr;
    code_addr_q[1] <= code_addr_q[0];
    code_part_q[0] <= code_req.part;
    code_part_q[1] <= code_part_q[0];
    code_error_q   <= {code_error_q[0], code_fails_q};
  end

  // One process drives every field, so no field is cleared by another's update
  always_comb begin
    code_rsp        = '0;
    code_rsp.ready  = rst_n && code_req.valid && code_present_q && (slot == code_frame - 1);
    code_rsp.rvalid = code_pending[1];
    code_rsp.error  = code_pending[1] && code_error_q[1];
    code_rsp.rdata  = (code_error_q[1] || !code_words.exists(32'(code_addr_q[1]))) ? '0 :
                      code_words[32'(code_addr_q[1])];
  end

  // Request held until ready, and no read of p left when p is reported idle
  logic           code_held_q = 1'b0;
  sn_cs_acq_req_t code_req_q;
  int unsigned    code_drops = 0;
  int unsigned    code_idle_faults = 0;

  function automatic logic code_read_owed(sn_part_e part);
    return (code_req.valid && code_req.part == part) ||
           (code_pending[0] && code_part_q[0] == part) ||
           (code_pending[1] && code_part_q[1] == part);
  endfunction

  always @(negedge clk) begin
    if (rst_n && code_held_q && !(code_req.valid && code_req == code_req_q)) begin
      code_drops++;
      errors++;
      $error("cycle %0d: code read of %0d at %0d dropped or changed before ready (now valid %0d part %0d addr %0d)",
             cycles, code_req_q.part, code_req_q.addr, code_req.valid, code_req.part,
             code_req.addr);
    end
    for (int p = 0; p < 2; p++) begin
      if (rst_n && soft_reset_idle[p] && code_read_owed(sn_part_e'(p))) begin
        code_idle_faults++;
        errors++;
        $error("cycle %0d: partition %0d reported idle with a code read owed", cycles, p);
      end
    end
    code_held_q = rst_n && code_req.valid && !code_rsp.ready;
    code_req_q  = code_req;
  end

  // Every accepted read with the clock and slot in which its request was
  // first presented, and its answer's error flag. Answers come in order.
  typedef struct {
    longint unsigned presented;
    int unsigned     slot;
    sn_part_e        part;
    logic            pilot;
    int unsigned     addr;
    logic            error;
  } code_read_t;

  code_read_t      code_reads[$];
  int unsigned     code_answers = 0;
  longint unsigned code_presented;
  int unsigned     code_presented_slot;
  int unsigned     presented_phase[];

  always @(posedge clk) begin
    if (rst_n && code_req.valid && !code_present_q) begin
      code_presented      = cycles;
      code_presented_slot = slot;
      if (slot < presented_phase.size()) presented_phase[slot]++;
    end
    if (rst_n && code_rsp.ready) begin
      code_reads.push_back('{presented: code_presented, slot: code_presented_slot,
                             part: code_req.part, pilot: code_req.pilot,
                             addr: 32'(code_req.addr), error: 1'b0});
    end
    if (rst_n && code_rsp.rvalid) begin
      if (code_answers < code_reads.size()) code_reads[code_answers].error = code_rsp.error;
      code_answers++;
    end
  end

  // ---------------------------------------------------------------------------
  // Records and bins
  // ---------------------------------------------------------------------------
  int unsigned     record_permille;
  logic [RECORD_W-1:0] records[2][$];
  longint unsigned record_cycle[2][$];
  longint unsigned bin_cycle[2][$];
  int unsigned     bins_seen[2];

  // B's records can be held back, so that a record of B waits
  logic hold_records_b = 1'b0;

  // Clock of the last submission of each partition
  longint unsigned valid_cycle[2];

  always @(posedge clk) begin
    peak_ready <= {2{rst_n}} & {($urandom_range(999) < record_permille) && !hold_records_b,
                                ($urandom_range(999) < record_permille)};
  end

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && job_valid[p]) valid_cycle[p] = cycles;
      if (rst_n && peak[p].valid && peak_ready[p]) begin
        if (peak[p].cls != CLASS_PEAK || peak[p].part != sn_part_e'(p)) begin
          $error("record of partition %0d has class %0d part %0d", p, peak[p].cls, peak[p].part);
        end
        records[p].push_back(peak[p].data);
        record_cycle[p].push_back(cycles);
      end
      if (rst_n && bin_done[p]) begin
        bins_seen[p]++;
        bin_cycle[p].push_back(cycles);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job submission
  // ---------------------------------------------------------------------------
  longint unsigned submit_cycle[2][$];

  int unsigned jobs_to_submit[$];

  task automatic submit_all();
    jobs_to_submit = {};
    foreach (jobs[j]) jobs_to_submit.push_back(j);
    submit_some();
  endtask

  // Expected status REFUSED + c is a refusal with code c. After job
  // split_job is accepted, the data code split moves to split_after, and
  // after each job named in splits.txt both splits move to its values.
  int          split_job;
  int unsigned split_after;
  int unsigned moved_data[int];
  int unsigned moved_pilot[int];
  longint unsigned job_submit_cycle[int];

  // Reason of the last refusal of each partition, which an acceptance keeps
  sn_acq_refuse_e last_refusal[2] = '{REFUSE_NONE, REFUSE_NONE};

  task automatic submit_some();
    foreach (jobs_to_submit[i]) begin
      int p;
      int j;
      j = jobs_to_submit[i];
      p = int'(job_parts[j]);
      forever begin
        job_valid[p] <= 1'b1;
        job[p]       <= jobs[j];
        @(posedge clk);
        job_valid[p] <= 1'b0;
        @(posedge clk);
        if (expected_status[j] >= REFUSED) break;
        if (job_accept[p]) begin
          if (refuse_code[p] != last_refusal[p]) begin
            errors++;
            $error("job %0d accepted with refusal code %0d, the last refusal had code %0d", j,
                   refuse_code[p], last_refusal[p]);
          end
          break;
        end
        if (!job_refuse[p] || refuse_code[p] != REFUSE_FULL) begin
          $fatal(1, "job %0d refused with code %0d", j, refuse_code[p]);
        end
        last_refusal[p] = REFUSE_FULL;
        repeat (100) @(posedge clk);
      end
      if (expected_status[j] >= REFUSED) begin
        last_refusal[p] = sn_acq_refuse_e'(expected_status[j] - REFUSED);
        if (!job_refuse[p] || job_accept[p] || 32'(refuse_code[p]) != expected_status[j] - REFUSED) begin
          errors++;
          $error("job %0d: accept %0d refuse %0d code %0d, model refuses with code %0d", j,
                 job_accept[p], job_refuse[p], refuse_code[p], expected_status[j] - REFUSED);
        end else begin
          $display("job %0d refused with code %0d as the model", j, refuse_code[p]);
        end
        continue;
      end
      submit_cycle[p].push_back(cycles);
      job_submit_cycle[j] = valid_cycle[p];
      if (j == split_job) begin
        lock.code_split_data <= CODE_ADDR_W'(split_after);
        $display("data code split moved to %0d after job %0d", split_after, j);
      end
      if (moved_data.exists(j)) begin
        lock.code_split_data  <= CODE_ADDR_W'(moved_data[j]);
        lock.code_split_pilot <= CODE_ADDR_W'(moved_pilot[j]);
        $display("code splits moved to %0d (data) and %0d (pilot) after job %0d", moved_data[j],
                 moved_pilot[j], j);
      end
    end
  endtask

  // Each job waits for the record of the job before it, so that the next
  // job is copied while the previous job's counts are still held. A job named
  // in frames.txt runs in its own code SRAM frame, which changes only while
  // no code read is presented or owed.
  int unsigned job_frame[int];
  int unsigned job_code_frame[int];

  task automatic submit_in_turn();
    foreach (jobs[j]) begin
      int          p;
      int unsigned seen;
      p    = int'(job_parts[j]);
      seen = records[p].size();
      if (job_frame.exists(j) && job_frame[j] != code_frame) begin
        while (code_req.valid || code_pending != 0) @(posedge clk);
        code_frame = job_frame[j];
        $display("code SRAM frame of %0d clocks from job %0d", code_frame, j);
      end
      job_code_frame[j] = code_frame;
      jobs_to_submit = '{j};
      submit_some();
      while (records[p].size() == seen) @(posedge clk);
      $display("job %0d of partition %0d with %0d groups: record at cycle %0d", j, p,
               jobs[j].noncoherent, cycles);
    end
  endtask

  // B is soft reset in a bin of its first job after the first of its two
  // groups has reached the power stage, and the jobs of one group follow
  task automatic submit_group_reset();
    jobs_to_submit = '{0};
    submit_some();
    while (!(b_in("ST_BINS") && status[1].bins_served >= 2 &&
             u_dut.u_datapath.u_power.group_q == 5'd1)) begin
      @(posedge clk);
    end
    $display("soft reset of B at cycle %0d in group 1, %0d bins of B served", cycles,
             status[1].bins_served);
    soft_reset[1] <= 1'b1;
    repeat (16) @(posedge clk);
    soft_reset[1] <= 1'b0;
    @(posedge clk);
    while (!soft_reset_idle[1]) @(posedge clk);
    for (int j = 1; j < jobs.size(); j++) begin
      int          p;
      int unsigned seen;
      p    = int'(job_parts[j]);
      seen = records[p].size();
      jobs_to_submit = '{j};
      submit_some();
      while (records[p].size() == seen) @(posedge clk);
    end
  endtask

  // B is soft reset while its first job is in its bins, in the replica or
  // signal part of its prologue, in the flush after its prologue or after a
  // turn of bins, or while its record waits, and its second job waits. B then
  // gets one more job, and A's error jobs follow.
  string reset_in;

  function automatic logic b_in(string state);
    return status[1].active && u_dut.part_q == PART_B && u_dut.state_q.name() == state;
  endfunction

  task automatic submit_reset();
    hold_records_b <= (reset_in == "record");
    jobs_to_submit = '{0, 1, 2};
    submit_some();
    if (reset_in == "prologue") begin
      while (!(status[1].active && status[1].bins_served == 0 && u_dut.signal_phase_q)) begin
        @(posedge clk);
      end
    end else if (reset_in == "replica") begin
      int unsigned points;
      points = 0;
      while (points < 256) begin
        @(posedge clk);
        if (b_in("ST_PROLOGUE") && !u_dut.signal_phase_q && u_dut.fft_valid) points++;
      end
    end else if (reset_in == "prologue_flush") begin
      while (!b_in("ST_PROLOGUE_FLUSH")) @(posedge clk);
    end else if (reset_in == "turn_end") begin
      while (!(b_in("ST_BINS_FLUSH") && status[1].bins_served >= 5)) @(posedge clk);
    end else if (reset_in == "record") begin
      while (!(b_in("ST_RECORD") && peak[1].valid)) @(posedge clk);
      repeat (8) @(posedge clk);
    end else begin
      while (!(status[1].active && status[1].bins_served >= 5)) @(posedge clk);
    end
    $display("soft reset of B at cycle %0d, %0d bins of B served", cycles,
             status[1].bins_served);
    soft_reset[1] <= 1'b1;
    repeat (16) @(posedge clk);
    soft_reset[1]  <= 1'b0;
    hold_records_b <= 1'b0;
    @(posedge clk);
    while (!soft_reset_idle[1]) @(posedge clk);
    jobs_to_submit = '{3, 4, 5};
    submit_some();
  endtask

  // ---------------------------------------------------------------------------
  // Soft reset bound
  // ---------------------------------------------------------------------------
  // From the first clock of a soft reset of p, the engine must report p idle
  // within D = M x 2^n + 2^(n+1) + 64 clocks for a job of p in service (64
  // with none), or in the second clock after the last beat owed to p if that
  // is later, and never while a burst of p is still open.
  localparam int unsigned DRAIN_MARGIN = 64;

  logic [1:0]      reset_seen_q = '0;
  logic [1:0]      reset_timing = '0;
  longint unsigned reset_start[2];
  longint unsigned reset_last_beat[2];
  longint unsigned reset_drain[2];
  longint unsigned reset_idle_clocks[2];
  longint unsigned reset_worst_clocks[2] = '{0, 0};
  int unsigned     resets_timed[2] = '{0, 0};

  function automatic longint unsigned drain_bound(int p);
    if (!(status[p].active && u_dut.part_q == sn_part_e'(p))) return DRAIN_MARGIN;
    return longint'(u_dut.job_q.noncoherent) * (64'd1 << u_dut.job_q.log2_points) +
           (64'd2 << u_dut.job_q.log2_points) + DRAIN_MARGIN;
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && soft_reset[p] && !reset_seen_q[p]) begin
        reset_timing[p]    = 1'b1;
        reset_start[p]     = cycles;
        reset_last_beat[p] = cycles;
        reset_drain[p]     = drain_bound(p);
      end
      if (reset_timing[p] && rd_rsp.valid && rsp_part == sn_part_e'(p)) begin
        reset_last_beat[p] = cycles;
      end
      if (reset_timing[p] && soft_reset_idle[p] && cycles > reset_start[p]) begin
        longint unsigned limit;
        reset_timing[p]       = 1'b0;
        reset_idle_clocks[p]  = cycles - reset_start[p];
        limit                 = reset_start[p] + reset_drain[p];
        if (reset_last_beat[p] + 2 > limit) limit = reset_last_beat[p] + 2;
        resets_timed[p]++;
        if (reset_idle_clocks[p] > reset_worst_clocks[p]) begin
          reset_worst_clocks[p] = reset_idle_clocks[p];
        end
        if (cycles > limit) begin
          errors++;
          $error("soft reset of %0d at cycle %0d: idle after %0d clocks, bound %0d (drain %0d, last beat at %0d)",
                 p, reset_start[p], reset_idle_clocks[p], limit - reset_start[p], reset_drain[p],
                 reset_last_beat[p] - reset_start[p]);
        end
        if (bursts_open(sn_part_e'(p))) begin
          errors++;
          $error("soft reset of %0d at cycle %0d: idle with a burst of %0d open", p,
                 reset_start[p], p);
        end
      end
      reset_seen_q[p] = soft_reset[p];
    end
  end

  // One partition is soft reset at successive clocks across the snapshot
  // reads of its job while the other partition's job waits. The reset is held
  // as the register unit holds it, for two clocks at least and until both the
  // engine and the read model report the partition idle. The waiting job must
  // then write the record of the model. Trials alternate between A and B,
  // and each pass ends with the first reset placed after the victim's reads.
  int unsigned reset_stride;
  int unsigned reset_trials_max;

  task automatic wait_negedges(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic submit_one(int j);
    int p;
    p = int'(job_parts[j]);
    @(negedge clk);
    job_valid[p] <= 1'b1;
    job[p]       <= jobs[j];
    @(negedge clk);
    job_valid[p] <= 1'b0;
    if (!job_accept[p]) $fatal(1, "job %0d was not accepted", j);
  endtask

  // Pass 0 places the reset every reset_stride clocks from the victim's first
  // read request, and pass 1 in the clock in which the victim presents each of
  // its read requests in turn.
  function automatic logic reading(int victim);
    return status[victim].active && u_dut.part_q == sn_part_e'(victim) &&
           (u_dut.state_q.name() == "ST_PROLOGUE" || !u_dut.u_datapath.reader_idle);
  endfunction

  task automatic reset_across_reads();
    int unsigned in_flight;
    int unsigned held;
    int unsigned refused_before[2];
    int unsigned trials;
    in_flight      = 0;
    held           = 0;
    refused_before = refused_bursts;
    trials         = 0;
    for (int pass = 0; pass < 2; pass++) begin
      bit          done[2];
      int unsigned trial;
      done  = '{1'b0, 1'b0};
      trial = 0;
      while (!(done[0] && done[1]) && trial < reset_trials_max) begin
        int              victim;
        int              other;
        int              victim_job;
        int              other_job;
        int unsigned     offset;
        int unsigned     records_before;
        int unsigned     victim_records;
        longint unsigned idle_cycle;
        logic [RECORD_W-1:0] record;
        victim     = trial % 2;
        other      = 1 - victim;
        victim_job = 2 * victim;
        other_job  = victim_job + 1;
        offset     = (pass == 0) ? (trial / 2) * reset_stride : trial / 2;
        trial++;
        if (done[victim]) continue;
        trials++;

        // Victim served first, the other partition's job queued behind it
        while (status[0].active || status[1].active || status[0].queued != 0 ||
               status[1].queued != 0) @(negedge clk);
        records_before = records[other].size();
        victim_records = records[victim].size();
        submit_one(victim_job);
        while (!status[victim].active) @(negedge clk);
        submit_one(other_job);
        if (pass == 0) begin
          while (!(rd_req.valid && rd_req.part == sn_part_e'(victim))) @(negedge clk);
          wait_negedges(offset);
          done[victim] = !reading(victim);
        end else begin
          int unsigned presented;
          logic        valid_before;
          presented    = 0;
          valid_before = 1'b0;
          while (presented <= offset && !done[victim]) begin
            @(negedge clk);
            if (rd_req.valid && !valid_before && rd_req.part == sn_part_e'(victim)) presented++;
            valid_before = rd_req.valid;
            done[victim] = !reading(victim);
          end
        end

        // Soft reset of the victim
        if (bursts_open(sn_part_e'(victim))) in_flight++;
        if (rd_req.valid && !rd_ready && rd_req.part == sn_part_e'(victim)) held++;
        soft_reset[victim] <= 1'b1;
        wait_negedges(1);
        while (!(soft_reset_idle[victim] && !bursts_open(sn_part_e'(victim)))) @(negedge clk);
        idle_cycle = cycles;
        wait_negedges(1);
        soft_reset[victim] <= 1'b0;

        // The other partition's record
        while (records[other].size() == records_before) begin
          @(negedge clk);
          if (cycles > idle_cycle + 200000) $fatal(1, "trial %0d: no record of %0d", trial, other);
        end
        record = records[other][records_before];
        check_record(other_job, record);
        if (records[victim].size() != victim_records) begin
          errors++;
          $error("pass %0d trial %0d: the reset job of %0d wrote a record", pass, trial, victim);
        end
        if (trial % 64 == 1 || done[victim]) begin
          $display("pass %0d trial %0d: reset of %0d at offset %0d, idle after %0d clocks", pass,
                   trial, victim, offset, reset_idle_clocks[victim]);
        end
      end
      if (!(done[0] && done[1])) begin
        errors++;
        $error("pass %0d stopped after %0d trials before the end of the reads", pass, trial);
      end
    end
    $display("%0d trials: %0d resets with a burst of the victim open, %0d with a request held, %0d and %0d bursts refused",
             trials, in_flight, held, refused_bursts[0] - refused_before[0],
             refused_bursts[1] - refused_before[1]);
    if (in_flight == 0 || held == 0 || refused_bursts[0] == refused_before[0] ||
        refused_bursts[1] == refused_before[1]) begin
      errors++;
      $error("sweep missed a case: burst open, request held or burst refused");
    end
  endtask

  // One partition is soft reset at successive clocks from the first code read
  // of its job, which waits for a long code slot, while the other partition's
  // job is submitted behind it. Each pass ends with the first reset placed
  // after the read was answered. The resets must meet a request presented and
  // not yet ready and an answer on its way, and the other job's record must be
  // the model's.
  int unsigned code_resets_held;
  int unsigned code_resets_answer;
  int unsigned code_held_in_abort = 0;

  always @(negedge clk) begin
    if (rst_n && code_req.valid && u_dut.state_q.name() == "ST_ABORT") code_held_in_abort++;
  end

  task automatic reset_across_code_reads();
    bit          done[2];
    int unsigned trial;
    code_resets_held   = 0;
    code_resets_answer = 0;
    done               = '{1'b0, 1'b0};
    trial              = 0;
    while (!(done[0] && done[1]) && trial < reset_trials_max) begin
      int                  victim;
      int                  other;
      int unsigned         offset;
      int unsigned         records_before;
      int unsigned         victim_records;
      logic                answered;
      logic [RECORD_W-1:0] record;
      victim = trial % 2;
      other  = 1 - victim;
      offset = trial / 2;
      trial++;
      if (done[victim]) continue;

      // Victim served first, the other job submitted once it is active
      while (status[0].active || status[1].active || status[0].queued != 0 ||
             status[1].queued != 0) @(negedge clk);
      records_before = records[other].size();
      victim_records = records[victim].size();
      fork
        submit_one(2 * victim);
        begin
          while (!status[victim].active) @(negedge clk);
          submit_one(2 * victim + 1);
        end
      join_none
      while (!(code_req.valid && code_req.part == sn_part_e'(victim))) @(negedge clk);
      answered = 1'b0;
      for (int unsigned k = 0; k < offset; k++) begin
        @(negedge clk);
        if (code_rsp.rvalid) answered = 1'b1;
      end
      done[victim] = answered;

      // Soft reset of the victim
      if (code_req.valid && !code_rsp.ready && code_req.part == sn_part_e'(victim)) begin
        code_resets_held++;
      end else if (code_pending != '0) begin
        code_resets_answer++;
      end
      soft_reset[victim] <= 1'b1;
      wait_negedges(2);
      while (!(soft_reset_idle[victim] && !bursts_open(sn_part_e'(victim)))) @(negedge clk);
      wait_negedges(1);
      soft_reset[victim] <= 1'b0;
      wait fork;

      // The other partition's record
      while (records[other].size() == records_before) begin
        @(negedge clk);
        if (cycles > reset_start[victim] + 200000) begin
          $fatal(1, "trial %0d: no record of %0d", trial, other);
        end
      end
      record = records[other][records_before];
      check_record(2 * victim + 1, record);
      if (records[victim].size() != victim_records) begin
        errors++;
        $error("trial %0d: the reset job of %0d wrote a record", trial, victim);
      end
      if (trial % 16 == 1 || done[victim]) begin
        $display("trial %0d: reset of %0d at offset %0d, idle after %0d clocks", trial, victim,
                 offset, reset_idle_clocks[victim]);
      end
    end
    $display("%0d trials: %0d resets with a code read held, %0d with its answer owed, %0d clocks held in abort",
             trial, code_resets_held, code_resets_answer, code_held_in_abort);
    if (!(done[0] && done[1])) begin
      errors++;
      $error("stopped after %0d trials before the end of the first code reads", trial);
    end
    if (code_resets_held == 0 || code_resets_answer == 0 || code_held_in_abort == 0) begin
      errors++;
      $error("sweep missed a case: code read held, answer owed or request held in abort");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned errors;

  function automatic logic [63:0] word_of(logic [RECORD_W-1:0] record, int w);
    return record[64*w+:64];
  endfunction

  // Job from submission to record, with R the samples read, rounded up
  function automatic longint unsigned job_limit(sn_acq_job_t item);
    longint unsigned points;
    longint unsigned samples;
    points  = 64'd1 << item.log2_points;
    samples = ((64'(item.coherent) * item.noncoherent * points << 32) + item.resample_rate - 1) /
              item.resample_rate;
    return points + 8 * ((points * item.code_rate >> 38) + 2) + samples + 64 +
           64'(item.doppler_bins) * (item.noncoherent * points + 4) + 2 * (points + 64) + 32;
  endfunction

  task automatic check_e1();
    logic [63:0]        header;
    logic [63:0]        peak_word;
    int unsigned        points;
    int unsigned        bin_count;
    real                delay;
    real                distance;
    int                 doppler;
    longint unsigned    job_clocks;
    longint unsigned    bound;
    sn_acq_job_t        item;
    item   = jobs[0];
    points = 1 << item.log2_points;
    if (records[0].size() != 1) begin
      errors++;
      $error("expected one record, got %0d", records[0].size());
      return;
    end
    header = word_of(records[0][0], 0);
    $display("record header %h noise %h cells %h", header, word_of(records[0][0], 1),
             word_of(records[0][0], 2));
    for (int i = 0; i < ACQ_PEAKS; i++) begin
      peak_word = word_of(records[0][0], 3 + i);
      $display("peak %0d: value %0d delay %0d Doppler bin %0d", i, peak_word[31:0],
               peak_word[45:32], $signed(peak_word[63:48]));
    end
    if (header[3:0] != REC_PEAK || header[31:16] != item.tag || header[34:32] != ACQ_DONE ||
        header[38:36] == 0) begin
      errors++;
      $error("record header %h: type, tag, status or peak count wrong", header);
    end
    peak_word = word_of(records[0][0], 3);
    delay     = real'(peak_word[45:32]);
    distance  = delay - truth_delay;
    if (distance > points / 2) distance -= points;
    if (distance < -real'(points / 2)) distance += points;
    doppler = $signed(peak_word[63:48]);
    $display("largest peak: delay %0.1f against %0.3f, Doppler bin %0d against %0.3f", delay,
             truth_delay, doppler, truth_doppler);
    if (distance > 0.5 || distance < -0.5) begin
      errors++;
      $error("code delay off by %0.3f points", distance);
    end
    if (real'(doppler) - truth_doppler > 1.0 || truth_doppler - real'(doppler) > 1.0) begin
      errors++;
      $error("Doppler off by more than one bin");
    end

    // Peaks are not excluded for their neighbours, so a strong peak brings an
    // adjacent cell into the list
    begin
      int neighbours;
      neighbours = 0;
      for (int i = 1; i < ACQ_PEAKS; i++) begin
        int step;
        int bins_apart;
        peak_word  = word_of(records[0][0], 3 + i);
        step       = int'(peak_word[45:32]) - int'(delay);
        bins_apart = int'($signed(peak_word[63:48])) - doppler;
        if (step > int'(points / 2)) step -= points;
        if (step < -int'(points / 2)) step += points;
        if (step >= -1 && step <= 1 && bins_apart >= -1 && bins_apart <= 1) neighbours++;
      end
      $display("%0d of peaks 1 to 3 are adjacent cells of peak 0", neighbours);
      if (neighbours == 0) begin
        errors++;
        $error("no adjacent cell of the largest peak in the list");
      end
    end

    // Clocks per bin within the turn and per job
    bin_count = item.doppler_bins;
    if (bin_cycle[0].size() != bin_count) begin
      errors++;
      $error("%0d bins reported, %0d expected", bin_cycle[0].size(), bin_count);
    end
    for (int b = 1; b < bin_cycle[0].size(); b++) begin
      longint unsigned gap;
      gap = bin_cycle[0][b] - bin_cycle[0][b-1];
      if (gap > item.noncoherent * points + 4) begin
        errors++;
        $error("bin %0d took %0d clocks, limit %0d", b, gap, item.noncoherent * points + 4);
      end
      if (b == 1) $display("clocks per Doppler bin: %0d (limit %0d)", gap,
                           item.noncoherent * points + 4);
    end
    job_clocks = record_cycle[0][0] - submit_cycle[0][0];
    bound      = job_limit(item);
    $display("clocks per job: %0d (limit %0d)", job_clocks, bound);
    if (job_clocks > bound) begin
      errors++;
      $error("job took %0d clocks, limit %0d", job_clocks, bound);
    end
  endtask

  task automatic check_record(int j, logic [RECORD_W-1:0] record);
    if (word_of(record, 0)[31:16] != jobs[j].tag ||
        32'(word_of(record, 0)[34:32]) != expected_status[j]) begin
      errors++;
      $error("job %0d record header %h, expected tag %h status %0d", j, word_of(record, 0),
             jobs[j].tag, expected_status[j]);
    end
    if (word_of(record, 1) != expected_noise[j]) begin
      errors++;
      $error("job %0d noise sum %h, model %h", j, word_of(record, 1), expected_noise[j]);
    end
    for (int i = 0; i < ACQ_PEAKS; i++) begin
      if (word_of(record, 3 + i) != expected_peaks[ACQ_PEAKS*j+i]) begin
        errors++;
        $error("job %0d peak %0d %h, model %h", j, i, word_of(record, 3 + i),
               expected_peaks[ACQ_PEAKS*j+i]);
      end
    end
  endtask

  // Every record against the model, in submission order per partition
  task automatic check_model();
    int unsigned taken[2];
    taken = '{0, 0};
    foreach (jobs[j]) begin
      int p;
      logic [RECORD_W-1:0] record;
      p = int'(job_parts[j]);
      if (expected_status[j] >= NO_RECORD) continue;
      if (taken[p] >= records[p].size()) begin
        errors++;
        $error("job %0d has no record", j);
        continue;
      end
      record = records[p][taken[p]];
      taken[p]++;
      check_record(j, record);
    end
    for (int p = 0; p < 2; p++) begin
      if (records[p].size() != taken[p]) begin
        errors++;
        $error("partition %0d wrote %0d records, %0d expected", p, records[p].size(), taken[p]);
      end
    end
    $display("%0d records compared with the model", taken[0] + taken[1]);
  endtask

  // Bins served while both partitions have work follow the weights
  task automatic check_share();
    int unsigned weight[2];
    int          worst;
    int          a;
    int          b;
    int unsigned both_end;
    weight[0] = lock.acq_weight[0];
    weight[1] = lock.acq_weight[1];
    if (records[0].size() != 2 || records[1].size() != 2) begin
      errors++;
      $error("records: %0d and %0d, expected 2 each", records[0].size(), records[1].size());
    end
    both_end = (record_cycle[0].size() == 2 && record_cycle[1].size() == 2) ?
               ((record_cycle[0][1] < record_cycle[1][1]) ? record_cycle[0][1] :
                                                            record_cycle[1][1]) : 0;
    a     = 0;
    b     = 0;
    worst = 0;
    while (a < bin_cycle[0].size() || b < bin_cycle[1].size()) begin
      logic take_a;
      int   balance;
      take_a = (b >= bin_cycle[1].size()) ||
               (a < bin_cycle[0].size() && bin_cycle[0][a] < bin_cycle[1][b]);
      if (take_a && bin_cycle[0][a] > both_end) break;
      if (!take_a && bin_cycle[1][b] > both_end) break;
      if (take_a) a++;
      else b++;
      balance = a * weight[1] - b * weight[0];
      if (balance < 0) balance = -balance;
      if (balance > worst) worst = balance;
    end
    $display("while both busy: %0d bins to A, %0d to B, weights %0d:%0d, worst imbalance %0d (limit %0d)",
             a, b, weight[0], weight[1], worst,
             ACQ_QUANTUM * weight[0] * weight[1] + weight[0] + weight[1]);
    if (worst > ACQ_QUANTUM * weight[0] * weight[1] + weight[0] + weight[1] || a == 0 || b == 0) begin
      errors++;
      $error("bin shares do not follow the weights");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Code reads and job clocks
  // ---------------------------------------------------------------------------
  // Jobs are served one at a time, and a job's clocks run from the clock of
  // its submission to the clock in which its record is taken. A read belongs
  // to the job submitted last before its request was first presented. The
  // reads of a job follow its code from word 0, each the word after the one
  // before. The replica holds the chip's word and the word after it, so a code
  // of one word is read once and a code of two words twice. Of a longer code
  // the first two words are read, then one at every later word entry of the
  // chip, and the last of those reads may be left out because the chip never
  // reaches its word. An error answer is allowed only for a word the chip does
  // not reach.
  //
  // After the first word a point may wait only at a wrap of the code into
  // word 0 when the last word lasted fewer than F + 4 points, and then for at
  // most F + 2 clocks, with F the frame that the job ran in. The clock of a
  // point is not seen at the ports. With three words or more, though, read r
  // from the third on is requested as the chip enters word entry r - 1, so
  // its request is first presented as many clocks after that of read r - 1 as
  // there are points between entries r - 2 and r - 1, plus what the points in
  // between waited. That excess is taken as the wait at entry r - 1. A wait
  // at the job's last entry is seen only in its clocks when the read made
  // there is left out.
  int          dropped_errors_wanted;
  logic        cover_phases;
  logic        cover_wraps;

  // Reads of word 0 after a short last word, counted by frame and slot of
  // first presentation, which cover_wraps requires in every slot
  int unsigned wrap_phase[int unsigned];
  int unsigned wrap_frames[int unsigned];
  int unsigned wrap_waits[int unsigned];
  longint      wrap_largest[int unsigned];

  function automatic longint unsigned word_at(sn_acq_job_t item, longint unsigned point);
    return ((point * item.code_rate) >> 32) % item.code_length / 64;
  endfunction

  // Points at which the chip enters a word, a return to a word counted again
  function automatic void word_entries(sn_acq_job_t item, ref longint unsigned points[$]);
    longint unsigned last;
    points = {};
    last   = '1;
    for (longint unsigned i = 0; i < (64'd1 << item.log2_points); i++) begin
      longint unsigned word;
      word = word_at(item, i);
      if (word != last) points.push_back(i);
      last = word;
    end
  endfunction

  task automatic check_code_jobs();
    int unsigned taken[2];
    int unsigned dropped;
    int unsigned late;
    int unsigned disallowed;
    logic        switched;
    taken      = '{0, 0};
    dropped    = 0;
    late       = 0;
    disallowed = 0;
    switched   = 1'b0;
    foreach (jobs[j]) begin
      int              p;
      int unsigned     k;
      sn_acq_job_t     item;
      longint unsigned clocks;
      longint unsigned limit;
      longint unsigned first;
      longint unsigned next;
      int unsigned     words;
      int unsigned     entries;
      int unsigned     reads;
      int unsigned     frame;
      logic            normal;
      longint unsigned entry_points[$];
      longint unsigned presented[$];
      int unsigned     presented_slot[$];
      int unsigned     wraps;
      int unsigned     waits;
      longint          largest;
      longint          total;
      logic            faulty;
      p    = int'(job_parts[j]);
      item = jobs[j];
      if (expected_status[j] >= NO_RECORD) continue;
      k = taken[p];
      taken[p]++;
      if (k >= record_cycle[p].size() || !job_submit_cycle.exists(j)) continue;
      frame    = job_code_frame[j];
      switched = switched || frame != job_code_frame[0];

      // Clocks from submission to record
      clocks = record_cycle[p][k] - job_submit_cycle[j];
      limit  = job_limit(item);
      if (clocks > limit) begin
        errors++;
        late++;
        $error("job %0d took %0d clocks, limit %0d", j, clocks, limit);
      end

      // Reads of the job in code order
      first          = job_submit_cycle[j];
      next           = job_submit_cycle.exists(j + 1) ? job_submit_cycle[j+1] : '1;
      words          = (32'(item.code_length) + 63) / 64;
      word_entries(item, entry_points);
      entries        = entry_points.size();
      normal         = expected_status[j] == 0;
      reads          = 0;
      presented      = {};
      presented_slot = {};
      foreach (code_reads[r]) begin
        int unsigned address;
        if (code_reads[r].presented < first || code_reads[r].presented >= next) continue;
        presented.push_back(code_reads[r].presented);
        presented_slot.push_back(code_reads[r].slot);
        address = 32'(item.code_addr) + reads % words;
        if (code_reads[r].addr != address || code_reads[r].pilot != item.code_pilot ||
            code_reads[r].part != sn_part_e'(p)) begin
          errors++;
          $error("job %0d read %0d: word %0d pilot %0d part %0d, expected word %0d pilot %0d part %0d",
                 j, reads, code_reads[r].addr, code_reads[r].pilot, code_reads[r].part, address,
                 item.code_pilot, p);
        end
        if (code_reads[r].error && normal) begin
          if (reads < entries) begin
            errors++;
            $error("job %0d read %0d of word %0d, which the chip reaches, was answered with error",
                   j, reads, code_reads[r].addr);
          end else begin
            dropped++;
          end
        end
        reads++;
      end
      if (normal && words <= 2) begin
        if (reads != words && !(words == 2 && entries == 1 && reads == 1)) begin
          errors++;
          $error("job %0d read its code of %0d words %0d times", j, words, reads);
        end
      end else if (normal && (reads < entries || reads > entries + 1)) begin
        errors++;
        $error("job %0d made %0d reads for %0d word entries", j, reads, entries);
      end else if (!normal && reads > entries + 1) begin
        errors++;
        $error("job %0d made %0d reads for %0d word entries", j, reads, entries);
      end

      // Waits after the first word
      wraps   = 0;
      waits   = 0;
      largest = 0;
      total   = 0;
      faulty  = 1'b0;
      if (normal && words > 2) begin
        for (int r = 3; r < presented.size() && r - 1 < entries; r++) begin
          longint unsigned spent;
          longint          excess;
          logic            wrap;
          logic            short_word;
          spent      = entry_points[r-1] - entry_points[r-2];
          excess     = longint'(presented[r] - presented[r-1]) - longint'(spent);
          wrap       = word_at(item, entry_points[r-1]) == 0;
          short_word = wrap && spent < frame + 4;
          if (short_word) begin
            int unsigned key;
            key = frame * 64 + presented_slot[r-1];
            wraps++;
            wrap_phase[key]    = wrap_phase.exists(key) ? wrap_phase[key] + 1 : 1;
            wrap_frames[frame] = wrap_frames.exists(frame) ? wrap_frames[frame] + 1 : 1;
          end
          if (excess > 0) begin
            waits++;
            total += excess;
          end
          if (short_word && excess > largest) largest = excess;
          if (excess < 0 || (excess > 0 && !short_word) || excess > frame + 2) begin
            errors++;
            faulty = 1'b1;
            $error("job %0d: read %0d of word %0d was first presented %0d clocks off the chip's word entry at point %0d (wrap %0d, last word of %0d points, frame %0d)",
                   j, r, 32'(item.code_addr) + r % words, excess, entry_points[r-1], wrap,
                   spent, frame);
          end
        end
      end
      disallowed += faulty;
      if (!wrap_waits.exists(frame)) begin
        wrap_waits[frame]   = 0;
        wrap_largest[frame] = 0;
      end
      wrap_waits[frame] += waits;
      if (largest > wrap_largest[frame]) wrap_largest[frame] = largest;
      $display("job %0d: n %0d code_rate %h (%0.2f points per word) code_length %0d status %0d, %0d reads for %0d word entries of %0d words, frame %0d, %0d wraps after a short last word, %0d waits, largest wait at a wrap %0d (bound %0d), total %0d, clocks per job: %0d (limit %0d)",
               j, item.log2_points, item.code_rate, 2.0 ** 38 / real'(item.code_rate),
               item.code_length, expected_status[j], reads, entries, words, frame, wraps, waits,
               largest, frame + 2, total, clocks, limit);
    end
    $display("%0d jobs over the job limit, %0d with a wait the specification does not allow, %0d error answers dropped",
             late, disallowed, dropped);
    if (dropped_errors_wanted >= 0 && dropped != dropped_errors_wanted) begin
      errors++;
      $error("%0d error answers for words that no chip reaches, %0d expected", dropped,
             dropped_errors_wanted);
    end

    // Slot phases in which requests were first presented
    if (!switched) begin
      string line;
      line = "";
      foreach (presented_phase[i]) line = $sformatf("%s %0d", line, presented_phase[i]);
      $display("requests first presented per slot, 0 to %0d:%s (slot %0d is the acquisition slot)",
               code_frame - 1, line, code_frame - 1);
      if (cover_phases) begin
        foreach (presented_phase[i]) begin
          if (presented_phase[i] == 0) begin
            errors++;
            $error("sweep missed a case: no request first presented in slot %0d", i);
          end
        end
      end
    end else if (cover_phases) begin
      errors++;
      $error("slot phases are counted only when every job runs in one frame");
    end

    // Slot phases of the reads of word 0 after a short last word
    foreach (wrap_waits[frame]) begin
      string line;
      line = "";
      for (int unsigned s = 0; s < frame; s++) begin
        line = $sformatf("%s %0d", line,
                         wrap_phase.exists(frame * 64 + s) ? wrap_phase[frame*64+s] : 0);
      end
      $display("frame %0d: %0d wraps after a short last word, first presented per slot:%s, %0d waits, largest %0d (bound %0d)",
               frame, wrap_frames.exists(frame) ? wrap_frames[frame] : 0, line, wrap_waits[frame],
               wrap_largest[frame], frame + 2);
    end
    if (cover_wraps) begin
      foreach (wrap_waits[frame]) begin
        for (int unsigned s = 0; s < frame; s++) begin
          if (!wrap_phase.exists(frame * 64 + s)) begin
            errors++;
            $error("sweep missed a case: frame %0d, no read of word 0 after a short last word first presented in slot %0d",
                   frame, s);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Detection rate
  // ---------------------------------------------------------------------------
  // A trial is a hit when its largest peak passes the threshold within half a
  // point and one bin of the truth. The ratio is the peak over the mean cell.
  localparam real RATE_MARGIN = 5.0;

  real         rate_threshold;
  int unsigned float_passed[$];
  real         float_ratio[$];
  int          float_delay[$];
  int          float_offset[$];
  real         trial_delay[$];
  real         trial_doppler[$];

  task automatic load_rate(string folder);
    int file;
    file = $fopen({folder, "/rate.txt"}, "r");
    if (file == 0 || $fscanf(file, "%f\n", rate_threshold) != 1) begin
      $fatal(1, "no rate.txt in %s", folder);
    end
    forever begin
      int unsigned passed;
      real         ratio;
      int          delay;
      int          offset;
      real         true_delay;
      real         true_doppler;
      if ($fscanf(file, "%d %f %d %d %f %f\n", passed, ratio, delay, offset, true_delay,
                  true_doppler) != 6) break;
      float_passed.push_back(passed);
      float_ratio.push_back(ratio);
      float_delay.push_back(delay);
      float_offset.push_back(offset);
      trial_delay.push_back(true_delay);
      trial_doppler.push_back(true_doppler);
    end
    $fclose(file);
    if (float_passed.size() != jobs.size()) begin
      $fatal(1, "rate.txt has %0d trials for %0d jobs", float_passed.size(), jobs.size());
    end
  endtask

  function automatic logic placed(int trial, int delay, int offset, int points);
    real delay_error;
    real doppler_error;
    delay_error = real'(delay) - trial_delay[trial];
    if (delay_error > points / 2.0) delay_error -= points;
    if (delay_error < -points / 2.0) delay_error += points;
    doppler_error = real'(offset) - trial_doppler[trial];
    return delay_error >= -0.5 && delay_error <= 0.5 && doppler_error >= -1.0 &&
           doppler_error <= 1.0;
  endfunction

  task automatic check_rate();
    int unsigned trials;
    int unsigned points;
    int unsigned cells;
    int unsigned rtl_hits;
    int unsigned float_hits;
    real         rtl_rate;
    real         float_rate;
    string       rtl_misses;
    string       float_misses;
    trials       = jobs.size();
    points       = 1 << jobs[0].log2_points;
    cells        = points * jobs[0].doppler_bins;
    rtl_hits     = 0;
    float_hits   = 0;
    rtl_misses   = "";
    float_misses = "";
    if (records[0].size() != trials) begin
      errors++;
      $error("%0d records for %0d trials", records[0].size(), trials);
      return;
    end

    $display("trial   true delay    bin   float ratio delay  bin       RTL ratio delay  bin");
    for (int j = 0; j < trials; j++) begin
      logic [63:0] header;
      logic [63:0] peak_word;
      longint unsigned noise;
      real         ratio;
      int          delay;
      int          offset;
      logic        rtl_passed;
      logic        rtl_hit;
      logic        float_hit;
      header    = word_of(records[0][j], 0);
      noise     = word_of(records[0][j], 1);
      peak_word = word_of(records[0][j], 3);
      delay     = int'(peak_word[45:32]);
      offset    = int'($signed(peak_word[63:48]));
      if (header[31:16] != jobs[j].tag || header[34:32] != ACQ_DONE || noise == 0) begin
        errors++;
        $error("trial %0d: record header %h noise sum %0d", j, header, noise);
      end
      // The noise sum is taken before the shift of the noncoherent value
      ratio      = (noise == 0) ? 0.0 :
                   real'(peak_word[31:0]) * (1 << ACQ_POWER_SHIFT) * cells / real'(noise);
      rtl_passed = ratio >= rate_threshold;
      rtl_hit    = rtl_passed && placed(j, delay, offset, points);
      float_hit  = float_passed[j] != 0 && placed(j, float_delay[j], float_offset[j], points);
      rtl_hits   += rtl_hit;
      float_hits += float_hit;
      if (!rtl_hit) rtl_misses = $sformatf("%s %0d", rtl_misses, j);
      if (!float_hit) float_misses = $sformatf("%s %0d", float_misses, j);
      $display("%5d %12.3f %6.2f   %4s %6.2f %5d %4d   %4s %6.2f %5d %4d", j, trial_delay[j],
               trial_doppler[j], float_hit ? "hit" : "miss", float_ratio[j], float_delay[j],
               float_offset[j], rtl_hit ? "hit" : "miss", ratio, delay, offset);

      // A wrong peak over the threshold fails unless the float model has one too
      if (rtl_passed && !rtl_hit && !(float_passed[j] != 0 && !float_hit)) begin
        errors++;
        $error("trial %0d: RTL peak at delay %0d bin %0d passes the threshold away from the truth",
               j, delay, offset);
      end
    end

    rtl_rate   = 100.0 * rtl_hits / trials;
    float_rate = 100.0 * float_hits / trials;
    $display("threshold %0.3f, %0d cells", rate_threshold, cells);
    $display("float model misses:%s", float_misses);
    $display("RTL misses:%s", rtl_misses);
    $display("detection rate: RTL %0.1f%%, float model %0.1f%% (margin %0.1f points)", rtl_rate,
             float_rate, RATE_MARGIN);
    if (rtl_rate - float_rate > RATE_MARGIN || float_rate - rtl_rate > RATE_MARGIN) begin
      errors++;
      $error("RTL detection rate %0.1f%% is more than %0.1f points from the float model's %0.1f%%",
             rtl_rate, RATE_MARGIN, float_rate);
    end
  endtask

  // ---------------------------------------------------------------------------
  // False alarms
  // ---------------------------------------------------------------------------
  // On noise alone, the false alarms of the RTL and the float model at the
  // threshold may differ by one trial. The mean ratio of the RTL over the
  // model's must lie within 1%, because at 73,728 cells a ratio 1% high moves
  // the false-alarm rate at the threshold from 1.0% to 1.2%.
  localparam real RATIO_BIAS_LIMIT = 0.01;

  task automatic check_false_alarm();
    int unsigned trials;
    int unsigned cells;
    int unsigned rtl_alarms;
    int unsigned float_alarms;
    real         bias;
    real         implied;
    trials       = jobs.size();
    cells        = (1 << jobs[0].log2_points) * jobs[0].doppler_bins;
    rtl_alarms   = 0;
    float_alarms = 0;
    bias         = 0.0;
    if (records[0].size() != trials) begin
      errors++;
      $error("%0d records for %0d trials", records[0].size(), trials);
      return;
    end
    $display("trial   float ratio   RTL ratio");
    for (int j = 0; j < trials; j++) begin
      longint unsigned noise;
      real             ratio;
      noise = word_of(records[0][j], 1);
      if (noise == 0 || word_of(records[0][j], 0)[34:32] != ACQ_DONE) begin
        errors++;
        $error("trial %0d: record header %h noise sum %0d", j, word_of(records[0][j], 0), noise);
        continue;
      end
      ratio = real'(word_of(records[0][j], 3)[31:0]) * (1 << ACQ_POWER_SHIFT) * cells /
              real'(noise);
      rtl_alarms   += (ratio >= rate_threshold);
      float_alarms += (float_passed[j] != 0);
      bias         += ratio / float_ratio[j] - 1.0;
      $display("%5d %13.3f %11.3f%s", j, float_ratio[j], ratio,
               (ratio >= rate_threshold) ? "  false alarm" : "");
    end
    bias    = bias / trials;
    implied = 1.0 - (1.0 - $exp(-rate_threshold / (1.0 + bias))) ** cells;
    $display("threshold %0.3f, %0d cells, %0d trials of noise alone", rate_threshold, cells,
             trials);
    $display("false alarms: RTL %0d, float model %0d", rtl_alarms, float_alarms);
    $display("mean ratio of RTL over float model %0.4f%% (limit %0.1f%%), false-alarm rate at the threshold %0.3f%%",
             100.0 * bias, 100.0 * RATIO_BIAS_LIMIT, 100.0 * implied);
    if (rtl_alarms > float_alarms + 1 || float_alarms > rtl_alarms + 1) begin
      errors++;
      $error("false alarms differ by more than one trial");
    end
    if (bias > RATIO_BIAS_LIMIT || bias < -RATIO_BIAS_LIMIT) begin
      errors++;
      $error("RTL peak-to-mean ratio is biased by %0.3f%% against the float model", 100.0 * bias);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string folder;
    string scenario;
    int unsigned seed;
    int unsigned weight_a;
    int unsigned weight_b;
    int unsigned code_split;
    longint unsigned watchdog;
    if (!$value$plusargs("out=%s", folder)) folder = ".";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "e1";
    if (!$value$plusargs("ready_permille=%d", ready_permille)) ready_permille = 700;
    if (!$value$plusargs("record_permille=%d", record_permille)) record_permille = 500;
    if (!$value$plusargs("weight_a=%d", weight_a)) weight_a = 1;
    if (!$value$plusargs("weight_b=%d", weight_b)) weight_b = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    if (!$value$plusargs("reset_in=%s", reset_in)) reset_in = "bins";
    if (!$value$plusargs("reset_stride=%d", reset_stride)) reset_stride = 1;
    if (!$value$plusargs("reset_trials=%d", reset_trials_max)) reset_trials_max = 20000;
    if (!$value$plusargs("code_frame=%d", code_frame)) code_frame = CODE_FRAME;
    if (!$value$plusargs("dropped_errors=%d", dropped_errors_wanted)) dropped_errors_wanted = -1;
    cover_phases    = $test$plusargs("cover_phases");
    cover_wraps     = $test$plusargs("cover_wraps");
    presented_phase = new[code_frame];
    if (!$value$plusargs("code_split=%d", code_split)) code_split = CODE_WORDS / 2;
    if (!$value$plusargs("split_job=%d", split_job)) split_job = -1;
    if (!$value$plusargs("split_after=%d", split_after)) split_after = code_split;
    seed = seed_from_plusargs("acq_e1_cboc");
    void'($urandom(seed));
    load(folder);
    if (scenario == "rate" || scenario == "false_alarm") load_rate(folder);
    $display("%0d beats, %0d code words, %0d jobs", snapshot.size(), code_words.num(),
             jobs.size());
    lock                = '0;
    lock.acq_weight[0]  = 4'(weight_a);
    lock.acq_weight[1]  = 4'(weight_b);
    lock.code_split_data  = CODE_ADDR_W'(code_split);
    lock.code_split_pilot = CODE_ADDR_W'(code_split);
    rst_n      = 1'b0;
    soft_reset = '0;
    job_valid  = '0;
    job        = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      if (scenario == "reset") submit_reset();
      else if (scenario == "groups" || scenario == "code") submit_in_turn();
      else if (scenario == "groups_reset") submit_group_reset();
      else if (scenario == "reset_reads") reset_across_reads();
      else if (scenario == "reset_code_reads") reset_across_code_reads();
      else submit_all();
      begin
        while (cycles < watchdog) @(posedge clk);
        $fatal(1, "cycle watchdog after %0d cycles: %0d and %0d records", cycles,
               records[0].size(), records[1].size());
      end
    join_any
    begin
      int unsigned wanted;
      wanted = 0;
      if (scenario != "reset_reads" && scenario != "reset_code_reads") begin
        foreach (expected_status[j]) wanted += (expected_status[j] < NO_RECORD);
      end
      while (records[0].size() + records[1].size() < wanted) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (scenario != "reset_reads" && scenario != "reset_code_reads") check_model();
    for (int p = 0; p < 2; p++) begin
      $display("partition %0d: %0d soft resets timed, longest %0d clocks to idle", p,
               resets_timed[p], reset_worst_clocks[p]);
    end
    if (scenario == "e1") check_e1();
    else if (scenario == "share") check_share();
    else if (scenario == "rate") check_rate();
    else if (scenario == "false_alarm") check_false_alarm();
    else if (scenario == "code") check_code_jobs();
    $display("%0d cycles, %0d errors", cycles, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
