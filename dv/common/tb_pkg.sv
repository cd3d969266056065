// -----------------------------------------------------------------------------
// tb_pkg.sv : bench random numbers, logging, records and checks
// -----------------------------------------------------------------------------

package tb_pkg;

  import tg_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam real Pi = 3.14159265358979323846;
  localparam real TwoPi = 2.0 * Pi;
  localparam real Fs = 280.0e6 / 3.0;
  localparam real Ts = 1.0 / Fs;
  localparam real RateBb = Fs / 2.0;
  localparam real RateCh = Fs / 16.0;
  localparam real RateAcq = Fs / 128.0;
  localparam real RateLoop = Fs / 1024.0;
  localparam real IfRef = 0.75 * Fs;  // IF that lands on 0 Hz at baseband
  localparam real TwoP40 = 1099511627776.0;
  localparam real TwoP32 = 4294967296.0;

  // ===========================================================================
  // Seeded random numbers
  // ===========================================================================

  // splitmix64 stream with Box-Muller normals, so every run is reproducible
  // from its seed and does not depend on the simulator's own generator
  class tb_random;
    protected longint unsigned state;
    protected bit              have_spare;
    protected real             spare;

    function new(longint unsigned seed);
      state      = seed ^ 64'h9e37_79b9_7f4a_7c15;
      have_spare = 1'b0;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z     = state;
      z     = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z     = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    // open interval (0, 1)
    function real uniform();
      longint unsigned bits;
      bits = next64() >> 11;
      return (real'(bits) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      real u1;
      real u2;
      real radius;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      u1         = uniform();
      u2         = uniform();
      radius     = $sqrt(-2.0 * $ln(u1));
      spare      = radius * $sin(TwoPi * u2);
      have_spare = 1'b1;
      return radius * $cos(TwoPi * u2);
    endfunction

    function int unsigned below(int unsigned limit);
      return int'(next64() % longint'(limit));
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
    endfunction

    function int sign();
      return next64() >> 63 ? -1 : 1;
    endfunction
  endclass

  // ===========================================================================
  // Plusargs
  // ===========================================================================

  function automatic int unsigned tb_seed(int unsigned fallback = 1);
    int unsigned value;
    if ($value$plusargs("seed=%d", value)) return value;
    return fallback;
  endfunction

  function automatic string tb_test_dir();
    string dir;
    if ($value$plusargs("test_dir=%s", dir)) return dir;
    return ".";
  endfunction

  function automatic string tb_case(string fallback = "");
    string name;
    if ($value$plusargs("case=%s", name)) return name;
    return fallback;
  endfunction

  function automatic int tb_int_arg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic real tb_real_arg(string name, real fallback);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return fallback;
  endfunction

  // ===========================================================================
  // Log and summary
  // ===========================================================================

  int unsigned tb_errors = 0;
  int unsigned tb_checks = 0;
  int unsigned tb_error_limit = 50;

  function automatic void tb_info(string text);
    $display("[%0t] %s", $time, text);
  endfunction

  function automatic void tb_error(string text);
    tb_errors++;
    if (tb_errors <= tb_error_limit) $display("[%0t] ERROR %s", $time, text);
  endfunction

  function automatic void tb_check(bit condition, string text);
    tb_checks++;
    if (!condition) tb_error(text);
  endfunction

  function automatic void tb_check_near(string what, real seen, real expected, real bound);
    real diff;
    tb_checks++;
    diff = seen - expected;
    if (diff < 0.0) diff = -diff;
    if (diff > bound) begin
      tb_error($sformatf("%s: seen %g, expected %g within %g", what, seen, expected, bound));
    end
  endfunction

  // Ends the run. A run with no checks fails, because it proved nothing.
  function automatic void tb_finish();
    if (tb_checks == 0) tb_error("no check was made");
    $display("checks %0d, errors %0d", tb_checks, tb_errors);
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================

  class tb_record;
    rec_header_t        header;
    logic        [31:0] seq_num;
    bit                 has_sequence;
    logic        [31:0] words                            [$];  // every word, header first
    longint             cycle;  // cycle of the last word

    function rec_type_e rtype();
      return header.rtype;
    endfunction

    // payload word k, counted from the word after the header and sequence
    function logic [31:0] payload(int k);
      int base;
      base = has_sequence ? 2 : 1;
      if (base + k >= words.size()) return 'x;
      return words[base+k];
    endfunction

    function int payload_size();
      return words.size() - (has_sequence ? 2 : 1);
    endfunction

    function string describe();
      return $sformatf(
          "type %0d chan %0d len %0d seq %0d words %0d",
          header.rtype,
          header.chan,
          header.length,
          seq_num,
          words.size()
      );
    endfunction
  endclass

  // Builds records from a word stream and checks the header length against
  // the number of words up to the last one.
  class tb_record_parser;
    protected logic [31:0] pending       [$];
    bit                    with_sequence;
    tb_record              done          [$];
    int unsigned           format_errors;

    function new(bit with_sequence);
      this.with_sequence = with_sequence;
    endfunction

    // words of a record cut by a reset
    function int unsigned drop_partial();
      int unsigned count;
      count = pending.size();
      pending.delete();
      return count;
    endfunction

    function void push(logic [31:0] word, bit last, longint cycle);
      tb_record record;
      int       expected_words;
      pending.push_back(word);
      if (!last) return;
      record              = new();
      record.words        = pending;
      record.cycle        = cycle;
      record.header       = rec_header_t'(pending[0]);
      record.has_sequence = with_sequence;
      record.seq_num      = with_sequence && pending.size() > 1 ? pending[1] : '0;
      pending.delete();

      // length counts header and sequence, the core stream has no sequence word
      expected_words = with_sequence ? record.header.length : record.header.length - 1;
      tb_checks++;
      if ($isunknown(record.words[0]) || record.words.size() != expected_words) begin
        format_errors++;
        tb_error($sformatf("record format: %s", record.describe()));
      end
      tb_checks++;
      if (!(record.header.rtype inside {RecMeas, RecSymbol, RecEvent})) begin
        format_errors++;
        tb_error($sformatf("record type unknown: %s", record.describe()));
      end
      done.push_back(record);
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // Expected values are posted with a bound, seen values are posted under the
  // same key, and an expectation never seen counts as an error at the end.
  class tb_scoreboard;
    protected real expected[string];
    protected real bound[string];
    protected bit  seen[string];
    int unsigned   matched;
    int unsigned   missed;

    function void expect_value(string key, real value, real tolerance);
      expected[key] = value;
      bound[key]    = tolerance;
      seen[key]     = 1'b0;
    endfunction

    function bit knows(string key);
      return expected.exists(key);
    endfunction

    function void observe(string key, real value);
      if (!expected.exists(key)) begin
        tb_error($sformatf("scoreboard: unexpected %s = %g", key, value));
        return;
      end
      seen[key] = 1'b1;
      tb_check_near(key, value, expected[key], bound[key]);
      matched++;
    endfunction

    function void final_check();
      foreach (expected[key]) begin
        tb_checks++;
        if (!seen[key]) begin
          missed++;
          tb_error($sformatf("scoreboard: %s never seen", key));
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic real wrap_cycles(real x);
    return x - $floor(x + 0.5);
  endfunction

  function automatic real db_to_lin(real db);
    return $pow(10.0, db / 10.0);
  endfunction

  // little-endian double, two 32-bit words
  function automatic void write_double(int fd, real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    $fwrite(fd, "%u%u", bits[31:0], bits[63:32]);
  endfunction

endpackage
