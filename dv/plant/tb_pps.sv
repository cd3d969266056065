// -----------------------------------------------------------------------------
// tb_pps.sv : PPS source with missing and early pulses
// -----------------------------------------------------------------------------

module tb_pps (
    input  logic   clk,
    input  logic   enable,
    input  longint period,     // cycles between pulses
    input  int     width,      // cycles high
    input  logic   skip_next,  // leave out the next pulse
    input  longint early_by,   // next pulse this many cycles early
    output logic   pps
);

  longint count;
  longint target;

  initial begin
    pps   = 1'b0;
    count = 0;
  end

  // The pulse moves on the falling edge because it is asynchronous to the
  // design's clock.
  always @(negedge clk) begin
    if (!enable) begin
      count <= 0;
      pps   <= 1'b0;
    end else begin
      target = period - early_by;
      if (count + 1 >= target) begin
        count <= 0;
        pps   <= !skip_next;
      end else begin
        count <= count + 1;
        if (count + 1 >= width) pps <= 1'b0;
      end
    end
  end

endmodule
