// =============================================================================
// sn_ram_sp_bench.sv : random masked traffic against one RAM
// =============================================================================
module sn_ram_sp_bench #(
    parameter int unsigned WORDS      = 256,
    parameter int unsigned WIDTH      = 64,
    parameter bit          BANK_FLOPS = 1'b0,
    parameter int unsigned CYCLES     = 20000
) (
    input  logic        clk_i,
    input  int unsigned seed_i,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic [ WIDTH-1:0] rdata;

  sn_ram_sp #(
      .WORDS     (WORDS),
      .WIDTH     (WIDTH),
      .BANK_FLOPS(BANK_FLOPS)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .rdata_o(rdata)
  );

  // Reference contents and the bits written so far
  logic [WIDTH-1:0] model        [WORDS];
  logic [WIDTH-1:0] written      [WORDS];
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_known;
  logic [WIDTH-1:0] check_data;
  logic [WIDTH-1:0] check_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    // A few hot words get most traffic so reads meet recent writes
    if ($urandom_range(3) != 0) begin
      return ADDR_W'($urandom_range(7) * (WORDS / 8));
    end
    return ADDR_W'($urandom_range(WORDS - 1));
  endfunction

  initial begin
    // The seed is set by the top at time zero
    @(posedge clk_i);
    void'($urandom(seed_i));
    done_o       = 1'b0;
    checks_o     = 0;
    errors_o     = 0;
    req          = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    wmask        = '0;
    expect_known = '0;
    expect_data  = '0;
    check_known  = '0;
    check_data   = '0;
    for (int w = 0; w < WORDS; w++) begin
      written[w] = '0;
      model[w]   = '0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Stimulus for this clock
      req   = ($urandom_range(9) < 7);
      we    = $urandom_range(1);
      addr  = random_address();
      wdata = random_word();
      case ($urandom_range(
          3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = random_word();
      endcase

      @(posedge clk_i);
      #1;

      // Bank flops delay the read data by one more clock
      check_data  = expect_data;
      check_known = expect_known;

      // Model update
      if (req && we) begin
        model[addr]   = (model[addr] & ~wmask) | (wdata & wmask);
        written[addr] = written[addr] | wmask;
      end else if (req) begin
        expect_data  = model[addr];
        expect_known = written[addr];
      end

      if (!BANK_FLOPS) begin
        check_data  = expect_data;
        check_known = expect_known;
      end

      // Read data checked on every clock, so a held value is checked too
      checks_o++;
      if ((rdata & check_known) !== (check_data & check_known)) begin
        errors_o++;
        $error("%m: read %h, expected %h under %h", rdata, check_data, check_known);
      end
    end
    req    = 1'b0;
    done_o = 1'b1;
  end

endmodule
