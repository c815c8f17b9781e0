// =============================================================================
// sn_chan_model_pkg.sv : reference model of channel control and admission
// =============================================================================
package sn_chan_model_pkg;

  import sn_build_pkg::*;
  import sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Result codes and registers of the channel block
  // ---------------------------------------------------------------------------
  typedef enum int {
    R_OK       = 0,
    R_STATE    = 1,
    R_BUSY     = 2,
    R_LANE     = 3,
    R_BAND     = 4,
    R_LOAD     = 5,
    R_SHARE    = 6,
    R_SLOTS    = 7,
    R_PAST     = 8,
    R_INTERVAL = 9,
    R_CODE     = 10,
    R_RATE     = 11,
    R_LATE     = 12,
    R_PENDING  = 13,
    R_ADDRESS  = 14,
    R_OWNER    = 15
  } result_e;

  typedef enum int {
    S_FREE    = 0,
    S_STOPPED = 1,
    S_RUNNING = 2
  } state_e;

  localparam int W_CFG        = 'h00;
  localparam int W_CMD_FLAGS  = 'h40;
  localparam int W_CMD_CARR   = 'h41;
  localparam int W_CMD_CODE   = 'h42;
  localparam int W_CMD_PHASE  = 'h43;
  localparam int W_CMD_SLEW   = 'h44;
  localparam int W_COMMIT     = 'h7F;
  localparam int W_ALLOC      = 'h80;
  localparam int W_START_LO   = 'h81;
  localparam int W_START      = 'h82;
  localparam int W_STOP       = 'h83;
  localparam int W_FREE       = 'h84;
  localparam int W_STATUS     = 'h88;
  localparam int W_RESULT     = 'h89;
  localparam int W_GEN        = 'h8A;
  localparam int W_EPOCH      = 'h8B;
  localparam int W_CMD_EPOCH  = 'h8C;
  localparam int W_FLAGS      = 'h8D;
  localparam int W_LANE_LOAD  = 'h90;
  localparam int W_STALE      = 'h98;
  localparam int W_LATE       = 'h99;
  localparam int W_MISS       = 'h9A;

  // Lane section words read by the start check
  localparam int LW_MODE      = 0;
  localparam int LW_CODE_RATE = 3;
  localparam int LW_DUMP      = 6;

  // Reserved lane word used by the bench's lane model for its epoch length in samples
  localparam int BENCH_INTERVAL_WORD = 15;

  localparam int LIMIT = 819;

  // ---------------------------------------------------------------------------
  // Arithmetic of the channel section
  // ---------------------------------------------------------------------------
  function automatic int rate_div(int band);
    return BAND_RATE_DIV[band];
  endfunction

  function automatic int cost(int band);
    return 64 / rate_div(band);
  endfunction

  function automatic int samples_per_ms(int band);
    return 98208 / rate_div(band);
  endfunction

  // Deadline of a job at start sample s on band b with tick base base_b
  function automatic longint unsigned deadline(longint unsigned base_b, int band,
                                               longint unsigned start);
    return base_b + longint'(rate_div(band)) * (start + 4096);
  endfunction

  // Dump interval of at least 1 ms at the code rate word, without a divide
  function automatic bit interval_ok(int periods, int length, longint unsigned rate, int band);
    longint unsigned chips;
    chips = longint'((periods == 0) ? 1 : periods) * longint'(length);
    return (chips << 32) >= rate * longint'(samples_per_ms(band));
  endfunction

  // Late check of a commit against the started epoch
  function automatic bit commit_late(bit started, int unsigned started_epoch,
                                     int unsigned target);
    int signed distance;
    distance = int'(target - started_epoch);
    return started && (distance <= 0);
  endfunction

  // Code check status of a refused secondary-code switch setup
  localparam int CHECK_SWITCH = 7;

  // Secondary-code switch setup of a channel with sec_wait set: equal primary
  // lengths where a secondary code is held, no CM/CL pair, every secondary
  // length dividing the sync length, and one period per dump
  typedef struct {
    bit sec_wait;
    bit interleave;
    int epoch_gen;
    int periods;
    int sync_length;
    int mode[4];
    int length[4];
    int secondary[4];
  } switch_setup_t;

  function automatic bit switch_divides(switch_setup_t s);
    for (int g = 0; g < 4; g++) begin
      if ((s.mode[g] != 0) && (s.secondary[g] > 1)) begin
        if ((s.sync_length == 0) || ((s.sync_length % s.secondary[g]) != 0)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit switch_start_ok(switch_setup_t s);
    if (!s.sec_wait) return 1'b1;
    if (s.interleave) return 1'b0;
    if (s.periods > 1) return 1'b0;
    for (int g = 0; g < 4; g++) begin
      if ((s.mode[g] != 0) && (s.secondary[g] > 1) && (s.length[g] != s.length[s.epoch_gen])) begin
        return 1'b0;
      end
    end
    return switch_divides(s);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel and lane bookkeeping
  // ---------------------------------------------------------------------------
  class chan_model;
    state_e      state   [NUM_CHANNELS];
    int unsigned gen     [NUM_CHANNELS];
    int          lane    [NUM_CHANNELS];
    int          band    [NUM_CHANNELS];
    int          part    [NUM_CHANNELS];
    int          slots   [NUM_LANES];
    int          load    [NUM_LANES][2];
    bit          assigned[NUM_CHANNELS];
    bit          owner   [NUM_CHANNELS];
    int          lane_owner[NUM_LANES];
    int          share   [NUM_LANES][2];

    function new();
      foreach (state[c]) begin
        state[c]    = S_FREE;
        gen[c]      = 0;
        assigned[c] = 0;
        owner[c]    = 0;
      end
      foreach (slots[l]) begin
        slots[l]      = 0;
        load[l][0]    = 0;
        load[l][1]    = 0;
        lane_owner[l] = 3;
        share[l][0]   = 0;
        share[l][1]   = 0;
      end
    endfunction

    function automatic bit owns(int p, int c);
      return assigned[c] && (owner[c] == p);
    endfunction

    function automatic int total(int l);
      return load[l][0] + load[l][1];
    endfunction

    // ALLOC, in the order of the channel section
    function automatic result_e alloc(int p, int c, int l, int b);
      if (!owns(p, c)) return R_OWNER;
      if (state[c] != S_FREE) return R_STATE;
      if (b >= NUM_BANDS) return R_BAND;
      if (l >= NUM_LANES) return R_LANE;
      if (!((lane_owner[l] == p) || (lane_owner[l] == 2))) return R_LANE;
      if (total(l) + cost(b) > LIMIT) return R_LOAD;
      if ((lane_owner[l] == 2) && (load[l][p] + cost(b) > share[l][p])) return R_SHARE;
      if (slots[l] >= 64) return R_SLOTS;
      state[c]   = S_STOPPED;
      lane[c]    = l;
      band[c]    = b;
      part[c]    = p;
      load[l][p] += cost(b);
      slots[l]++;
      gen[c]     = (gen[c] + 1) % 256;
      return R_OK;
    endfunction

    // START given the write index and flags seen in the effect cycle
    function automatic result_e start(int p, int c, longint unsigned s, longint unsigned w,
                                      bit inflight, bit interval_good, bit code_ok, bit rate_ok);
      if (!owns(p, c)) return R_OWNER;
      if (state[c] != S_STOPPED) return R_STATE;
      if (inflight) return R_BUSY;
      if (s < w) return R_PAST;
      if (!interval_good) return R_INTERVAL;
      if (!code_ok) return R_CODE;
      if (!rate_ok) return R_RATE;
      state[c] = S_RUNNING;
      return R_OK;
    endfunction

    function automatic result_e stop(int p, int c);
      if (!owns(p, c)) return R_OWNER;
      if (state[c] == S_FREE) return R_STATE;
      state[c] = S_STOPPED;
      return R_OK;
    endfunction

    function automatic result_e free(int p, int c);
      if (!owns(p, c)) return R_OWNER;
      if (state[c] == S_FREE) return R_STATE;
      release_chan(c);
      gen[c] = (gen[c] + 1) % 256;
      return R_OK;
    endfunction

    function automatic void release_chan(int c);
      if (state[c] != S_FREE) begin
        load[lane[c]][part[c]] -= cost(band[c]);
        slots[lane[c]]--;
      end
      state[c] = S_FREE;
    endfunction

    // Lock page change of one channel
    function automatic void reassign(int c, bit now_assigned, bit now_owner);
      if ((now_assigned != assigned[c]) || (now_owner != owner[c])) begin
        release_chan(c);
        gen[c] = (gen[c] + 1) % 256;
      end
      assigned[c] = now_assigned;
      owner[c]    = now_owner;
    endfunction

    // Soft reset of a partition
    function automatic void soft_reset(int p);
      foreach (state[c]) begin
        if (owns(p, c)) begin
          gen[c] = (gen[c] + 1) % 256;
          if (state[c] == S_RUNNING) state[c] = S_STOPPED;
        end
      end
    endfunction
  endclass

endpackage
