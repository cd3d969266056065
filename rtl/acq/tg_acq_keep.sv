// -----------------------------------------------------------------------------
// tg_acq_keep.sv : pattern positions kept for the tone set
// -----------------------------------------------------------------------------

module tg_acq_keep
  import tg_pkg::*;
#(
    parameter int unsigned PosW   = 14,
    parameter int unsigned NumPos = 4 * NumTone + 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         start_i,
    input logic [NumTone-1:0]           tone_valid_i,
    input logic [NumTone-1:0][PosW-1:0] tone_i,
    input logic [NumTone-1:0][    15:0] index_i,

    output logic                                        done_o,
    output logic                                        pair_valid_o,
    output logic        [$clog2(NumTone)-1:0]           pair_low_o,
    output logic        [$clog2(NumTone)-1:0]           pair_high_o,
    output logic signed [         NumPos-1:0][PosW-1:0] offset_o,
    output logic        [         NumPos-1:0]           keep_o,
    output logic                                        enough_o
);

  `include "tg_assert.svh"

  localparam int unsigned PosIdxW = $clog2(NumPos);
  localparam int unsigned ToneIdxW = $clog2(NumTone);
  localparam int unsigned UsableBins = 1792;
  localparam int unsigned Resolution = 2;
  localparam int unsigned FirstPair = 4 * NumTone + 1;
  localparam int unsigned MinKept = 3;

  typedef enum logic [2:0] {
    KeepIdle,
    KeepRank,
    KeepOffsets,
    KeepCompare,
    KeepDrain,
    KeepDone
  } keep_state_e;

  function automatic logic [PosW-1:0] abs_pos(logic signed [PosW-1:0] value);
    return value[PosW-1] ? PosW'(-value) : PosW'(value);
  endfunction

  keep_state_e                          state_q;
  logic                                 pair_valid_q;
  logic        [ToneIdxW-1:0]           pair_low_q;
  logic        [ToneIdxW-1:0]           pair_high_q;
  logic signed [  NumPos-1:0][PosW-1:0] offset_q;
  logic        [  NumPos-1:0]           exist_q;
  logic        [  NumPos-1:0]           keep_q;
  logic        [ PosIdxW-1:0]           first_q;
  logic        [ PosIdxW-1:0]           second_q;
  logic                                 enough_q;

  // ===========================================================================
  // Pair of largest index
  // ===========================================================================

  // Two walks over the tones, the first for the largest index and the second
  // for the largest of the others, on indices registered at the start.
  logic        [ NumTone-1:0][    15:0] index_q;
  logic        [ToneIdxW-1:0]           rank_tone_q;
  logic                                 rank_second_q;
  logic                                 rank_found_q;
  logic        [        15:0]           rank_index_q;
  logic        [ToneIdxW-1:0]           best_q;
  logic                                 best_found_q;
  logic        [ToneIdxW-1:0]           next_q;
  logic                                 rank_take;
  logic                                 rank_last;

  assign rank_take = tone_valid_i[rank_tone_q] && (!rank_second_q || (rank_tone_q != best_q))
                   && (!rank_found_q || (index_q[rank_tone_q] > rank_index_q));
  assign rank_last = rank_tone_q == ToneIdxW'(NumTone - 1);

  // ===========================================================================
  // Offsets from the candidate
  // ===========================================================================

  // 4i+1 to 4i+4 are +F, -F, +2F, -2F of tone i, then the pair positions
  // (+,+), (-,-), (+,-), (-,+)
  logic signed [NumPos-1:0][PosW-1:0] offset;
  logic        [NumPos-1:0]           exist;
  logic signed [  PosW-1:0]           pair_sum;
  logic signed [  PosW-1:0]           pair_diff;

  assign pair_sum  = PosW'(tone_i[pair_low_q] + tone_i[pair_high_q]);
  assign pair_diff = PosW'(tone_i[pair_low_q] - tone_i[pair_high_q]);

  always_comb begin
    offset = '0;
    exist = '0;
    exist[0] = 1'b1;
    for (int t = 0; t < NumTone; t++) begin
      offset[4*t+1] = PosW'(tone_i[t]);
      offset[4*t+2] = -PosW'(tone_i[t]);
      offset[4*t+3] = PosW'(tone_i[t] << 1);
      offset[4*t+4] = -PosW'(tone_i[t] << 1);
      for (int k = 1; k <= 4; k++) begin
        exist[4*t+k] = tone_valid_i[t];
      end
    end
    offset[FirstPair]   = pair_sum;
    offset[FirstPair+1] = -pair_sum;
    offset[FirstPair+2] = pair_diff;
    offset[FirstPair+3] = -pair_diff;
    for (int k = 0; k < 4; k++) begin
      exist[FirstPair+k] = pair_valid_q;
    end
  end

  // ===========================================================================
  // Coincidence walk, one ordered pair of positions per cycle
  // ===========================================================================

  logic signed [   PosW-1:0] first_offset_q;
  logic signed [   PosW-1:0] second_offset_q;
  logic                      compare_q;
  logic        [PosIdxW-1:0] compare_pos_q;
  logic signed [     PosW:0] distance;
  logic                      close;
  logic                      walk_end;

  logic        [  PosIdxW:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int p = 0; p < NumPos; p++) begin
      keep_count = keep_count + (PosIdxW + 1)'(keep_q[p]);
    end
  end

  assign distance = (PosW + 1)'(first_offset_q) - (PosW + 1)'(second_offset_q);
  assign close = compare_q && ((distance[PosW] ? -distance : distance) <= (PosW + 1)'(Resolution));
  assign walk_end = (first_q == PosIdxW'(NumPos - 1)) && (second_q == PosIdxW'(NumPos - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= KeepIdle;
      pair_valid_q    <= 1'b0;
      pair_low_q      <= '0;
      pair_high_q     <= '0;
      offset_q        <= '0;
      exist_q         <= '0;
      keep_q          <= '0;
      index_q         <= '0;
      rank_tone_q     <= '0;
      rank_second_q   <= 1'b0;
      rank_found_q    <= 1'b0;
      rank_index_q    <= '0;
      best_q          <= '0;
      best_found_q    <= 1'b0;
      next_q          <= '0;
      first_q         <= '0;
      second_q        <= '0;
      compare_q       <= 1'b0;
      compare_pos_q   <= '0;
      first_offset_q  <= '0;
      second_offset_q <= '0;
      enough_q        <= 1'b0;
    end else begin
      compare_q <= 1'b0;
      if (start_i) begin
        index_q       <= index_i;
        rank_tone_q   <= '0;
        rank_second_q <= 1'b0;
        rank_found_q  <= 1'b0;
      end
      if (close) begin
        keep_q[compare_pos_q] <= 1'b0;
      end
      unique case (state_q)
        KeepIdle: begin
          if (start_i) begin
            state_q <= KeepRank;
          end
        end

        KeepRank: begin
          if (rank_take) begin
            rank_found_q <= 1'b1;
            rank_index_q <= index_q[rank_tone_q];
            if (rank_second_q) begin
              next_q <= rank_tone_q;
            end else begin
              best_q <= rank_tone_q;
            end
          end
          rank_tone_q <= rank_last ? '0 : rank_tone_q + 1'b1;
          if (rank_last && !rank_second_q) begin
            rank_second_q <= 1'b1;
            rank_found_q  <= 1'b0;
            best_found_q  <= rank_found_q || rank_take;
          end else if (rank_last) begin
            pair_valid_q <= best_found_q && (rank_found_q || rank_take);
            pair_low_q   <= (rank_take ? rank_tone_q : next_q) < best_q
                          ? (rank_take ? rank_tone_q : next_q) : best_q;
            pair_high_q  <= (rank_take ? rank_tone_q : next_q) < best_q
                          ? best_q : (rank_take ? rank_tone_q : next_q);
            state_q <= KeepOffsets;
          end
        end

        KeepOffsets: begin
          offset_q <= offset;
          exist_q  <= exist;
          for (int p = 0; p < NumPos; p++) begin
            keep_q[p] <= exist[p] && (abs_pos(offset[p]) < PosW'(UsableBins));
          end
          first_q  <= '0;
          second_q <= '0;
          state_q  <= KeepCompare;
        end

        KeepCompare: begin
          compare_q       <= exist_q[first_q] && exist_q[second_q] && (first_q != second_q);
          compare_pos_q   <= first_q;
          first_offset_q  <= offset_q[first_q];
          second_offset_q <= offset_q[second_q];
          if (walk_end) begin
            state_q <= KeepDrain;
          end else if (second_q == PosIdxW'(NumPos - 1)) begin
            second_q <= '0;
            first_q  <= first_q + 1'b1;
          end else begin
            second_q <= second_q + 1'b1;
          end
        end

        KeepDrain: begin
          state_q <= KeepDone;
        end

        // positions kept with the candidate at the centre
        default: begin
          enough_q <= keep_count >= (PosIdxW + 1)'(MinKept);
          if (start_i) begin
            state_q <= KeepRank;
          end
        end
      endcase
    end
  end

  assign done_o       = state_q == KeepDone;
  assign pair_valid_o = pair_valid_q;
  assign pair_low_o   = pair_low_q;
  assign pair_high_o  = pair_high_q;
  assign offset_o     = offset_q;
  assign keep_o       = keep_q;
  assign enough_o     = enough_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(PairDistinct_A, pair_valid_q, pair_low_q != pair_high_q)
  `TG_ASSERT_INIT(PosRange_A, NumPos <= (1 << PosIdxW))
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
