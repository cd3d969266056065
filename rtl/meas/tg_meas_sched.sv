// -----------------------------------------------------------------------------
// tg_meas_sched.sv : epoch scheduler on R_CH frame boundaries
// -----------------------------------------------------------------------------

module tg_meas_sched
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [TimeW-1:0] time_i,
    input logic [     47:0] step_i,
    input logic [      6:0] count_i,
    input logic             pps_enable_i,
    input logic             pps_valid_i,
    input logic             restart_i,

    output logic             epoch_o,
    output logic [TimeW-1:0] epoch_time_o,
    output logic [      7:0] index_o,
    output logic             free_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned FrameLog2 = 4;
  localparam int unsigned FrameW = TimeW - FrameLog2;
  localparam int unsigned HalfW = FrameW / 2;
  localparam int unsigned StepW = 48;
  localparam int unsigned FracW = 16 + FrameLog2;
  localparam int unsigned IncW = StepW - FracW;
  localparam int unsigned MinStepW = 31;
  localparam int unsigned GapW = MinStepW - 16;
  localparam int unsigned MinFrames = 2 ** (GapW - FrameLog2);
  localparam int unsigned LeadCycles = 32;
  localparam int unsigned NearGap = 2 ** GapW - LeadCycles;

  typedef enum logic [2:0] {
    SchedIdle  = 3'd0,
    SchedPrep  = 3'd1,
    SchedStep  = 3'd2,
    SchedFrac  = 3'd3,
    SchedLow   = 3'd4,
    SchedCarry = 3'd5,
    SchedArmed = 3'd6
  } sched_state_e;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  sched_state_e              state_q;
  logic         [ TimeW-1:0] start_time_q;
  logic         [  GapW-1:0] gap_q;
  logic                      floor_q;
  logic         [FrameW-1:0] base_q;
  logic         [FrameW-1:0] target_q;
  logic         [FrameW-1:0] target_m1_q;
  logic signed  [   FracW:0] frac_q;
  logic         [ StepW-1:0] step_q;
  logic         [ StepW-1:0] sum_q;
  logic         [  IncW-1:0] inc_q;
  logic         [  IncW-1:0] inc_m1_q;
  logic         [   HalfW:0] low_q;
  logic         [   HalfW:0] low_m1_q;
  logic         [       7:0] index_q;
  logic                      step_ok;
  logic                      near_last;
  logic                      due;
  logic         [       6:0] count_eff;
  logic                      beyond;
  logic                      free;
  logic                      suppress;

  logic                      epoch_q;
  logic         [ TimeW-1:0] epoch_time_q;
  logic         [       7:0] epoch_index_q;
  logic                      free_q;

  assign step_ok = |step_i[StepW-1:MinStepW];
  assign near_last = gap_q <= GapW'(NearGap);
  assign due       = (state_q == SchedArmed) && (time_i[TimeW-1:FrameLog2] == target_m1_q)
                   && (&time_i[FrameLog2-1:0]);
  assign count_eff = (count_i == '0) ? 7'd1 : count_i;
  assign beyond = (index_q >= {1'b0, count_eff});
  assign free = !pps_enable_i || !pps_valid_i || beyond;

  // the next valid edge restarts the schedule, so these epochs never issue
  assign suppress = pps_enable_i && pps_valid_i && beyond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SchedIdle;
      step_q        <= '0;
      start_time_q  <= '0;
      gap_q         <= '1;
      floor_q       <= 1'b0;
      base_q        <= '0;
      target_q      <= '0;
      target_m1_q   <= '0;
      frac_q        <= '0;
      sum_q         <= '0;
      inc_q         <= '0;
      inc_m1_q      <= '0;
      low_q         <= '0;
      low_m1_q      <= '0;
      index_q       <= '0;
      epoch_q       <= 1'b0;
      epoch_time_q  <= '0;
      epoch_index_q <= '0;
      free_q        <= 1'b0;
    end else begin
      epoch_q <= 1'b0;
      step_q  <= step_i;
      if (!(&gap_q)) begin
        gap_q <= gap_q + GapW'(1);
      end

      if (!step_ok) begin
        state_q <= SchedIdle;
      end else if ((restart_i && pps_enable_i) || (state_q == SchedIdle)) begin
        state_q      <= SchedPrep;
        start_time_q <= time_i;
        floor_q      <= near_last;
        index_q      <= '0;
      end else begin
        unique case (state_q)
          // First frame boundary 32 cycles after the start, or one minimum
          // step after the last epoch when that is later. The gap counter
          // saturates from reset, so a first schedule is never held back.
          SchedPrep: begin
            if (floor_q) begin
              base_q   <= epoch_time_q[TimeW-1:FrameLog2];
              inc_q    <= IncW'(MinFrames);
              inc_m1_q <= IncW'(MinFrames - 1);
              frac_q   <= '0;
            end else begin
              base_q   <= start_time_q[TimeW-1:FrameLog2];
              inc_q    <= IncW'(2) + IncW'(|start_time_q[FrameLog2-1:0]);
              inc_m1_q <= IncW'(1) + IncW'(|start_time_q[FrameLog2-1:0]);
              if (|start_time_q[FrameLog2-1:0]) begin
                frac_q <= {1'b1, start_time_q[FrameLog2-1:0], 16'd0};
              end else begin
                frac_q <= '0;
              end
            end
            state_q <= SchedLow;
          end

          // Exact position plus one step. The step is taken from a register,
          // so a new value counts from the cycle after it is written.
          SchedStep: begin
            sum_q   <= step_q + StepW'(frac_q);
            state_q <= SchedFrac;
          end

          // round up to the frame
          SchedFrac: begin
            inc_q    <= sum_q[StepW-1:FracW] + IncW'(|sum_q[FracW-1:0]);
            inc_m1_q <= sum_q[StepW-1:FracW] - IncW'(~|sum_q[FracW-1:0]);
            if (|sum_q[FracW-1:0]) begin
              frac_q <= {1'b1, sum_q[FracW-1:0]};
            end else begin
              frac_q <= '0;
            end
            state_q <= SchedLow;
          end

          // frame index in two halves
          SchedLow: begin
            low_q    <= {1'b0, base_q[HalfW-1:0]} + (HalfW + 1)'(inc_q);
            low_m1_q <= {1'b0, base_q[HalfW-1:0]} + (HalfW + 1)'(inc_m1_q);
            state_q  <= SchedCarry;
          end

          SchedCarry: begin
            target_q    <= {base_q[FrameW-1:HalfW] + HalfW'(low_q[HalfW]), low_q[HalfW-1:0]};
            target_m1_q <= {base_q[FrameW-1:HalfW] + HalfW'(low_m1_q[HalfW]), low_m1_q[HalfW-1:0]};
            state_q     <= SchedArmed;
          end

          SchedArmed: begin
            if (due) begin
              if (!suppress) begin
                gap_q         <= '0;
                epoch_q       <= 1'b1;
                epoch_time_q  <= {target_q, FrameLog2'(0)};
                epoch_index_q <= index_q;
                free_q        <= free;
              end
              index_q <= (&index_q) ? index_q : index_q + 8'd1;
              base_q  <= target_q;
              state_q <= SchedStep;
            end
          end

          default: begin
            state_q <= SchedIdle;
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign epoch_o      = epoch_q;
  assign epoch_time_o = epoch_time_q;
  assign index_o      = epoch_index_q;
  assign free_o       = free_q;

  `TG_ASSERT_INIT(a_frame_split, FrameW == 2 * HalfW)
  `TG_ASSERT_IMPL(a_target_ahead, state_q == SchedArmed, time_i[TimeW-1:FrameLog2] <= target_m1_q)
  `TG_ASSERT_IMPL(a_epoch_on_frame, epoch_o, time_i == epoch_time_o)
  `TG_ASSERT_KNOWN(a_epoch_known, epoch_o)
  `TG_ASSERT_IMPL(a_epochs_apart, epoch_o, $past(&gap_q))

endmodule
