// -----------------------------------------------------------------------------
// tb_sup_sbt.sv : formal harness for the sideband test engine
// -----------------------------------------------------------------------------

module tb_sup_sbt
  import tg_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      stream_start_i,
    input logic                      epoch_i,
    input logic signed [    CsW-1:0] re_i,
    input logic signed [    CsW-1:0] im_i,
    input chan_cfg_t   [NumChan-1:0] cfg_i,
    input logic        [NumChan-1:0] eligible_i
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ===========================================================================
  // Channel stream
  // ===========================================================================

  // The stream starts at a free cycle and then carries one sample every
  // fourth cycle, channel c in slot c of the 16-cycle frame.
  logic       stream_on_q;
  logic [3:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_on_q <= 1'b0;
      slot_q      <= '0;
    end else begin
      stream_on_q <= stream_on_q || stream_start_i;
      if (stream_on_q || stream_start_i) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  cs_sample_t cs;

  always_comb begin
    cs.valid = (stream_on_q || stream_start_i) && slot_q[1:0] == 2'd0;
    cs.epoch = epoch_i;
    cs.chan  = slot_q[3:2];
    cs.re    = re_i;
    cs.im    = im_i;
  end

  // ===========================================================================
  // Test engine
  // ===========================================================================

  logic [NumChan-1:0] false_lock;
  logic [        7:0] fit_code;
  logic [  FreqW-1:0] fit_step;

  tg_sup_sbt u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cs_i        (cs),
      .cfg_i       (cfg_i),
      .eligible_i  (eligible_i),
      .false_lock_o(false_lock),
      .fit_code_o  (fit_code),
      .fit_step_o  (fit_step)
  );

endmodule
