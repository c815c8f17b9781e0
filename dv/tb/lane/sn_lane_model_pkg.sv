// =============================================================================
// sn_lane_model_pkg.sv : per-sample reference model of one lane channel
// =============================================================================
package sn_lane_model_pkg;

  // ---------------------------------------------------------------------------
  // Constants of the lane specification
  // ---------------------------------------------------------------------------
  localparam int JOB_SAMPLES = 2048;
  localparam int TAPS = 7;
  localparam int ACC_BITS = 24;
  localparam longint ACC_HIGH = (longint'(1) << (ACC_BITS - 1)) - 1;
  localparam longint ACC_LOW = -(longint'(1) << (ACC_BITS - 1));
  localparam longint COUNT_TOP = (longint'(1) << 24) - 1;
  localparam longint UNIT = longint'(1) << 32;

  typedef enum int {
    MODEL_BPSK       = 0,
    MODEL_BOC11      = 1,
    MODEL_CBOC_DATA  = 2,
    MODEL_CBOC_PILOT = 3,
    MODEL_ALTBOC     = 4
  } model_mod_e;

  // ---------------------------------------------------------------------------
  // One code generator's chip stream, primary XOR secondary
  // ---------------------------------------------------------------------------
  class code_stream;
    bit enabled;
    int period;
    int lane_period;
    int slot;
    int sec_length;
    bit primary[];
    bit secondary[];

    function new(int period_chips, int secondary_chips, int unsigned seed);
      int unsigned state;
      enabled     = 1'b1;
      period      = period_chips;
      lane_period = period_chips;
      slot        = -1;
      sec_length  = secondary_chips;
      primary     = new[period_chips];
      secondary   = new[(secondary_chips > 0) ? secondary_chips : 1];
      state       = (seed == 0) ? 32'h1234_5678 : seed;
      foreach (primary[i]) begin
        state      = state * 32'd1664525 + 32'd1013904223;
        primary[i] = state[28];
      end
      foreach (secondary[i]) begin
        state        = state * 32'd1664525 + 32'd1013904223;
        secondary[i] = (secondary_chips > 0) ? state[27] : 1'b0;
      end
    endfunction

    function bit chip_bit(longint index);
      longint period_index;
      int     chip;
      int     secondary_index;
      bit     value;
      period_index = index / longint'(period);
      chip         = int'(index - period_index * longint'(period));
      value        = primary[chip];
      if (sec_length > 0) begin
        secondary_index = int'(period_index % longint'(sec_length));
        value           = value ^ secondary[secondary_index];
      end
      return value;
    endfunction

    // Chip value +1 for a 0 bit, -1 for a 1 bit, 0 before the first chip, when off or in a
    // slot of the other code of a CM/CL pair
    function int value(longint index);
      if (!enabled || index < 0) return 0;
      if (slot >= 0) begin
        if (int'(index % 2) != slot) return 0;
        return chip_bit(index / 2) ? -1 : 1;
      end
      return chip_bit(index) ? -1 : 1;
    endfunction

    // Shift-register code by the serial model of the code unit
    function void load_lfsr(int unsigned taps_a, int unsigned start_a, int unsigned taps_b,
                            int unsigned start_b, int restart_a, int restart_b, int sec_chips,
                            bit [127:0] sec_bits);
      int unsigned reg_a;
      int unsigned reg_b;
      reg_a = start_a;
      reg_b = start_b;
      for (int c = 0; c < period; c++) begin
        if (c != 0 && c == restart_a) reg_a = start_a;
        if (c != 0 && c == restart_b) reg_b = start_b;
        primary[c] = reg_a[0] ^ reg_b[0];
        reg_a = (reg_a >> 1) ^ (reg_a[0] ? taps_a : 0);
        reg_b = (reg_b >> 1) ^ (reg_b[0] ? taps_b : 0);
      end
      sec_length = (sec_chips > 0) ? sec_chips : 1;
      secondary  = new[sec_length];
      foreach (secondary[k]) secondary[k] = sec_bits[k];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Expected outputs
  // ---------------------------------------------------------------------------
  typedef struct {
    int              epoch;
    bit              saturated;
    longint          sample_count;
    longint          end_sample;
    longint          acc[TAPS][2];
    bit              meas_valid;
    int              meas_seq;
    longint          meas_code_epoch;
    longint          meas_code_chip;
    longint          meas_code_frac;
    longint unsigned meas_carr;
    bit              overrun;
  } model_dump_t;

  typedef struct {
    bit          valid;
    bit          set_carr_rate;
    bit          set_code_rate;
    bit          set_carr_phase;
    bit          jump;
    bit          slew;
    bit          stop;
    int unsigned carr_rate;
    int unsigned code_rate;
    int unsigned carr_phase;
    int          jump_sixteenths;
    int unsigned slew_samples;
  } model_cmd_t;

  typedef struct {
    longint next_start;
    bit     next_epoch_start;
    int     next_epoch;
    bit     stopped;
    bit     overrun;
  } model_wb_t;

  // ---------------------------------------------------------------------------
  // Tables, computed from their defining formulas
  // ---------------------------------------------------------------------------
  function automatic int carrier_cos(int index);
    return int'(6.0 * $cos(2.0 * 3.14159265358979 * (real'(index) + 0.5) / 16.0));
  endfunction

  function automatic int carrier_sin(int index);
    return int'(6.0 * $sin(2.0 * 3.14159265358979 * (real'(index) + 0.5) / 16.0));
  endfunction

  function automatic int side_cos(int segment);
    return int'(13.0 * $cos(3.14159265358979 / 8.0 + real'(segment) * 3.14159265358979 / 4.0));
  endfunction

  function automatic int side_sin(int segment);
    return int'(13.0 * $sin(3.14159265358979 / 8.0 + real'(segment) * 3.14159265358979 / 4.0));
  endfunction

  function automatic int sample_component(bit sign, bit mag);
    return (sign ? -1 : 1) * (mag ? 3 : 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel model
  // ---------------------------------------------------------------------------
  class channel_model;
    // Configuration
    int              pilot_mod;
    int              data_mod;
    int              pilot_gen;
    int              data_gen;
    int              epoch_gen;
    bit              sec_align;
    int              early;
    int              very;
    int              dump_periods;
    code_stream      codes        [   4];
    int              band;

    // State
    longint unsigned phi;
    longint          carr_rate;
    longint          code_rate;
    longint          psi;
    int unsigned     noise;
    longint          acc          [TAPS] [2];
    bit              saturated;
    longint          sample_count;
    longint          wraps;
    int              since_dump;
    int              epoch;
    bit              armed;
    bit              meas_pending;
    model_dump_t     meas_hold;
    bit              prepared;
    int              pending_jump;

    // Measurement epoch, fixed for a test
    bit              meas_enable;
    longint          meas_sample;
    int              meas_seq;

    model_dump_t     dumps        [   $];
    model_wb_t       wbs          [   $];

    // Sample positions within a block at which the masks were raised
    int              wrap_at      [  16];
    int              sec_at       [  16];
    int              dump_at      [  16];
    int              all_three;

    function new(int unsigned words[64], code_stream streams[4], int band_index);
      int unsigned code_phase;
      pilot_mod = int'(words[0][2:0]);
      data_mod  = int'(words[0][6:4]);
      if (pilot_mod > 4) pilot_mod = 0;
      if (data_mod > 4) data_mod = 0;
      pilot_gen    = int'(words[0][9:8]);
      data_gen     = int'(words[0][11:10]);
      epoch_gen    = int'(words[0][13:12]);
      sec_align    = words[0][16];
      early        = int'(words[5][15:0]);
      very         = int'(words[5][31:16]);
      dump_periods = int'(words[6][11:0]);
      if (dump_periods == 0) dump_periods = 1;
      codes        = streams;
      band         = band_index;

      phi          = longint'(words[2]);
      carr_rate    = longint'(signed'(words[1]));
      code_rate    = longint'(words[3][30:0]);
      code_phase   = words[4];
      psi          = longint'((early > very) ? early : very) * 65536 + longint'(code_phase);
      noise        = (words[7][19:0] == 0) ? 1 : words[7][19:0];
      saturated    = 1'b0;
      sample_count = 0;
      wraps        = 0;
      since_dump   = 0;
      epoch        = 0;
      armed        = 1'b0;
      meas_pending = 1'b0;
      meas_enable  = 1'b0;
      prepared     = 1'b0;
      pending_jump = 0;
      all_three    = 0;
      foreach (acc[t, c]) acc[t][c] = 0;
      foreach (wrap_at[i]) begin
        wrap_at[i] = 0;
        sec_at[i]  = 0;
        dump_at[i] = 0;
      end
    endfunction

    // Replica of one tap as {I, Q}
    function void replica(int mod, bit pilot, int gen, longint phase, output int rep_i,
                          output int rep_q);
      longint index;
      longint frac;
      int     half;
      int     twelfth;
      int     s1;
      int     s6;
      int     c;
      int     segment;
      index   = (phase >= 0) ? phase / UNIT : -((-phase + UNIT - 1) / UNIT);
      frac    = phase - index * UNIT;
      half    = int'(frac >> 31);
      twelfth = int'((frac * 12) >> 32);
      s1      = half ? -1 : 1;
      s6      = (twelfth % 2) ? -1 : 1;
      c       = codes[gen].value(index);
      rep_q   = 0;
      case (mod)
        MODEL_BOC11:      rep_i = c * s1;
        MODEL_CBOC_DATA:  rep_i = c * (19 * s1 + 6 * s6);
        MODEL_CBOC_PILOT: rep_i = c * (19 * s1 - 6 * s6);
        MODEL_ALTBOC: begin
          segment = int'((twelfth + 4 * (index % 2)) % 8);
          if (pilot) begin
            rep_i = (codes[1].value(index) - codes[3].value(index)) * side_sin(segment);
            rep_q = (codes[1].value(index) + codes[3].value(index)) * side_cos(segment);
          end else begin
            rep_i = (codes[0].value(index) + codes[2].value(index)) * side_cos(segment);
            rep_q = (codes[2].value(index) - codes[0].value(index)) * side_sin(segment);
          end
        end
        default:          rep_i = c;
      endcase
    endfunction

    function void flush(ref longint block_sum[TAPS][2]);
      foreach (acc[t, c]) begin
        longint value;
        value = acc[t][c] + block_sum[t][c];
        if (value > ACC_HIGH) begin
          value     = ACC_HIGH;
          saturated = 1'b1;
        end else if (value < ACC_LOW) begin
          value     = ACC_LOW;
          saturated = 1'b1;
        end
        acc[t][c]       = value;
        block_sum[t][c] = 0;
      end
    endfunction

    function void capture(longint code_phase, longint unsigned carrier_phase, longint period);
      meas_pending              = 1'b1;
      meas_hold.meas_seq        = meas_seq;
      meas_hold.meas_code_epoch = (code_phase / UNIT) / period;
      meas_hold.meas_code_chip  = (code_phase / UNIT) % period;
      meas_hold.meas_code_frac  = code_phase % UNIT;
      meas_hold.meas_carr       = carrier_phase;
    endfunction

    // A capture in a slewed span has no phases. The epoch is constant in this
    // bench, so the span holds exactly the one epoch.
    function void capture_no_phase();
      meas_pending              = 1'b1;
      meas_hold.meas_seq        = meas_seq;
      meas_hold.meas_code_epoch = 1;
      meas_hold.meas_code_chip  = (1 << 20) - 1;
      meas_hold.meas_code_frac  = 0;
      meas_hold.meas_carr       = 0;
    endfunction

    function void emit_dump(longint end_sample, bit overrun);
      model_dump_t d;
      d            = meas_hold;
      d.meas_valid = meas_pending;
      if (!meas_pending) begin
        d.meas_seq        = 0;
        d.meas_code_epoch = 0;
        d.meas_code_chip  = 0;
        d.meas_code_frac  = 0;
        d.meas_carr       = 0;
      end
      d.epoch        = epoch;
      d.saturated    = saturated;
      d.sample_count = sample_count;
      d.end_sample   = end_sample;
      d.overrun      = overrun;
      foreach (acc[t, c]) d.acc[t][c] = acc[t][c];
      dumps.push_back(d);
      foreach (acc[t, c]) acc[t][c] = 0;
      saturated    = 1'b0;
      sample_count = 0;
      since_dump   = 0;
      meas_pending = 1'b0;
    endfunction

    // One job from sample b; sample and blank flags come from the testbench arrays, and a
    // faulty ring word (or -1) ends the job with an overrun
    function longint run_job(longint b, bit epoch_start, model_cmd_t cmd, longint faulty_word,
                             ref bit [3:0] samples[], ref bit blanks[]);
      longint          s;
      longint          block;
      longint          block_sum    [TAPS][2];
      longint          block_count;
      longint          period;
      int              sec_length;
      bit              dump;
      longint          psi_b;
      longint unsigned phi_b;
      model_wb_t       w;
      bit              begin_epoch;
      int              jump;
      longint          hold;
      longint          epoch_psi;
      bit              overrun;
      longint          fault_sample;

      period       = longint'(codes[epoch_gen].lane_period);
      begin_epoch  = 1'b0;
      jump         = 0;
      hold         = 0;
      overrun      = 1'b0;
      fault_sample = (faulty_word < 0) ? -1 : ((faulty_word * 128 > b) ? faulty_word * 128 : b);

      // Epoch start: command, then stop, slew or the jump
      if (epoch_start && !prepared) begin
        if (cmd.valid && cmd.set_carr_rate) carr_rate = longint'(signed'(cmd.carr_rate));
        if (cmd.valid && cmd.set_code_rate) code_rate = longint'(cmd.code_rate[30:0]);
        if (cmd.valid && cmd.set_carr_phase) phi = {phi[63:32], cmd.carr_phase};
        if (cmd.valid && cmd.jump) begin
          jump = cmd.jump_sixteenths;
          if (jump > 128) jump = 128;
          if (jump < -128) jump = -128;
        end
        if (cmd.valid && cmd.stop) begin
          w = '{
              next_start: b,
              next_epoch_start: 1'b1,
              next_epoch: epoch,
              stopped: 1'b1,
              overrun: 1'b0
          };
          wbs.push_back(w);
          return b;
        end
        if (cmd.valid && cmd.slew) begin
          if (meas_enable && meas_sample >= b && meas_sample < b + longint'(cmd.slew_samples)) begin
            capture_no_phase();
          end
          phi = phi + longint'(cmd.slew_samples) * carr_rate;
          prepared = 1'b1;
          pending_jump = jump;
          w = '{
              next_start: b + longint'(cmd.slew_samples),
              next_epoch_start: 1'b1,
              next_epoch: epoch,
              stopped: 1'b0,
              overrun: 1'b0
          };
          wbs.push_back(w);
          return b + longint'(cmd.slew_samples);
        end
        begin_epoch = 1'b1;
      end else if (prepared) begin
        jump        = pending_jump;
        prepared    = 1'b0;
        begin_epoch = 1'b1;
      end
      epoch_psi = psi;
      if (begin_epoch && jump > 0) psi = psi + longint'(jump) * (longint'(1) << 28);
      if (begin_epoch && jump < 0) begin
        hold = longint'(-jump) * (longint'(1) << 28);
        if (hold > 2047 * code_rate) hold = 2047 * code_rate;
        psi = psi - hold;
      end

      sec_length  = codes[epoch_gen].sec_length;
      psi_b       = psi;
      phi_b       = phi;
      dump        = 1'b0;
      block       = -1;
      block_count = 0;
      foreach (block_sum[t, c]) block_sum[t][c] = 0;

      for (s = b; s < b + JOB_SAMPLES; s++) begin
        longint          psi_s;
        longint unsigned phi_s;
        bit              new_bit;
        int              noise_sign;
        bit              held;
        psi_s = psi_b + (s - b) * code_rate;
        phi_s = phi_b + longint'(s - b) * carr_rate;
        held  = (s - b) * code_rate < hold;

        if (s == fault_sample) begin
          overrun = 1'b1;
          break;
        end

        // Period entry and the masks it raises
        if (!held && armed && ((psi_s % UNIT) < code_rate) &&
            (((psi_s / UNIT) % period) == 0)) begin
          bit sec_edge;
          wraps++;
          since_dump++;
          sec_edge = (sec_length <= 1) || ((wraps % sec_length) == 0);
          wrap_at[s%16]++;
          if (sec_edge) sec_at[s%16]++;
          if ((since_dump >= dump_periods) || (sec_align && sec_edge)) begin
            dump_at[s%16]++;
            if (sec_edge) all_three++;
            dump = 1'b1;
            break;
          end
        end
        if (!held) armed = 1'b1;

        // Measurement capture, at the epoch start phase while held
        if (meas_enable && s == meas_sample) begin
          capture(held ? epoch_psi : psi_s, phi_s, period);
        end

        // Noise sequence step
        new_bit    = noise[19] ^ noise[16];
        noise      = ((noise << 1) | new_bit) & 32'h000F_FFFF;
        noise_sign = new_bit ? -1 : 1;

        if (!blanks[s/4] && !held) begin
          int j;
          int wipe_i;
          int wipe_q;
          int value_i;
          int value_q;
          longint offsets[5];
          int rep_i[TAPS];
          int rep_q[TAPS];

          if ((s >> 4) != block) begin
            flush(block_sum);
            if (block_count != 0) begin
              sample_count = (sample_count + block_count > COUNT_TOP) ? COUNT_TOP :
                  sample_count + block_count;
            end
            block_count = 0;
            block = s >> 4;
          end

          value_i = sample_component(samples[s][3], samples[s][2]);
          value_q = sample_component(samples[s][1], samples[s][0]);
          j = int'(phi_s[31:28]);
          wipe_i = value_i * carrier_cos(j) + value_q * carrier_sin(j);
          wipe_q = value_q * carrier_cos(j) - value_i * carrier_sin(j);

          offsets = '{
              -longint'(very) * 65536,
              -longint'(early) * 65536,
              0,
              longint'(early) * 65536,
              longint'(very) * 65536
          };
          for (int t = 0; t < 5; t++) begin
            replica(pilot_mod, 1'b1, pilot_gen, psi_s + offsets[t], rep_i[t], rep_q[t]);
          end
          replica(data_mod, 1'b0, data_gen, psi_s, rep_i[5], rep_q[5]);
          rep_i[6] = rep_i[2] * noise_sign;
          rep_q[6] = rep_q[2] * noise_sign;

          for (int t = 0; t < TAPS; t++) begin
            block_sum[t][0] += longint'(wipe_i * rep_i[t] + wipe_q * rep_q[t]);
            block_sum[t][1] += longint'(wipe_q * rep_i[t] - wipe_i * rep_q[t]);
          end
          block_count++;
        end
      end

      flush(block_sum);
      sample_count = (sample_count + block_count > COUNT_TOP) ? COUNT_TOP :
          sample_count + block_count;

      psi = psi_b + (s - b) * code_rate;
      phi = phi_b + longint'(s - b) * carr_rate;

      if (overrun) begin
        emit_dump(s, 1'b1);
        w = '{
            next_start: b,
            next_epoch_start: 1'b0,
            next_epoch: epoch,
            stopped: 1'b1,
            overrun: 1'b1
        };
        wbs.push_back(w);
        return b;
      end

      if (dump) begin
        emit_dump(s, 1'b0);
        epoch++;
        armed = 1'b0;
      end

      w.next_start       = s;
      w.next_epoch_start = dump;
      w.next_epoch       = epoch;
      w.stopped          = 1'b0;
      w.overrun          = 1'b0;
      wbs.push_back(w);
      return s;
    endfunction
  endclass

endpackage
