// Port signals of the block as the testbench drives and samples them.
interface eam_tb_if (
    input logic clk
);
  import eam_tb_pkg::*;

  logic rst_n;
  logic test_mode;

  // Stub streams
  logic [LAYERS-1:0] stub_tvalid;
  logic [LAYERS-1:0] stub_tready;
  logic [LAYERS-1:0][STUB_W-1:0] stub_tdata;
  logic [LAYERS-1:0][1:0] stub_tuser;
  logic [LAYERS-1:0] stub_tlast;

  // Track stream
  logic trk_tvalid;
  logic trk_tready;
  logic [OUT_W-1:0] trk_tdata;
  logic [1:0] trk_tuser;
  logic trk_tlast;

  // Loader stream
  logic ld_tvalid;
  logic ld_tready;
  logic [LOADER_W-1:0] ld_tdata;
  logic ld_tlast;

  // AXI4-Lite
  logic axil_awvalid;
  logic axil_awready;
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic [2:0] axil_awprot;
  logic axil_wvalid;
  logic axil_wready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [AXIL_DATA_W/8-1:0] axil_wstrb;
  logic axil_bvalid;
  logic axil_bready;
  logic [1:0] axil_bresp;
  logic axil_arvalid;
  logic axil_arready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic [2:0] axil_arprot;
  logic axil_rvalid;
  logic axil_rready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;

endinterface
