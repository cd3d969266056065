// -----------------------------------------------------------------------------
// tb_axis_if.sv : AXI4-Stream bench interface
// -----------------------------------------------------------------------------

interface tb_axis_if (
    input logic clk
);
  logic [31:0] tdata;
  logic        tvalid;
  logic        tready;
  logic        tlast;
endinterface
