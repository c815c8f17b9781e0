// =============================================================================
// sn_trk_model_pkg.sv : reference arithmetic of dump records
// =============================================================================
package sn_trk_model_pkg;

  import sn_pkg::*;

  localparam int ITERATIONS = 24;
  localparam real PI = 3.14159265358979323846;

  typedef logic [RECORD_W-1:0] record_bits_t;

  // ---------------------------------------------------------------------------
  // Constants derived from their definitions
  // ---------------------------------------------------------------------------
  // A cast from real to an integer rounds to the nearest integer
  function automatic longint unsigned atan_entry(int i);
    real value;
    value = $atan(2.0 ** (-i)) * (2.0 ** 32) / (2.0 * PI);
    return longint'(value);
  endfunction

  function automatic longint gain_reciprocal();
    real gain;
    gain = 1.0;
    for (int i = 0; i < ITERATIONS; i++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
    end
    return longint'((2.0 ** 31) / gain);
  endfunction

  // ---------------------------------------------------------------------------
  // Vectoring CORDIC
  // ---------------------------------------------------------------------------
  function automatic void cordic(input int x_in, input int y_in, output int unsigned angle,
                                 output int magnitude);
    int          x;
    int          y;
    int          x_old;
    int          y_old;
    int unsigned z;
    longint      product;
    x = x_in * 16;
    y = y_in * 16;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 32'h8000_0000;
    end
    for (int i = 0; i < ITERATIONS; i++) begin
      x_old = x;
      y_old = y;
      if (y_old >= 0) begin
        x = x_old + (y_old >>> i);
        y = y_old - (x_old >>> i);
        z = z + 32'(atan_entry(i));
      end else begin
        x = x_old - (y_old >>> i);
        y = y_old + (x_old >>> i);
        z = z - 32'(atan_entry(i));
      end
    end
    angle     = z;
    product   = longint'(x) * gain_reciprocal();
    magnitude = int'(product >>> 35);
  endfunction

  // ---------------------------------------------------------------------------
  // Normalized early minus late
  // ---------------------------------------------------------------------------
  function automatic int normalized(int d, int s);
    longint unsigned magnitude;
    longint unsigned sum;
    longint unsigned quotient;
    logic            negative;
    if (s == 0) begin
      return 0;
    end
    negative  = (d < 0) != (s < 0);
    magnitude = (d < 0) ? longint'(-longint'(d)) : longint'(d);
    sum       = (s < 0) ? longint'(-longint'(s)) : longint'(s);
    if (((magnitude << 16) >> 31) >= sum) begin
      quotient = 64'h7fff_ffff;
    end else begin
      quotient = (magnitude << 16) / sum;
    end
    return negative ? -int'(quotient) : int'(quotient);
  endfunction

  // ---------------------------------------------------------------------------
  // Record and update entry of one dump
  // ---------------------------------------------------------------------------
  function automatic int tap_i(sn_dump_t dump, int tap);
    return int'($signed(dump.acc[tap][2*ACC_W-1:ACC_W]));
  endfunction

  function automatic int tap_q(sn_dump_t dump, int tap);
    return int'($signed(dump.acc[tap][ACC_W-1:0]));
  endfunction

  // ---------------------------------------------------------------------------
  // Loop steps, one closed-loop or open-loop dump
  // ---------------------------------------------------------------------------
  typedef longint unsigned loop_words_t[16];

  typedef struct {
    bit          is_null;
    int unsigned carr_rate;
    int unsigned code_rate;
    int          jump;
    int unsigned snr;
    bit          phase_lock;
    bit          code_lock;
    bit          pll;
    bit          fll;
    bit          sec_sync;
    bit          init;
    bit          boc_skip;
    int unsigned sec_index;
    bit          sec_set;
    int unsigned sec_place;
    int          e16;
    int          fe16;
  } loop_result_t;

  function automatic longint unsigned high_part(longint unsigned value);
    longint unsigned shifted;
    shifted = value >> 16;
    return (shifted > 64'h7fff_ffff) ? 64'h7fff_ffff : shifted;
  endfunction

  // Gain in coefficient format times a signed error
  function automatic longint gain_times(longint unsigned gain, longint error);
    longint mantissa;
    int     exponent;
    mantissa = longint'(gain & 64'h7ff);
    exponent = int'((gain >> 11) & 64'h1f);
    return (mantissa * error) << exponent;
  endfunction

  function automatic longint quotient16(longint n, longint d);
    if (d == 0) return 0;
    if (((n * 65536) >> 31) >= d) return 64'h7fff_ffff;
    return (n * 65536) / d;
  endfunction

  function automatic int fold32(int angle);
    if (angle >= 32'sh4000_0000) return angle - 32'sh8000_0000;
    if (angle < -32'sh4000_0000) return angle + 32'sh8000_0000;
    return angle;
  endfunction

  function automatic int fold16(int angle);
    if (angle >= 16384) return angle - 32768;
    if (angle < -16384) return angle + 32768;
    return angle;
  endfunction

  function automatic int signed16(longint unsigned value);
    return int'(shortint'(value[15:0]));
  endfunction

  function automatic bit sec_chip(loop_words_t bank, int index);
    if (index < 64) return bank[5][index];
    if (index < 100) return bank[6][index-64];
    return 0;
  endfunction

  function automatic loop_result_t loop_step(ref loop_words_t bank, input sn_dump_t dump,
                                             input int unsigned theta, input int eml,
                                             input longint unsigned prompt_power,
                                             input longint unsigned noise_power);
    loop_result_t    r;
    longint unsigned ctl;
    int              carr_seed;
    longint unsigned code_seed;
    int              aid_ratio;
    longint unsigned c1, c2, c3, f1, f2, k1, k2, phase_thr, snr_thr, boc_thr, snr_scale;
    longint          scaled;
    bit              synced_before;
    bit              unambiguous;
    int unsigned     angle;
    longint unsigned tag;
    bit              cont;
    longint          dp, pve, pvl;
    longint          w, a, v, pd, pp, pn;
    longint unsigned sum_ve, sum_vl, sum_p;
    int              boc_count, holdoff, lock_count, code_lock;
    int              sec_index, sec_count, sec_sync, sec_pol, sign;
    int              shift, m, j, b, skip;
    longint          n, d;
    int              e, e16, fe16, ep, prev16, window;
    longint          out, code_out, aid;
    int              carr, q, rdiff;
    bit              costas, fll, boc;
    longint          ip, qp;

    r         = '{default: 0};
    r.is_null = 1;
    ip        = tap_i(dump, 2);
    qp        = tap_q(dump, 2);

    // Open loop: the tag is written with valid clear
    if (dump.mode != MODE_CLOSED) begin
      bank[7] = (longint'(theta >> 16) << 48) | (longint'(dump.gen) << 32) | longint'(dump.epoch);
      return r;
    end

    ctl       = bank[1] & 64'hffff_ffff;
    aid_ratio = int'(bank[1] >> 32);
    carr_seed = int'(bank[0] & 64'hffff_ffff);
    code_seed = bank[0] >> 32;
    c1        = bank[2] & 16'hffff;
    c2        = (bank[2] >> 16) & 16'hffff;
    c3        = (bank[2] >> 32) & 16'hffff;
    f1        = (bank[2] >> 48) & 16'hffff;
    f2        = bank[3] & 16'hffff;
    k1        = (bank[3] >> 16) & 16'hffff;
    k2        = (bank[3] >> 32) & 16'hffff;
    phase_thr = (bank[3] >> 48) & 16'hffff;
    snr_thr   = bank[4] & 16'hffff;
    boc_thr   = (bank[4] >> 16) & 16'hffff;
    snr_scale = (bank[4] >> 32) & 16'hffff;
    if (snr_scale == 0) snr_scale = 16384;
    costas    = ctl[0];
    fll       = ctl[1];
    boc       = ctl[2];
    m         = int'((ctl >> 8) & 64'h7f);
    shift     = int'((ctl >> 16) & 64'hf);
    window    = int'((ctl >> 24) & 64'hff);
    if (window == 0) window = 1;

    dp  = ip * ip - qp * qp;
    pve = longint'(tap_i(dump, 0)) * tap_i(dump, 0) + longint'(tap_q(dump, 0)) * tap_q(dump, 0);
    pvl = longint'(tap_i(dump, 4)) * tap_i(dump, 4) + longint'(tap_q(dump, 4)) * tap_q(dump, 4);

    // 1. Continuity
    tag    = bank[7];
    prev16 = signed16(tag >> 48);
    cont   = tag[40] && (tag[39:32] == dump.gen) && (tag[31:0] == 32'(dump.epoch - 1)) &&
        (dump.epoch != 0);
    if (cont) begin
      w          = bank[8];
      a          = bank[9];
      v          = bank[10];
      pd         = bank[11];
      pp         = bank[12];
      pn         = bank[13];
      sum_ve     = bank[14] & 64'hffff_ffff;
      sum_vl     = bank[14] >> 32;
      sum_p      = bank[15] & 64'hffff_ffff;
      boc_count  = int'((bank[15] >> 32) & 64'hff);
      holdoff    = int'(bank[15][40]);
      lock_count = int'((bank[15] >> 41) & 64'hf);
      code_lock  = int'(bank[15][45]);
      sec_index  = int'((bank[15] >> 46) & 64'h7f);
      sec_count  = int'((bank[15] >> 53) & 64'h7f);
      sec_sync   = int'(bank[15][60]);
      sec_pol    = int'(bank[15][61]);
      sign       = int'(bank[15][62]);
    end else begin
      w          = longint'(carr_seed) << 32;
      a          = 0;
      v          = longint'(code_seed) << 32;
      pd         = dp;
      pp         = longint'(prompt_power);
      pn         = longint'(noise_power);
      sum_ve     = 0;
      sum_vl     = 0;
      sum_p      = 0;
      boc_count  = 0;
      holdoff    = 0;
      lock_count = 15;
      code_lock  = 1;
      sec_index  = 0;
      sec_count  = 0;
      sec_sync   = 0;
      sec_pol    = 0;
      sign       = 0;
    end
    r.init = !cont;
    angle  = theta;

    // 2. Averages
    if (cont) begin
      pd = pd + ((dp - pd) >>> shift);
      pp = pp + ((longint'(prompt_power) - pp) >>> shift);
      pn = pn + ((longint'(noise_power) - pn) >>> shift);
    end

    // 3. Phase lock
    r.phase_lock = (pd >>> 16) > ((longint'(high_part(pp)) * longint'(phase_thr)) >>> 16);

    // 4. SNR
    n     = longint'(high_part((pp > pn) ? longint'(pp - pn) : 0));
    d     = longint'(high_part(pn));
    scaled = (quotient16(n, d) * longint'(snr_scale)) >>> 14;
    r.snr  = int'((scaled > 64'sh7fff_ffff) ? 64'sh7fff_ffff : scaled);

    // 5. Code lock
    if ((r.snr >> 8) >= snr_thr) begin
      if (lock_count < 15) lock_count++;
    end else begin
      if (lock_count > 0) lock_count--;
    end
    code_lock   = code_lock && (lock_count != 0);
    r.code_lock = code_lock;

    if (code_lock) begin
      // 6. Secondary sync
      b    = (ip < 0);
      j    = sec_index;
      skip = 0;
      synced_before = sec_sync;
      if (m >= 2 && !dump.sec_on) begin
        if (cont && !sec_sync) begin
          if (j == 0 || ((b ^ sign) == (sec_chip(bank, j) ^ sec_chip(bank, (j + m - 1) % m)))) begin
            sec_count++;
            if (sec_count == m) begin
              sec_sync = 1;
              sec_pol  = b ^ sec_chip(bank, j);
            end
          end else begin
            sec_count = 0;
            skip      = 1;
          end
        end
        sec_index = (j + 1 + skip) % m;
      end else if (m >= 2 && cont && !sec_sync) begin
        // Codes wiped in the lane: the sign must not change
        if (b == sign) begin
          sec_count++;
          if (sec_count == m) begin
            sec_sync = 1;
            sec_pol  = b;
          end
        end else begin
          sec_count = 0;
        end
      end
      sign        = b;
      r.sec_index = j;
      r.sec_sync  = sec_sync;
      // The lane is asked to switch until a dump shows it has
      if (m >= 2 && sec_sync && !dump.sec_on) begin
        r.sec_set   = 1;
        r.sec_place = (j + 2) % m;
      end

      // 7. Carrier discriminator
      unambiguous = !costas && (m < 2 || sec_sync);
      angle = theta;
      if (unambiguous && m >= 2 && (dump.sec_on ? sec_pol : (sec_chip(bank, j) ^ sec_pol))) begin
        angle = angle + 32'h8000_0000;
      end
      e     = unambiguous ? int'(angle) : fold32(int'(theta));
      e16   = e >>> 16;
      r.e16 = e16;
      r.pll = unambiguous;

      // 8. FLL discriminator
      fe16 = 0;
      if (fll && cont) begin
        fe16 = signed16(longint'((angle >> 16) - prev16));
        if (!(!costas && (m < 2 || synced_before || dump.sec_on))) fe16 = fold16(fe16);
      end
      r.fe16 = fe16;

      // 9. Carrier filter
      r.fll = fll && cont && !r.phase_lock;
      ep    = e16;
      a     = a + gain_times(c3, ep) + gain_times(f2, r.fll ? fe16 : 0);
      w     = w + a + gain_times(c2, ep) + gain_times(f1, r.fll ? fe16 : 0);
      out   = w + gain_times(c1, ep);
      carr  = int'((out + 64'sh8000_0000) >>> 32);

      // 10. Code filter
      v        = v - gain_times(k2, eml);
      rdiff    = carr - carr_seed;
      aid      = longint'(rdiff) * longint'(aid_ratio);
      code_out = v - gain_times(k1, eml) + aid;
      q        = int'((code_out + 64'sh8000_0000) >>> 32);

      r.is_null   = 0;
      r.carr_rate = carr;
      r.code_rate = (q > 0) ? q : 0;

      // 11. BOC ambiguity check
      if (boc) begin
        if (holdoff) begin
          holdoff    = 0;
          r.boc_skip = 1;
        end else begin
          sum_ve = (sum_ve + (longint'(pve) >> 24)) & 64'hffff_ffff;
          sum_vl = (sum_vl + (longint'(pvl) >> 24)) & 64'hffff_ffff;
          sum_p  = (sum_p + (prompt_power >> 24)) & 64'hffff_ffff;
          boc_count++;
          if (boc_count == window) begin
            longint unsigned limit;
            limit = (sum_p * boc_thr) >> 8;
            if (sum_ve > limit) r.jump = -8;
            else if (sum_vl > limit) r.jump = 8;
            sum_ve    = 0;
            sum_vl    = 0;
            sum_p     = 0;
            boc_count = 0;
            holdoff   = (r.jump != 0);
          end
        end
      end
    end

    // 12. Write-back
    bank[7]  = (longint'(angle >> 16) << 48) | (64'd1 << 40) | (longint'(dump.gen) << 32) |
        longint'(dump.epoch);
    bank[8]  = w;
    bank[9]  = a;
    bank[10] = v;
    bank[11] = pd;
    bank[12] = pp;
    bank[13] = pn;
    bank[14] = (sum_vl << 32) | sum_ve;
    bank[15] = sum_p | (longint'(boc_count) << 32) | (longint'(holdoff) << 40) |
        (longint'(lock_count) << 41) | (longint'(code_lock) << 45) |
        (longint'(sec_index) << 46) | (longint'(sec_count) << 53) | (longint'(sec_sync) << 60) |
        (longint'(sec_pol) << 61) | (longint'(sign) << 62);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Record and update entry of one dump
  // ---------------------------------------------------------------------------
  function automatic record_bits_t record(sn_dump_t dump, ref loop_words_t bank,
                                          output sn_update_t entry);
    logic        [15:0][63:0] words;
    int unsigned              angle;
    int unsigned              unused_angle;
    int                       prompt_magnitude;
    int                       early;
    int                       late;
    int                       eml;
    longint                   prompt_power;
    longint                   noise_power;
    loop_result_t             r;

    words = '0;
    words[1][47:0]  = dump.end_sample;
    words[1][63:48] = dump.meas.seq;
    words[2][23:0]  = dump.sample_count;
    words[2][24]    = dump.meas.valid;
    words[2][51:32] = dump.meas.code_chip;
    for (int t = 0; t < 7; t++) begin
      words[3+t][31:0]  = 32'(tap_i(dump, t));
      words[3+t][63:32] = 32'(tap_q(dump, t));
    end
    words[10][31:0] = dump.meas.code_epoch;
    words[10][63:32] = dump.meas.code_frac;
    words[11][31:0] = dump.meas.carr_cycles;
    words[11][63:32] = dump.meas.carr_frac;

    prompt_power = longint'(tap_i(dump, 2)) * tap_i(dump, 2) +
        longint'(tap_q(dump, 2)) * tap_q(dump, 2);
    noise_power = longint'(tap_i(dump, 6)) * tap_i(dump, 6) +
        longint'(tap_q(dump, 6)) * tap_q(dump, 6);
    words[12] = prompt_power;
    words[13] = noise_power;

    cordic(tap_i(dump, 2), tap_q(dump, 2), angle, prompt_magnitude);
    cordic(tap_i(dump, 1), tap_q(dump, 1), unused_angle, early);
    cordic(tap_i(dump, 3), tap_q(dump, 3), unused_angle, late);
    eml              = normalized(early - late, early + late);
    words[14][31:0]  = angle;
    words[14][63:32] = prompt_magnitude;
    words[15][31:0]  = eml;

    r = loop_step(bank, dump, angle, eml, prompt_power, noise_power);
    if (dump.mode == MODE_CLOSED) begin
      words[12][31:0]  = r.carr_rate;
      words[12][63:32] = r.code_rate;
      words[13]        = '0;
      words[13][31:0]  = r.snr;
      words[13][40:32] = 9'(r.jump);
      words[13][48]    = r.phase_lock;
      words[13][49]    = r.code_lock;
      words[13][50]    = r.pll;
      words[13][51]    = r.fll;
      words[13][52]    = r.sec_sync;
      words[13][53]    = r.init;
      words[13][54]    = r.boc_skip;
      words[13][61:55] = 7'(r.sec_index);
      words[13][62]    = r.sec_set;
      words[15][47:32] = 16'(r.e16);
      words[15][63:48] = 16'(r.fe16);
    end

    words[0][3:0]   = 4'h1;
    words[0][14:8]  = dump.chan;
    words[0][15]    = dump.part;
    words[0][23:16] = dump.gen;
    words[0][25:24] = dump.lane;
    words[0][26]    = dump.mode;
    words[0][27]    = dump.saturated;
    words[0][28]    = dump.deadline_miss;
    words[0][29]    = dump.overrun;
    words[0][30]    = r.is_null;
    words[0][31]    = dump.sec_on;
    words[0][63:32] = dump.epoch;

    entry                 = '0;
    entry.valid           = 1'b1;
    entry.is_null         = r.is_null;
    entry.epoch           = dump.epoch;
    entry.gen             = dump.gen;
    entry.carr_rate       = r.carr_rate;
    entry.code_rate       = r.code_rate;
    entry.jump_sixteenths = JUMP_W'(r.jump);
    entry.sec_set         = r.sec_set;
    entry.sec_index       = SEC_INDEX_W'(r.sec_place);
    return words;
  endfunction

endpackage
