// =============================================================================
// sn_reg_dump.sv : dump ring registers of a page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_dump
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  sn_reg_addr_t               addr_i,
    input  logic                [31:0] wdata_i,
    input  logic                       write_i,
    output sn_reg_block_rsp_t          block_o,
    output logic                       writable_o,
    input  logic                       clear_i,
    output sn_dma_ring_cfg_t           dma_cfg_o,
    input  sn_dma_ring_status_t        dma_status_i
);

  localparam int unsigned BASE_LO_W = 32 - RECORD_SHIFT;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - 32;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic         [ BASE_LO_W-1:0] dump_base_lo_q;
  logic         [ BASE_HI_W-1:0] dump_base_hi_q;
  logic         [RING_IDX_W-1:0] dump_size_q;
  logic                          dump_enable_q;
  logic         [RING_IDX_W-1:0] dump_ridx_q;
  logic                          dump_active_q;
  logic                          dump_started;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  sn_reg_addr_t                  addr;
  logic                          hit;
  logic                          writable;
  logic         [          31:0] rdata;

  assign addr = addr_i;

  always_comb begin
    hit      = 1'b1;
    writable = 1'b0;
    rdata    = '0;
    case (addr)
      REG_DUMP_BASE_LO: begin
        rdata    = {dump_base_lo_q, RECORD_SHIFT'(0)};
        writable = 1'b1;
      end
      REG_DUMP_BASE_HI: begin
        rdata    = 32'(dump_base_hi_q);
        writable = 1'b1;
      end
      REG_DUMP_SIZE: begin
        rdata    = 32'(dump_size_q);
        writable = 1'b1;
      end
      REG_DUMP_CTRL: begin
        rdata    = 32'(dump_enable_q);
        writable = 1'b1;
      end
      REG_DUMP_WIDX:  rdata = 32'(dma_status_i.write_index);
      REG_DUMP_RIDX: begin
        rdata    = 32'(dump_ridx_q);
        writable = 1'b1;
      end
      REG_DUMP_DROPS: rdata = dma_status_i.drops;
      REG_DUMP_STATUS: begin
        rdata = {
          28'h0000000,
          dma_status_i.busy,
          dma_status_i.window_error,
          dma_status_i.halted,
          dma_status_i.active
        };
      end
      default: hit = 1'b0;
    endcase
  end

  assign block_o.hit    = hit;
  assign block_o.mapped = 1'b1;
  assign block_o.rdata  = rdata;
  assign writable_o     = writable;

  // ---------------------------------------------------------------------------
  // Register update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_base_lo_q <= '0;
      dump_base_hi_q <= '0;
      dump_size_q    <= '0;
      dump_enable_q  <= 1'b0;
    end else if (clear_i) begin
      dump_base_lo_q <= '0;
      dump_base_hi_q <= '0;
      dump_size_q    <= '0;
      dump_enable_q  <= 1'b0;
    end else if (write_i) begin
      case (addr)
        REG_DUMP_BASE_LO: dump_base_lo_q <= wdata_i[31:RECORD_SHIFT];
        REG_DUMP_BASE_HI: dump_base_hi_q <= wdata_i[BASE_HI_W-1:0];
        REG_DUMP_SIZE:    dump_size_q <= wdata_i[RING_IDX_W-1:0];
        REG_DUMP_CTRL:    dump_enable_q <= wdata_i[0];
        default:          ;
      endcase
    end
  end

  // Read index
  // A ring that becomes active starts from slot 0, and the clear wins over a
  // write of the read index performed in the same clock.
  assign dump_started = dma_status_i.active && !dump_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_active_q <= 1'b0;
      dump_ridx_q   <= '0;
    end else begin
      dump_active_q <= dma_status_i.active;
      if (clear_i || dump_started) begin
        dump_ridx_q <= '0;
      end else if (write_i && (addr == REG_DUMP_RIDX)) begin
        dump_ridx_q <= wdata_i[RING_IDX_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign dma_cfg_o.enable     = dump_enable_q;
  assign dma_cfg_o.base       = {dump_base_hi_q, dump_base_lo_q, RECORD_SHIFT'(0)};
  assign dma_cfg_o.size       = dump_size_q;
  assign dma_cfg_o.read_index = dump_ridx_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(ConfigKnown, dma_cfg_o)
  `SN_ASSERT(StartClearsReadIndex, dump_started |=> (dump_ridx_q == '0))

endmodule
