// =============================================================================
// sn_reg_code_arb.sv : code word write arbiter between pages
// =============================================================================
`include "sn_assert.svh"

module sn_reg_code_arb
  import sn_pkg::*;
  import sn_cs_pkg::sn_cs_host_req_t;
  import sn_cs_pkg::sn_cs_host_rsp_t;
  import sn_reg_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  sn_cs_host_req_t  [NUM_PARTS-1:0] page_req_i,
    output sn_reg_code_rsp_t [NUM_PARTS-1:0] page_rsp_o,
    output sn_cs_host_req_t                  code_req_o,
    input  sn_cs_host_rsp_t                  code_rsp_i
);

  logic     busy_q;
  sn_part_e grant_q;
  sn_part_e priority_q;
  sn_part_e grant;
  logic     done;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  always_comb begin
    if (page_req_i[PART_A].valid && page_req_i[PART_B].valid) begin
      grant = priority_q;
    end else if (page_req_i[PART_B].valid) begin
      grant = PART_B;
    end else begin
      grant = PART_A;
    end
  end

  assign done = busy_q && code_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      grant_q    <= PART_A;
      priority_q <= PART_A;
    end else begin
      if (!busy_q) begin
        busy_q  <= page_req_i[PART_A].valid || page_req_i[PART_B].valid;
        grant_q <= grant;
      end else if (done) begin
        busy_q     <= 1'b0;
        priority_q <= sn_part_e'(!grant_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request and responses
  // ---------------------------------------------------------------------------
  always_comb begin
    code_req_o       = page_req_i[grant_q];
    code_req_o.valid = busy_q && page_req_i[grant_q].valid;
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_rsp
    assign page_rsp_o[p].valid = done && (grant_q == sn_part_e'(p));
    assign page_rsp_o[p].error = code_rsp_i.error;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(CodeRequestHeld, code_req_o.valid, code_rsp_i.ready, code_req_o)
  `SN_ASSERT(GrantedPageWaits, busy_q |-> page_req_i[grant_q].valid)
  `SN_ASSERT(ReadyOnlyWhenAsked, code_rsp_i.ready |-> code_req_o.valid)
  `SN_ASSERT(PartMatchesGrant, code_req_o.valid |-> (code_req_o.part == grant_q))
  `SN_ASSERT_ONEHOT0(OneResponse, {page_rsp_o[PART_A].valid, page_rsp_o[PART_B].valid})
  `SN_COVER(BothPagesWait, page_req_i[PART_A].valid && page_req_i[PART_B].valid)

endmodule
