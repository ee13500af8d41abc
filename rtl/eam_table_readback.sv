// Registered answer of a constant store to a loader readback.
module eam_table_readback
  import eam_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_read_hit,
    input  logic         [LOADER_DATA_W-1:0] i_read_data,
    output table_rdata_t                     o_table_rdata
);

  table_rdata_t rdata_r;
  table_rdata_t rdata_nxt;

  always_comb begin
    rdata_nxt.valid = i_read_hit;
    rdata_nxt.data  = i_read_hit ? i_read_data : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else begin
      rdata_r <= rdata_nxt;
    end
  end

  assign o_table_rdata = rdata_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_rdata_follows_read :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_read_hit |=> o_table_rdata.valid)
  else $error("%m: readback gave no data");

  a_rdata_only_after_read :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !i_read_hit |=> !o_table_rdata.valid)
  else $error("%m: readback data without a read");

  a_rdata_zero_when_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !o_table_rdata.valid |-> o_table_rdata.data == '0)
  else $error("%m: readback data driven while not valid");
`endif

endmodule
