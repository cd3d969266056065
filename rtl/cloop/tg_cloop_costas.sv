// -----------------------------------------------------------------------------
// tg_cloop_costas.sv : symbol-rate Costas discriminator
// -----------------------------------------------------------------------------

module tg_cloop_costas
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sym_iq_t               sym_i,
    input mod_e    [NumChan-1:0] mod_i,

    input logic             busy_i,
    input logic [      5:0] cyc_i,
    input logic [ChanW-1:0] chan_i,

    output logic signed [ErrW-1:0] err_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned SumW = SymIqW + 4;
  localparam int unsigned CountW = 3;
  localparam int unsigned AmpW = SymIqW + 8;  // 8 fraction bits
  localparam int unsigned AmpShift = 6;
  localparam int unsigned MulProdW = ErrW + RecipW + 1;

  localparam logic [5:0] CycTake = 6'd0;
  localparam logic [5:0] CycMean = 6'd1;
  localparam logic [5:0] CycScale = 6'd5;
  localparam logic [5:0] CycNorm = 6'd6;
  localparam logic [5:0] CycErr = 6'd9;

  // ===========================================================================
  // Symbol products
  // ===========================================================================

  logic signed [  SymIqW:0] prod;
  logic        [SymIqW-1:0] mag;
  logic signed [SymIqW-1:0] sym_re;
  logic signed [SymIqW-1:0] sym_im;

  // halves, end time and timing lock are for the symbol-driven FLLs
  logic                     unused_sym;
  assign unused_sym = ^{sym_i.timing_lock, sym_i.h1_i, sym_i.h1_q, sym_i.h2_i, sym_i.h2_q,
                        sym_i.t_end};

  assign sym_re = sym_i.i;
  assign sym_im = sym_i.q;

  // decision-directed in QPSK, sign(I) Q otherwise
  always_comb begin
    if (mod_i[sym_i.chan] == ModQpsk) begin
      prod = (sym_re[SymIqW-1] ? -(SymIqW + 1)'(sym_im) : (SymIqW + 1)'(sym_im)) -
             (sym_im[SymIqW-1] ? -(SymIqW + 1)'(sym_re) : (SymIqW + 1)'(sym_re));
      mag  = SymIqW'(((sym_re[SymIqW-1] ? -(SymIqW + 1)'(sym_re) : (SymIqW + 1)'(sym_re)) +
                      (sym_im[SymIqW-1] ? -(SymIqW + 1)'(sym_im) : (SymIqW + 1)'(sym_im))) >>> 1);
    end else begin
      prod = sym_re[SymIqW-1] ? -(SymIqW + 1)'(sym_im) : (SymIqW + 1)'(sym_im);
      mag  = SymIqW'(sym_re[SymIqW-1] ? -(SymIqW + 1)'(sym_re) : (SymIqW + 1)'(sym_re));
    end
  end

  // ===========================================================================
  // Per-channel accumulation
  // ===========================================================================

  logic        [NumChan-1:0][  SumW-1:0] sum_q;
  logic        [NumChan-1:0][CountW-1:0] count_q;
  logic        [NumChan-1:0][  AmpW-1:0] amp_q;
  logic signed [   SumW-1:0]             take_sum_q;
  logic        [ CountW-1:0]             take_count_q;
  logic                                  take;

  assign take = busy_i && cyc_i == CycTake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      count_q <= '0;
      amp_q   <= '0;
    end else begin
      if (take) begin
        sum_q[chan_i]   <= '0;
        count_q[chan_i] <= '0;
      end
      if (sym_i.valid) begin
        amp_q[sym_i.chan] <= amp_q[sym_i.chan] + AmpW'(($signed(
            {1'b0, mag, 8'd0}
        ) - $signed(
            {1'b0, amp_q[sym_i.chan]}
        )) >>> AmpShift);
        if (take && sym_i.chan == chan_i) begin
          sum_q[chan_i]   <= SumW'(prod);
          count_q[chan_i] <= CountW'(1);
        end else begin
          sum_q[sym_i.chan] <= $signed(sum_q[sym_i.chan]) + SumW'(prod);
          if (count_q[sym_i.chan] != '1) begin
            count_q[sym_i.chan] <= count_q[sym_i.chan] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      take_sum_q   <= sum_q[chan_i];
      take_count_q <= count_q[chan_i];
    end
  end

  // ===========================================================================
  // Mean over the tick and amplitude normalization
  // ===========================================================================

  logic        [   RecipW-1:0] inv_count;
  logic signed [     ErrW-1:0] ma_q;
  logic signed [     RecipW:0] mb_q;
  logic signed [ MulProdW-1:0] mp;
  logic signed [     ErrW-1:0] mean_q;
  logic        [          5:0] lead;
  logic        [RecipIdxW-1:0] amp_norm;
  logic        [   RecipW-1:0] recip;
  logic        [          5:0] lead_q;

  // 2^16 / n for n = 1 to 7
  always_comb begin
    unique case (take_count_q)
      3'd1:    inv_count = 17'd65536;
      3'd2:    inv_count = 17'd32768;
      3'd3:    inv_count = 17'd21845;
      3'd4:    inv_count = 17'd16384;
      3'd5:    inv_count = 17'd13107;
      3'd6:    inv_count = 17'd10923;
      3'd7:    inv_count = 17'd9362;
      default: inv_count = 17'd0;
    endcase
  end

  always_comb begin
    lead = '0;
    for (int i = 0; i < AmpW; i++) begin
      if (amp_q[chan_i][i]) begin
        lead = 6'(i);
      end
    end
  end

  assign amp_norm = RecipIdxW'((amp_q[chan_i] << (6'(AmpW - 1) - lead)) >> (AmpW - 1 - RecipIdxW));

  // The shared table also gives 1/sqrt, which this discriminator does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RecipW-1:0] rsqrt;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cloop_recip_rom u_rom (
      .index_i(amp_norm),
      .odd_i  (1'b0),
      .recip_o(recip),
      .rsqrt_o(rsqrt)
  );

  always_ff @(posedge clk_i) begin
    if (busy_i && cyc_i == CycMean) begin
      ma_q <= (take_sum_q > SumW'((1 << (ErrW - 1)) - 1)) ? ErrW'((1 << (ErrW - 1)) - 1) :
              (take_sum_q < -SumW'(1 << (ErrW - 1))) ? ErrW'(-(1 << (ErrW - 1))) :
              ErrW'(take_sum_q);
      mb_q <= {1'b0, inv_count};
    end
    if (busy_i && cyc_i == CycScale) begin
      mean_q <= ErrW'(mp >>> 16);
    end
    if (busy_i && cyc_i == CycNorm) begin
      ma_q   <= mean_q;
      mb_q   <= {1'b0, recip};
      lead_q <= lead;
    end
  end

  tg_mul #(
      .AW    (ErrW),
      .BW    (RecipW + 1),
      .Stages(2)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (ma_q),
      .b_i  (mb_q),
      .p_o  (mp)
  );

  // mean / amplitude in rad Q4.13; the amplitude carries 8 fraction bits
  logic signed [MulProdW+8:0]           scaled;
  logic        [ NumChan-1:0][ErrW-1:0] hold_q;

  assign scaled = ((MulProdW + 9)'(mp) <<< 5) >>> lead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      err_o  <= '0;
    end else if (busy_i && cyc_i == CycErr) begin
      if (take_count_q == '0 || amp_q[chan_i] == '0) begin
        err_o <= hold_q[chan_i];
      end else begin
        err_o <= (scaled > (MulProdW + 9)'((1 << (ErrW - 1)) - 1)) ? ErrW'((1 << (ErrW - 1)) - 1) :
                 (scaled < -(MulProdW + 9)'(1 << (ErrW - 1))) ? ErrW'(-(1 << (ErrW - 1))) :
                 ErrW'(scaled);
        hold_q[chan_i] <= (scaled > (MulProdW + 9)'((1 << (ErrW - 1)) - 1)) ?
            ErrW'((1 << (ErrW - 1)) - 1) :
            (scaled < -(MulProdW + 9)'(1 << (ErrW - 1))) ? ErrW'(-(1 << (ErrW - 1))) : ErrW'(scaled);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_costas_known, !$isunknown(err_o))

endmodule
