// =============================================================================
// sn_reg_peek_arb.sv : ring snapshot port arbiter between pages
// =============================================================================
`include "sn_assert.svh"

module sn_reg_peek_arb
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  sn_reg_peek_req_t [NUM_PARTS-1:0] page_req_i,
    output sn_ring_rd_rsp_t  [NUM_PARTS-1:0] page_rsp_o,
    output sn_ring_rd_req_t  [NUM_BANDS-1:0] snap_req_o,
    input  sn_ring_rd_rsp_t  [NUM_BANDS-1:0] snap_rsp_i
);

  localparam int unsigned BAND_IDX_W = (NUM_BANDS > 1) ? $clog2(NUM_BANDS) : 1;

  logic                              busy_q;
  sn_part_e                          grant_q;
  sn_part_e                          priority_q;
  sn_part_e                          grant;
  sn_reg_peek_req_t                  request;
  logic             [BAND_IDX_W-1:0] band;
  sn_ring_rd_rsp_t                   response;
  logic                              done;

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

  assign request  = page_req_i[grant_q];
  assign band     = request.band[BAND_IDX_W-1:0];
  assign response = snap_rsp_i[band];
  assign done     = busy_q && response.valid && (response.word == request.word);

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
  // Snapshot ports and page responses
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    assign snap_req_o[b].valid = busy_q && (band == BAND_IDX_W'(b));
    assign snap_req_o[b].word  = request.word;

    `SN_ASSERT_HANDSHAKE(SnapshotRequestHeld, snap_req_o[b].valid,
                         snap_rsp_i[b].valid && (snap_rsp_i[b].word == snap_req_o[b].word),
                         snap_req_o[b].word)
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_rsp
    always_comb begin
      page_rsp_o[p]       = response;
      page_rsp_o[p].valid = done && (grant_q == sn_part_e'(p));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(GrantedPageWaits, busy_q |-> request.valid)
  `SN_ASSERT(BandInRange, busy_q |-> (32'(request.band) < NUM_BANDS))
  logic [NUM_BANDS-1:0] snapshot_valid;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_valid
    assign snapshot_valid[b] = snap_req_o[b].valid;
  end

  `SN_ASSERT_ONEHOT0(OneSnapshotRequest, snapshot_valid)

endmodule
