// Clock, reset, interrupt and APB signals shared with the test classes
interface fl_tb_if (
  input logic clk
);
  logic        rst_n;
  logic        irq;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
