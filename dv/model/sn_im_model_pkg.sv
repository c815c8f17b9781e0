// =============================================================================
// sn_im_model_pkg.sv : blanker, notch and requantizer reference model
// =============================================================================
package sn_im_model_pkg;

  // Stage sample, components in sixteenths of a code step
  typedef struct {
    longint unsigned index;
    int              re;
    int              im;
    bit              blank;
  } sn_im_sample_t;

  function automatic int clamp(longint value, longint low, longint high);
    return int'((value < low) ? low : (value > high) ? high : value);
  endfunction

  // Floor division by a power of two, valid for negative values
  function automatic longint floor_shift(longint value, int unsigned shift);
    return value >>> shift;
  endfunction

  function automatic int unsigned component_magnitude(int code);
    return (code >= 0) ? code : -1 - code;
  endfunction

  // ===========================================================================
  // Pulse blanker
  // ===========================================================================
  class sn_blank_model;
    int              code_i[$];
    int              code_q[$];
    bit              hot[$];
    longint unsigned first_index;
    int unsigned     guard_after;
    longint unsigned count;

    function new();
      reset();
    endfunction

    function void reset();
      code_i.delete();
      code_q.delete();
      hot.delete();
      guard_after = 0;
      count       = 0;
    endfunction

    // Sample m arrives. Once seven samples wait behind it, sample m - 7
    // leaves with its flag.
    function bit push(longint unsigned index, int value_i, int value_q, bit enable,
                      int unsigned threshold, int unsigned pre, int unsigned post,
                      output sn_im_sample_t leaving);
      bit blank;
      bit hot_now;
      code_i.push_back(value_i);
      code_q.push_back(value_q);
      hot.push_back(component_magnitude(value_i) + component_magnitude(value_q) >= threshold);
      if (hot.size() < 8) return 0;

      blank = 0;
      if (enable) begin
        for (int k = 0; k <= int'(pre); k++) blank |= hot[k];
        if (guard_after > 0) blank = 1;
      end
      hot_now = hot[0];
      if (!enable) guard_after = 0;
      else if (hot_now) guard_after = post;
      else if (guard_after > 0) guard_after--;

      leaving.index = index - 7;
      leaving.blank = blank;
      leaving.re    = blank ? 0 : 16 * code_i[0] + 8;
      leaving.im    = blank ? 0 : 16 * code_q[0] + 8;
      if (blank) count++;
      void'(code_i.pop_front());
      void'(code_q.pop_front());
      void'(hot.pop_front());
      return 1;
    endfunction
  endclass

  // ===========================================================================
  // Adaptive complex notch
  // ===========================================================================
  class sn_notch_model;
    int unsigned     freq;
    longint          state_re;
    longint          state_im;
    int              gradient[longint unsigned];
    int              window_sum;
    bit              whole_window;
    bit              converged;

    function new();
      reset();
    endfunction

    function void reset();
      freq         = 0;
      state_re     = 0;
      state_im     = 0;
      gradient.delete();
      window_sum   = 0;
      whole_window = 1;
      converged    = 0;
    endfunction

    static function int coefficient(int unsigned angle, bit sine);
      real turns;
      turns = real'(angle) / 512.0;
      if (sine) return int'($floor(1023.0 * $sin(2.0 * 3.141592653589793 * turns) + 0.5));
      return int'($floor(1023.0 * $cos(2.0 * 3.141592653589793 * turns) + 0.5));
    endfunction

    // A notch that is off loads its start word in every clock
    function void idle(bit enable, int unsigned start);
      if (!enable) freq = start;
    endfunction

    function int gradient_of(longint unsigned index);
      return gradient.exists(index) ? gradient[index] : 0;
    endfunction

    // One sample through the notch with the settings of the clock in which it
    // enters. Returns the output sample.
    function sn_im_sample_t step(sn_im_sample_t input_sample, bit enable, bit freeze, int unsigned radius,
                                 int unsigned step_log2, int unsigned start);
      sn_im_sample_t result;
      int            cos_value;
      int            sin_value;
      longint        rotated_re;
      longint        rotated_im;
      longint        scaled_re;
      longint        scaled_im;
      longint        difference;
      int            sign;
      int unsigned   used;
      int            lagged;

      result = input_sample;
      used = freq;
      if (input_sample.index >= 3) lagged = gradient_of(input_sample.index - 3);
      else lagged = 0;
      if (gradient.exists(input_sample.index - 8)) gradient.delete(input_sample.index - 8);

      // A window starts with every index 0 modulo 1024, and the first sample
      // after reset has index 0
      if (input_sample.index % 1024 == 0) begin
        window_sum   = 0;
        whole_window = 1;
      end

      if (!enable) begin
        freq         = start;
        state_re     = 0;
        state_im     = 0;
        gradient[input_sample.index] = 0;
        whole_window = 0;
        converged    = 0;
        return result;
      end
      if (!freeze) begin
        freq = (freq - (lagged * (1 << step_log2))) & 20'hfffff;
      end

      cos_value  = coefficient(((used + 1024) >> 11) % 512, 0);
      sin_value  = coefficient(((used + 1024) >> 11) % 512, 1);
      rotated_re = floor_shift(longint'(cos_value) * state_re - longint'(sin_value) * state_im, 10);
      rotated_im = floor_shift(longint'(cos_value) * state_im + longint'(sin_value) * state_re, 10);
      scaled_re  = floor_shift(rotated_re, radius + 2);
      scaled_im  = floor_shift(rotated_im, radius + 2);
      result.re     = clamp(input_sample.re - scaled_re, -512, 511);
      result.im     = clamp(input_sample.im - scaled_im, -512, 511);
      state_re   = clamp(input_sample.re + rotated_re - scaled_re, -(1 << 19), (1 << 19) - 1);
      state_im   = clamp(input_sample.im + rotated_im - scaled_im, -(1 << 19), (1 << 19) - 1);

      difference = longint'(result.re) * rotated_im - longint'(result.im) * rotated_re;
      sign  = input_sample.blank ? 0 : (difference > 0) ? 1 : (difference < 0) ? -1 : 0;
      gradient[input_sample.index] = sign;

      window_sum += sign;
      if (input_sample.index % 1024 == 1023) begin
        converged = whole_window && window_sum <= 64 && window_sum >= -64;
      end
      return result;
    endfunction
  endclass

  // Code that the requantizer sees for a stage component
  function automatic int value_code(int value);
    return clamp(floor_shift(value, 4), -8, 7);
  endfunction

  // ===========================================================================
  // Requantizer
  // ===========================================================================
  class sn_rq_model;
    int unsigned     threshold;
    bit              pending_valid;
    int unsigned     pending;
    bit              total_valid;
    longint unsigned total;
    int unsigned     total_log2;
    longint unsigned weight_sum;

    // Output of the latest cycle
    bit              out_valid;
    longint unsigned out_index;
    logic      [3:0] out_sample;
    bit              out_blank;
    int              applied_step;

    function new();
      reset();
    endfunction

    function void reset();
      threshold     = 2;
      pending_valid = 0;
      pending       = 2;
      total_valid   = 0;
      weight_sum    = 0;
      out_valid     = 0;
      applied_step  = 0;
    endfunction

    static function int unsigned window_log2(int unsigned setting);
      return (setting < 4) ? 4 : (setting > 23) ? 23 : setting;
    endfunction

    static function logic [1:0] bits(int code, int unsigned t);
      return {code < 0, component_magnitude(code) >= t};
    endfunction

    // One clock with or without a sample, under the settings of that clock
    function void cycle(bit valid, sn_im_sample_t sample, bit adaptive, int unsigned fixed,
                        int unsigned target, int unsigned window_setting);
      int unsigned log2;
      logic  [1:0] i_bits;
      logic  [1:0] q_bits;
      longint      fraction;
      int          stepped;
      bit          apply;
      int unsigned threshold_next;

      log2           = window_log2(window_setting);
      apply          = valid && pending_valid && (sample.index % (64'd1 << log2)) == 3;
      threshold_next = threshold;
      applied_step   = 0;
      if (!adaptive) begin
        threshold_next = fixed;
        pending_valid  = 0;
      end else begin
        if (apply) begin
          threshold_next = pending;
          applied_step   = int'(pending) - int'(threshold);
        end
        if (total_valid) begin
          fraction = longint'(total >> (total_log2 + 1));
          // T + d is formed signed, so a step down from 0 clamps to 1
          stepped = int'(threshold);
          if (fraction > longint'(target) + 4096) stepped = stepped + 1;
          else if (fraction + 4096 < longint'(target)) stepped = stepped - 1;
          if (stepped < 1) stepped = 1;
          if (stepped > 7) stepped = 7;
          pending = int'(stepped);
          pending_valid = 1;
        end else if (apply) begin
          pending_valid = 0;
        end
      end

      total_valid = 0;
      out_valid   = valid;
      if (valid) begin
        i_bits     = bits(value_code(sample.re), threshold);
        q_bits     = bits(value_code(sample.im), threshold);
        out_index  = sample.index;
        out_sample = {i_bits, q_bits};
        out_blank  = sample.blank;
        if (sample.blank) weight_sum += 2 * longint'(target);
        else weight_sum += (longint'(i_bits[0]) + longint'(q_bits[0])) << 16;
        if (sample.index % (64'd1 << log2) == (64'd1 << log2) - 1) begin
          total       = weight_sum;
          total_log2  = log2;
          total_valid = 1;
          weight_sum  = 0;
        end
      end
      threshold = threshold_next;
    endfunction
  endclass

endpackage
