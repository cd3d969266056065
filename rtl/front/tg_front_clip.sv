// -----------------------------------------------------------------------------
// tg_front_clip.sv : saturating overrange sample and burst counters
// -----------------------------------------------------------------------------

module tg_front_clip (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        or_i,
    input  logic        valid_i,
    output logic [31:0] samples_o,
    output logic [15:0] bursts_o
);

  `include "tg_assert.svh"

  // clean samples that close a burst
  localparam int BurstGap = 16;
  localparam int CleanW = $clog2(BurstGap + 1);

  logic [CleanW-1:0] clean_q;
  logic              gap_done;

  assign gap_done = clean_q == CleanW'(BurstGap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_o <= '0;
      bursts_o  <= '0;
      clean_q   <= CleanW'(BurstGap);
    end else if (valid_i) begin
      if (or_i) begin
        clean_q <= '0;
        if (samples_o != '1) begin
          samples_o <= samples_o + 1'b1;
        end
        if (gap_done && bursts_o != '1) begin
          bursts_o <= bursts_o + 1'b1;
        end
      end else if (!gap_done) begin
        clean_q <= clean_q + 1'b1;
      end
    end
  end

  `TG_ASSERT_KNOWN(a_counts_known, {samples_o, bursts_o})
  `TG_ASSERT(a_clean_range, clean_q <= CleanW'(BurstGap))
  `TG_ASSERT_NEXT(a_samples_monotonic, 1'b1, samples_o >= $past(samples_o))
  `TG_ASSERT_NEXT(a_bursts_monotonic, 1'b1, bursts_o >= $past(bursts_o))

endmodule
