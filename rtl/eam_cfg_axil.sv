// AXI4-Lite slave of the register file, one write and one read in flight.
module eam_cfg_axil
  import eam_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // AXI4-Lite
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,
    // Register file side
    output logic                     o_wr_valid,
    output logic [  AXIL_ADDR_W-1:0] o_wr_addr,
    output logic [  AXIL_DATA_W-1:0] o_wr_data,
    output logic [AXIL_DATA_W/8-1:0] o_wr_strb,
    input  logic                     i_wr_hold,
    output logic                     o_rd_valid,
    output logic [  AXIL_ADDR_W-1:0] o_rd_addr,
    input  logic                     i_rd_valid,
    input  logic [  AXIL_DATA_W-1:0] i_rd_data
);

  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // ==========================================================================
  // WRITE CHANNELS
  // ==========================================================================
  logic aw_full_r;
  logic aw_full_nxt;
  logic w_full_r;
  logic w_full_nxt;
  logic bvalid_r;
  logic bvalid_nxt;
  logic [AXIL_ADDR_W-1:0] awaddr_r;
  logic [AXIL_DATA_W-1:0] wdata_r;
  logic [STRB_W-1:0] wstrb_r;

  logic aw_take;
  logic w_take;
  logic commit;

  assign o_axil_awready = i_rst_n && !aw_full_r && !bvalid_r;
  assign o_axil_wready = i_rst_n && !w_full_r && !bvalid_r;
  assign aw_take = i_axil_awvalid && o_axil_awready;
  assign w_take = i_axil_wvalid && o_axil_wready;

  // The write lands once both halves are held; the register file may hold it back
  assign commit = aw_full_r && w_full_r && !i_wr_hold;

  always_comb begin
    aw_full_nxt = aw_full_r;
    w_full_nxt  = w_full_r;
    bvalid_nxt  = bvalid_r;

    if (aw_take) begin
      aw_full_nxt = 1'b1;
    end
    if (w_take) begin
      w_full_nxt = 1'b1;
    end
    if (commit) begin
      aw_full_nxt = 1'b0;
      w_full_nxt  = 1'b0;
      bvalid_nxt  = 1'b1;
    end else if (bvalid_r && i_axil_bready) begin
      bvalid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      aw_full_r <= aw_full_nxt;
      w_full_r  <= w_full_nxt;
      bvalid_r  <= bvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      awaddr_r <= i_axil_awaddr;
    end
    if (w_take) begin
      wdata_r <= i_axil_wdata;
      wstrb_r <= i_axil_wstrb;
    end
  end

  assign o_wr_valid = commit;
  assign o_wr_addr = awaddr_r;
  assign o_wr_data = wdata_r;
  assign o_wr_strb = wstrb_r;

  assign o_axil_bvalid = i_rst_n && bvalid_r;
  assign o_axil_bresp = RESP_OKAY;

  // ==========================================================================
  // READ CHANNELS
  // ==========================================================================
  logic rd_busy_r;
  logic rd_busy_nxt;
  logic rd_req_r;
  logic rvalid_r;
  logic rvalid_nxt;
  logic [AXIL_ADDR_W-1:0] araddr_r;
  logic [AXIL_DATA_W-1:0] rdata_r;

  logic ar_take;

  assign o_axil_arready = i_rst_n && !rd_busy_r;
  assign ar_take = i_axil_arvalid && o_axil_arready;

  always_comb begin
    rd_busy_nxt = rd_busy_r;
    rvalid_nxt  = rvalid_r;

    if (ar_take) begin
      rd_busy_nxt = 1'b1;
    end
    if (i_rd_valid) begin
      rvalid_nxt = 1'b1;
    end else if (rvalid_r && i_axil_rready) begin
      rvalid_nxt  = 1'b0;
      rd_busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= 1'b0;
      rd_req_r  <= 1'b0;
      rvalid_r  <= 1'b0;
    end else begin
      rd_busy_r <= rd_busy_nxt;
      rd_req_r  <= ar_take;
      rvalid_r  <= rvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      araddr_r <= i_axil_araddr;
    end
    if (i_rd_valid) begin
      rdata_r <= i_rd_data;
    end
  end

  assign o_rd_valid = rd_req_r;
  assign o_rd_addr = araddr_r;

  assign o_axil_rvalid = i_rst_n && rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = RESP_OKAY;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Armed one cycle after reset, so no attempt starts on the reset edge
  logic check_armed_r;
  always_ff @(posedge i_clk) check_armed_r <= i_rst_n;

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axil_awready && !o_axil_wready
      && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid);

  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid);

  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) bvalid_r |-> !aw_full_r && !w_full_r);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) rvalid_r |-> rd_busy_r);

  a_read_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) i_rd_valid |-> rd_busy_r && !rvalid_r);

  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) o_rd_valid |=> i_rd_valid);

  // Master rules
  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ));

  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ) && $stable(
      i_axil_wstrb
  ));

  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ));
`endif

endmodule
