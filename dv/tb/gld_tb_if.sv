// Port bundle of gld_top for the testbench classes
interface gld_tb_if (
  input logic clk
);
  logic                rst_n;
  logic [3:0][15:0]    link_data;
  logic [3:0]          link_valid;
  logic [3:0]          resync_req;
  logic                l1a_valid;
  logic [31:0]         l1a_id;
  logic [11:0]         l1a_bcid;
  logic                busy;
  logic [1:0][31:0]    up_data;
  logic [1:0]          up_valid;
  logic [1:0]          up_ready;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [11:0]         paddr;
  logic [31:0]         pwdata;
  logic [3:0]          pstrb;
  logic [31:0]         prdata;
  logic                pready;
  logic                pslverr;
endinterface
