// AXI4-Stream testbench interface
interface lgm_tb_axis_if (
    input logic clk
);
  logic          rst_n;
  logic          tvalid;
  logic          tready;
  logic [1023:0] tdata;
  logic [  63:0] tuser;
  logic          tlast;
endinterface
