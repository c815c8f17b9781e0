// =============================================================================
// sn_reg_dma.sv : peak, snapshot and capture registers of a page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_dma
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  sn_reg_req_t                             bus_req_i,
    output sn_reg_block_rsp_t                       block_o,
    input  logic                   [DMA_CLEARS-1:0] soft_reset_i,
    output sn_dma_ring_cfg_t             [     1:0] ring_cfg_o,
    input  sn_dma_ring_status_t          [     1:0] ring_status_i,
    output sn_dma_capture_req_t                     capture_req_o,
    input  sn_dma_capture_status_t                  capture_status_i,
    input  logic                         [    31:0] stale_drops_i
);

  localparam int unsigned BASE_LO_W = 32 - RECORD_SHIFT;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned START_HI_W = SIDX_W - 32;
  localparam int unsigned WORD_SHIFT = $clog2(RING_WORD_SAMPLES);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic [1:0][ BASE_LO_W-1:0] base_lo_q;
  logic [1:0][ BASE_HI_W-1:0] base_hi_q;
  logic [1:0][RING_IDX_W-1:0] size_q;
  logic [1:0]                 enable_q;
  logic [1:0][RING_IDX_W-1:0] ridx_q;
  logic [1:0]                 active_q;
  logic [1:0]                 started;
  logic      [        31:0]   start_lo_q;
  logic      [START_HI_W-1:0] start_hi_q;
  logic      [RING_IDX_W-1:0] length_q;
  logic      [    BAND_W-1:0] band_q;
  logic                       next_q;
  logic      [ BASE_LO_W-1:0] buffer_lo_q;
  logic      [ BASE_HI_W-1:0] buffer_hi_q;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  sn_reg_addr_t addr;
  logic         in_ring;
  logic         ring;
  logic [2:0]   ring_word;
  logic         hit;
  logic         mapped;
  logic [31:0]  rdata;
  logic         write;

  assign addr      = bus_req_i.addr;
  assign hit       = (addr[AXIL_ADDR_W-1:8] == REG_DMA_BLOCK[AXIL_ADDR_W-1:8]);
  assign in_ring   = (addr[7:6] == 2'b00);
  assign ring      = addr[5];
  assign ring_word = addr[4:2];

  always_comb begin
    sn_dma_ring_status_t status;
    status = ring_status_i[ring];
    mapped = 1'b1;
    rdata  = '0;
    if (in_ring) begin
      case (ring_word)
        3'd0:    rdata = {base_lo_q[ring], RECORD_SHIFT'(0)};
        3'd1:    rdata = 32'(base_hi_q[ring]);
        3'd2:    rdata = 32'(size_q[ring]);
        3'd3:    rdata = 32'(enable_q[ring]);
        3'd4:    rdata = 32'(status.write_index);
        3'd5:    rdata = 32'(ridx_q[ring]);
        3'd6:    rdata = status.drops;
        default: rdata = {28'h0000000, status.busy, status.window_error, status.halted, status.active};
      endcase
    end else begin
      case (addr)
        REG_CAPTURE_CTRL:      rdata = {26'h0000000, band_q, 2'b00, next_q, 1'b0};
        REG_CAPTURE_START_LO:  rdata = start_lo_q;
        REG_CAPTURE_START_HI:  rdata = 32'(start_hi_q);
        REG_CAPTURE_LENGTH:    rdata = 32'(length_q);
        REG_CAPTURE_STATUS: begin
          rdata = {
            capture_status_i.seq,
            12'h000,
            capture_status_i.refused,
            capture_status_i.truncated,
            capture_status_i.done,
            capture_status_i.busy
          };
        end
        REG_CAPTURE_COUNT:     rdata = 32'(capture_status_i.count);
        REG_CAPTURE_BUFFER_LO: rdata = {buffer_lo_q, RECORD_SHIFT'(0)};
        REG_CAPTURE_BUFFER_HI: rdata = 32'(buffer_hi_q);
        REG_DMA_STALE:         rdata = stale_drops_i;
        default:               mapped = 1'b0;
      endcase
    end
  end

  assign block_o.hit    = hit;
  assign block_o.mapped = mapped;
  assign block_o.rdata  = rdata;

  // Read-only words ignore writes, as elsewhere on the page
  assign write = bus_req_i.valid && bus_req_i.write && bus_req_i.full_strobe && hit && mapped;

  // ---------------------------------------------------------------------------
  // Register update
  // ---------------------------------------------------------------------------
  // The soft reset arrives as two equal copies, one for the ring registers and
  // one for the capture registers, to halve the load on each.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_q <= '0;
      base_hi_q <= '0;
      size_q    <= '0;
      enable_q  <= '0;
    end else if (soft_reset_i[0]) begin
      base_lo_q <= '0;
      base_hi_q <= '0;
      size_q    <= '0;
      enable_q  <= '0;
    end else if (write && in_ring) begin
      case (ring_word)
        3'd0:    base_lo_q[ring] <= bus_req_i.wdata[31:RECORD_SHIFT];
        3'd1:    base_hi_q[ring] <= bus_req_i.wdata[BASE_HI_W-1:0];
        3'd2:    size_q[ring] <= bus_req_i.wdata[RING_IDX_W-1:0];
        3'd3:    enable_q[ring] <= bus_req_i.wdata[0];
        default: ;
      endcase
    end
  end

  // Read indices
  // A ring that becomes active starts from slot 0, and the clear wins over a
  // write of the read index performed in the same clock.
  for (genvar r = 0; r < 2; r++) begin : g_ridx
    assign started[r] = ring_status_i[r].active && !active_q[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[r] <= 1'b0;
        ridx_q[r]   <= '0;
      end else begin
        active_q[r] <= ring_status_i[r].active;
        if (soft_reset_i[0] || started[r]) begin
          ridx_q[r] <= '0;
        end else if (write && in_ring && (ring == 1'(r)) && (ring_word == 3'd5)) begin
          ridx_q[r] <= bus_req_i.wdata[RING_IDX_W-1:0];
        end
      end
    end

    `SN_ASSERT(StartClearsReadIndex, started[r] |=> (ridx_q[r] == '0))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_lo_q  <= '0;
      start_hi_q  <= '0;
      length_q    <= '0;
      band_q      <= '0;
      next_q      <= 1'b0;
      buffer_lo_q <= '0;
      buffer_hi_q <= '0;
    end else if (soft_reset_i[1]) begin
      start_lo_q  <= '0;
      start_hi_q  <= '0;
      length_q    <= '0;
      band_q      <= '0;
      next_q      <= 1'b0;
      buffer_lo_q <= '0;
      buffer_hi_q <= '0;
    end else if (write && !in_ring) begin
      case (addr)
        REG_CAPTURE_CTRL: begin
          next_q <= bus_req_i.wdata[1];
          band_q <= bus_req_i.wdata[4+:BAND_W];
        end
        REG_CAPTURE_START_LO:  start_lo_q <= bus_req_i.wdata;
        REG_CAPTURE_START_HI:  start_hi_q <= bus_req_i.wdata[START_HI_W-1:0];
        REG_CAPTURE_LENGTH:    length_q <= bus_req_i.wdata[RING_IDX_W-1:0];
        REG_CAPTURE_BUFFER_LO: buffer_lo_q <= bus_req_i.wdata[31:RECORD_SHIFT];
        REG_CAPTURE_BUFFER_HI: buffer_hi_q <= bus_req_i.wdata[BASE_HI_W-1:0];
        default: ;
      endcase
    end
  end

  // Capture start, one clock after the write like every other register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_req_o <= '0;
    end else begin
      capture_req_o.valid      <= write && !soft_reset_i[1] && (addr == REG_CAPTURE_CTRL)
                               && bus_req_i.wdata[0];
      capture_req_o.next       <= bus_req_i.wdata[1];
      capture_req_o.band       <= bus_req_i.wdata[4+:BAND_W];
      capture_req_o.start_word <= {start_hi_q, start_lo_q[31:WORD_SHIFT]};
      capture_req_o.length     <= length_q;
      capture_req_o.buffer     <= {buffer_hi_q, buffer_lo_q, RECORD_SHIFT'(0)};
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_cfg
    assign ring_cfg_o[r].enable     = enable_q[r];
    assign ring_cfg_o[r].base       = {base_hi_q[r], base_lo_q[r], RECORD_SHIFT'(0)};
    assign ring_cfg_o[r].size       = size_q[r];
    assign ring_cfg_o[r].read_index = ridx_q[r];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(NoCaptureInSoftReset, soft_reset_i[1] |=> !capture_req_o.valid)
  `SN_ASSERT(ClearCopiesEqual, soft_reset_i[0] == soft_reset_i[1])
  `SN_ASSERT_KNOWN(CaptureKnown, capture_req_o.valid)

endmodule
