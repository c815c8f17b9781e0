// =============================================================================
// sn_reg_code.sv : code memory write window of one page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_code
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::sn_cs_host_req_t;
  import sn_reg_pkg::*;
#(
    parameter sn_part_e PART = PART_A
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  sn_reg_addr_t                       addr_i,
    input  logic             [AXIL_DATA_W-1:0] wdata_i,
    input  logic                               write_i,
    input  logic             [CODE_ADDR_W-1:0] split_data_i,
    input  logic             [CODE_ADDR_W-1:0] split_pilot_i,
    output logic                               allowed_o,
    output logic                               forward_o,
    output logic             [AXIL_DATA_W-1:0] rdata_o,
    output sn_cs_host_req_t                    code_req_o,
    input  sn_reg_code_rsp_t                   code_rsp_i
);

  // ---------------------------------------------------------------------------
  // Window registers
  // ---------------------------------------------------------------------------
  logic                   pilot_q;
  logic [CODE_ADDR_W-1:0] word_q;
  logic [AXIL_DATA_W-1:0] low_q;
  logic [AXIL_DATA_W-1:0] high_q;
  logic                   pending_q;

  // ---------------------------------------------------------------------------
  // Region of the partition
  // ---------------------------------------------------------------------------
  logic [CODE_ADDR_W-1:0] split;
  logic                   word_exists;
  logic                   below_split;
  logic                   word_owned;

  assign split       = pilot_q ? split_pilot_i : split_data_i;
  assign word_exists = 32'(word_q) < CODE_WORDS;
  assign below_split = word_q < split;
  assign word_owned  = word_exists && (below_split == (PART == PART_A));

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic write_addr;
  logic write_low;
  logic issue;

  assign write_addr = write_i && (addr_i == REG_CODE_ADDR);
  assign write_low  = write_i && (addr_i == REG_CODE_DATA_LO);
  assign issue      = write_i && (addr_i == REG_CODE_DATA_HI);

  assign allowed_o  = (addr_i != REG_CODE_DATA_HI) || word_owned;
  assign forward_o  = issue;

  always_comb begin
    rdata_o = '0;
    case (addr_i)
      REG_CODE_ADDR: begin
        rdata_o[CODE_ADDR_PILOT] = pilot_q;
        rdata_o[CODE_ADDR_W-1:0] = word_q;
      end
      REG_CODE_DATA_LO: rdata_o = low_q;
      default:          ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers and request
  // ---------------------------------------------------------------------------
  // The address advances only when the code unit has written the word, so a
  // refused word is written again at the same address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_q   <= 1'b0;
      word_q    <= '0;
      low_q     <= '0;
      high_q    <= '0;
      pending_q <= 1'b0;
    end else begin
      if (write_addr) begin
        pilot_q <= wdata_i[CODE_ADDR_PILOT];
        word_q  <= wdata_i[CODE_ADDR_W-1:0];
      end
      if (write_low) begin
        low_q <= wdata_i;
      end

      if (issue) begin
        pending_q <= 1'b1;
        high_q    <= wdata_i;
      end else if (code_rsp_i.valid) begin
        pending_q <= 1'b0;
        if (!code_rsp_i.error) begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  assign code_req_o.valid = pending_q;
  assign code_req_o.pilot = pilot_q;
  assign code_req_o.part  = PART;
  assign code_req_o.addr  = word_q;
  assign code_req_o.data  = {high_q, low_q};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(CodeResponseOnlyWhenPending, code_rsp_i.valid |-> pending_q)
  `SN_ASSERT(NoWriteWhilePending, pending_q |-> !write_i)
  `SN_ASSERT_HANDSHAKE(CodeRequestHeld, code_req_o.valid, code_rsp_i.valid, code_req_o)
  `SN_ASSERT_KNOWN(PendingKnown, pending_q)
  `SN_COVER(CodeUnitRefused, code_rsp_i.valid && code_rsp_i.error)

endmodule
