// -----------------------------------------------------------------------------
// tb_speed.sv : signal time per CPU minute at the end of a run
// -----------------------------------------------------------------------------

module tb_speed (
    input logic clk
);

  localparam real SampleRate = 280.0e6 / 3.0;

  longint cycles;
  int     wall_start;

  // Process CPU time and monotonic wall time in ms, by Verilator's inline
  // C++. The wall clock is taken modulo 10^6 s, so a run that crosses the
  // wrap is corrected at the end.
  function automatic int cpu_ms();
    return $c("(int)(std::clock() / (CLOCKS_PER_SEC / 1000))");
  endfunction

  function automatic int wall_ms();
    return $c(
        "[] { timespec t; clock_gettime(CLOCK_MONOTONIC, &t); ",
        "return (int)((t.tv_sec % 1000000) * 1000 + t.tv_nsec / 1000000); }()"
    );
  endfunction

  initial begin
    cycles     = 0;
    wall_start = wall_ms();
  end

  always @(posedge clk) cycles <= cycles + 1;

  final begin
    real signal_ms;
    real cpu_min;
    real wall_min;
    int  wall_spent;
    signal_ms  = real'(cycles) / SampleRate * 1.0e3;
    cpu_min    = real'(cpu_ms()) / 60.0e3;
    wall_spent = wall_ms() - wall_start;
    if (wall_spent < 0) wall_spent += 1_000_000_000;
    wall_min = real'(wall_spent) / 60.0e3;
    if (cpu_min <= 0.0) cpu_min = 1.0e-6;
    if (wall_min <= 0.0) wall_min = 1.0e-6;
    $display(
        "speed: %.3f ms of signal in %.1f s CPU and %.1f s wall, %.2f ms per CPU minute, %.2f ms per wall minute",
        signal_ms, cpu_min * 60.0, wall_min * 60.0, signal_ms / cpu_min, signal_ms / wall_min);
  end

endmodule
