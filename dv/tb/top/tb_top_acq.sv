// =============================================================================
// tb_top_acq.sv : snapshot capture and acquisition through sn_top
// =============================================================================
`timescale 1ns / 1ps

module tb_top_acq
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_reg_pkg::*;
  import sn_top_tb_pkg::*;
(
  input  logic                                       clk,
  output logic                                       rst_n,
  output logic           [NUM_BANDS-1:0]             band_valid,
  output sn_raw_sample_t [NUM_BANDS-1:0]             band_sample,
  input  logic           [NUM_BANDS-1:0][GAIN_W-1:0] band_gain,
  output sn_axil_req_t                               host_req [3],
  input  sn_axil_rsp_t                               host_rsp [3],
  input  sn_axi_req_t                                mem_req,
  output sn_axi_rsp_t                                mem_rsp,
  input  logic           [1:0]                       irq,
  input  logic                                       pps
);

  localparam int unsigned NB          = NUM_BANDS;
  localparam int unsigned BAND        = 0;
  localparam int unsigned REC_WORDS   = 16;
  localparam int unsigned REC_BYTES   = 128;
  localparam int unsigned PEAK_WORDS  = 7;
  localparam int unsigned THRESHOLD   = 2;
  localparam int unsigned SNAP_SLOTS  = 256;
  localparam int unsigned PEAK_SLOTS  = 16;
  localparam int unsigned IRQ_ACQ     = 1;
  localparam int unsigned IRQ_CAPTURE = 0;

  // Record types and the refusal code of a transform size below 2^10
  localparam logic [3:0] TYPE_PEAK     = 4'd3;
  localparam logic [3:0] TYPE_SNAPSHOT = 4'd4;
  localparam logic [2:0] REFUSE_SIZE   = 3'd2;

  // Band block and lock page offsets
  localparam logic [17:0] PAGE_BAND     = 18'h0_1000;
  localparam logic [17:0] BLOCK_FE_CTRL = 18'h00;
  localparam logic [17:0] BLOCK_IM_CTRL = 18'h0C;
  localparam logic [17:0] BLOCK_WIDX_LO = 18'h2C;
  localparam logic [17:0] BLOCK_WIDX_HI = 18'h30;
  localparam logic [17:0] LOCK_WINDOW   = 18'h0_0030;
  localparam logic [17:0] LOCK_WINDOW_B = 18'h0_0040;
  localparam logic [17:0] LOCK_WEIGHT   = 18'h0_0028;

  // Memory of partition A
  localparam logic [AXI_ADDR_W-1:0] WINDOW_BASE = 40'h00_0080_0000;
  localparam logic [AXI_ADDR_W-1:0] WINDOW_SIZE = 40'h00_0010_0000;
  localparam logic [AXI_ADDR_W-1:0] SNAP_BASE   = WINDOW_BASE + 40'h0_1000;
  localparam logic [AXI_ADDR_W-1:0] PEAK_BASE   = WINDOW_BASE + 40'h1_0000;
  localparam logic [AXI_ADDR_W-1:0] SAMPLE_BASE = WINDOW_BASE + 40'h2_0000;

  // Memory of partition B, laid out as A's
  localparam logic [AXI_ADDR_W-1:0] WINDOW_B_BASE = 40'h00_0090_0000;

  // ===========================================================================
  // Reset and watchdog
  // ===========================================================================
  bit selected = bench_selected("acq");

  // The block leaves reset on the second rising edge after rst_ni rises
  logic            reset_sync;
  logic            active;
  longint unsigned tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync <= 1'b0;
      active     <= 1'b0;
      tick       <= 0;
    end else begin
      reset_sync <= 1'b1;
      active     <= reset_sync;
      if (active) begin
        tick <= tick + 1;
      end
    end
  end

  logic port_blocked;
  assign port_blocked = !active || tick == 0;

  longint unsigned max_cycles;
  string           phase;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 400_000;
    end
    phase = "reset";
  end

  always @(posedge clk) begin
    if (active && tick >= max_cycles) begin
      $fatal(1, "watchdog: %0d cycles, stuck in %s", tick, phase);
    end
  end

  // ===========================================================================
  // Outside devices
  // ===========================================================================
  bit fe_go;

  for (genvar b = 0; b < NB; b++) begin : g_fe
    sn_fe_model #(
      .BAND    (b),
      .RATE_DIV(BAND_RATE_DIV[b])
    ) u_fe (
      .clk_i   (clk),
      .gain_i  (band_gain[b]),
      .valid_o (band_valid[b]),
      .sample_o(band_sample[b])
    );

    if (b == BAND) begin : g_played
      initial begin
        wait (fe_go);
        u_fe.load($sformatf("band%0d.txt", b));
        u_fe.start(0);
      end
    end
  end

  sn_axi_mem_model u_mem (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (mem_req),
    .rsp_o (mem_rsp)
  );

  sn_axil_host #(
    .NAME("page_a")
  ) u_host_a (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_req[0]),
    .rsp_i    (host_rsp[0])
  );

  sn_axil_host #(
    .NAME("page_b")
  ) u_host_b (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_req[1]),
    .rsp_i    (host_rsp[1])
  );

  sn_axil_host #(
    .NAME("lock")
  ) u_lock (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_req[2]),
    .rsp_i    (host_rsp[2])
  );

  // ===========================================================================
  // Checks and plan files
  // ===========================================================================
  int unsigned errors;
  int unsigned checks;

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  longint unsigned job[string];
  logic [63:0]     code_words[$];

  function automatic void read_job(string path);
    int              fd;
    string           key;
    longint unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s %h", key, value) == 2) begin
      job[key] = value;
    end
    $fclose(fd);
    foreach (job[name]) $display("job %s = 0x%0x", name, job[name]);
  endfunction

  function automatic longint unsigned field(string name);
    if (!job.exists(name)) $fatal(1, "job.txt has no %s", name);
    return job[name];
  endfunction

  function automatic void read_code(string path);
    int          fd;
    logic [63:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h", value) == 1) begin
      code_words.push_back(value);
    end
    $fclose(fd);
    if (code_words.size() == 0) $fatal(1, "%s holds no code word", path);
  endfunction

  // ===========================================================================
  // Host sequences
  // ===========================================================================
  task automatic setup();
    u_lock.write_ok(LOCK_WINDOW, WINDOW_BASE[31:0]);
    u_lock.write_ok(LOCK_WINDOW + 18'h4, {24'd0, WINDOW_BASE[39:32]});
    u_lock.write_ok(LOCK_WINDOW + 18'h8, WINDOW_SIZE[31:0]);
    u_lock.write_ok(LOCK_WINDOW + 18'hC, {24'd0, WINDOW_SIZE[39:32]});

    // Unity gain and a fixed requantizer threshold before the first sample
    u_host_a.write_ok(PAGE_BAND + 18'(BAND * 'h100) + BLOCK_FE_CTRL, 32'h0080_0000);
    u_host_a.write_ok(PAGE_BAND + 18'(BAND * 'h100) + BLOCK_IM_CTRL, THRESHOLD);

    u_host_a.write_ok(REG_SNAP_BASE_LO, SNAP_BASE[31:0]);
    u_host_a.write_ok(REG_SNAP_BASE_HI, {24'd0, SNAP_BASE[39:32]});
    u_host_a.write_ok(REG_SNAP_SIZE, SNAP_SLOTS);
    u_host_a.write_ok(REG_SNAP_CTRL, 32'd1);
    u_host_a.write_ok(REG_PEAK_BASE_LO, PEAK_BASE[31:0]);
    u_host_a.write_ok(REG_PEAK_BASE_HI, {24'd0, PEAK_BASE[39:32]});
    u_host_a.write_ok(REG_PEAK_SIZE, PEAK_SLOTS);
    u_host_a.write_ok(REG_PEAK_CTRL, 32'd1);
    u_host_a.write_ok(REG_IRQ_ENABLE, (32'd1 << IRQ_ACQ) | (32'd1 << IRQ_CAPTURE));
  endtask

  task automatic load_code();
    foreach (code_words[k]) begin
      u_host_a.write_ok(REG_CODE_ADDR, {1'(field("code_pilot")), 18'd0,
                                        13'(field("code_addr") + k)});
      u_host_a.write_ok(REG_CODE_DATA_LO, code_words[k][31:0]);
      u_host_a.write_ok(REG_CODE_DATA_HI, code_words[k][63:32]);
    end
  endtask

  task automatic await_ring(longint unsigned sample);
    logic [31:0] low;
    logic [31:0] high;
    forever begin
      u_host_a.read_ok(PAGE_BAND + 18'(BAND * 'h100) + BLOCK_WIDX_LO, low);
      u_host_a.read_ok(PAGE_BAND + 18'(BAND * 'h100) + BLOCK_WIDX_HI, high);
      if ({high[15:0], low} >= sample) break;
      repeat (2048) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Snapshot capture
  // ===========================================================================
  // The capture writes its words into the buffer at SAMPLE_BASE, where the job
  // reads them in place. The capture record is checked against the request,
  // and the buffer is read out only for the model.
  localparam logic [63:0] SENTINEL = 64'h5E47_1E15_0B0C_CAFE;

  task automatic capture();
    longint unsigned first_word;
    longint unsigned length;
    longint unsigned start;
    longint unsigned blocks;
    logic [31:0]     status;
    logic [63:0]     word[REC_WORDS];
    int              fd;

    first_word = field("start_word");
    length     = field("length_words");
    start      = first_word * RING_WORD_SAMPLES;
    blocks     = (length + 1) / 2;
    for (int w = 0; w < REC_WORDS; w++) begin
      u_mem.poke(SAMPLE_BASE + AXI_ADDR_W'(REC_BYTES * blocks + 8 * w), SENTINEL ^ 64'(w));
    end

    phase = "ring fill";
    await_ring((first_word + length) * RING_WORD_SAMPLES);

    phase = "capture";
    u_host_a.write_ok(REG_CAPTURE_START_LO, start[31:0]);
    u_host_a.write_ok(REG_CAPTURE_START_HI, 32'(start[47:32]));
    u_host_a.write_ok(REG_CAPTURE_LENGTH, 32'(length));
    u_host_a.write_ok(REG_CAPTURE_BUFFER_LO, SAMPLE_BASE[31:0]);
    u_host_a.write_ok(REG_CAPTURE_BUFFER_HI, {24'd0, SAMPLE_BASE[39:32]});
    u_host_a.write_ok(REG_CAPTURE_CTRL, (32'(BAND) << 4) | 32'd1);
    forever begin
      u_host_a.read_ok(REG_CAPTURE_STATUS, status);
      if (status[1]) break;
      repeat (256) @(posedge clk);
    end
    check(status[3:0] == 4'b0010, $sformatf("CAPTURE_STATUS 0x%08x, expected done only",
                                            status));
    u_host_a.read_check(REG_CAPTURE_COUNT, 32'(length));

    // One capture record, exposed after every block of the buffer
    forever begin
      u_host_a.read_ok(REG_SNAP_WIDX, status);
      if (status != 0) break;
      repeat (256) @(posedge clk);
    end
    check(status == 32'd1, $sformatf("SNAP_WIDX %0d, expected one capture record", status));
    u_host_a.read_check(REG_SNAP_DROPS, 32'd0);
    u_host_a.read_check(REG_IRQ_STATUS, 32'd1 << IRQ_CAPTURE, 32'd1 << IRQ_CAPTURE);

    for (int w = 0; w < REC_WORDS; w++) begin
      word[w] = u_mem.peek(SNAP_BASE + AXI_ADDR_W'(8 * w));
    end
    check(word[0] == {16'd1, 23'd0, 1'b0, 6'd0, 2'(BAND), 1'b0, 11'd0, TYPE_SNAPSHOT},
          $sformatf("capture record word 0 = 0x%016x", word[0]));
    check(word[1] == 64'(start), $sformatf("capture record sample %0d", word[1]));
    check(word[2] == 64'(SAMPLE_BASE), $sformatf("capture record buffer 0x%010x", word[2]));
    check(word[3] == 64'(length), $sformatf("capture record words %0d", word[3]));
    for (int w = 5; w < REC_WORDS; w++) begin
      check(word[w] == '0, $sformatf("capture record word %0d = 0x%016x", w, word[w]));
    end

    // Zeros after an odd word count, and nothing written past the last block
    for (longint unsigned k = 8 * length; k < 16 * blocks; k++) begin
      check(u_mem.peek(SAMPLE_BASE + AXI_ADDR_W'(8 * k)) == '0,
            $sformatf("buffer beat %0d after the last word is not zero", k));
    end
    for (int w = 0; w < REC_WORDS; w++) begin
      check(u_mem.peek(SAMPLE_BASE + AXI_ADDR_W'(REC_BYTES * blocks + 8 * w)) == (SENTINEL ^ 64'(w)),
            $sformatf("capture wrote beat %0d past its last block", w));
    end

    fd = $fopen("snapshot.txt", "w");
    if (fd == 0) $fatal(1, "cannot write snapshot.txt");
    for (longint unsigned k = 0; k < 8 * length; k++) begin
      $fwrite(fd, "%016x\n", u_mem.peek(SAMPLE_BASE + AXI_ADDR_W'(8 * k)));
    end
    $fclose(fd);
    $display("capture: %0d words from sample %0d in place, %0d blanked groups", length, start,
             word[4]);
  endtask

  // ===========================================================================
  // Acquisition job
  // ===========================================================================
  task automatic program_job();
    logic [31:0] mode;
    logic [31:0] doppler;
    mode    = 32'(field("signal")) | (32'(field("log2_points")) << 4)
            | (32'(field("coherent")) << 8) | (32'(field("noncoherent")) << 16);
    doppler = 32'(field("doppler_first")) | (32'(field("doppler_step")) << 16);
    u_host_a.write_ok(REG_ACQ_TAG, 32'(field("tag")));
    u_host_a.write_ok(REG_ACQ_SNAPSHOT_LO, SAMPLE_BASE[31:0]);
    u_host_a.write_ok(REG_ACQ_SNAPSHOT_HI, {24'd0, SAMPLE_BASE[39:32]});
    u_host_a.write_ok(REG_ACQ_SNAPSHOT_BEATS, 32'(field("snapshot_beats")));
    u_host_a.write_ok(REG_ACQ_CODE, {1'(field("code_pilot")), 18'd0, 13'(field("code_addr"))});
    u_host_a.write_ok(REG_ACQ_CODE_LENGTH, 32'(field("code_length")));
    u_host_a.write_ok(REG_ACQ_MODE, mode);
    u_host_a.write_ok(REG_ACQ_CARRIER_RATE, 32'(field("carrier_rate")));
    u_host_a.write_ok(REG_ACQ_RESAMPLE_RATE, 32'(field("resample_rate")));
    u_host_a.write_ok(REG_ACQ_CODE_RATE, 32'(field("code_rate")));
    u_host_a.write_ok(REG_ACQ_DOPPLER, doppler);
    u_host_a.write_ok(REG_ACQ_BINS, 32'(field("doppler_bins")));
    u_host_a.write_ok(REG_ACQ_THRESHOLD, 32'(field("threshold")));

    u_host_a.read_check(REG_ACQ_MODE, mode);
    u_host_a.read_check(REG_ACQ_DOPPLER, doppler);
    u_host_a.read_check(REG_ACQ_SNAPSHOT_LO, SAMPLE_BASE[31:0]);
    u_host_a.read_check(REG_ACQ_CODE_RATE, 32'(field("code_rate")));
  endtask

  // A transform size of 2^9 is refused with SIZE and leaves no job behind
  task automatic refused_job();
    logic [31:0] mode;
    logic [31:0] status;
    mode = 32'(field("signal")) | (32'd9 << 4) | (32'(field("coherent")) << 8)
         | (32'(field("noncoherent")) << 16);
    u_host_a.write_ok(REG_ACQ_MODE, mode);
    u_host_a.write_ok(REG_ACQ_SUBMIT, 32'd1);
    u_host_a.read_ok(REG_ACQ_STATUS, status);
    check(status[10:8] == 3'b100 && status[14:12] == REFUSE_SIZE && status[2:0] == 3'd0,
          $sformatf("ACQ_STATUS 0x%08x after a job of 2^9 points, expected refused, SIZE",
                    status));
    u_host_a.read_check(REG_ACQ_REFUSED, 32'd1);
    u_host_a.read_check(REG_ACQ_ACCEPTED, 32'd0);
  endtask

  task automatic run_job(output logic [63:0] record[REC_WORDS]);
    logic [31:0] status;
    u_host_a.write_ok(REG_ACQ_SUBMIT, 32'd1);
    u_host_a.read_ok(REG_ACQ_STATUS, status);
    check(status[10:8] == 3'b010, $sformatf("ACQ_STATUS 0x%08x after submission", status));
    u_host_a.read_check(REG_ACQ_ACCEPTED, 32'd1);

    phase = "acquisition";
    forever begin
      u_host_a.read_ok(REG_PEAK_WIDX, status);
      if (status != 0) break;
      repeat (1024) @(posedge clk);
    end
    check(status == 32'd1, $sformatf("PEAK_WIDX %0d, expected one record", status));
    u_host_a.read_check(REG_IRQ_STATUS, 32'd1 << IRQ_ACQ, 32'd1 << IRQ_ACQ);
    check(irq[0] === 1'b1, "interrupt of partition A low after the peak record");
    u_host_a.read_check(REG_ACQ_JOBS_DONE, 32'd1);
    u_host_a.read_check(REG_ACQ_BINS_SERVED, 32'(field("doppler_bins")));
    u_host_a.read_check(REG_ACQ_STATUS, 32'd0, 32'h0000_0017);
    u_host_b.read_check(REG_ACQ_JOBS_DONE, 32'd0);
    u_host_b.read_check(REG_PEAK_WIDX, 32'd0);
    check(irq[1] === 1'b0, "interrupt of partition B raised");

    for (int w = 0; w < REC_WORDS; w++) begin
      record[w] = u_mem.peek(PEAK_BASE + AXI_ADDR_W'(8 * w));
    end
  endtask

  // ===========================================================================
  // Record against the model and the generated truth
  // ===========================================================================
  // Every record word against the model. The model writes the truth after
  // the words where the code rate follows the signal.
  task automatic check_model_record(logic [63:0] record[REC_WORDS], output logic has_truth,
                                    output real truth_delay, output real truth_bins);
    int          fd;
    logic [63:0] want[PEAK_WORDS];

    phase = "model";
    if ($system("sh model.sh") != 0) $fatal(1, "acquisition model failed");
    fd = $fopen("expect.txt", "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    for (int w = 0; w < PEAK_WORDS; w++) begin
      if ($fscanf(fd, "%h", want[w]) != 1) $fatal(1, "expect.txt: record word %0d", w);
    end
    has_truth = $fscanf(fd, "%f %f", truth_delay, truth_bins) == 2;
    $fclose(fd);

    for (int w = 0; w < REC_WORDS; w++) begin
      logic [63:0] expected;
      expected = (w < PEAK_WORDS) ? want[w] : '0;
      check(record[w] === expected, $sformatf("peak record word %0d = 0x%016x, model 0x%016x",
                                              w, record[w], expected));
    end
  endtask

  task automatic check_record(logic [63:0] record[REC_WORDS]);
    logic        has_truth;
    real         truth_delay;
    real         truth_bins;
    real         distance;
    int unsigned points;
    int          bin;

    check_model_record(record, has_truth, truth_delay, truth_bins);
    if (!has_truth) $fatal(1, "expect.txt: truth");
    check(record[0][3:0] == TYPE_PEAK && record[0][34:32] == 3'd0 && record[0][38:36] != 0,
          $sformatf("peak record header 0x%016x", record[0]));

    // Strongest peak against the truth, delay within half a point, Doppler within one bin
    points   = 1 << field("log2_points");
    distance = real'(record[3][45:32]) - truth_delay;
    while (distance > points / 2.0) distance -= points;
    while (distance < -(points / 2.0)) distance += points;
    bin = int'($signed(record[3][63:48]));
    check(distance <= 0.5 && distance >= -0.5,
          $sformatf("peak delay %0d points, truth %.3f", record[3][45:32], truth_delay));
    check(real'(bin) - truth_bins <= 1.0 && truth_bins - real'(bin) <= 1.0,
          $sformatf("peak Doppler bin %0d, truth %.3f", bin, truth_bins));
    $display("peak: value %0d, delay %0d (truth %.3f), bin %0d (truth %.3f), noise %0d",
             record[3][31:0], record[3][45:32], truth_delay, bin, truth_bins, record[1]);
  endtask

  // ===========================================================================
  // Runs with both partitions
  // ===========================================================================
  // Each page gets the same noise snapshot in its own window and the same code
  // in its own code region. Submissions and the records that the model
  // predicts come from jobs.txt.
  typedef struct {
    int unsigned part;
    logic [15:0] tag;
    logic [12:0] code_addr;
    logic [13:0] first;
    int unsigned bin_count;
    logic [2:0]  refusal;
    logic [63:0] record[PEAK_WORDS];
  } submission_t;

  submission_t submissions[$];
  logic [63:0] snapshot_words[$];

  function automatic logic [AXI_ADDR_W-1:0] window_of(int unsigned part);
    return (part == 0) ? WINDOW_BASE : WINDOW_B_BASE;
  endfunction

  function automatic void read_submissions(string path);
    int          fd;
    submission_t item;
    int unsigned code_addr;
    int unsigned first;
    int unsigned tag;
    int unsigned refusal;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h", item.part, tag, code_addr,
                   first, item.bin_count, refusal, item.record[0], item.record[1], item.record[2],
                   item.record[3], item.record[4], item.record[5], item.record[6]) == 13) begin
      item.tag       = 16'(tag);
      item.code_addr = 13'(code_addr);
      item.first     = 14'(first);
      item.refusal   = 3'(refusal);
      submissions.push_back(item);
    end
    $fclose(fd);
    if (submissions.size() == 0) $fatal(1, "%s holds no submission", path);
    fd = $fopen("snapshot.txt", "r");
    if (fd == 0) $fatal(1, "cannot open snapshot.txt");
    begin
      logic [63:0] value;
      while ($fscanf(fd, "%h", value) == 1) snapshot_words.push_back(value);
    end
    $fclose(fd);
  endfunction

  task automatic page_write(int unsigned part, logic [17:0] addr, logic [31:0] data);
    if (part == 0) u_host_a.write_ok(addr, data);
    else u_host_b.write_ok(addr, data);
  endtask

  task automatic page_read(int unsigned part, logic [17:0] addr, output logic [31:0] data);
    if (part == 0) u_host_a.read_ok(addr, data);
    else u_host_b.read_ok(addr, data);
  endtask

  task automatic page_check(int unsigned part, logic [17:0] addr, logic [31:0] want,
                            logic [31:0] mask = '1);
    if (part == 0) u_host_a.read_check(addr, want, mask);
    else u_host_b.read_check(addr, want, mask);
  endtask

  // Peak ring and the job fields that every submission of a page shares
  task automatic program_page(int unsigned part);
    logic [AXI_ADDR_W-1:0] peaks;
    logic [AXI_ADDR_W-1:0] samples;
    peaks   = window_of(part) + 40'h1_0000;
    samples = window_of(part) + 40'h2_0000;
    page_write(part, REG_PEAK_BASE_LO, peaks[31:0]);
    page_write(part, REG_PEAK_BASE_HI, {24'd0, peaks[39:32]});
    page_write(part, REG_PEAK_SIZE, PEAK_SLOTS);
    page_write(part, REG_PEAK_CTRL, 32'd1);
    page_write(part, REG_ACQ_SNAPSHOT_LO, samples[31:0]);
    page_write(part, REG_ACQ_SNAPSHOT_HI, {24'd0, samples[39:32]});
    page_write(part, REG_ACQ_SNAPSHOT_BEATS, 32'(field("snapshot_beats")));
    page_write(part, REG_ACQ_CODE_LENGTH, 32'(field("code_length")));
    page_write(part, REG_ACQ_MODE, 32'(field("signal")) | (32'(field("log2_points")) << 4)
                                   | (32'(field("coherent")) << 8)
                                   | (32'(field("noncoherent")) << 16));
    page_write(part, REG_ACQ_CARRIER_RATE, 32'(field("carrier_rate")));
    page_write(part, REG_ACQ_RESAMPLE_RATE, 32'(field("resample_rate")));
    page_write(part, REG_ACQ_CODE_RATE, 32'(field("code_rate")));
    page_write(part, REG_ACQ_THRESHOLD, 32'(field("threshold")));
  endtask

  task automatic setup_pair(int unsigned weight_a, int unsigned weight_b);
    u_lock.write_ok(LOCK_WINDOW, WINDOW_BASE[31:0]);
    u_lock.write_ok(LOCK_WINDOW + 18'h4, {24'd0, WINDOW_BASE[39:32]});
    u_lock.write_ok(LOCK_WINDOW + 18'h8, WINDOW_SIZE[31:0]);
    u_lock.write_ok(LOCK_WINDOW + 18'hC, {24'd0, WINDOW_SIZE[39:32]});
    u_lock.write_ok(LOCK_WINDOW_B, WINDOW_B_BASE[31:0]);
    u_lock.write_ok(LOCK_WINDOW_B + 18'h4, {24'd0, WINDOW_B_BASE[39:32]});
    u_lock.write_ok(LOCK_WINDOW_B + 18'h8, WINDOW_SIZE[31:0]);
    u_lock.write_ok(LOCK_WINDOW_B + 18'hC, {24'd0, WINDOW_SIZE[39:32]});
    u_lock.write_ok(LOCK_WEIGHT, (weight_b << 8) | weight_a);

    for (int unsigned part = 0; part < 2; part++) begin
      for (int k = 0; k < snapshot_words.size(); k++) begin
        u_mem.poke(window_of(part) + 40'h2_0000 + AXI_ADDR_W'(8 * k), snapshot_words[k]);
      end
      foreach (code_words[k]) begin
        page_write(part, REG_CODE_ADDR, 32'(part * field("code_split") + k));
        page_write(part, REG_CODE_DATA_LO, code_words[k][31:0]);
        page_write(part, REG_CODE_DATA_HI, code_words[k][63:32]);
      end
      program_page(part);
    end
  endtask

  // One submission, answered as jobs.txt says
  task automatic submit(submission_t item);
    logic [31:0] status;
    page_write(item.part, REG_ACQ_TAG, 32'(item.tag));
    page_write(item.part, REG_ACQ_CODE, 32'(item.code_addr));
    page_write(item.part, REG_ACQ_DOPPLER, 32'(item.first) | (32'(field("doppler_step")) << 16));
    page_write(item.part, REG_ACQ_BINS, item.bin_count);
    page_write(item.part, REG_ACQ_SUBMIT, 32'd1);
    page_read(item.part, REG_ACQ_STATUS, status);
    if (item.refusal != 0) begin
      check(status[10:8] == 3'b100 && status[14:12] == item.refusal,
            $sformatf("%s job %h: ACQ_STATUS 0x%08x, expected refusal code %0d",
                      item.part ? "B" : "A", item.tag, status, item.refusal));
    end else begin
      check(status[10:8] == 3'b010, $sformatf("%s job %h: ACQ_STATUS 0x%08x, expected accepted",
                                              item.part ? "B" : "A", item.tag, status));
    end
  endtask

  // Records in submission order per partition, against the model
  task automatic await_records(int unsigned part, int unsigned count);
    logic [31:0] index;
    forever begin
      page_read(part, REG_PEAK_WIDX, index);
      if (index >= count) break;
      repeat (512) @(posedge clk);
    end
    check(index == count, $sformatf("%s PEAK_WIDX %0d, expected %0d", part ? "B" : "A", index,
                                    count));
  endtask

  task automatic check_records(int unsigned part, int unsigned skip = 0, int unsigned count = 0);
    int unsigned slot;
    slot = 0;
    foreach (submissions[j]) begin
      if (submissions[j].part != part || submissions[j].refusal != 0) continue;
      if (count != 0 && slot == count) break;
      if (skip != 0) begin
        skip--;
        continue;
      end
      for (int w = 0; w < REC_WORDS; w++) begin
        logic [63:0] word;
        logic [63:0] expected;
        word     = u_mem.peek(window_of(part) + 40'h1_0000 + AXI_ADDR_W'(REC_BYTES * slot + 8 * w));
        expected = (w < PEAK_WORDS) ? submissions[j].record[w] : '0;
        check(word === expected, $sformatf("%s record %0d (tag %h) word %0d = 0x%016x, model 0x%016x",
                                           part ? "B" : "A", slot, submissions[j].tag, w, word,
                                           expected));
      end
      slot++;
    end
    $display("%0d records of partition %s compared with the model", slot, part ? "B" : "A");
  endtask

  // Weights 3 and 1 and full queues. From B's first accepted job until
  // either partition has finished its jobs, the bins served satisfy the
  // sharing bound of the specification for a bin cost of 1.
  task automatic run_share();
    int unsigned weight[2];
    int unsigned jobs[2];
    int unsigned bin_total[2];
    logic [31:0] base[2];
    int          worst;
    int unsigned limit;
    logic        counting;
    weight   = '{3, 1};
    jobs     = '{0, 0};
    bin_total = '{0, 0};
    limit    = 16 * weight[0] * weight[1] + weight[0] + weight[1];
    counting = 1'b0;
    worst    = 0;
    setup_pair(weight[0], weight[1]);

    phase = "submissions";
    foreach (submissions[j]) begin
      submit(submissions[j]);
      if (submissions[j].refusal == 0) begin
        jobs[submissions[j].part]++;
        bin_total[submissions[j].part] += submissions[j].bin_count;
      end
      if (!counting && submissions[j].part == 1 && submissions[j].refusal == 0) begin
        page_read(0, REG_ACQ_BINS_SERVED, base[0]);
        page_read(1, REG_ACQ_BINS_SERVED, base[1]);
        counting = 1'b1;
      end
    end

    phase = "sharing";
    forever begin
      logic [31:0] served[2];
      logic [31:0] done[2];
      int          balance;
      page_read(0, REG_ACQ_JOBS_DONE, done[0]);
      page_read(1, REG_ACQ_JOBS_DONE, done[1]);
      if (done[0] == jobs[0] || done[1] == jobs[1]) break;
      page_read(0, REG_ACQ_BINS_SERVED, served[0]);
      page_read(1, REG_ACQ_BINS_SERVED, served[1]);
      balance = int'(served[0] - base[0]) * weight[1] - int'(served[1] - base[1]) * weight[0];
      if (balance < 0) balance = -balance;
      if (balance > worst) begin
        worst = balance;
        $display("bins since B started: A %0d, B %0d, imbalance %0d", served[0] - base[0],
                 served[1] - base[1], balance);
      end
    end
    $display("weights %0d:%0d, worst imbalance %0d (limit %0d)", weight[0], weight[1], worst,
             limit);
    check(worst <= limit, $sformatf("bin shares do not follow the weights: imbalance %0d", worst));
    check(worst > 0, "no bin was served while both partitions held jobs");

    phase = "records";
    for (int unsigned part = 0; part < 2; part++) begin
      await_records(part, jobs[part]);
      check_records(part);
      page_check(part, REG_ACQ_JOBS_DONE, jobs[part]);
      page_check(part, REG_ACQ_BINS_SERVED, bin_total[part]);
      page_check(part, REG_ACQ_STATUS, 32'd0, 32'h0000_0017);
    end
  endtask

  // B is soft reset while its first job is in its bins and its second waits.
  // A's job completes with the record of the model, and B's next job after
  // the reset too.
  task automatic run_reset();
    logic [31:0] value;
    setup_pair(1, 1);
    if (submissions.size() != 4) $fatal(1, "reset run needs 4 submissions");

    phase = "submissions";
    for (int j = 0; j < 3; j++) submit(submissions[j]);

    phase = "B in its bins";
    forever begin
      page_read(1, REG_ACQ_BINS_SERVED, value);
      if (value >= 3) break;
      repeat (128) @(posedge clk);
    end
    page_read(1, REG_ACQ_STATUS, value);
    check(value[4] && value[2:0] == 3'd2, $sformatf("B ACQ_STATUS 0x%08x before its reset", value));
    page_read(0, REG_ACQ_BINS_SERVED, value);
    $display("soft reset of B at tick %0d, A has %0d bins served", tick, value);

    phase = "soft reset of B";
    u_host_b.write_ok(REG_SOFT_RESET, 32'd1);
    u_host_b.read_check(REG_SOFT_RESET, 32'd2, 32'd2);
    u_host_b.read_check(REG_ACQ_STATUS, 32'd0, 32'h0000_0017);
    u_host_b.read_check(REG_PEAK_WIDX, 32'd0);
    u_host_b.read_check(REG_ACQ_JOBS_DONE, 32'd0);

    phase = "B after its reset";
    program_page(1);
    submit(submissions[3]);

    phase = "records";
    await_records(0, 1);
    check_records(0);
    u_host_a.read_check(REG_ACQ_JOBS_DONE, 32'd1);
    u_host_a.read_check(REG_ACQ_BINS_SERVED, submissions[0].bin_count);
    await_records(1, 1);
    check_records(1, 2);
    u_host_b.read_check(REG_ACQ_JOBS_DONE, 32'd1);
  endtask

  // A is soft reset while an 8-beat burst of its job's snapshot reads is in
  // flight and B's job waits. The memory holds its first R beat for 40 clocks
  // at least, so the burst is still open when the reset starts. The reset must
  // end, B's record must match the model, and a job of A submitted after the
  // reset must too.
  task automatic run_reset_read();
    logic [AXI_ID_W-1:0] read_id;
    int                  open_reads;
    longint unsigned     start;
    logic                counting;
    setup_pair(1, 1);
    if (submissions.size() != 4) $fatal(1, "reset run needs 4 submissions");
    u_mem.r_latency_min = 40;
    u_mem.r_latency_max = 60;

    phase = "submissions";
    submit(submissions[0]);
    submit(submissions[1]);

    phase = "A reading";
    do @(posedge clk);
    while (!(mem_req.arvalid && mem_rsp.arready && mem_req.araddr >= window_of(0) &&
             mem_req.araddr < window_of(0) + WINDOW_SIZE));
    read_id    = mem_req.arid;
    open_reads = 1;
    counting   = 1'b1;
    fork
      while (counting) begin
        @(posedge clk);
        if (mem_req.arvalid && mem_rsp.arready && mem_req.arid == read_id) open_reads++;
        if (mem_rsp.rvalid && mem_req.rready && mem_rsp.rlast && mem_rsp.rid == read_id) begin
          open_reads--;
        end
      end
    join_none

    phase = "soft reset of A";
    start = tick;
    u_host_a.write_ok(REG_SOFT_RESET, 32'd1);
    check(open_reads > 0, "no read of A open when its soft reset started");
    $display("soft reset of A at tick %0d, %0d clocks after an AR of A, %0d reads of A open",
             tick, tick - start, open_reads);
    u_host_a.read_check(REG_SOFT_RESET, 32'd2, 32'd2);
    counting = 1'b0;
    $display("soft reset of A ended within %0d clocks of the write", tick - start);
    u_host_a.read_check(REG_ACQ_STATUS, 32'd0, 32'h0000_0017);
    u_host_a.read_check(REG_PEAK_WIDX, 32'd0);
    u_mem.r_latency_min = 2;
    u_mem.r_latency_max = 40;

    phase = "A after its reset";
    program_page(0);
    submit(submissions[0]);

    phase = "records";
    await_records(1, 1);
    check_records(1, 0, 1);
    u_host_b.read_check(REG_ACQ_JOBS_DONE, 32'd1);
    await_records(0, 1);
    check_records(0);
    u_host_a.read_check(REG_ACQ_JOBS_DONE, 32'd1);
  endtask
`include "tb_top_acq_sweep.svh"

  // ===========================================================================
  // Job time with a code word of 129 points
  // ===========================================================================
  // The submission is the clock in which the page performs the ACQ_SUBMIT
  // write, the clock after the port takes it. The record reaches the DMA
  // engine out of sight of the ports, so it is timed by the AW of its burst,
  // which the memory takes at once, and the count includes the DMA engine's
  // own delay.
  bit              slot_timing;
  int unsigned     slot_submits;
  longint unsigned slot_submit;
  int unsigned     slot_peak_aws;
  longint unsigned slot_record;
  logic [3:0]      slot_record_id;

  always @(posedge clk) begin
    if (active && slot_timing) begin
      if (host_req[0].awvalid && host_rsp[0].awready && host_req[0].wvalid &&
          host_rsp[0].wready && host_req[0].awaddr == REG_ACQ_SUBMIT && host_req[0].wdata[0]) begin
        slot_submits++;
        slot_submit = tick + 1;
      end
      if (mem_req.awvalid && mem_rsp.awready && mem_req.awaddr >= PEAK_BASE &&
          mem_req.awaddr < PEAK_BASE + AXI_ADDR_W'(REC_BYTES * PEAK_SLOTS)) begin
        if (slot_peak_aws == 0) begin
          slot_record    = tick;
          slot_record_id = mem_req.awid;
        end
        slot_peak_aws++;
      end
    end
  end

  task automatic run_code_slot();
    logic [63:0]     record[REC_WORDS];
    logic [63:0]     header;
    longint unsigned points;
    longint unsigned limit;
    longint unsigned seen;
    logic            has_truth;
    real             truth_delay;
    real             truth_bins;

    u_mem.aw_ready_pct  = 100;
    u_mem.w_ready_pct   = 100;
    u_mem.ar_ready_pct  = 100;
    u_mem.r_beat_pct    = 100;
    u_mem.r_latency_min = 3;
    u_mem.r_latency_max = 3;
    u_mem.b_latency_min = 4;
    u_mem.b_latency_max = 4;

    phase = "setup";
    setup();
    fe_go = 1'b1;
    load_code();
    capture();
    program_job();

    // Nothing in the engine from either partition
    u_host_a.read_check(REG_ACQ_STATUS, 32'd0, 32'h0000_0017);
    u_host_b.read_check(REG_ACQ_STATUS, 32'd0, 32'h0000_0017);
    u_host_a.read_check(REG_ACQ_ACCEPTED, 32'd0);
    u_host_b.read_check(REG_ACQ_ACCEPTED, 32'd0);

    phase = "submission";
    slot_timing = 1'b1;
    run_job(record);
    slot_timing = 1'b0;

    // Submission to record against the limit of the specification
    limit = job_limit(field("doppler_bins"));
    check(slot_submits == 1, $sformatf("%0d ACQ_SUBMIT writes taken, expected 1", slot_submits));
    check(slot_peak_aws == 1, $sformatf("%0d peak record bursts, expected 1", slot_peak_aws));
    if (slot_submits == 1 && slot_peak_aws == 1) begin
      seen = slot_record - slot_submit;
      $display("job time %0d clocks from the ACQ_SUBMIT write to the AW of the peak record, limit %0d",
               seen, limit);
      check(seen <= limit, $sformatf("job time seen %0d clocks, limit %0d", seen, limit));
    end
    check(slot_record_id == {1'b0, 2'(CLASS_PEAK), 1'b0},
          $sformatf("peak record burst with awid 0x%0x", slot_record_id));

    // The first record of the ring, in slot 0, as run_job checks
    u_host_a.read_check(REG_PEAK_DROPS, 32'd0);

    // Fields that the job fixes. A threshold of 0 reports all four peaks.
    points = longint'(1) << field("log2_points");
    header = {20'd0, 4'(field("log2_points")), 1'b0, 3'd4, 1'b0, 3'd0, 16'(field("tag")),
              1'b0, 11'd0, TYPE_PEAK};
    check((record[0] & 64'hFFFF_FF77_FFFF_FFFF) == header,
          $sformatf("peak record word 0 = 0x%016x, expected type, partition A, tag, status 0, 4 peaks and 2^%0d points (0x%016x)",
                    record[0], field("log2_points"), header));
    check(record[2][41:0] == {10'(field("doppler_bins")), 32'(field("doppler_bins") * points)},
          $sformatf("peak record word 2 = 0x%016x, expected %0d bin and %0d cells", record[2],
                    field("doppler_bins"), field("doppler_bins") * points));

    // Whole record against the model on the captured samples
    check_model_record(record, has_truth, truth_delay, truth_bins);
    $display("peak: value %0d, delay %0d, bin %0d, noise %0d", record[3][31:0], record[3][45:32],
             $signed(record[3][63:48]), record[1]);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    string       seed;
    string       scenario;
    logic [63:0] record[REC_WORDS];

    wait (selected);
    seed = seed_name("top_acq");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "capture";
    read_job("job.txt");
    read_code("code.txt");
    if (scenario != "capture" && scenario != "code_slot") read_submissions("jobs.txt");
    $display("seed %s, scenario %s", seed, scenario);

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (!port_blocked);

    if (scenario == "share") begin
      run_share();
    end else if (scenario == "reset") begin
      run_reset();
    end else if (scenario == "reset_read") begin
      run_reset_read();
    end else if (scenario == "sweep") begin
      run_sweep();
    end else if (scenario == "code_slot") begin
      run_code_slot();
    end else begin
      phase = "setup";
      setup();
      fe_go = 1'b1;
      load_code();

      capture();
      program_job();
      refused_job();
      program_job();
      run_job(record);
      check_record(record);
    end

    errors += u_host_a.errors + u_host_b.errors + u_lock.errors;
    checks += u_host_a.checks + u_host_b.checks + u_lock.checks;
    if (errors == 0 && checks != 0) begin
      $display("TEST PASSED %0d checks, job done %0d clocks after reset", checks, tick);
    end else begin
      $error("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
