// -----------------------------------------------------------------------------
// tg_csr.sv : APB4 registers, channel commits and interrupts
// -----------------------------------------------------------------------------

module tg_csr
  import tg_pkg::*;
  import tg_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    input logic                         tick_valid_i,
    input logic          [   ChanW-1:0] tick_chan_i,
    input front_status_t                front_status_i,
    input chan_status_t  [ NumChan-1:0] chan_status_i,
    input meas_status_t                 meas_status_i,
    input out_status_t                  out_status_i,
    input event_t        [NumEvSrc-1:0] event_i,
    input logic                         overflow_i,

    output global_cfg_t               gcfg_o,
    output chan_cfg_t   [NumChan-1:0] cfg_o,
    output logic                      irq_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic                                 access;
  logic                                 aligned;
  logic        [  BlockW-1:0]           block;
  logic        [ OffsetW-1:0]           offset;
  logic        [   ChanW-1:0]           chan;
  logic        [SetWordW-1:0]           word;
  logic                                 in_chan_block;
  logic                                 sel_global;
  logic                                 sel_global_status;
  logic                                 sel_shadow;
  logic                                 sel_active;
  logic                                 sel_chan_status;
  logic                                 is_commit;
  logic                                 is_irq_status;
  logic                                 is_irq_enable;
  logic                                 global_mapped;
  logic                                 status_mapped;
  logic                                 mapped;
  logic                                 writable;
  logic                                 error;
  logic                                 write_ok;
  logic        [    RegW-1:0]           wmask;
  logic        [ NumChan-1:0]           commit_bits;
  logic        [  NumIrq-1:0]           clear_bits;

  logic                                 pready_q;
  logic                                 pslverr_q;
  logic        [    RegW-1:0]           prdata_q;
  logic        [    RegW-1:0]           rdata;

  global_cfg_t                          gcfg_q;
  global_cfg_t                          gcfg_d;
  logic        [    RegW-1:0]           epoch_hold_q;
  logic        [    RegW-1:0]           epoch_hold_d;
  logic        [    RegW-1:0]           global_rdata;
  logic        [    RegW-1:0]           global_merged;

  logic        [ NumChan-1:0]           pending;
  logic        [ NumChan-1:0][RegW-1:0] shadow_rdata;
  logic        [ NumChan-1:0][RegW-1:0] active_rdata;
  logic        [    RegW-1:0]           status_rdata;
  logic        [  NumIrq-1:0]           irq_status;
  logic        [  NumIrq-1:0]           irq_enable;

  // the access is decoded from the live bus in its first cycle
  assign access            = psel_i && penable_i && !pready_q;
  assign aligned           = paddr_i[1:0] == 2'b00;
  assign block             = paddr_i[15:12];
  assign offset            = paddr_i[11:0];
  assign chan              = paddr_i[9:8];
  assign word              = paddr_i[7:2];

  assign in_chan_block     = aligned && paddr_i[11:10] == 2'b00;
  assign sel_global        = aligned && block == BlockGlobal && offset[11:8] == 4'h0;
  assign sel_global_status = aligned && block == BlockGlobal && offset[11:8] == 4'h1;
  assign sel_shadow        = in_chan_block && block == BlockShadow && set_word_mapped(word);
  assign sel_active        = in_chan_block && block == BlockActive && set_word_mapped(word);
  assign sel_chan_status   = in_chan_block && block == BlockStatus;

  assign is_commit         = sel_global && offset == RegCommit;
  assign is_irq_status     = sel_global && offset == RegIrqStatus;
  assign is_irq_enable     = sel_global && offset == RegIrqEnable;
  assign global_mapped     = sel_global && global_known(offset);

  assign mapped            = global_mapped || status_mapped || sel_shadow || sel_active;
  assign writable          = (global_mapped && global_writable(offset)) || sel_shadow;

  // command bits write zero under a low strobe
  assign wmask             = strobe_mask(pstrb_i);
  assign commit_bits       = pwdata_i[NumChan-1:0] & wmask[NumChan-1:0];
  assign clear_bits        = pwdata_i[NumIrq-1:0] & wmask[NumIrq-1:0];

  always_comb begin
    error = !mapped;
    if (pwrite_i) begin
      if (!writable) begin
        error = 1'b1;
      end
      if (sel_shadow && pending[chan]) begin
        error = 1'b1;
      end
      if (is_commit && |(commit_bits & pending)) begin
        error = 1'b1;
      end
    end
  end

  assign write_ok = access && pwrite_i && !error;

  // ===========================================================================
  // Global registers
  // ===========================================================================

  assign global_rdata = global_read(gcfg_q, epoch_hold_q, offset);
  assign global_merged = (global_rdata & ~wmask) | (pwdata_i & wmask);

  always_comb begin
    gcfg_d       = gcfg_q;
    epoch_hold_d = epoch_hold_q;
    if (write_ok && sel_global && global_rw(offset)) begin
      gcfg_d = global_write(gcfg_q, epoch_hold_q, offset, global_merged);
      if (offset == RegEpochLo) begin
        epoch_hold_d = global_merged;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gcfg_q       <= GlobalReset;
      epoch_hold_q <= GlobalReset.meas.epoch_step[31:0];
    end else begin
      gcfg_q       <= gcfg_d;
      epoch_hold_q <= epoch_hold_d;
    end
  end

  assign gcfg_o = gcfg_q;

  // ===========================================================================
  // Channel sets
  // ===========================================================================

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    tg_csr_chan u_chan (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .word_i        (word),
        .wdata_i       (pwdata_i),
        .wmask_i       (wmask),
        .write_i       (write_ok && sel_shadow && chan == ChanW'(c)),
        .commit_i      (write_ok && is_commit && commit_bits[c]),
        .tick_i        (tick_valid_i && tick_chan_i == ChanW'(c)),
        .shadow_rdata_o(shadow_rdata[c]),
        .active_rdata_o(active_rdata[c]),
        .pending_o     (pending[c]),
        .cfg_o         (cfg_o[c])
    );
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  tg_csr_status u_status (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .global_sel_i  (sel_global_status),
      .chan_sel_i    (sel_chan_status),
      .offset_i      (offset),
      .chan_i        (chan),
      .word_i        (word),
      .read_i        (access && !pwrite_i),
      .front_status_i(front_status_i),
      .chan_status_i (chan_status_i),
      .meas_status_i (meas_status_i),
      .out_status_i  (out_status_i),
      .pending_i     (pending),
      .mapped_o      (status_mapped),
      .rdata_o       (status_rdata)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  tg_csr_irq u_irq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .event_i(event_i),
      .overflow_i(overflow_i),
      .clear_i(write_ok && is_irq_status ? clear_bits : '0),
      .enable_write_i(write_ok && is_irq_enable),
      .enable_i((irq_enable & ~wmask[NumIrq-1:0]) | (pwdata_i[NumIrq-1:0] & wmask[NumIrq-1:0])),
      .status_o(irq_status),
      .enable_o(irq_enable),
      .irq_o(irq_o)
  );

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  always_comb begin
    rdata = '0;
    if (sel_global) begin
      if (is_commit) begin
        rdata[NumChan-1:0] = pending;
      end else if (is_irq_status) begin
        rdata[NumIrq-1:0] = irq_status;
      end else if (is_irq_enable) begin
        rdata[NumIrq-1:0] = irq_enable;
      end else begin
        rdata = global_rdata;
      end
    end else if (sel_shadow) begin
      rdata = shadow_rdata[chan];
    end else if (sel_active) begin
      rdata = active_rdata[chan];
    end else begin
      rdata = status_rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      if (access) begin
        prdata_q <= (pwrite_i || error) ? '0 : rdata;
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_NEXT(a_one_wait_state, access, pready_q)
  `TG_ASSERT_IMPL(a_error_with_ready, pslverr_q, pready_q)
  `TG_ASSERT_IMPL(a_enable_with_select, penable_i, psel_i)
  `TG_ASSERT_IMPL(a_master_waits, pready_q, psel_i && penable_i)
  `TG_ASSERT_STABLE(a_addr_stable, psel_i && penable_i, paddr_i)
  `TG_ASSERT_STABLE(a_write_stable, psel_i && penable_i, pwrite_i)
  `TG_ASSERT_KNOWN(a_pready_known, pready_q)
  `TG_ASSERT_IMPL(a_one_block, access, $onehot0({sel_global, sel_global_status, sel_shadow,
                                                 sel_active, sel_chan_status}))
  `TG_COVER(c_write_error, access && pwrite_i && error)
  `TG_COVER(c_commit_refused, access && is_commit && |(commit_bits & pending))

  logic unused_prot;
  assign unused_prot = ^pprot_i;

endmodule
