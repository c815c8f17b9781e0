// =============================================================================
// sn_reg_lock.sv : lock page ownership and regulator registers
// =============================================================================
`include "sn_assert.svh"

module sn_reg_lock
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  sn_reg_req_t       bus_req_i,
    input  sn_reg_addr_t      owner_addr_i,
    input  sn_reg_addr_t      assigned_addr_i,
    output sn_reg_rsp_t       bus_rsp_o,
    input  sn_reg_block_rsp_t block_i,
    output sn_lock_cfg_t      lock_cfg_o
);

  localparam int unsigned LANE_IDX_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned CHAN_IDX_W = $clog2(NUM_CHANNELS);
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;

  localparam logic [AXIL_ADDR_W-5:0] WINDOW_A_BLOCK = LOCK_WINDOW_BASE[AXIL_ADDR_W-1:4];
  localparam logic [AXIL_ADDR_W-5:0] WINDOW_B_BLOCK = WINDOW_A_BLOCK + 1'b1;

  localparam logic [CODE_ADDR_W-1:0] CODE_SPLIT_RESET = CODE_ADDR_W'(CODE_WORDS / 2);

  // ---------------------------------------------------------------------------
  // Address fields
  // ---------------------------------------------------------------------------
  sn_reg_addr_t                  addr;
  logic         [          31:0] wdata;
  logic         [LANE_IDX_W-1:0] lane;
  logic                          lane_exists;
  logic                          in_lane_owner;
  logic                          in_lane_share;
  logic         [           7:0] chan_field;
  logic         [CHAN_IDX_W-1:0] owner_chan;
  logic         [CHAN_IDX_W-1:0] assigned_chan;
  logic                          in_chan;
  logic                          in_window;
  logic                          window_part;
  logic         [           1:0] window_word;
  logic                          in_regulator;
  logic         [           1:0] regulator_class;

  assign addr = bus_req_i.addr;
  assign wdata = bus_req_i.wdata;

  assign lane = addr[2+:LANE_IDX_W];
  assign lane_exists = 32'(addr[5:2]) < NUM_LANES;
  assign in_lane_owner = (addr[AXIL_ADDR_W-1:6] == LOCK_LANE_OWNER[AXIL_ADDR_W-1:6]);
  assign in_lane_share = (addr[AXIL_ADDR_W-1:6] == LOCK_LANE_SHARE[AXIL_ADDR_W-1:6]);

  assign chan_field = addr[9:2];
  // The owner and assigned bits of the channels take their own address copies
  assign owner_chan    = owner_addr_i[2+:CHAN_IDX_W];
  assign assigned_chan = assigned_addr_i[2+:CHAN_IDX_W];
  assign in_chan    = (addr[AXIL_ADDR_W-1:10] == LOCK_CHAN_ASSIGN[AXIL_ADDR_W-1:10])
                   && (32'(chan_field) < NUM_CHANNELS);

  assign window_part = (addr[AXIL_ADDR_W-1:4] == WINDOW_B_BLOCK);
  assign in_window = (addr[AXIL_ADDR_W-1:4] == WINDOW_A_BLOCK) || window_part;
  assign window_word = addr[3:2];

  assign in_regulator    = (addr[AXIL_ADDR_W-1:4] == LOCK_REGULATOR[AXIL_ADDR_W-1:4])
                        && (addr[3:2] != 2'b11);
  assign regulator_class = addr[3:2];

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  sn_lock_cfg_t        cfg_q;
  logic         [31:0] errors_q;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic                mapped;
  logic         [31:0] rdata;

  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    if (in_lane_owner) begin
      mapped = lane_exists;
      rdata  = 32'(cfg_q.lane_owner[lane]);
    end else if (in_lane_share) begin
      mapped = lane_exists;
      rdata  = {5'h00, cfg_q.lane_share_b[lane], 5'h00, cfg_q.lane_share_a[lane]};
    end else if (in_chan) begin
      rdata = {30'h0, cfg_q.chan_owner[owner_chan], cfg_q.chan_assigned[assigned_chan]};
    end else if (in_window) begin
      case (window_word)
        2'd0: rdata = cfg_q.window_base[window_part][31:0];
        2'd1: rdata = 32'(cfg_q.window_base[window_part][AXI_ADDR_W-1:32]);
        2'd2: rdata = cfg_q.window_size[window_part][31:0];
        default: rdata = 32'(cfg_q.window_size[window_part][AXI_ADDR_W-1:32]);
      endcase
    end else if (in_regulator) begin
      rdata = cfg_q.regulator[regulator_class];
    end else if (block_i.hit) begin
      mapped = block_i.mapped;
      rdata  = block_i.rdata;
    end else begin
      case (addr)
        LOCK_CTRL:         rdata = 32'(cfg_q.locked);
        LOCK_ERRORS:       rdata = errors_q;
        LOCK_BAND_OWNER:   rdata = 32'(cfg_q.band_owner);
        LOCK_PPS_OWNER:    rdata = 32'(cfg_q.pps_owner);
        LOCK_MEAS_OWNER:   rdata = 32'(cfg_q.meas_owner);
        LOCK_CODE_SPLIT_D: rdata = 32'(cfg_q.code_split_data);
        LOCK_CODE_SPLIT_P: rdata = 32'(cfg_q.code_split_pilot);
        LOCK_ACQ_WEIGHT:   rdata = {20'h00000, cfg_q.acq_weight[1], 4'h0, cfg_q.acq_weight[0]};
        default:           mapped = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic error;
  logic write;

  assign error = !mapped || (bus_req_i.write && (!bus_req_i.full_strobe || cfg_q.locked));
  assign write = bus_req_i.valid && bus_req_i.write && !error;

  assign bus_rsp_o.valid = bus_req_i.valid;
  assign bus_rsp_o.error = error;
  assign bus_rsp_o.rdata = rdata;

  // ---------------------------------------------------------------------------
  // Register update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q                  <= '0;
      cfg_q.lane_owner       <= {NUM_LANES{LANE_OWNER_NONE}};
      cfg_q.code_split_data  <= CODE_SPLIT_RESET;
      cfg_q.code_split_pilot <= CODE_SPLIT_RESET;
      cfg_q.acq_weight       <= {2{ACQ_WEIGHT_RESET}};
      cfg_q.regulator        <= {NUM_CLASSES{REGULATOR_RESET}};
      errors_q               <= '0;
    end else begin
      if (bus_req_i.valid && error && !(&errors_q)) begin
        errors_q <= errors_q + 32'd1;
      end
      if (write) begin
        if (in_lane_owner) begin
          cfg_q.lane_owner[lane] <= wdata[1:0];
        end else if (in_lane_share) begin
          cfg_q.lane_share_a[lane] <= wdata[LOAD_W-1:0];
          cfg_q.lane_share_b[lane] <= wdata[16+:LOAD_W];
        end else if (in_chan) begin
          cfg_q.chan_assigned[assigned_chan] <= wdata[0];
          cfg_q.chan_owner[owner_chan]       <= wdata[1];
        end else if (in_window) begin
          case (window_word)
            2'd0: cfg_q.window_base[window_part][31:0] <= wdata;
            2'd1: cfg_q.window_base[window_part][AXI_ADDR_W-1:32] <= wdata[ADDR_HI_W-1:0];
            2'd2: cfg_q.window_size[window_part][31:0] <= wdata;
            default: cfg_q.window_size[window_part][AXI_ADDR_W-1:32] <= wdata[ADDR_HI_W-1:0];
          endcase
        end else if (in_regulator) begin
          cfg_q.regulator[regulator_class] <= wdata;
        end else begin
          case (addr)
            LOCK_CTRL: begin
              if (wdata[0]) begin
                cfg_q.locked <= 1'b1;
              end
            end
            LOCK_BAND_OWNER:   cfg_q.band_owner <= wdata[NUM_BANDS-1:0];
            LOCK_PPS_OWNER:    cfg_q.pps_owner <= wdata[0];
            LOCK_MEAS_OWNER:   cfg_q.meas_owner <= wdata[0];
            LOCK_CODE_SPLIT_D: cfg_q.code_split_data <= wdata[CODE_ADDR_W-1:0];
            LOCK_CODE_SPLIT_P: cfg_q.code_split_pilot <= wdata[CODE_ADDR_W-1:0];
            LOCK_ACQ_WEIGHT: begin
              cfg_q.acq_weight[0] <= wdata[3:0];
              cfg_q.acq_weight[1] <= wdata[11:8];
            end
            default: ;
          endcase
        end
      end
    end
  end

  assign lock_cfg_o = cfg_q;

  // Only the channel field of the copies is read
  logic unused_copies;

  assign unused_copies = ^{
    owner_addr_i[AXIL_ADDR_W-1:2+CHAN_IDX_W],
    owner_addr_i[1:0],
    assigned_addr_i[AXIL_ADDR_W-1:2+CHAN_IDX_W],
    assigned_addr_i[1:0]
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ChanCopiesEqual, (owner_addr_i == addr) && (assigned_addr_i == addr))
  `SN_ASSERT(LockedHolds, cfg_q.locked |=> cfg_q.locked)
  `SN_ASSERT(LockedFrozen, cfg_q.locked |=> $stable(cfg_q))
  `SN_ASSERT_KNOWN(LockCfgKnown, cfg_q)
  `SN_COVER(WriteAfterLock, bus_req_i.valid && bus_req_i.write && cfg_q.locked)

endmodule
