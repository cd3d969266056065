// -----------------------------------------------------------------------------
// tb_common.sv : multiplier, sine generator and CORDIC checks
// -----------------------------------------------------------------------------

module tb_common;

  import tg_pkg::*;

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam real Pi = 3.14159265358979323846;
  localparam real SinAmp = 32767.0;
  localparam real SinMaxErr = 1.25;  // LSB
  localparam real SfdrMin = 90.0;  // dBc
  localparam real AngleRmsMax = 1.0 / 1048576.0;  // 2^-20 cycles
  localparam real AngleMaxErr = 2.0 / 1048576.0;
  localparam real MagRelMax = 1.0 / 262144.0;  // 2^-18
  localparam real MagAbsMax = 4.0;  // LSB
  localparam int CordicInW = 32;
  localparam int DftLen = 2048;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  tb_watchdog #(.MaxCycles(2_000_000)) u_watchdog (.clk(clk));

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("%t ERROR %s", $time, msg);
  endtask

  // ===========================================================================
  // Devices
  // ===========================================================================

  logic signed [17:0] mul_a;
  logic signed [17:0] mul_b;
  logic signed [35:0] mul_p;
  logic signed [16:0] mul3_a;
  logic signed [ 8:0] mul3_b;
  logic signed [25:0] mul3_p;

  tg_mul #(
      .AW    (18),
      .BW    (18),
      .Stages(2)
  ) u_mul (
      .clk_i(clk),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .p_o  (mul_p)
  );

  tg_mul #(
      .AW    (17),
      .BW    (9),
      .Stages(3)
  ) u_mul3 (
      .clk_i(clk),
      .a_i  (mul3_a),
      .b_i  (mul3_b),
      .p_o  (mul3_p)
  );

  logic        [SinCosPhaseW-1:0] phase;
  logic signed [     SinCosW-1:0] sin_val;
  logic signed [     SinCosW-1:0] cos_val;

  tg_sincos u_sincos (
      .clk_i  (clk),
      .phase_i(phase),
      .sin_o  (sin_val),
      .cos_o  (cos_val)
  );

  logic                        cordic_valid_in;
  logic signed [CordicInW-1:0] cordic_x;
  logic signed [CordicInW-1:0] cordic_y;
  logic                        cordic_valid;
  logic        [  CordicInW:0] cordic_mag;
  logic signed [         31:0] cordic_angle;

  tg_cordic #(
      .InW(CordicInW)
  ) u_cordic (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(cordic_valid_in),
      .x_i    (cordic_x),
      .y_i    (cordic_y),
      .valid_o(cordic_valid),
      .mag_o  (cordic_mag),
      .angle_o(cordic_angle)
  );

  // ===========================================================================
  // Multiplier
  // ===========================================================================

  task automatic check_mul(input int count);
    longint expect2[$];
    longint expect3[$];
    for (int n = 0; n < count + 3; n++) begin
      if (n < 8) begin
        mul_a  = (n[0]) ? -18'sd131072 : 18'sd131071;
        mul_b  = (n[1]) ? -18'sd131072 : 18'sd131071;
        mul3_a = (n[0]) ? -17'sd65536 : 17'sd65535;
        mul3_b = (n[1]) ? -9'sd256 : 9'sd255;
      end else begin
        mul_a  = 18'($urandom);
        mul_b  = 18'($urandom);
        mul3_a = 17'($urandom);
        mul3_b = 9'($urandom);
      end
      expect2.push_back(longint'(mul_a) * longint'(mul_b));
      expect3.push_back(longint'(mul3_a) * longint'(mul3_b));
      @(posedge clk);
      #1;
      if (expect2.size() >= 2) begin
        if (longint'(mul_p) != expect2.pop_front()) fail($sformatf("tg_mul 18x18 product %0d", n));
      end
      if (expect3.size() >= 3) begin
        if (longint'(mul3_p) != expect3.pop_front()) fail($sformatf("tg_mul 17x9 product %0d", n));
      end
    end
    $display("tg_mul: %0d products checked at latency 2 and 3", count);
  endtask

  // ===========================================================================
  // Sine and cosine
  // ===========================================================================

  // A result leaves the device Lat cycles after its input was applied, which
  // is Lat - 1 edges after the bench applied it.
  localparam int SinCosEdges = SinCosLat - 1;

  // Every phase once, against $sin and $cos. Over a full period of any odd
  // phase step, a spur cannot exceed the rms error, which bounds the SFDR.
  task automatic check_sincos_sweep();
    real max_err;
    real sum_sq;
    real err_s;
    real err_c;
    real theta;
    real sfdr_bound;
    int  total;
    max_err = 0.0;
    sum_sq  = 0.0;
    total   = 1 << SinCosPhaseW;
    for (int n = 0; n < total + SinCosEdges; n++) begin
      phase = SinCosPhaseW'(n);
      @(posedge clk);
      #1;
      if (n >= SinCosEdges) begin
        theta = 2.0 * Pi * real'(n - SinCosEdges) / real'(total);
        err_s = real'(sin_val) - SinAmp * $sin(theta);
        err_c = real'(cos_val) - SinAmp * $cos(theta);
        if (err_s < 0) err_s = -err_s;
        if (err_c < 0) err_c = -err_c;
        if (err_s > max_err) max_err = err_s;
        if (err_c > max_err) max_err = err_c;
        sum_sq += err_s * err_s + err_c * err_c;
      end
    end
    sfdr_bound = 20.0 * $log10(SinAmp / $sqrt(sum_sq / real'(total)));
    $display("tg_sincos: max error %0.3f LSB, rms complex error %0.3f LSB, SFDR bound %0.1f dBc",
             max_err, $sqrt(sum_sq / real'(total)), sfdr_bound);
    if (max_err > SinMaxErr) fail($sformatf("tg_sincos max error %0.3f LSB", max_err));
    if (sfdr_bound < SfdrMin) fail($sformatf("tg_sincos SFDR bound %0.1f dBc", sfdr_bound));
  endtask

  real dft_re[DftLen];
  real dft_im[DftLen];
  real twiddle_c[DftLen];
  real twiddle_s[DftLen];

  // direct DFT of the complex output for a tone centred on a bin
  task automatic check_sincos_tone(input int step);
    real peak;
    real spur;
    real acc_re;
    real acc_im;
    real power;
    real sfdr;
    int  peak_bin;
    for (int n = 0; n < DftLen + SinCosEdges; n++) begin
      phase = SinCosPhaseW'(n * step);
      @(posedge clk);
      #1;
      if (n >= SinCosEdges) begin
        dft_re[n-SinCosEdges] = real'(cos_val);
        dft_im[n-SinCosEdges] = real'(sin_val);
      end
    end
    peak = 0.0;
    spur = 0.0;
    peak_bin = 0;
    for (int k = 0; k < DftLen; k++) begin
      acc_re = 0.0;
      acc_im = 0.0;
      for (int n = 0; n < DftLen; n++) begin
        int idx;
        idx = (k * n) % DftLen;
        acc_re += dft_re[n] * twiddle_c[idx] + dft_im[n] * twiddle_s[idx];
        acc_im += dft_im[n] * twiddle_c[idx] - dft_re[n] * twiddle_s[idx];
      end
      power = acc_re * acc_re + acc_im * acc_im;
      if (power > peak) begin
        if (peak > spur) spur = peak;
        peak = power;
        peak_bin = k;
      end else if (power > spur) begin
        spur = power;
      end
    end
    sfdr = 10.0 * $log10(peak / spur);
    $display("tg_sincos: step %0d, tone in bin %0d, SFDR %0.1f dBc", step, peak_bin, sfdr);
    if (peak_bin != (step * DftLen / (1 << SinCosPhaseW)) % DftLen) begin
      fail($sformatf("tg_sincos tone in bin %0d", peak_bin));
    end
    if (sfdr < SfdrMin) fail($sformatf("tg_sincos SFDR %0.1f dBc at step %0d", sfdr, step));
  endtask

  // ===========================================================================
  // CORDIC
  // ===========================================================================

  typedef struct {
    longint x;
    longint y;
  } vec_t;

  vec_t sent               [$];
  real  angle_sq;
  real  angle_max;
  real  mag_rel_max;
  int   results;
  int   full_scale_results;

  function automatic real wrap(input real cycles);
    real r;
    r = cycles;
    while (r >= 0.5) r -= 1.0;
    while (r < -0.5) r += 1.0;
    return r;
  endfunction

  // expected values from real math, for every result that leaves the pipe
  always @(posedge clk) begin
    if (rst_n && cordic_valid) begin
      vec_t v;
      real  expect_angle;
      real  expect_mag;
      real  err;
      real  mag_err;
      if (sent.size() == 0) begin
        fail("tg_cordic result without input");
      end else begin
        v            = sent.pop_front();
        expect_mag   = $sqrt(real'(v.x) * real'(v.x) + real'(v.y) * real'(v.y));
        expect_angle = $atan2(real'(v.y), real'(v.x)) / (2.0 * Pi);
        err          = wrap(real'(cordic_angle) / 4294967296.0 - expect_angle);
        mag_err      = real'(cordic_mag) - expect_mag;
        if (mag_err < 0) mag_err = -mag_err;
        if (expect_mag > 1.0e9) begin
          full_scale_results++;
          angle_sq += err * err;
          if ((err < 0 ? -err : err) > angle_max) angle_max = (err < 0 ? -err : err);
          if (mag_err / expect_mag > mag_rel_max) mag_rel_max = mag_err / expect_mag;
          if ((err < 0 ? -err : err) > AngleMaxErr) begin
            fail($sformatf("tg_cordic angle error %e cycles at (%0d, %0d)", err, v.x, v.y));
          end
        end
        if (mag_err > MagAbsMax + MagRelMax * expect_mag) begin
          fail($sformatf(
               "tg_cordic magnitude %0d against %0.1f at (%0d, %0d)",
               cordic_mag,
               expect_mag,
               v.x,
               v.y
               ));
        end
        results++;
      end
    end
  end

  // input is sampled in the cycle before the edge, result expected CordicLat later
  task automatic cordic_send(input longint x, input longint y, input bit valid);
    cordic_valid_in = valid;
    cordic_x        = CordicInW'(x);
    cordic_y        = CordicInW'(y);
    if (valid) sent.push_back('{x: x, y: y});
    @(posedge clk);
    #1;
  endtask

  task automatic check_cordic(input int count);
    real    radius;
    real    angle;
    real    rms;
    longint full;
    int     latency;
    full = (longint'(1) << (CordicInW - 1)) - 1;

    // exact latency from one isolated input
    cordic_send(full, 0, 1'b1);
    latency = 1;
    cordic_valid_in = 1'b0;
    while (!cordic_valid && latency < 40) begin
      @(posedge clk);
      #1;
      latency++;
    end
    if (latency != CordicLat) fail($sformatf("tg_cordic latency %0d", latency));
    $display("tg_cordic: latency %0d cycles", latency);
    @(posedge clk);
    #1;

    // axes, corners and small vectors
    cordic_send(full, 0, 1'b1);
    cordic_send(-full - 1, 0, 1'b1);
    cordic_send(0, full, 1'b1);
    cordic_send(0, -full - 1, 1'b1);
    cordic_send(-full - 1, -full - 1, 1'b1);
    cordic_send(full, full, 1'b1);
    cordic_send(-full - 1, full, 1'b1);
    cordic_send(1000, -1000, 1'b1);
    cordic_send(0, 0, 1'b1);

    // random full-scale vectors with random gaps
    for (int n = 0; n < count; n++) begin
      radius = (0.5 + 0.5 * real'($urandom) / 4294967296.0) * real'(full);
      angle  = 2.0 * Pi * (real'($urandom) / 4294967296.0 - 0.5);
      cordic_send(longint'(radius * $cos(angle)), longint'(radius * $sin(angle)),
                  ($urandom % 4) != 0);
    end
    cordic_valid_in = 1'b0;
    repeat (CordicLat + 2) @(posedge clk);
    #1;
    if (sent.size() != 0) fail($sformatf("tg_cordic lost %0d results", sent.size()));

    rms = $sqrt(angle_sq / real'(full_scale_results));
    $display("tg_cordic: %0d results, angle rms 2^%0.2f max 2^%0.2f cycles, magnitude rel %e",
             results, $ln(rms) / $ln(2.0), $ln(angle_max) / $ln(2.0), mag_rel_max);
    if (rms > AngleRmsMax) fail($sformatf("tg_cordic angle rms %e cycles", rms));

    // reset in mid-traffic clears the valid pipe
    for (int n = 0; n < 5; n++) cordic_send(full, 1000 * n, 1'b1);
    rst_n = 1'b0;
    sent.delete();
    cordic_valid_in = 1'b0;
    #1;
    if (cordic_valid) fail("tg_cordic valid during reset");
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (CordicLat + 2) begin
      @(posedge clk);
      #1;
      if (cordic_valid) fail("tg_cordic valid after reset without input");
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string which;
    if (!$value$plusargs("case=%s", which)) which = "all";
    for (int k = 0; k < DftLen; k++) begin
      twiddle_c[k] = $cos(2.0 * Pi * real'(k) / real'(DftLen));
      twiddle_s[k] = $sin(2.0 * Pi * real'(k) / real'(DftLen));
    end
    angle_sq           = 0.0;
    angle_max          = 0.0;
    mag_rel_max        = 0.0;
    results            = 0;
    full_scale_results = 0;
    mul_a              = '0;
    mul_b              = '0;
    mul3_a             = '0;
    mul3_b             = '0;
    phase              = '0;
    cordic_valid_in    = 1'b0;
    cordic_x           = '0;
    cordic_y           = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    if (which == "all" || which == "mul") check_mul(20000);
    if (which == "all" || which == "sincos") begin
      check_sincos_sweep();
      check_sincos_tone(128 * 1);
      check_sincos_tone(128 * 37);
      check_sincos_tone(128 * 1021);
    end
    if (which == "all" || which == "cordic") check_cordic(20000);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
