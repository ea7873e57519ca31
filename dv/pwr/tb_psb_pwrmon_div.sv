// Health test divider against plain integer division
`timescale 1ns / 1ps

module tb_psb_pwrmon_div;

  localparam int DIVIDEND_W = 32;
  localparam int DIVISOR_W = 12;
  localparam int QUOTIENT_W = 16;
  localparam int RANDOM_DIVISIONS = 20_000;
  localparam int CANCEL_DIVISIONS = 500;
  localparam int ERROR_PRINT_LIMIT = 10;
  localparam longint QUOTIENT_MAX = (longint'(1) << QUOTIENT_W) - 1;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  cancel = 1'b0;
  logic                  valid = 1'b0;
  logic                  ready;
  logic [DIVIDEND_W-1:0] dividend = '0;
  logic [ DIVISOR_W-1:0] divisor = '0;
  logic                  done;
  logic [QUOTIENT_W-1:0] quotient;
  logic                  overflow;

  int                    errors = 0;
  int                    checked = 0;
  int                    divisions = 0;
  int                    results = 0;

  always #2 clk = !clk;

  psb_pwrmon_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cancel  (cancel),
      .i_valid   (valid),
      .o_ready   (ready),
      .i_dividend(dividend),
      .i_divisor (divisor),
      .o_valid   (done),
      .o_quotient(quotient),
      .o_overflow(overflow)
  );

  // Every result pulse is counted, so a cancelled division that still
  // produces one shows up at the end.
  always @(posedge clk) begin
    if (rst_n && done) begin
      results++;
    end
  end

  function automatic void report(string what);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $display("  %s", what);
  endfunction

  // One division: request, wait for the result and compare
  task automatic divide(longint unsigned numerator, int unsigned denominator);
    longint unsigned expected;
    bit              expected_overflow;
    int              cycles;
    expected          = numerator / denominator;
    expected_overflow = (expected > QUOTIENT_MAX);
    while (!ready) begin
      @(posedge clk);
      #1;
    end
    dividend = DIVIDEND_W'(numerator);
    divisor  = DIVISOR_W'(denominator);
    valid    = 1'b1;
    @(posedge clk);
    #1;
    valid  = 1'b0;
    cycles = 0;
    do begin
      @(posedge clk);
      #1;
      cycles++;
    end while (!done && cycles < 4 * QUOTIENT_W);
    divisions++;
    checked++;
    if (!done) begin
      report($sformatf("%0d / %0d: no result", numerator, denominator));
    end else if (cycles != QUOTIENT_W) begin
      report($sformatf(
             "%0d / %0d: result after %0d cycles, expected %0d",
             numerator,
             denominator,
             cycles,
             QUOTIENT_W
             ));
    end else if (overflow != expected_overflow) begin
      report($sformatf(
             "%0d / %0d: overflow %0b, expected %0b",
             numerator,
             denominator,
             overflow,
             expected_overflow
             ));
    end else if (!expected_overflow && quotient != QUOTIENT_W'(expected)) begin
      report($sformatf(
             "%0d / %0d: quotient %0d, expected %0d", numerator, denominator, quotient, expected));
    end
  endtask

  // Start a division, cancel it part way, and check that no result appears
  task automatic cancelled(int after);
    while (!ready) begin
      @(posedge clk);
      #1;
    end
    dividend = $urandom();
    divisor  = DIVISOR_W'($urandom_range(4095, 1));
    valid    = 1'b1;
    @(posedge clk);
    #1;
    valid = 1'b0;
    repeat (after) begin
      @(posedge clk);
      #1;
    end
    cancel = 1'b1;
    @(posedge clk);
    #1;
    cancel = 1'b0;
    if (!ready) report("divider not ready the cycle after a cancel");
    checked++;
  endtask

  initial begin
    longint unsigned numerator;
    int unsigned     denominator;
    void'($urandom(7));

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // corners: exact, remainder one short, largest quotient, first overflow
    divide(0, 1);
    divide(65536, 64);
    divide(65535, 1);
    divide(65536, 1);
    divide(32'hFFFF_FFFF, 4095);
    divide(32'hFFFF_FFFF, 1);
    divide(4095 * 65535, 4095);
    divide(4095 * 65536, 4095);
    divide(4095 * 65536 - 1, 4095);
    divide(1, 4095);
    divide(4094, 4095);
    divide(4095, 4095);
    for (int value = 1; value <= 4095; value += 97) begin
      divide(longint'(value) * 65536 - 1, value);
      divide(longint'(value) * 65536, value);
    end

    // health test operands: current times pulse over a droop
    for (int division = 0; division < RANDOM_DIVISIONS; division++) begin
      unique case ($urandom_range(
          2, 0
      ))
        0: numerator = $urandom();
        1: numerator = longint'($urandom_range(65535, 0)) * longint'($urandom_range(65535, 0));
        default: numerator = longint'($urandom_range(65535, 0)) * longint'($urandom_range(1023, 0));
      endcase
      denominator = $urandom_range(1, 0) ? $urandom_range(4095, 1) : $urandom_range(255, 1);
      divide(numerator, denominator);
    end

    // cancel at every step, then a division must still come out right
    for (int division = 0; division < CANCEL_DIVISIONS; division++) begin
      cancelled($urandom_range(QUOTIENT_W - 1, 0));
      divide(longint'($urandom_range(65535, 0)) * 256, $urandom_range(4095, 1));
    end

    repeat (4 * QUOTIENT_W) @(posedge clk);
    if (results != divisions) begin
      report($sformatf("%0d results for %0d divisions", results, divisions));
    end
    if (errors == 0) begin
      $display("tb_psb_pwrmon_div: PASS (%0d divisions)", checked);
    end else begin
      $display("tb_psb_pwrmon_div: FAIL (%0d errors in %0d divisions)", errors, checked);
    end
    $finish;
  end

endmodule
