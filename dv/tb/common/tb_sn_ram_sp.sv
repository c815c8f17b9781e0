// =============================================================================
// tb_sn_ram_sp.sv : RAM wrapper against a reference array
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_ram_sp;

  import sn_tb_pkg::*;

  localparam int unsigned BENCHES = 6;
  localparam int unsigned WATCHDOG_LIMIT = 200000;

  logic                      clk;
  int unsigned               seed;
  logic        [BENCHES-1:0] done;
  int unsigned               checks[BENCHES];
  int unsigned               errors[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial seed = seed_from_plusargs("ram_masks");

  // Shapes that exercise one macro, banks, columns and padding
  sn_ram_sp_bench #(
      .WORDS(40),
      .WIDTH(64)
  ) u_shallow (
      .clk_i(clk),
      .seed_i(seed + 1),
      .done_o(done[0]),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );
  sn_ram_sp_bench #(
      .WORDS(200),
      .WIDTH(12)
  ) u_narrow (
      .clk_i(clk),
      .seed_i(seed + 2),
      .done_o(done[1]),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );
  sn_ram_sp_bench #(
      .WORDS(1000),
      .WIDTH(72)
  ) u_columns (
      .clk_i(clk),
      .seed_i(seed + 3),
      .done_o(done[2]),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );
  sn_ram_sp_bench #(
      .WORDS(3000),
      .WIDTH(100)
  ) u_banks (
      .clk_i(clk),
      .seed_i(seed + 4),
      .done_o(done[3]),
      .checks_o(checks[3]),
      .errors_o(errors[3])
  );
  sn_ram_sp_bench #(
      .WORDS(5000),
      .WIDTH(16)
  ) u_deep (
      .clk_i(clk),
      .seed_i(seed + 5),
      .done_o(done[4]),
      .checks_o(checks[4]),
      .errors_o(errors[4])
  );
  sn_ram_sp_bench #(
      .WORDS     (6144),
      .WIDTH     (64),
      .BANK_FLOPS(1'b1)
  ) u_bank_flops (
      .clk_i(clk),
      .seed_i(seed + 6),
      .done_o(done[5]),
      .checks_o(checks[5]),
      .errors_o(errors[5])
  );

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: benches not done after %0d clocks", WATCHDOG_LIMIT);
  end

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int b = 0; b < BENCHES; b++) begin
      total_checks += checks[b];
      total_errors += errors[b];
    end
    $display("checks %0d errors %0d", total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
