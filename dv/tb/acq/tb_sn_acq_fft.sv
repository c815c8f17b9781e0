// =============================================================================
// tb_sn_acq_fft.sv : acquisition FFT against the fixed-point model
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_acq_fft;

  import sn_acq_pkg::*;
  import sn_tb_pkg::*;

  logic                   clk;
  logic                   rst_n;
  sn_acq_log2_t           size;
  logic                   valid;
  sn_acq_cplx_t           data;
  sn_acq_frame_t          frame;
  logic                   flush;
  logic                   out_valid;
  sn_acq_cplx_t           out_data;
  logic [FFT_INDEX_W-1:0] out_index;
  logic                   out_last;
  sn_acq_frame_t          out_frame;
  logic [3:0]             out_exponent;
  logic                   idle;

  sn_acq_fft u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .size_i    (size),
      .valid_i   (valid),
      .data_i    (data),
      .frame_i   (frame),
      .flush_i   (flush),
      .valid_o   (out_valid),
      .data_o    (out_data),
      .index_o   (out_index),
      .last_o    (out_last),
      .frame_o   (out_frame),
      .exponent_o(out_exponent),
      .idle_o    (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Frames from the stimulus file
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned   log2_points;
    sn_acq_frame_t frame;
    bit            last_of_size;
    sn_acq_cplx_t  points[$];
  } frame_t;

  frame_t      frames[$];
  int unsigned expected_exponent[$];
  string       expected_name[$];
  int unsigned expected_re[$];
  int unsigned expected_im[$];

  task automatic load(string folder);
    int          file;
    int          count;
    int unsigned log2_points;
    int unsigned inverse;
    int unsigned scale;
    int unsigned last;
    int unsigned re;
    int unsigned im;
    string       name;
    file = $fopen({folder, "/fft_input.txt"}, "r");
    if (file == 0) $fatal(1, "no fft_input.txt in %s", folder);
    while ($fscanf(file, "%d %d %d %d\n", log2_points, inverse, scale, last) == 4) begin
      frame_t item;
      item.log2_points   = log2_points;
      item.frame.inverse = inverse[0];
      item.frame.scale   = 4'(scale);
      item.last_of_size  = last[0];
      for (int unsigned p = 0; p < (1 << log2_points); p++) begin
        count = $fscanf(file, "%h %h\n", re, im);
        if (count != 2) $fatal(1, "short frame %0d in fft_input.txt", frames.size());
        item.points.push_back('{re: 16'(re), im: 16'(im)});
      end
      frames.push_back(item);
    end
    $fclose(file);
    file = $fopen({folder, "/fft_expect.txt"}, "r");
    if (file == 0) $fatal(1, "no fft_expect.txt in %s", folder);
    for (int f = 0; f < frames.size(); f++) begin
      int unsigned exponent;
      if ($fscanf(file, "%d %s\n", exponent, name) != 2) $fatal(1, "short fft_expect.txt");
      expected_exponent.push_back(exponent);
      expected_name.push_back(name);
      for (int unsigned p = 0; p < (1 << frames[f].log2_points); p++) begin
        if ($fscanf(file, "%h %h\n", re, im) != 2) $fatal(1, "short expected frame %0d", f);
        expected_re.push_back(re);
        expected_im.push_back(im);
      end
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  int unsigned stall_permille;
  int unsigned seed;

  task automatic drive_all();
    foreach (frames[f]) begin
      if (f == 0 || frames[f-1].last_of_size) begin
        while (!idle) @(posedge clk);
        size <= sn_acq_log2_t'(frames[f].log2_points);
        repeat (4) @(posedge clk);
      end
      foreach (frames[f].points[p]) begin
        while ($urandom_range(999) < stall_permille) begin
          valid <= 1'b0;
          @(posedge clk);
        end
        valid <= 1'b1;
        data  <= frames[f].points[p];
        frame <= frames[f].frame;
        @(posedge clk);
      end
      if (frames[f].last_of_size) begin
        valid <= 1'b0;
        while (!idle) begin
          flush <= ($urandom_range(999) >= stall_permille);
          @(posedge clk);
        end
        flush <= 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  int unsigned checked_frames;
  int unsigned checked_points;
  int unsigned errors;
  int unsigned frame_point;
  int unsigned next_expected;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      int unsigned f;
      f = checked_frames;
      if (f >= frames.size()) begin
        errors++;
        if (errors < 10) $error("output beyond the last frame");
      end else begin
        if (out_data.re != 16'(expected_re[next_expected]) ||
            out_data.im != 16'(expected_im[next_expected]) ||
            32'(out_index) != frame_point || 32'(out_exponent) != expected_exponent[f] ||
            out_frame != frames[f].frame ||
            out_last != (frame_point == (1 << frames[f].log2_points) - 1)) begin
          errors++;
          if (errors < 10) begin
            $error("frame %0d (%s, n=%0d) point %0d: got %04h %04h index %0d exponent %0d, want %04h %04h exponent %0d",
                   f, expected_name[f], frames[f].log2_points, frame_point, 16'(out_data.re),
                   16'(out_data.im), out_index, out_exponent, 16'(expected_re[next_expected]),
                   16'(expected_im[next_expected]), expected_exponent[f]);
          end
        end
        next_expected++;
        checked_points++;
        if (frame_point == (1 << frames[f].log2_points) - 1) begin
          frame_point = 0;
          checked_frames++;
        end else begin
          frame_point++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  longint unsigned cycles;
  longint unsigned watchdog;

  always @(posedge clk) cycles <= cycles + 1;

  initial begin
    string folder;
    if (!$value$plusargs("out=%s", folder)) folder = ".";
    if (!$value$plusargs("stall_permille=%d", stall_permille)) stall_permille = 100;
    seed = seed_from_plusargs("fft_every_size");
    void'($urandom(seed));
    load(folder);
    watchdog = 0;
    foreach (frames[f]) watchdog += 4 * (1 << frames[f].log2_points) + 200;
    watchdog = watchdog * (1000 + 2 * stall_permille) / 1000;
    $display("%0d frames loaded, watchdog %0d cycles", frames.size(), watchdog);
    rst_n = 1'b0;
    valid = 1'b0;
    flush = 1'b0;
    size  = sn_acq_log2_t'(FFT_LOG2_MAX);
    data  = '0;
    frame = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    fork
      drive_all();
      begin
        while (cycles < watchdog) @(posedge clk);
        $fatal(1, "cycle watchdog after %0d cycles, %0d of %0d frames checked", cycles,
               checked_frames, frames.size());
      end
    join_any
    repeat (5) @(posedge clk);
    $display("%0d frames, %0d points checked, %0d errors, %0d cycles", checked_frames,
             checked_points, errors, cycles);
    if (errors != 0 || checked_frames != frames.size()) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
