// =============================================================================
// sn_sample_model_pkg.sv : sample path reference model
// =============================================================================
package sn_sample_model_pkg;

  import sn_pkg::*;

  localparam int unsigned IM_LOOKAHEAD = 7;
  localparam int unsigned PORT_TO_RING = 11;

  function automatic int unsigned clamp_log2(int unsigned value);
    return (value < 4) ? 4 : (value > 23) ? 23 : value;
  endfunction

  // Occupancy count over a window of 2**n samples in units of 2**-16
  function automatic longint fraction(longint unsigned count, int unsigned n);
    return (n <= 15) ? longint'(count << (15 - n)) : longint'(count >> (n - 15));
  endfunction

  // ---------------------------------------------------------------------------
  // Settings of one band, as the band block holds them
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned hist_window_log2;
    bit          agc_enable;
    int unsigned agc_target;
    int unsigned agc_shift;
    int unsigned agc_gain_manual;
    bit          rq_adaptive;
    int unsigned rq_threshold;
    int unsigned rq_target;
    int unsigned rq_window_log2;
  } sn_band_settings_t;

  typedef struct {
    longint unsigned tick;
    int unsigned     seq;
    longint unsigned last_index;
    int unsigned     hist_i[HIST_BINS];
    int unsigned     hist_q[HIST_BINS];
  } sn_histogram_t;

  typedef struct {
    longint unsigned tick;
    longint unsigned value;
  } sn_step_t;

  // ===========================================================================
  // One band: indices, cadence, histograms, gain, requantizer and ring
  // ===========================================================================
  class sn_band_model;
    int unsigned       band;
    int unsigned       rate_div;
    int unsigned       ring_words;
    sn_band_settings_t settings;

    // Accepted samples
    logic [7:0]      raw[$];
    logic [3:0]      code[$];
    byte unsigned    threshold_used[$];
    longint unsigned tick_of[$];

    // Cadence check
    bit              armed;
    longint unsigned last_tick;
    bit              cadence_error;
    longint unsigned cadence_ticks[$];

    // Histograms and gain
    int unsigned     counts_i[HIST_BINS];
    int unsigned     counts_q[HIST_BINS];
    int unsigned     hist_seq;
    sn_histogram_t   published[$];
    int unsigned     gain;
    sn_step_t        gain_steps[$];
    int unsigned     pending_gain[$];
    longint unsigned pending_gain_index[$];

    // Requantizer threshold and its window count
    int unsigned     threshold;
    longint unsigned mag_count;
    int unsigned     pending_threshold;
    longint          pending_from;

    // Ring write index in samples
    sn_step_t        write_steps[$];
    longint unsigned words_complete;
    longint unsigned pending_word_tick[$];

    function new(int unsigned band, int unsigned rate_div, int unsigned ring_words_log2);
      this.band       = band;
      this.rate_div   = rate_div;
      this.ring_words = 1 << ring_words_log2;
      settings        = '{hist_window_log2: 0, agc_enable: 0, agc_target: 0, agc_shift: 0,
                          agc_gain_manual: 0, rq_adaptive: 0, rq_threshold: 0, rq_target: 0,
                          rq_window_log2: 0};
      reset();
    endfunction

    // Core reset: everything but the settings, which the register model restores
    function void reset();
      raw.delete();
      code.delete();
      threshold_used.delete();
      tick_of.delete();
      armed         = 1'b0;
      last_tick     = 0;
      cadence_error = 1'b0;
      cadence_ticks.delete();
      foreach (counts_i[k]) counts_i[k] = 0;
      foreach (counts_q[k]) counts_q[k] = 0;
      hist_seq = 0;
      published.delete();
      gain = 128;
      gain_steps.delete();
      gain_steps.push_back('{tick: 0, value: 128});
      pending_gain.delete();
      pending_gain_index.delete();
      threshold         = 2;
      mag_count         = 0;
      pending_from      = -1;
      pending_threshold = 0;
      write_steps.delete();
      write_steps.push_back('{tick: 0, value: 0});
      words_complete = 0;
      pending_word_tick.delete();
    endfunction

    // Settings take effect before the band's next sample. A manual gain word
    // is driven from the given tick, and an enabled loop starts from the
    // present gain word.
    function void configure(sn_band_settings_t value, longint unsigned from_tick);
      settings = value;
      if (!settings.agc_enable) begin
        gain = settings.agc_gain_manual;
        gain_steps.push_back('{tick: from_tick, value: gain});
      end
      if (!settings.rq_adaptive) begin
        threshold = settings.rq_threshold;
      end
    endfunction

    function longint unsigned samples();
      return raw.size();
    endfunction

    // -------------------------------------------------------------------------
    // One clock of the band port, in tick order
    // -------------------------------------------------------------------------
    function void cycle(longint unsigned tick, bit valid, logic [7:0] sample);
      longint unsigned index;
      int signed       value_i;
      int signed       value_q;
      int unsigned     magnitude_i;
      int unsigned     magnitude_q;
      bit              mag_i;
      bit              mag_q;
      int unsigned     window;

      // Ring writes of complete words land on frame position 4
      while (pending_word_tick.size() != 0 && tick >= pending_word_tick[0]) begin
        words_complete++;
        write_steps.push_back('{tick: pending_word_tick.pop_front() + 1,
                               value: RING_WORD_SAMPLES * words_complete});
      end

      // Cadence
      if (armed) begin
        if ((valid && tick - last_tick < rate_div) || (!valid && tick - last_tick == rate_div)) begin
          if (!cadence_error) begin
            cadence_ticks.push_back(tick);
          end
          cadence_error = 1'b1;
        end
      end
      if (!valid) return;
      armed     = 1'b1;
      last_tick = tick;

      index = raw.size();
      raw.push_back(sample);
      tick_of.push_back(tick);

      // Histogram bin is the code with its sign bit inverted
      counts_i[sample[7:4]^4'h8]++;
      counts_q[sample[3:0]^4'h8]++;
      window = clamp_log2(settings.hist_window_log2);
      if ((index & ((64'd1 << window) - 1)) == (64'd1 << window) - 1) begin
        publish(tick, index, window);
      end

      // Requantizer, with a new threshold from sample e + 5 of its window
      if (pending_from >= 0 && index >= longint'(pending_from)) begin
        threshold    = pending_threshold;
        pending_from = -1;
      end
      value_i     = int'($signed(sample[7:4]));
      value_q     = int'($signed(sample[3:0]));
      magnitude_i = (value_i >= 0) ? value_i : -1 - value_i;
      magnitude_q = (value_q >= 0) ? value_q : -1 - value_q;
      mag_i       = magnitude_i >= threshold;
      mag_q       = magnitude_q >= threshold;
      code.push_back({value_i < 0, mag_i, value_q < 0, mag_q});
      threshold_used.push_back(byte'(threshold));
      mag_count += mag_i + mag_q;
      window = clamp_log2(settings.rq_window_log2);
      if ((index & ((64'd1 << window) - 1)) == (64'd1 << window) - 1) begin
        adapt(index, window);
      end

      // A new gain word is driven from the end of the clock of sample e + 4
      if (pending_gain.size() != 0 && pending_gain_index[0] == index) begin
        gain = pending_gain.pop_front();
        void'(pending_gain_index.pop_front());
        gain_steps.push_back('{tick: tick + 1, value: gain});
      end

      // Sample n leaves sn_im behind sample n + 7, so a word is complete when
      // the seventh sample after its last one is on the port in cycle c. It is
      // written in the first frame position 4 at or after c + 11.
      if (index >= IM_LOOKAHEAD &&
          (index - IM_LOOKAHEAD) % RING_WORD_SAMPLES == RING_WORD_SAMPLES - 1) begin
        longint unsigned slot;
        slot = tick + PORT_TO_RING;
        while (slot % RING_FRAME != 4) slot++;
        pending_word_tick.push_back(slot);
      end
    endfunction

    function void publish(longint unsigned tick, longint unsigned index, int unsigned window);
      sn_histogram_t   histogram;
      longint unsigned outer;
      longint          error;
      longint          step;
      longint          next_gain;

      hist_seq             = (hist_seq + 1) % 65536;
      histogram.tick       = tick + 2;
      histogram.seq        = hist_seq;
      histogram.last_index = index;
      histogram.hist_i     = counts_i;
      histogram.hist_q     = counts_q;
      published.push_back(histogram);
      foreach (counts_i[k]) counts_i[k] = 0;
      foreach (counts_q[k]) counts_q[k] = 0;

      if (!settings.agc_enable) return;
      outer = counts_i_sum(histogram);
      error = fraction(outer, window) - longint'(settings.agc_target);
      step  = error >>> settings.agc_shift;
      next_gain = longint'(gain) - step;
      next_gain = (next_gain < 0) ? 0 : (next_gain > 255) ? 255 : next_gain;
      pending_gain.push_back(int'(next_gain));
      pending_gain_index.push_back(index + 4);
    endfunction

    function longint unsigned counts_i_sum(sn_histogram_t histogram);
      return histogram.hist_i[0] + histogram.hist_i[1] + histogram.hist_i[14] +
             histogram.hist_i[15] + histogram.hist_q[0] + histogram.hist_q[1] +
             histogram.hist_q[14] + histogram.hist_q[15];
    endfunction

    function void adapt(longint unsigned index, int unsigned window);
      longint fill;
      int     step;
      fill = fraction(mag_count, window);
      mag_count = 0;
      if (!settings.rq_adaptive) return;
      step = 0;
      if (fill > longint'(settings.rq_target) + 4096) step = 1;
      if (fill + 4096 < longint'(settings.rq_target)) step = -1;
      pending_threshold = (int'(threshold) + step < 1) ? 1 :
                          (int'(threshold) + step > 7) ? 7 : int'(threshold) + step;
      pending_from = longint'(index) + 5;
    endfunction

    // -------------------------------------------------------------------------
    // Predictions
    // -------------------------------------------------------------------------
    function int unsigned gain_at(longint unsigned tick);
      int unsigned value;
      value = 128;
      foreach (gain_steps[k]) begin
        if (gain_steps[k].tick <= tick) value = int'(gain_steps[k].value);
      end
      return value;
    endfunction

    function longint unsigned write_index_at(longint unsigned tick);
      longint unsigned value;
      value = 0;
      for (int k = write_steps.size() - 1; k >= 0; k--) begin
        if (write_steps[k].tick <= tick) return write_steps[k].value;
      end
      return value;
    endfunction

    // Ring word as the read port returns it when fully written and not overrun
    function logic [RING_WORD_W-1:0] ring_word(longint unsigned word);
      logic [RING_WORD_W-1:0] data;
      for (int k = 0; k < RING_WORD_SAMPLES; k++) begin
        data[4*k+:4] = code[word * RING_WORD_SAMPLES + k];
      end
      return data;
    endfunction

    // Flags of a read of word w at write index widx (samples)
    function void read_flags(longint unsigned word, longint unsigned widx, output bit overrun,
                             output bit error);
      longint unsigned written;
      written = widx / RING_WORD_SAMPLES;
      error   = word >= written;
      overrun = !error && written - word >= ring_words;
    endfunction

    // First sample whose tick is at or after the given tick
    function longint unsigned sample_at_tick(longint unsigned tick);
      longint unsigned low;
      longint unsigned high;
      if (tick_of.size() == 0) return 0;
      if (tick > tick_of[tick_of.size()-1]) begin
        return (tick_of.size() - 1) + (tick - tick_of[tick_of.size()-1] + rate_div - 1) / rate_div;
      end
      low  = 0;
      high = tick_of.size() - 1;
      while (low < high) begin
        longint unsigned middle;
        middle = (low + high) / 2;
        if (tick_of[middle] >= tick) high = middle;
        else low = middle + 1;
      end
      return low;
    endfunction
  endclass

  // ===========================================================================
  // Time marks and PPS
  // ===========================================================================
  typedef struct {
    longint unsigned tick;
    bit              rising;
    int unsigned     seq;
  } sn_mark_t;

  class sn_time_model;
    bit              level;
    int unsigned     seq;
    sn_mark_t        marks[$];

    bit              pps_enable;
    longint unsigned pps_next;
    longint unsigned pps_period;
    longint unsigned pps_width;

    function new();
      reset(1'b0);
    endfunction

    function void reset(bit level_at_release);
      level      = level_at_release;
      seq        = 0;
      marks.delete();
      pps_enable = 1'b0;
    endfunction

    // The level sampled at the end of cycle tick
    function void sample_mark(longint unsigned tick, bit value);
      if (value != level && tick >= 1) begin
        marks.push_back('{tick: tick, rising: value, seq: seq});
        seq = (seq + 1) % 65536;
      end
      level = value;
    endfunction

    // Schedule from a first rising tick, period and width
    function void pps_start(longint unsigned first, longint unsigned period,
                            longint unsigned width);
      pps_enable = 1'b1;
      pps_next   = first;
      pps_period = (period == 0) ? 1 : period;
      pps_width  = width;
    endfunction

    function bit pps_at(longint unsigned tick);
      longint unsigned rise;
      if (!pps_enable || tick < pps_next) return 1'b0;
      rise = pps_next + ((tick - pps_next) / pps_period) * pps_period;
      return tick < rise + pps_width;
    endfunction
  endclass

  // ===========================================================================
  // Measurement epochs
  // ===========================================================================
  // Epoch k of a fixed interval (at least 32768 ticks) and the sample that it
  // names on a band, the first one whose tick is at or after it
  function automatic longint unsigned epoch_tick(longint unsigned first, longint unsigned interval,
                                                 int unsigned k);
    return first + longint'(k) * ((interval < 32768) ? 32768 : interval);
  endfunction

  function automatic longint unsigned epoch_sample(sn_band_model band, longint unsigned first,
                                                   longint unsigned interval, int unsigned k);
    return band.sample_at_tick(epoch_tick(first, interval, k));
  endfunction

endpackage
