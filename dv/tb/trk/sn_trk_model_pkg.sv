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

  function automatic record_bits_t record(sn_dump_t dump);
    logic        [15:0][63:0] words;
    int unsigned              angle;
    int unsigned              unused_angle;
    int                       prompt_magnitude;
    int                       early;
    int                       late;
    longint                   prompt_power;
    longint                   noise_power;

    words = '0;
    words[0][3:0]   = 4'h1;
    words[0][14:8]  = dump.chan;
    words[0][15]    = dump.part;
    words[0][23:16] = dump.gen;
    words[0][25:24] = dump.lane;
    words[0][26]    = dump.mode;
    words[0][27]    = dump.saturated;
    words[0][28]    = dump.deadline_miss;
    words[0][29]    = dump.overrun;
    words[0][30]    = 1'b1;
    words[0][63:32] = dump.epoch;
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
    words[14][31:0]  = angle;
    words[14][63:32] = prompt_magnitude;
    words[15][31:0]  = normalized(early - late, early + late);
    return words;
  endfunction

  function automatic sn_update_t update(sn_dump_t dump);
    sn_update_t entry;
    entry         = '0;
    entry.valid   = 1'b1;
    entry.is_null = 1'b1;
    entry.epoch   = dump.epoch;
    entry.gen     = dump.gen;
    return entry;
  endfunction

endpackage
