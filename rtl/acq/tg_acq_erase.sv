// -----------------------------------------------------------------------------
// tg_acq_erase.sv : line walks and periodogram erasure
// -----------------------------------------------------------------------------

module tg_acq_erase
  import tg_pkg::*;
#(
    parameter int unsigned PosW = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ChanW-1:0] chan_i,
    input logic             pm_mode_i,

    // walk requests, held until done_o
    input  logic claims_i,
    input  logic pattern_i,
    output logic done_o,

    input logic signed [PosW-1:0] candidate_i,
    input logic signed [PosW-1:0] carrier_i,

    input logic [NumChan-1:0]                        claim_valid_i,
    input logic [NumChan-1:0][   PosW-1:0]           claim_i,
    input logic [NumChan-1:0][NumTone-1:0]           claim_tone_valid_i,
    input logic [NumChan-1:0][NumTone-1:0][PosW-1:0] claim_tone_i,
    input logic [NumChan-1:0]                        partner_valid_i,
    input logic [NumChan-1:0][   PosW-1:0]           partner_i,
    input logic [NumTone-1:0]                        tone_valid_i,
    input logic [NumTone-1:0][   PosW-1:0]           tone_i,
    input logic [NumTone-1:0][        3:0][    14:0] bessel_i,

    // zero writes to the periodogram
    output logic                we_o,
    output logic [FftLog2N-1:0] addr_o
);

  `include "tg_assert.svh"

  localparam int unsigned EraseHalf = 4;
  localparam int unsigned ToneIdxW = $clog2(NumTone);

  typedef enum logic [2:0] {
    WalkIdle,
    WalkClaims,
    WalkPattern,
    WalkPartner,
    WalkDrain
  } walk_state_e;

  walk_state_e                state_q;
  logic                       done_q;
  logic        [   ChanW-1:0] line_chan_q;
  logic        [         3:0] line_q;
  logic        [ToneIdxW-1:0] tone_a_q;
  logic        [ToneIdxW-1:0] tone_b_q;
  logic        [         2:0] order_a_q;
  logic        [         2:0] order_b_q;
  logic                       eval_q;
  logic                       line_valid_q;
  logic signed [    PosW-1:0] line_pos_q;
  logic        [         3:0] erase_q;
  logic                       erasing_q;

  // ===========================================================================
  // Line positions
  // ===========================================================================

  logic                       claim_line_valid;
  logic signed [    PosW-1:0] claim_line_pos;
  logic                       partner_line_valid;
  logic signed [    PosW-1:0] partner_line_pos;
  logic                       pattern_line_valid;
  logic signed [    PosW-1:0] pattern_line_pos;

  tg_acq_lines #(
      .PosW(PosW)
  ) u_lines (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .chan_i              (chan_i),
      .pm_mode_i           (pm_mode_i),
      .line_chan_i         (line_chan_q),
      .line_i              (line_q),
      .tone_a_i            (tone_a_q),
      .tone_b_i            (tone_b_q),
      .order_a_i           (order_a_q),
      .order_b_i           (order_b_q),
      .candidate_i         (candidate_i),
      .carrier_i           (carrier_i),
      .claim_valid_i       (claim_valid_i),
      .claim_i             (claim_i),
      .claim_tone_valid_i  (claim_tone_valid_i),
      .claim_tone_i        (claim_tone_i),
      .partner_valid_i     (partner_valid_i),
      .partner_i           (partner_i),
      .tone_valid_i        (tone_valid_i),
      .tone_i              (tone_i),
      .bessel_i            (bessel_i),
      .claim_valid_o       (claim_line_valid),
      .claim_pos_o         (claim_line_pos),
      .partner_line_valid_o(partner_line_valid),
      .partner_line_pos_o  (partner_line_pos),
      .pattern_valid_o     (pattern_line_valid),
      .pattern_pos_o       (pattern_line_pos)
  );

  // ===========================================================================
  // Walk
  // ===========================================================================

  logic                   walk_line_valid;
  logic signed [PosW-1:0] walk_line_pos;
  logic                   chan_lines_last;
  logic                   pattern_lines_last;

  always_comb begin
    unique case (state_q)
      WalkClaims: begin
        walk_line_valid = claim_line_valid;
        walk_line_pos   = claim_line_pos;
      end
      WalkPartner: begin
        walk_line_valid = partner_line_valid;
        walk_line_pos   = partner_line_pos;
      end
      default: begin
        walk_line_valid = pattern_line_valid;
        walk_line_pos   = pattern_line_pos;
      end
    endcase
  end

  assign chan_lines_last = (line_q == 4'(2 * NumTone)) && (line_chan_q == ChanW'(NumChan - 1));
  assign pattern_lines_last = (line_q == 4'd6) && (order_b_q == 3'd5) && (order_a_q == 3'd5)
                            && (tone_b_q == ToneIdxW'(NumTone - 1))
                            && (tone_a_q == ToneIdxW'(NumTone - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= WalkIdle;
      done_q       <= 1'b0;
      line_chan_q  <= '0;
      line_q       <= '0;
      tone_a_q     <= '0;
      tone_b_q     <= '0;
      order_a_q    <= '0;
      order_b_q    <= '0;
      eval_q       <= 1'b0;
      line_valid_q <= 1'b0;
      line_pos_q   <= '0;
      erase_q      <= '0;
      erasing_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // nine zero writes per line
      if (erasing_q) begin
        erase_q <= erase_q + 1'b1;
        if (erase_q == 4'(2 * EraseHalf)) begin
          erasing_q <= 1'b0;
          erase_q   <= '0;
        end
      end

      unique case (state_q)
        WalkIdle: begin
          if ((claims_i || pattern_i) && !done_q) begin
            state_q     <= claims_i ? WalkClaims : WalkPattern;
            line_chan_q <= '0;
            line_q      <= '0;
            tone_a_q    <= '0;
            tone_b_q    <= '0;
            order_a_q   <= '0;
            order_b_q   <= '0;
            eval_q      <= 1'b0;
          end
        end

        // claimed lines, or the partners' sidebands: eleven lines per channel
        WalkClaims, WalkPartner: begin
          if (!erasing_q) begin
            eval_q <= !eval_q;
            if (!eval_q) begin
              line_valid_q <= walk_line_valid;
              line_pos_q   <= walk_line_pos;
            end else begin
              erasing_q <= line_valid_q;
              if (line_q == 4'(2 * NumTone)) begin
                line_q      <= '0;
                line_chan_q <= line_chan_q + 1'b1;
              end else begin
                line_q <= line_q + 1'b1;
              end
              if (chan_lines_last) begin
                state_q <= WalkDrain;
              end
            end
          end
        end

        // candidate, carrier, partners, then tone orders and pairs
        WalkPattern: begin
          if (!erasing_q) begin
            eval_q <= !eval_q;
            if (!eval_q) begin
              line_valid_q <= walk_line_valid;
              line_pos_q   <= walk_line_pos;
            end else begin
              erasing_q <= line_valid_q;
              if (line_q < 4'd6) begin
                line_q <= line_q + 1'b1;
              end else if (order_b_q != 3'd5) begin
                order_b_q <= order_b_q + 1'b1;
              end else begin
                order_b_q <= '0;
                if (order_a_q != 3'd5) begin
                  order_a_q <= order_a_q + 1'b1;
                end else begin
                  order_a_q <= '0;
                  if (tone_b_q != ToneIdxW'(NumTone - 1)) begin
                    tone_b_q <= tone_b_q + 1'b1;
                  end else begin
                    tone_b_q <= '0;
                    if (tone_a_q != ToneIdxW'(NumTone - 1)) begin
                      tone_a_q <= tone_a_q + 1'b1;
                    end
                  end
                end
              end
              if (pattern_lines_last) begin
                state_q     <= WalkPartner;
                line_chan_q <= '0;
                line_q      <= '0;
              end
            end
          end
        end

        // The last line's writes must end before the caller streams the
        // periodogram, because both use the one RAM port.
        default: begin
          if (!erasing_q) begin
            state_q <= WalkIdle;
            done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign done_o = done_q;
  assign we_o   = erasing_q;
  assign addr_o = FftLog2N'(line_pos_q + PosW'(erase_q) - PosW'(EraseHalf));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(DoneIdle_A, done_q, (state_q == WalkIdle) && !erasing_q)
  `TG_ASSERT_IMPL(OneWalk_A, claims_i, !pattern_i)
  `TG_ASSERT_KNOWN(WalkStateKnown_A, state_q)

endmodule
