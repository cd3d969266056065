// -----------------------------------------------------------------------------
// tg_acq_window.sv : M-window entries of every channel
// -----------------------------------------------------------------------------

module tg_acq_window
  import tg_pkg::*;
  import tg_acq_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumChan-1:0] clear_i,

    input logic                        push_i,
    input logic        [    ChanW-1:0] chan_i,
    input logic signed [ NcoFreqW-1:0] freq_i,
    input logic        [AcqStampW-1:0] stamp_i,
    input logic                        flag_i,

    input  logic       [        ChanW-1:0] read_chan_i,
    input  logic       [$clog2(Depth)-1:0] read_index_i,
    output logic       [  $clog2(Depth):0] run_o,
    output acq_entry_t                     entry_o
);

  `include "tg_assert.svh"

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned Entries = NumChan * Depth;

  // ===========================================================================
  // Entries and runs
  // ===========================================================================

  // Each channel keeps the length of its newest run of flagged entries, so the
  // full-window check reads one counter instead of the flags of every entry.
  acq_entry_t [NumChan-1:0][Depth-1:0] entry_q;
  logic       [NumChan-1:0][   IdxW:0] run_q;
  acq_entry_t                          entry_new;

  assign entry_new.freq  = freq_i;
  assign entry_new.stamp = stamp_i;

  for (genvar c = 0; c < NumChan; c++) begin : gen_window
    logic write;

    assign write = push_i && (chan_i == ChanW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q[c] <= '0;
      end else if (clear_i[c]) begin
        run_q[c] <= '0;
      end else if (write) begin
        if (!flag_i) begin
          run_q[c] <= '0;
        end else if (run_q[c] != (IdxW + 1)'(Depth)) begin
          run_q[c] <= run_q[c] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        entry_q[c] <= {entry_q[c][Depth-2:0], entry_new};
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  // The entry is picked by a registered one-hot select and a balanced OR, so
  // no address bit fans out to every bit of the 32 entries.
  logic       [Entries-1:0] select_q;
  logic       [Entries-1:0] select_d;
  acq_entry_t [Entries-1:0] entry_flat;
  acq_entry_t               entry_read;
  acq_entry_t               read_q;

  assign entry_flat = entry_q;

  logic [$bits(acq_entry_t)-1:0][Entries-1:0] column;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      select_d[e] = {read_chan_i, read_index_i} == (ChanW + IdxW)'(e);
    end
  end

  always_comb begin
    for (int b = 0; b < $bits(acq_entry_t); b++) begin
      for (int e = 0; e < Entries; e++) begin
        column[b][e] = select_q[e] && entry_flat[e][b];
      end
      entry_read[b] = |column[b];
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= select_d;
    read_q   <= entry_read;
  end

  assign run_o   = run_q[read_chan_i];
  assign entry_o = read_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_ONEHOT0(SelectOneHot_A, select_q)
  `TG_ASSERT(RunInRange_A, run_q[read_chan_i] <= (IdxW + 1)'(Depth))

endmodule
