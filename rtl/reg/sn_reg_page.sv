// =============================================================================
// sn_reg_page.sv : partition page decoder and partition registers
// =============================================================================
`include "sn_assert.svh"

module sn_reg_page
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::sn_cs_host_req_t;
  import sn_reg_pkg::*;
#(
    parameter sn_part_e PART = PART_A
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                rst_code_ni,
    input  sn_reg_req_t                         bus_req_i,
    input  sn_reg_addr_t                        addr_next_i,
    input  sn_reg_addr_t                        band_addr_i,
    output sn_reg_rsp_t                         bus_rsp_o,
    output logic                                hold_o,
    input  sn_lock_cfg_t                        lock_cfg_i,
    input  sn_reg_shared_t                      shared_i,
    input  sn_fe_status_t       [NUM_BANDS-1:0] fe_status_i,
    input  sn_im_status_t       [NUM_BANDS-1:0] im_status_i,
    input  logic                [   TICK_W-1:0] tick_i,
    output sn_reg_write_t                       shared_write_o,
    input  sn_events_t                          events_i,
    input  logic                                tm_capture_i,
    input  logic                [         15:0] mark_lost_i,
    output logic                                irq_o,
    output logic                                soft_reset_o,
    output logic               [DMA_CLEARS-1:0] dma_clear_o,
    output logic               [ACQ_CLEARS-1:0] acq_clear_o,
    input  logic                                soft_reset_idle_i,
    output sn_dma_ring_cfg_t                    dma_cfg_o,
    input  sn_dma_ring_status_t                 dma_status_i,
    output logic                                tm_enable_o,
    output sn_reg_peek_req_t                    peek_req_o,
    input  sn_ring_rd_rsp_t                     peek_rsp_i,
    output sn_chan_req_t                        chan_req_o,
    input  sn_reg_chan_rsp_t                    chan_rsp_i,
    output sn_cs_host_req_t                     code_req_o,
    input  sn_reg_code_rsp_t                    code_rsp_i,
    input  sn_reg_block_rsp_t                   dma_block_i,
    input  sn_reg_block_rsp_t                   acq_block_i
);

  localparam int unsigned BAND_IDX_W = (NUM_BANDS > 1) ? $clog2(NUM_BANDS) : 1;
  localparam int unsigned CHAN_IDX_W = $clog2(NUM_CHANNELS);

  // ---------------------------------------------------------------------------
  // Partition registers
  // ---------------------------------------------------------------------------
  logic             [       IRQ_W-1:0] irq_status;
  logic             [       IRQ_W-1:0] irq_enable;
  logic                                reset_active;
  logic             [ PAGE_CLEARS-1:0] clear;
  logic                                reset_armed;
  logic                                reset_done;
  logic             [            31:0] access_errors;
  logic                                tm_enable_q;
  sn_reg_block_rsp_t                   dump_block;
  logic                                dump_writable;
  logic             [            31:0] latch_q;
  sn_reg_peek_req_t                    peek_req;
  logic             [ RING_WIDX_W-1:0] peek_word_index;
  logic                                peek_valid;
  logic                                peek_overrun;
  logic                                peek_error;
  logic             [RING_BLANK_W-1:0] peek_blank;
  logic             [ RING_WORD_W-1:0] peek_data;
  sn_chan_req_t                        chan_req_q;

  // ---------------------------------------------------------------------------
  // Address fields
  // ---------------------------------------------------------------------------
  sn_reg_addr_t                    addr;
  logic                            in_band_block;
  logic         [      CHAN_W-1:0] chan_field;
  logic         [  CHAN_IDX_W-1:0] chan;
  logic                            chan_exists;
  logic                            chan_owned;
  logic                            in_chan_block;
  sn_reg_addr_t                    tm_offset;
  logic         [  BAND_IDX_W-1:0] tm_band;
  logic                            in_tm_sample;
  logic                            in_peek_data;
  logic                            peek_band_exists;

  assign addr             = bus_req_i.addr;
  assign in_band_block    = (addr[AXIL_ADDR_W-1:12] == 6'h01) && (addr[11:10] == 2'b00);

  assign chan_field       = addr[10+:CHAN_W];
  assign chan             = addr[10+:CHAN_IDX_W];
  assign chan_exists      = 32'(chan_field) < NUM_CHANNELS;
  assign chan_owned       = lock_cfg_i.chan_assigned[chan] && (lock_cfg_i.chan_owner[chan] == PART);
  assign in_chan_block    = addr[AXIL_ADDR_W-1] == REG_CHAN_BASE[AXIL_ADDR_W-1];

  assign tm_offset        = addr - REG_TM_SAMPLE;
  assign tm_band          = tm_offset[3+:BAND_IDX_W];
  assign in_tm_sample     = 32'(tm_offset) < TM_SAMPLE_STRIDE * NUM_BANDS;

  assign in_peek_data     = (addr[AXIL_ADDR_W-1:6] == REG_PEEK_DATA[AXIL_ADDR_W-1:6]);

  assign peek_band_exists = 32'(bus_req_i.wdata[BAND_W-1:0]) < NUM_BANDS;

  // ---------------------------------------------------------------------------
  // Ownership of shared settings
  // ---------------------------------------------------------------------------
  logic       meas_owned;
  logic       pps_owned;
  logic [3:0] bands_owned;

  assign meas_owned = (lock_cfg_i.meas_owner == PART);
  assign pps_owned  = (lock_cfg_i.pps_owner == PART);

  always_comb begin
    bands_owned = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      bands_owned[b] = (lock_cfg_i.band_owner[b] == PART);
    end
  end

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WRITE_NONE   = 2'd0,
    WRITE_LOCAL  = 2'd1,
    WRITE_SHARED = 2'd2,
    WRITE_CODE   = 2'd3
  } sn_write_kind_e;

  logic                  mapped;
  logic                  allowed;
  logic                  peek_refused;
  sn_write_kind_e        write_kind;
  logic           [31:0] rdata;
  logic                  latch_load;
  logic           [31:0] latch_value;
  sn_meas_cfg_t          meas_cfg;
  sn_time_mark_t         tm;
  logic                  code_allowed;
  logic           [31:0] code_rdata;
  logic                  band_mapped;
  logic                  band_allowed;
  logic                  band_shared;
  logic           [31:0] band_rdata;
  logic                  band_latch_load;
  logic           [31:0] band_latch_value;
  logic           [31:0] peek_word;

  assign meas_cfg = shared_i.meas_cfg;
  assign tm       = shared_i.tm;

  sn_reg_band u_band (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .addr_i       (band_addr_i),
      .addr_next_i  (addr_next_i),
      .bands_owned_i(bands_owned[NUM_BANDS-1:0]),
      .fe_cfg_i     (shared_i.fe_cfg),
      .im_cfg_i     (shared_i.im_cfg),
      .fe_status_i  (fe_status_i),
      .im_status_i  (im_status_i),
      .latch_i      (latch_q),
      .mapped_o     (band_mapped),
      .allowed_o    (band_allowed),
      .shared_o     (band_shared),
      .rdata_o      (band_rdata),
      .latch_load_o (band_latch_load),
      .latch_value_o(band_latch_value)
  );

  // Ring peek words by a registered one-hot decode of the next address, kept
  // apart from the equal decodes of the band block
  localparam int unsigned PEEK_WORDS = RING_WORD_W / 32;

  logic [PEEK_WORDS-1:0] peek_hit_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_hit_q <= PEEK_WORDS'(1);
    end else begin
      peek_hit_q <= PEEK_WORDS'(1) << addr_next_i[5:2];
    end
  end

  always_comb begin
    peek_word = '0;
    for (int w = 0; w < PEEK_WORDS; w++) begin
      peek_word = peek_word | ({32{peek_hit_q[w]}} & peek_data[32*w+:32]);
    end
  end

  always_comb begin
    mapped       = 1'b1;
    allowed      = 1'b1;
    peek_refused = 1'b0;
    write_kind   = WRITE_NONE;
    rdata        = '0;
    latch_load   = 1'b0;
    latch_value  = '0;

    if (in_chan_block) begin
      mapped  = chan_exists;
      allowed = chan_owned;

    end else if (in_band_block) begin
      mapped      = band_mapped;
      allowed     = band_allowed;
      write_kind  = band_shared ? WRITE_SHARED : WRITE_NONE;
      rdata       = band_rdata;
      latch_load  = band_latch_load;
      latch_value = band_latch_value;

    end else if (in_tm_sample) begin
      if (tm_offset[2]) begin
        rdata = latch_q;
      end else begin
        rdata       = tm.sample[tm_band][31:0];
        latch_load  = 1'b1;
        latch_value = 32'(tm.sample[tm_band][SIDX_W-1:32]);
      end

    end else if (in_peek_data) begin
      rdata = peek_word;
    end else if (dma_block_i.hit) begin
      mapped = dma_block_i.mapped;
      rdata  = dma_block_i.rdata;
    end else if (acq_block_i.hit) begin
      mapped = acq_block_i.mapped;
      rdata  = acq_block_i.rdata;
    end else if (dump_block.hit) begin
      mapped     = dump_block.mapped;
      rdata      = dump_block.rdata;
      write_kind = dump_writable ? WRITE_LOCAL : WRITE_NONE;
    end else begin
      case (addr)
        REG_ID:        rdata = ID_VALUE;
        REG_VERSION:   rdata = VERSION_VALUE;
        REG_BUILD:     rdata = BUILD_VALUE;
        REG_PARTITION: rdata = 32'(PART);
        REG_TICK_LO: begin
          rdata       = tick_i[31:0];
          latch_load  = 1'b1;
          latch_value = tick_i[63:32];
        end
        REG_TICK_HI:   rdata = latch_q;
        REG_OWNERSHIP: begin
          rdata = {20'h00000, bands_owned, 5'h00, meas_owned, pps_owned, lock_cfg_i.locked};
        end

        REG_IRQ_STATUS: begin
          rdata      = 32'(irq_status);
          write_kind = WRITE_LOCAL;
        end
        REG_IRQ_ENABLE: begin
          rdata      = 32'(irq_enable);
          write_kind = WRITE_LOCAL;
        end
        REG_IRQ_PENDING:   rdata = 32'(irq_status & irq_enable);
        REG_SOFT_RESET: begin
          rdata      = {30'h0, reset_done, 1'b0};
          write_kind = WRITE_LOCAL;
        end
        REG_ACCESS_ERRORS: rdata = access_errors;

        REG_MEAS_CTRL: begin
          rdata      = 32'(meas_cfg.meas_enable);
          allowed    = meas_owned;
          write_kind = WRITE_SHARED;
        end
        REG_MEAS_INTERVAL: begin
          rdata      = meas_cfg.meas_interval;
          allowed    = meas_owned;
          write_kind = WRITE_SHARED;
        end
        REG_MEAS_TICK_LO: begin
          rdata      = meas_cfg.meas_tick[31:0];
          allowed    = meas_owned;
          write_kind = WRITE_SHARED;
        end
        REG_MEAS_TICK_HI: begin
          rdata      = meas_cfg.meas_tick[63:32];
          allowed    = meas_owned;
          write_kind = WRITE_SHARED;
        end
        REG_PPS_CTRL: begin
          rdata      = 32'(meas_cfg.pps_enable);
          allowed    = pps_owned;
          write_kind = WRITE_SHARED;
        end
        REG_PPS_PERIOD: begin
          rdata      = meas_cfg.pps_period;
          allowed    = pps_owned;
          write_kind = WRITE_SHARED;
        end
        REG_PPS_WIDTH: begin
          rdata      = meas_cfg.pps_width;
          allowed    = pps_owned;
          write_kind = WRITE_SHARED;
        end
        REG_PPS_TICK_LO: begin
          rdata      = meas_cfg.pps_tick[31:0];
          allowed    = pps_owned;
          write_kind = WRITE_SHARED;
        end
        REG_PPS_TICK_HI: begin
          rdata      = meas_cfg.pps_tick[63:32];
          allowed    = pps_owned;
          write_kind = WRITE_SHARED;
        end
        REG_TM_CTRL: begin
          rdata      = 32'(tm_enable_q);
          write_kind = WRITE_LOCAL;
        end
        REG_TM_STATUS:  rdata = {shared_i.tm_captured, 14'h0000, tm.rising, tm.seq};
        REG_TM_LOST:    rdata = {16'h0000, mark_lost_i};
        REG_TM_TICK_LO: begin
          rdata       = tm.tick[31:0];
          latch_load  = 1'b1;
          latch_value = tm.tick[63:32];
        end
        REG_TM_TICK_HI: rdata = latch_q;

        REG_PEEK_WORD_LO: begin
          rdata      = peek_word_index[31:0];
          write_kind = WRITE_LOCAL;
        end
        REG_PEEK_WORD_HI: begin
          rdata      = 32'(peek_word_index[RING_WIDX_W-1:32]);
          write_kind = WRITE_LOCAL;
        end
        REG_PEEK_CTRL: begin
          rdata        = 32'(peek_req.band);
          write_kind   = WRITE_LOCAL;
          mapped       = !bus_req_i.write || peek_band_exists;
          peek_refused = peek_req.valid;
        end
        REG_PEEK_STATUS: begin
          rdata = {28'h0000000, peek_error, peek_overrun, peek_valid, peek_req.valid};
        end
        REG_PEEK_BLANK: rdata = peek_blank;

        REG_CODE_ADDR, REG_CODE_DATA_LO, REG_CODE_DATA_HI: begin
          rdata      = code_rdata;
          allowed    = code_allowed;
          write_kind = WRITE_CODE;
        end

        default: mapped = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Response rules
  // ---------------------------------------------------------------------------
  logic error;
  logic write_ok;
  logic local_write;
  logic forward;
  logic code_write;
  logic code_forward;

  always_comb begin
    error = 1'b0;
    if (!mapped) begin
      error = 1'b1;
    end else if (bus_req_i.write && !bus_req_i.full_strobe) begin
      error = 1'b1;
    end else if (bus_req_i.write && (!allowed || peek_refused)) begin
      error = 1'b1;
    end else if (in_chan_block && !allowed) begin
      error = 1'b1;
    end
  end

  assign write_ok    = bus_req_i.valid && bus_req_i.write && !error;
  assign local_write = write_ok && (write_kind == WRITE_LOCAL);
  assign forward     = bus_req_i.valid && in_chan_block && !error;
  assign code_write  = write_ok && (write_kind == WRITE_CODE);

  // A code word write answers when the code unit has taken it
  always_comb begin
    bus_rsp_o.valid = (bus_req_i.valid && !forward && !code_forward) || chan_rsp_i.valid ||
        code_rsp_i.valid;
    bus_rsp_o.error = error;
    bus_rsp_o.rdata = rdata;
    if (chan_rsp_i.valid) begin
      bus_rsp_o.error = chan_rsp_i.error;
      bus_rsp_o.rdata = chan_rsp_i.rdata;
    end else if (code_rsp_i.valid) begin
      bus_rsp_o.error = code_rsp_i.error;
      bus_rsp_o.rdata = '0;
    end
  end

  assign shared_write_o.valid = write_ok && (write_kind == WRITE_SHARED);
  assign shared_write_o.addr  = addr;
  assign shared_write_o.wdata = bus_req_i.wdata;

  // ---------------------------------------------------------------------------
  // Interrupts and soft reset
  // ---------------------------------------------------------------------------
  logic access_error;

  assign access_error = bus_req_i.valid && error;

  sn_reg_irq #(
      .CLEAR_COPIES(PAGE_CLEARS)
  ) u_irq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .write_status_i   (local_write && (addr == REG_IRQ_STATUS)),
      .write_enable_i   (local_write && (addr == REG_IRQ_ENABLE)),
      .wdata_i          (bus_req_i.wdata[IRQ_W-1:0]),
      .reset_start_i    (local_write && (addr == REG_SOFT_RESET) && bus_req_i.wdata[0]),
      .soft_reset_idle_i(soft_reset_idle_i),
      .events_i         (events_i),
      .access_error_i   (access_error),
      .time_mark_i      (tm_capture_i && tm_enable_q),
      .status_o         (irq_status),
      .enable_o         (irq_enable),
      .irq_o            (irq_o),
      .reset_active_o   (reset_active),
      .clear_o          (clear),
      .reset_armed_o    (reset_armed),
      .reset_done_o     (reset_done),
      .access_errors_o  (access_errors)
  );

  // ---------------------------------------------------------------------------
  // Read latch
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= '0;
    end else if (bus_req_i.valid && !bus_req_i.write && latch_load) begin
      latch_q <= latch_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Time mark and dump ring registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_enable_q <= 1'b0;
    end else if (clear[CLEAR_PAGE]) begin
      tm_enable_q <= 1'b0;
    end else if (local_write && (addr == REG_TM_CTRL)) begin
      tm_enable_q <= bus_req_i.wdata[0];
    end
  end

  sn_reg_dump u_dump (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr),
      .wdata_i     (bus_req_i.wdata),
      .write_i     (local_write),
      .block_o     (dump_block),
      .writable_o  (dump_writable),
      .clear_i     (clear[CLEAR_PAGE]),
      .dma_cfg_o   (dma_cfg_o),
      .dma_status_i(dma_status_i)
  );

  // ---------------------------------------------------------------------------
  // Ring peek
  // ---------------------------------------------------------------------------
  sn_reg_peek u_peek (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_word_lo_i(local_write && (addr == REG_PEEK_WORD_LO)),
      .write_word_hi_i(local_write && (addr == REG_PEEK_WORD_HI)),
      .start_i        (local_write && (addr == REG_PEEK_CTRL)),
      .wdata_i        (bus_req_i.wdata),
      .peek_req_o     (peek_req),
      .word_o         (peek_word_index),
      .peek_rsp_i     (peek_rsp_i),
      .valid_o        (peek_valid),
      .overrun_o      (peek_overrun),
      .error_o        (peek_error),
      .blank_o        (peek_blank),
      .data_o         (peek_data)
  );

  assign peek_req_o = peek_req;

  // ---------------------------------------------------------------------------
  // Channel block forwarding
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_req_q <= '0;
    end else if (forward) begin
      chan_req_q.valid <= 1'b1;
      chan_req_q.write <= bus_req_i.write;
      chan_req_q.part  <= PART;
      chan_req_q.chan  <= chan_field;
      chan_req_q.addr  <= addr[2+:CHAN_REG_W];
      chan_req_q.wdata <= bus_req_i.wdata;
    end else if (chan_rsp_i.valid) begin
      chan_req_q.valid <= 1'b0;
    end
  end

  assign chan_req_o = chan_req_q;

  // ---------------------------------------------------------------------------
  // Code memory window
  // ---------------------------------------------------------------------------
  sn_reg_code #(
      .PART(PART)
  ) u_code (
      .clk_i        (clk_i),
      .rst_ni       (rst_code_ni),
      .addr_i       (addr),
      .wdata_i      (bus_req_i.wdata),
      .write_i      (code_write),
      .split_data_i (lock_cfg_i.code_split_data),
      .split_pilot_i(lock_cfg_i.code_split_pilot),
      .allowed_o    (code_allowed),
      .forward_o    (code_forward),
      .rdata_o      (code_rdata),
      .code_req_o   (code_req_o),
      .code_rsp_i   (code_rsp_i)
  );

  // Only the lock fields that a page checks are read here, the time-mark valid
  // bit is not shown, and the next address feeds only the peek word decode.
  logic unused_fields;

  assign unused_fields        = ^{
    lock_cfg_i,
    tm.valid,
    addr_next_i[AXIL_ADDR_W-1:6],
    addr_next_i[1:0]
  };

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign hold_o               = reset_active;
  assign soft_reset_o         = reset_active;
  assign dma_clear_o          = clear[CLEAR_DMA+:DMA_CLEARS];
  assign acq_clear_o          = clear[CLEAR_ACQ+:ACQ_CLEARS];
  assign tm_enable_o          = tm_enable_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ChanResponseOnlyWhenPending, chan_rsp_i.valid |-> chan_req_q.valid)
  `SN_ASSERT(NoRequestWhileForwarding, chan_req_q.valid |-> !bus_req_i.valid)
  `SN_ASSERT(OneResponsePerRequest, !(bus_req_i.valid && !forward && chan_rsp_i.valid))
  `SN_ASSERT(NoRequestWhileWriting, code_req_o.valid |-> !bus_req_i.valid)
  `SN_ASSERT(OneForwardedResponse, !(chan_rsp_i.valid && code_rsp_i.valid))
  `SN_ASSERT(NoCodeWriteInSoftReset, reset_active |-> !code_req_o.valid)
  `SN_ASSERT(NoAccessInSoftReset, reset_armed |-> !bus_req_i.valid)
  `SN_ASSERT(PeekWordMatchesAddress, peek_hit_q == PEEK_WORDS'(1) << addr[5:2])
  `SN_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
