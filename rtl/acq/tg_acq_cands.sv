// -----------------------------------------------------------------------------
// tg_acq_cands.sv : largest local maxima and the partner rule
// -----------------------------------------------------------------------------

module tg_acq_cands
  import tg_pkg::*;
#(
    parameter int unsigned PgmW    = 32,
    parameter int unsigned NumCand = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // local maximum from the candidate pass
    input logic                peak_i,
    input logic [    PgmW-1:0] power_i,
    input logic [FftLog2N-1:0] bin_i,

    // partner reads, the largest of three bins at one side
    input logic                       mark_i,
    input logic [$clog2(NumCand)-1:0] mark_cand_i,
    input logic [          ChanW-1:0] mark_chan_i,
    input logic                       mark_plus_i,
    input logic [           PgmW-1:0] mark_power_i,

    input  logic [$clog2(NumCand)-1:0] probe_cand_i,
    output logic                       probe_valid_o,
    output logic [       FftLog2N-1:0] probe_bin_o,

    // strongest qualifying maximum
    output logic                found_o,
    output logic [FftLog2N-1:0] bin_o,
    output logic [    PgmW-1:0] power_o
);

  `include "tg_assert.svh"

  localparam int unsigned CandW = $clog2(NumCand);

  logic [NumCand-1:0]               valid_q;
  logic [NumCand-1:0][    PgmW-1:0] power_q;
  logic [NumCand-1:0][FftLog2N-1:0] bin_q;
  logic [NumCand-1:0][ NumChan-1:0] minus_q;
  logic [NumCand-1:0][ NumChan-1:0] plus_q;

  // ===========================================================================
  // Insertion, largest first, the lower address first on equal power
  // ===========================================================================

  logic [NumCand-1:0]               beats;
  logic [  CandW-1:0]               insert_at;
  logic                             insert;

  always_comb begin
    insert_at = CandW'(NumCand - 1);
    for (int i = NumCand - 1; i >= 0; i--) begin
      beats[i] = !valid_q[i] || (power_i > power_q[i]);
      if (beats[i]) begin
        insert_at = CandW'(i);
      end
    end
  end

  assign insert = peak_i && (|beats);

  // entries below the insertion point move down by one
  logic [NumCand-1:0]               shift;
  logic [NumCand-1:0]               above_valid;
  logic [NumCand-1:0][    PgmW-1:0] above_power;
  logic [NumCand-1:0][FftLog2N-1:0] above_bin;

  always_comb begin
    shift[0]       = 1'b0;
    above_valid[0] = 1'b0;
    above_power[0] = '0;
    above_bin[0]   = '0;
    for (int i = 1; i < NumCand; i++) begin
      shift[i]       = insert && (insert_at < CandW'(i));
      above_valid[i] = valid_q[i-1];
      above_power[i] = power_q[i-1];
      above_bin[i]   = bin_q[i-1];
    end
  end

  for (genvar i = 0; i < NumCand; i++) begin : gen_cand
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        minus_q[i] <= '0;
        plus_q[i]  <= '0;
      end else if (clear_i) begin
        valid_q[i] <= 1'b0;
        minus_q[i] <= '0;
        plus_q[i]  <= '0;
      end else begin
        if (insert && (CandW'(i) == insert_at)) begin
          valid_q[i] <= 1'b1;
        end else if (shift[i]) begin
          valid_q[i] <= above_valid[i];
        end
        for (int c = 0; c < NumChan; c++) begin
          if (mark_i && (mark_cand_i == CandW'(i)) && (mark_chan_i == ChanW'(c))
              && ({mark_power_i, 2'b00} >= {2'b00, power_q[i]})) begin
            if (mark_plus_i) begin
              plus_q[i][c] <= 1'b1;
            end else begin
              minus_q[i][c] <= 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (insert && (CandW'(i) == insert_at)) begin
        power_q[i] <= power_i;
        bin_q[i]   <= bin_i;
      end else if (shift[i]) begin
        power_q[i] <= above_power[i];
        bin_q[i]   <= above_bin[i];
      end
    end
  end

  assign probe_valid_o = valid_q[probe_cand_i];
  assign probe_bin_o   = bin_q[probe_cand_i];

  // ===========================================================================
  // Choice among qualifying candidates
  // ===========================================================================

  logic [NumCand-1:0] qualifies;
  logic [NumCand-1:0] other_carrier;
  logic [  CandW-1:0] strong_index;

  always_comb begin
    for (int i = 0; i < NumCand; i++) begin
      other_carrier[i] = |(minus_q[i] & ~plus_q[i]);
      qualifies[i] = valid_q[i] && !other_carrier[i]
                   && ({power_q[i], 2'b00} >= {2'b00, power_q[0]});
    end
    strong_index = '0;
    for (int i = NumCand - 1; i >= 0; i--) begin
      if (qualifies[i]) begin
        strong_index = CandW'(i);
      end
    end
  end

  assign found_o = |qualifies;
  assign bin_o   = bin_q[strong_index];
  assign power_o = power_q[strong_index];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // the list stays sorted by power with its valid entries first
  logic ordered;

  always_comb begin
    ordered = 1'b1;
    for (int i = 1; i < NumCand; i++) begin
      if (valid_q[i] && (!valid_q[i-1] || (power_q[i] > power_q[i-1]))) begin
        ordered = 1'b0;
      end
    end
  end

  `TG_ASSERT(Ordered_A, ordered)
  `TG_ASSERT_KNOWN(FoundKnown_A, found_o)

endmodule
