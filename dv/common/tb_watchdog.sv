// -----------------------------------------------------------------------------
// tb_watchdog.sv : cycle limit for every bench
// -----------------------------------------------------------------------------

module tb_watchdog #(
    parameter longint MaxCycles = 1_000_000
) (
    input logic clk
);

  longint limit;
  longint cycles;

  tb_speed u_speed (.clk(clk));

  initial begin
    if (!$value$plusargs("max_cycles=%d", limit)) limit = MaxCycles;
    cycles = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == limit) begin
      $display("watchdog: %0d cycles without an end", limit);
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
