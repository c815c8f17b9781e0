// =============================================================================
// sn_reg_chan_arb.sv : channel block request arbiter between pages
// =============================================================================
`include "sn_assert.svh"

module sn_reg_chan_arb
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  sn_chan_req_t     [NUM_PARTS-1:0] page_req_i,
    output sn_reg_chan_rsp_t [NUM_PARTS-1:0] page_rsp_o,
    output sn_chan_req_t                     chan_req_o,
    input  sn_chan_rsp_t                     chan_rsp_i
);

  typedef enum logic [1:0] {
    ARB_IDLE    = 2'd0,
    ARB_REQUEST = 2'd1,
    ARB_WAIT    = 2'd2
  } sn_arb_state_e;

  sn_arb_state_e state_d;
  sn_arb_state_e state_q;
  sn_part_e      grant_d;
  sn_part_e      grant_q;
  sn_part_e      priority_q;
  logic          done;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  always_comb begin
    grant_d = grant_q;
    if (page_req_i[PART_A].valid && page_req_i[PART_B].valid) begin
      grant_d = priority_q;
    end else if (page_req_i[PART_B].valid) begin
      grant_d = PART_B;
    end else begin
      grant_d = PART_A;
    end
  end

  assign done = ((state_q == ARB_REQUEST) || (state_q == ARB_WAIT)) && chan_rsp_i.valid;

  always_comb begin
    state_d = state_q;
    case (state_q)
      ARB_IDLE: begin
        if (page_req_i[PART_A].valid || page_req_i[PART_B].valid) begin
          state_d = ARB_REQUEST;
        end
      end
      ARB_REQUEST: begin
        if (done) begin
          state_d = ARB_IDLE;
        end else if (chan_rsp_i.ready) begin
          state_d = ARB_WAIT;
        end
      end
      ARB_WAIT: begin
        if (done) begin
          state_d = ARB_IDLE;
        end
      end
      default: state_d = ARB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ARB_IDLE;
      grant_q    <= PART_A;
      priority_q <= PART_A;
    end else begin
      state_q <= state_d;
      if (state_q == ARB_IDLE) begin
        grant_q <= grant_d;
      end
      if (done) begin
        priority_q <= sn_part_e'(!grant_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request and responses
  // ---------------------------------------------------------------------------
  always_comb begin
    chan_req_o       = page_req_i[grant_q];
    chan_req_o.valid = (state_q == ARB_REQUEST) && page_req_i[grant_q].valid;
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_rsp
    assign page_rsp_o[p].valid = done && (grant_q == sn_part_e'(p));
    assign page_rsp_o[p].error = chan_rsp_i.error;
    assign page_rsp_o[p].rdata = chan_rsp_i.rdata;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(ChanRequestHeld, chan_req_o.valid, chan_rsp_i.ready, chan_req_o)
  `SN_ASSERT(GrantedPageWaits, (state_q != ARB_IDLE) |-> page_req_i[grant_q].valid)
  `SN_ASSERT(ReadyOnlyWhenAsked, chan_rsp_i.ready |-> chan_req_o.valid)
  `SN_ASSERT(ResponseOnlyWhenOpen, chan_rsp_i.valid |-> (state_q != ARB_IDLE))
  `SN_ASSERT_ONEHOT0(OneResponse, {page_rsp_o[PART_A].valid, page_rsp_o[PART_B].valid})

endmodule
