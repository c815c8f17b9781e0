// =============================================================================
// sn_acq_ram.sv : spectrum RAM banks with registered read data
// =============================================================================
`include "sn_assert.svh"

module sn_acq_ram #(
    parameter  int unsigned WORDS  = 8192,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [      63:0] wdata_i,
    input  logic [      63:0] wmask_i,
    output logic [      63:0] rdata_o
);

  // One wrapper per 2048x64 macro, each output registered on its own. The
  // 9.0 ns macro access leaves no room for a bank multiplexer in the same
  // clock, so the selection happens after the register.
  localparam int unsigned BANK_WORDS = (WORDS < 2048) ? WORDS : 2048;
  localparam int unsigned BANKS      = WORDS / BANK_WORDS;
  localparam int unsigned BANK_W     = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned LOW_W      = $clog2(BANK_WORDS);

  logic [BANK_W-1:0]           bank;
  logic [BANK_W-1:0]           read_bank_q;
  logic [BANK_W-1:0]           read_bank_2q;
  logic [ BANKS-1:0][63:0]     macro_rdata;
  logic [ BANKS-1:0][63:0]     bank_rdata_q;

  if (BANKS > 1) begin : g_split
    assign bank = addr_i[ADDR_W-1:LOW_W];
  end else begin : g_whole
    assign bank = '0;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    sn_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(64)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_i && (bank == BANK_W'(b))),
        .we_i   (we_i),
        .addr_i (addr_i[LOW_W-1:0]),
        .wdata_i(wdata_i),
        .wmask_i(wmask_i),
        .rdata_o(macro_rdata[b])
    );
  end

  always_ff @(posedge clk_i) begin
    bank_rdata_q <= macro_rdata;
    if (req_i && !we_i) begin
      read_bank_q <= bank;
    end
    read_bank_2q <= read_bank_q;
  end

  assign rdata_o = bank_rdata_q[read_bank_2q];

  `SN_STATIC_ASSERT(WholeBanks, WORDS % BANK_WORDS == 0)

endmodule
