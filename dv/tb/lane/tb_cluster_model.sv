// =============================================================================
// tb_cluster_model.sv : reference model sanity check on clean signals
// =============================================================================
`timescale 1ns / 1ps

module tb_cluster_model;

  `include "tb_cluster_dpi.svh"

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned TAPS = 7;
  localparam int unsigned TAP_VE = 0;
  localparam int unsigned TAP_E = 1;
  localparam int unsigned TAP_P = 2;
  localparam int unsigned TAP_L = 3;
  localparam int unsigned TAP_VL = 4;
  localparam int unsigned TAP_D = 5;
  localparam int unsigned TAP_N = 6;
  localparam int unsigned MAX_CHANNELS = 128;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "tb_cluster_model: watchdog expired");
  end

  int checks = 0;
  int errors = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("MISMATCH tb_cluster_model: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Code model against the project's code set
  // ---------------------------------------------------------------------------
  task automatic check_chips(input string path);
    int     file;
    int     chan;
    int     generator;
    longint lane_chip;
    int     bit_expected;
    int     zero_expected;
    int     primary_expected;
    int     secondary_expected;
    int     zero;
    int     primary_start;
    int     secondary_start;
    int     bit_value;
    int     rows = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_cluster_model: cannot open %s", path);
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d",
        chan,
        generator,
        lane_chip,
        bit_expected,
        zero_expected,
        primary_expected,
        secondary_expected
    ) == 7) begin
      bit_value =
          sn_model_code_chip(chan, generator, lane_chip, zero, primary_start, secondary_start);
      check(
          bit_value == bit_expected && zero == zero_expected &&
            primary_start == primary_expected && secondary_start == secondary_expected,
          $sformatf(
          "chan %0d gen %0d chip %0d: model %0d/%0d/%0d/%0d, codes.py %0d/%0d/%0d/%0d",
          chan,
          generator,
          lane_chip,
          bit_value,
          zero,
          primary_start,
          secondary_start,
          bit_expected,
          zero_expected,
          primary_expected,
          secondary_expected
          ));
      rows++;
    end
    $fclose(file);
    check(rows > 100, $sformatf("only %0d chip rows read", rows));
  endtask

  // ---------------------------------------------------------------------------
  // Run one channel through the model until its first dump
  // ---------------------------------------------------------------------------
  longint power        [MAX_CHANNELS] [TAPS];
  int     prompt_i     [MAX_CHANNELS];
  int     prompt_q     [MAX_CHANNELS];
  int     count        [MAX_CHANNELS];
  longint end_at       [MAX_CHANNELS];
  int     acc_seen     [MAX_CHANNELS] [TAPS] [2];
  bit     phase_check  [MAX_CHANNELS];
  bit     balance_check[MAX_CHANNELS];

  task automatic run_channel(input int index);
    int     chan;
    int     lane;
    int     band;
    int     part;
    longint start;
    int     dumps;
    int     deadline_zero;
    longint next_start;
    int     next_epoch_start;
    int     next_epoch;
    int     overrun;
    int     stopped;
    int     epoch_start = 1;
    int     epoch = 0;
    int     jobs = 0;
    int     dump_epoch;
    int     mode;
    int     saturated;
    int     deadline_miss;
    int     dump_overrun;
    int     sample_count;
    longint end_sample;
    int     acc_i;
    int     acc_q;
    void'(sn_model_channel(index, chan, lane, band, part, start, dumps, deadline_zero));
    forever begin
      int has_dump;
      has_dump = sn_model_job(chan, 0, part, band, start, epoch_start, epoch, 0, 0, 0, 0);
      sn_model_wb(next_start, next_epoch_start, next_epoch, overrun, stopped);
      jobs++;
      check(!overrun && !stopped, $sformatf("chan %0d: overrun in the model run", chan));
      if (has_dump) begin
        sn_model_dump(dump_epoch, mode, saturated, deadline_miss, dump_overrun, sample_count,
                      end_sample);
        for (int t = 0; t < TAPS; t++) begin
          sn_model_dump_acc(t, acc_i, acc_q);
          acc_seen[chan][t][0] = acc_i;
          acc_seen[chan][t][1] = acc_q;
          power[chan][t] = longint'(acc_i) * acc_i + longint'(acc_q) * acc_q;
          if (t == TAP_P) begin
            prompt_i[chan] = acc_i;
            prompt_q[chan] = acc_q;
          end
        end
        count[chan]  = sample_count;
        end_at[chan] = end_sample;
        $display(
            "tb_cluster_model: chan %0d epoch %0d samples %0d powers VE %0d E %0d P %0d L %0d VL %0d D %0d N %0d",
            chan, dump_epoch, sample_count, power[chan][0], power[chan][1], power[chan][2],
            power[chan][3], power[chan][4], power[chan][5], power[chan][6]);
        check(end_sample == next_start && next_epoch_start == 1 && next_epoch == epoch + 1,
              $sformatf("chan %0d: write-back does not follow the dump", chan));
        check(!saturated, $sformatf("chan %0d: saturated on a clean signal", chan));
        check(sample_count == int'(end_sample - longint'(sn_model_channel_start(index))), $sformatf(
              "chan %0d: sample count %0d of an epoch from the start to %0d",
              chan,
              sample_count,
              end_sample
              ));
        break;
      end
      check(next_start == start + 2048 && next_epoch_start == 0, $sformatf(
            "chan %0d: job without dump ended at %0d", chan, next_start));
      start       = next_start;
      epoch_start = next_epoch_start;
      epoch       = next_epoch;
      if (jobs > 400)
        $fatal(1, "tb_cluster_model: chan %0d has no dump after %0d jobs", chan, jobs);
    end
  endtask

  function automatic longint sn_model_channel_start(input int index);
    int     chan;
    int     lane;
    int     band;
    int     part;
    longint start;
    int     dumps;
    int     deadline_zero;
    void'(sn_model_channel(index, chan, lane, band, part, start, dumps, deadline_zero));
    return start;
  endfunction

  // ---------------------------------------------------------------------------
  // First epochs against the NumPy model
  // ---------------------------------------------------------------------------
  task automatic check_first_epochs(input string path);
    int     file;
    int     chan;
    int     flag;
    int     samples;
    longint end_sample;
    int     value      [TAPS][2];
    int     rows = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_cluster_model: cannot open %s", path);
    while ($fscanf(
        file, "%d %d %d %d", chan, flag, samples, end_sample
    ) == 4) begin
      for (int t = 0; t < TAPS; t++) begin
        if ($fscanf(file, "%d %d", value[t][0], value[t][1]) != 2) begin
          $fatal(1, "tb_cluster_model: short row in %s", path);
        end
      end
      phase_check[chan]   = flag[0];
      balance_check[chan] = flag[1];
      check(count[chan] == samples && end_at[chan] == end_sample, $sformatf(
            "chan %0d: epoch 0 has %0d samples to %0d, NumPy %0d to %0d",
            chan,
            count[chan],
            end_at[chan],
            samples,
            end_sample
            ));
      for (int t = 0; t < TAPS; t++) begin
        check(acc_seen[chan][t][0] == value[t][0] && acc_seen[chan][t][1] == value[t][1], $sformatf(
              "chan %0d tap %0d: model %0d %0d, NumPy %0d %0d",
              chan,
              t,
              acc_seen[chan][t][0],
              acc_seen[chan][t][1],
              value[t][0],
              value[t][1]
              ));
      end
      rows++;
    end
    $fclose(file);
    check(rows > 0, "no first-epoch rows read");
  endtask

  // ---------------------------------------------------------------------------
  // Correlation peak where the generator put it
  // ---------------------------------------------------------------------------
  task automatic check_pair(input int aligned, input int quarter);
    longint p;
    p = power[aligned][TAP_P];
    check(
        p > power[aligned][TAP_E] && p > power[aligned][TAP_L] &&
          p > power[aligned][TAP_VE] && p > power[aligned][TAP_VL],
        $sformatf(
        "chan %0d: prompt is not the peak (VE %0d E %0d P %0d L %0d VL %0d)",
        aligned,
        power[aligned][TAP_VE],
        power[aligned][TAP_E],
        p,
        power[aligned][TAP_L],
        power[aligned][TAP_VL]
        ));
    check(
        !balance_check[aligned] ||
          (8 * (power[aligned][TAP_E] - power[aligned][TAP_L]) < p &&
           8 * (power[aligned][TAP_L] - power[aligned][TAP_E]) < p),
        $sformatf(
        "chan %0d: early %0d and late %0d not balanced",
        aligned,
        power[aligned][TAP_E],
        power[aligned][TAP_L]
        ));
    check(p > 16 * power[aligned][TAP_N], $sformatf(
          "chan %0d: noise tap %0d against prompt %0d", aligned, power[aligned][TAP_N], p));
    check(power[aligned][TAP_D] > 16 * power[aligned][TAP_N], $sformatf(
          "chan %0d: data tap %0d against noise tap %0d",
          aligned,
          power[aligned][TAP_D],
          power[aligned][TAP_N]
          ));
    check(
        power[quarter][TAP_E] > power[quarter][TAP_P] &&
          power[quarter][TAP_E] > power[quarter][TAP_L],
        $sformatf(
        "chan %0d: a channel 1/4 chip ahead peaks elsewhere (E %0d P %0d L %0d)",
        quarter,
        power[quarter][TAP_E],
        power[quarter][TAP_P],
        power[quarter][TAP_L]
        ));
    check(
        !phase_check[aligned] || longint'(prompt_i[aligned]) * prompt_i[aligned] >
          9 * longint'(prompt_q[aligned]) * prompt_q[aligned],
        $sformatf(
        "chan %0d: prompt phase off (I %0d Q %0d)", aligned, prompt_i[aligned], prompt_q[aligned]));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string out;
    int    channels;
    if (!$value$plusargs("out=%s", out)) out = ".";
    channels = sn_model_open({out, "/plan.txt"});
    if (channels <= 0) $fatal(1, "tb_cluster_model: no scenario in %s", out);

    check_chips({out, "/chips.txt"});
    for (int index = 0; index < channels; index++) run_channel(index);
    check_first_epochs({out, "/first_epoch.txt"});
    for (int index = 0; index + 1 < channels; index += 2) check_pair(index, index + 1);

    $display("tb_cluster_model: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "tb_cluster_model: failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
