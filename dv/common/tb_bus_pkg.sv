// -----------------------------------------------------------------------------
// tb_bus_pkg.sv : APB4 master and AXI4-Stream sink
// -----------------------------------------------------------------------------

package tb_bus_pkg;

  import tb_pkg::*;

  // Both classes drive on the falling edge and sample one time step later,
  // half a cycle away from the design's rising edge, so no ordering between
  // bench and design matters. Benches use a clock period above 2 time units.

  // ===========================================================================
  // APB4 master
  // ===========================================================================

  class tb_apb_master;
    virtual tb_apb_if vif;
    int unsigned      timeout;
    int unsigned      writes;
    int unsigned      reads;
    int unsigned      slave_errors;

    function new(virtual tb_apb_if vif);
      this.vif = vif;
      timeout  = 64;
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endfunction

    protected task transfer(input logic [15:0] addr, input bit write, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error);
      int unsigned waited;

      // setup phase
      @(negedge vif.clk);
      vif.paddr   = addr;
      vif.pwrite  = write;
      vif.pwdata  = write ? wdata : 'x;
      vif.pstrb   = write ? strb : 4'h0;
      vif.pprot   = 3'b000;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;

      // access phase, completes on the edge where PREADY is high
      @(negedge vif.clk);
      vif.penable = 1'b1;
      waited      = 0;
      forever begin
        #1;
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited > timeout) begin
          tb_error($sformatf("apb: no PREADY at 0x%04h", addr));
          break;
        end
        @(negedge vif.clk);
      end
      rdata = vif.prdata;
      error = vif.pslverr === 1'b1;
      tb_check(!$isunknown(vif.pslverr), $sformatf("apb: PSLVERR unknown at 0x%04h", addr));
      if (error) slave_errors++;

      @(negedge vif.clk);
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwdata  = 'x;
    endtask

    // write that must be accepted
    task write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
      logic [31:0] unused;
      bit          error;
      transfer(addr, 1'b1, data, strb, unused, error);
      writes++;
      tb_check(!error, $sformatf("apb: PSLVERR on write 0x%04h", addr));
    endtask

    task read(logic [15:0] addr, output logic [31:0] data);
      bit error;
      transfer(addr, 1'b0, '0, 4'h0, data, error);
      reads++;
      tb_check(!error, $sformatf("apb: PSLVERR on read 0x%04h", addr));
      tb_check(!$isunknown(data), $sformatf("apb: unknown read data at 0x%04h", addr));
    endtask

    // access that the slave must refuse
    task write_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
      logic [31:0] unused;
      bit          error;
      transfer(addr, 1'b1, data, strb, unused, error);
      tb_check(error, $sformatf("apb: write 0x%04h accepted, PSLVERR expected", addr));
    endtask

    task read_refused(logic [15:0] addr);
      logic [31:0] unused;
      bit          error;
      transfer(addr, 1'b0, '0, 4'h0, unused, error);
      tb_check(error, $sformatf("apb: read 0x%04h accepted, PSLVERR expected", addr));
    endtask

    task read_check(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
      logic [31:0] data;
      read(addr, data);
      tb_check((data & mask) === (expected & mask), $sformatf(
               "apb: 0x%04h read 0x%08h, expected 0x%08h mask 0x%08h", addr, data, expected, mask));
    endtask
  endclass

  // ===========================================================================
  // AXI4-Stream sink
  // ===========================================================================

  // TREADY follows a seeded pattern: random single-cycle stalls at a set
  // probability, and long stalls of a set length at a set interval. It stays
  // low while hold is set.
  class tb_axis_sink;
    virtual tb_axis_if            vif;
    tb_random                     rng;
    tb_record_parser              parser;
    real                          stall_probability;
    int unsigned                  long_stall_cycles;
    int unsigned                  long_stall_interval;
    longint                       beats;
    longint                       cycle;
    bit                           in_reset;
    bit                           hold;
    protected int unsigned        long_left;
    protected logic        [31:0] held_data;
    protected logic               held_last;
    protected bit                 holding;

    function new(virtual tb_axis_if vif, longint unsigned seed);
      this.vif            = vif;
      rng                 = new(seed);
      parser              = new(1'b1);
      stall_probability   = 0.0;
      long_stall_cycles   = 0;
      long_stall_interval = 0;
      hold                = 1'b0;
      vif.tready          = 1'b0;
    endfunction

    task run();
      bit offered;
      forever begin
        @(negedge vif.clk);
        cycle++;

        // TREADY for the coming edge
        if (hold) begin
          vif.tready = 1'b0;
        end else if (long_left > 0) begin
          long_left--;
          vif.tready = 1'b0;
        end else if (long_stall_interval > 0 && (cycle % long_stall_interval) == 0) begin
          long_left  = long_stall_cycles;
          vif.tready = 1'b0;
        end else begin
          vif.tready = !rng.chance(stall_probability);
        end
        #1;

        // a reset abandons the beat on offer and the record in progress
        if (in_reset) begin
          holding = 1'b0;
          void'(parser.drop_partial());
          continue;
        end

        // a beat offered is held until taken
        offered = vif.tvalid === 1'b1;
        tb_check(!$isunknown(vif.tvalid), "axis: TVALID unknown");
        if (holding) begin
          tb_check(offered, "axis: TVALID dropped before TREADY");
          tb_check(vif.tdata === held_data && vif.tlast === held_last,
                   "axis: TDATA or TLAST changed while stalled");
        end

        if (offered && vif.tready) begin
          parser.push(vif.tdata, vif.tlast === 1'b1, cycle);
          beats++;
          holding = 1'b0;
        end else if (offered) begin
          holding   = 1'b1;
          held_data = vif.tdata;
          held_last = vif.tlast;
        end else begin
          holding = 1'b0;
        end
      end
    endtask
  endclass

endpackage
