// =============================================================================
// sn_ram_sp.sv : single-port RAM wrapper with bit mask
// =============================================================================
`include "sn_assert.svh"

// With BANK_FLOPS set, the read data of every macro is registered before the
// bank select, so rdata_o follows a read by two clocks instead of one. Users of
// arrays deeper than one macro set it where the macro access and the select do
// not fit in one clock.
module sn_ram_sp #(
    parameter  int unsigned WORDS      = 256,
    parameter  int unsigned WIDTH      = 64,
    parameter  bit          BANK_FLOPS = 1'b0,
    localparam int unsigned ADDR_W     = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifndef SN_IHP_SRAM

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem_q[WORDS];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  if (BANK_FLOPS) begin : g_late
    logic [WIDTH-1:0] rdata_late_q;

    always_ff @(posedge clk_i) begin
      rdata_late_q <= rdata_q;
    end

    assign rdata_o = rdata_late_q;
  end else begin : g_early
    assign rdata_o = rdata_q;
  end

`else

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------
  // Depths with a bit-mask macro: 64 (x64), 256, 512, 1024 (x8..x64), 2048 (x64)
  // and 4096 (x8, x16). Arrays deeper than one macro are split into banks.
  function automatic int unsigned macro_depth(int unsigned words, int unsigned width);
    if (words <= 64 && width >= 48) return 64;
    if (words <= 256) return 256;
    if (words <= 512) return 512;
    if (words <= 1024) return 1024;
    if (width <= 16) return 4096;
    return 2048;
  endfunction

  function automatic int unsigned macro_width(int unsigned depth, int unsigned width);
    if (depth == 64 || depth == 2048) return 64;
    if (depth == 4096) return (width <= 8) ? 8 : 16;
    if (width <= 8) return 8;
    if (width <= 16) return 16;
    if (width <= 32) return 32;
    if (depth == 256 && width <= 48) return 48;
    return 64;
  endfunction

  localparam int unsigned MACRO_DEPTH = macro_depth(WORDS, WIDTH);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO_DEPTH, WIDTH);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;

  // ---------------------------------------------------------------------------
  // Address split and padding
  // ---------------------------------------------------------------------------
  logic [MACRO_ADDR_W-1:0]            macro_addr;
  logic [      BANK_W-1:0]            bank;
  logic [       BANKS-1:0]            read_bank_q;
  logic [       PAD_W-1:0]            wdata_pad;
  logic [       PAD_W-1:0]            wmask_pad;
  logic [       BANKS-1:0][PAD_W-1:0] bank_rdata;

  assign wdata_pad = PAD_W'(wdata_i);
  assign wmask_pad = PAD_W'(wmask_i);

  if (BANKS > 1) begin : g_banked
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign bank       = BANK_W'(addr_i >> MACRO_ADDR_W);
  end else begin : g_single
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign bank       = '0;
  end

  // The macros hold their output between reads, so only the bank of the last
  // read is remembered. It needs no reset because it is written before use.
  // The bank is kept one-hot, so the read data passes one AND-OR level after the
  // macro access.
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        read_bank_q[b] <= (bank == BANK_W'(b));
      end
    end
  end

  logic [BANKS-1:0]            select_bank;
  logic [BANKS-1:0][PAD_W-1:0] select_rdata;

  // Bank flops take every macro output unconditionally, so no gate lies
  // between the macro and its flop
  if (BANK_FLOPS) begin : g_bank_flops
    logic [BANKS-1:0]            read_bank_late_q;
    logic [BANKS-1:0][PAD_W-1:0] bank_rdata_q;

    always_ff @(posedge clk_i) begin
      read_bank_late_q <= read_bank_q;
      bank_rdata_q     <= bank_rdata;
    end

    assign select_bank  = read_bank_late_q;
    assign select_rdata = bank_rdata_q;
  end else begin : g_bank_direct
    assign select_bank  = read_bank_q;
    assign select_rdata = bank_rdata;
  end

  always_comb begin
    logic [PAD_W-1:0] selected;
    selected = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      selected = selected | (select_rdata[b] & {PAD_W{select_bank[b]}});
    end
    rdata_o = WIDTH'(selected);
  end

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  `define SN_IHP_SP_MACRO(name)                                       \
      name u_macro (                                                \
          .A_CLK      (clk_i),                                      \
          .A_MEN      (select),                                     \
          .A_WEN      (select && we_i),                             \
          .A_REN      (select && !we_i),                            \
          .A_ADDR     (macro_addr),                                 \
          .A_DIN      (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),      \
          .A_DLY      (1'b1),                                       \
          .A_DOUT     (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH]),  \
          .A_BM       (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),      \
          .A_BIST_CLK (1'b0),                                       \
          .A_BIST_EN  (1'b0),                                       \
          .A_BIST_MEN (1'b0),                                       \
          .A_BIST_WEN (1'b0),                                       \
          .A_BIST_REN (1'b0),                                       \
          .A_BIST_ADDR('0),                                         \
          .A_BIST_DIN ('0),                                         \
          .A_BIST_BM  ('0)                                          \
      );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic select;

    assign select = req_i && (bank == BANK_W'(b));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_64x64
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
      end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 8) begin : g_256x8
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
      end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
      end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
      end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 48) begin : g_256x48
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
      end else if (MACRO_DEPTH == 256) begin : g_256x64
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
      end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
      end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
      end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_512x32
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
      end else if (MACRO_DEPTH == 512) begin : g_512x64
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
      end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 8) begin : g_1024x8
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
      end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
      end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
      end else if (MACRO_DEPTH == 1024) begin : g_1024x64
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
      end else if (MACRO_DEPTH == 4096 && MACRO_WIDTH == 8) begin : g_4096x8
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
      end else if (MACRO_DEPTH == 4096) begin : g_4096x16
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
      end else begin : g_2048x64
        `SN_IHP_SP_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
      end
    end
  end

  `undef SN_IHP_SP_MACRO

`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(WordsNonZero, WORDS > 0)
  `SN_STATIC_ASSERT(WidthNonZero, WIDTH > 0)

`ifdef SN_ASSERTIONS_ON
  // Flops whose reset net starts low in simulation have no reset edge and only
  // reset at the first clock, so the checks start after that clock.
  bit checks_on;

  initial begin
    checks_on = 1'b0;
  end

  always @(posedge clk_i) begin
    checks_on <= 1'b1;
  end
`endif

  `SN_ASSERT(AddressInRange, req_i |-> (32'(addr_i) < WORDS), clk_i, checks_on)
  `SN_ASSERT(RequestKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, checks_on)

endmodule
