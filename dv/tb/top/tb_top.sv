// =============================================================================
// tb_top.sv : one sn_top build shared by the top-level benches
// =============================================================================
`timescale 1ns / 1ps

module tb_top;

  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_top_tb_pkg::*;

  localparam int unsigned NB = NUM_BANDS;

  typedef enum int {
    BENCH_TOP,
    BENCH_E2E,
    BENCH_ACQ
  } sn_bench_e;

  // ===========================================================================
  // Bench selection and clocks
  // ===========================================================================
  bit         on_top = bench_selected("top");
  bit         on_e2e = bench_selected("e2e");
  bit         on_acq = bench_selected("acq");
  sn_bench_e  bench;
  logic       clk;
  logic [2:0] bench_clk;

  assign bench = on_e2e ? BENCH_E2E : on_acq ? BENCH_ACQ : BENCH_TOP;

  // The selected bench takes its clock edge in the same step as the design, and
  // the others never get one, so their processes stay at their first wait.
  initial begin
    if (int'(on_top) + int'(on_e2e) + int'(on_acq) != 1) begin
      $fatal(1, "+bench= must name one of top, e2e and acq");
    end
    clk       = 1'b0;
    bench_clk = '0;
    forever begin
      #(CLK_PERIOD_NS / 2.0);
      clk       = ~clk;
      bench_clk = {on_acq && clk, on_e2e && clk, on_top && clk};
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic           [NB-1:0]             band_valid;
  sn_raw_sample_t [NB-1:0]             band_sample;
  logic           [NB-1:0][GAIN_W-1:0] band_gain;
  sn_axil_req_t                        host_req   [3];
  sn_axil_rsp_t                        host_rsp   [3];
  sn_axi_req_t                         mem_req;
  sn_axi_rsp_t                         mem_rsp;
  logic           [1:0]                irq;
  logic                                pps;
  logic                                rst_n;
  logic                                time_mark;

  sn_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .band_valid_i (band_valid),
    .band_sample_i(band_sample),
    .band_gain_o  (band_gain),
    .host_a_req_i (host_req[0]),
    .host_a_rsp_o (host_rsp[0]),
    .host_b_req_i (host_req[1]),
    .host_b_rsp_o (host_rsp[1]),
    .lock_req_i   (host_req[2]),
    .lock_rsp_o   (host_rsp[2]),
    .mem_req_o    (mem_req),
    .mem_rsp_i    (mem_rsp),
    .irq_o        (irq),
    .pps_o        (pps),
    .time_mark_i  (time_mark)
  );

  // ===========================================================================
  // Benches
  // ===========================================================================
  logic           [2:0]                       bench_rst_n;
  logic           [2:0][NB-1:0]               bench_band_valid;
  sn_raw_sample_t [2:0][NB-1:0]               bench_band_sample;
  sn_axil_req_t                               bench_host_req [3][3];
  sn_axi_rsp_t    [2:0]                       bench_mem_rsp;
  logic           [2:0]                       bench_time_mark;

  assign bench_time_mark[BENCH_ACQ] = 1'b0;

  tb_sn_top u_top (
    .clk        (bench_clk[BENCH_TOP]),
    .rst_n      (bench_rst_n[BENCH_TOP]),
    .band_valid (bench_band_valid[BENCH_TOP]),
    .band_sample(bench_band_sample[BENCH_TOP]),
    .band_gain  (band_gain),
    .host_a_req (bench_host_req[BENCH_TOP][0]),
    .host_a_rsp (host_rsp[0]),
    .host_b_req (bench_host_req[BENCH_TOP][1]),
    .host_b_rsp (host_rsp[1]),
    .lock_req   (bench_host_req[BENCH_TOP][2]),
    .lock_rsp   (host_rsp[2]),
    .mem_req    (mem_req),
    .mem_rsp    (bench_mem_rsp[BENCH_TOP]),
    .irq        (irq),
    .pps        (pps),
    .time_mark  (bench_time_mark[BENCH_TOP])
  );

  tb_e2e u_e2e (
    .clk        (bench_clk[BENCH_E2E]),
    .rst_n      (bench_rst_n[BENCH_E2E]),
    .band_valid (bench_band_valid[BENCH_E2E]),
    .band_sample(bench_band_sample[BENCH_E2E]),
    .band_gain  (band_gain),
    .host_req   (bench_host_req[BENCH_E2E]),
    .host_rsp   (host_rsp),
    .mem_req    (mem_req),
    .mem_rsp    (bench_mem_rsp[BENCH_E2E]),
    .irq        (irq),
    .pps        (pps),
    .time_mark  (bench_time_mark[BENCH_E2E])
  );

  tb_top_acq u_acq (
    .clk        (bench_clk[BENCH_ACQ]),
    .rst_n      (bench_rst_n[BENCH_ACQ]),
    .band_valid (bench_band_valid[BENCH_ACQ]),
    .band_sample(bench_band_sample[BENCH_ACQ]),
    .band_gain  (band_gain),
    .host_req   (bench_host_req[BENCH_ACQ]),
    .host_rsp   (host_rsp),
    .mem_req    (mem_req),
    .mem_rsp    (bench_mem_rsp[BENCH_ACQ]),
    .irq        (irq),
    .pps        (pps)
  );

  always_comb begin
    rst_n       = bench_rst_n[bench];
    band_valid  = bench_band_valid[bench];
    band_sample = bench_band_sample[bench];
    host_req    = bench_host_req[bench];
    mem_rsp     = bench_mem_rsp[bench];
    time_mark   = bench_time_mark[bench];
  end

endmodule
