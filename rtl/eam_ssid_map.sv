// Stub to superstrip mapping for the six layers, with the loader ports of their tables.
module eam_ssid_map
  import eam_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  link_token_t    [LAYERS-1:0] i_token,
    output ss_token_t      [LAYERS-1:0] o_token,
    input  table_write_t                i_table_write,
    input  table_read_t                 i_table_read,
    output table_rdata_t                o_table_rdata,
    output layer_strobes_t [LAYERS-1:0] o_strobe
);

  localparam int LAYER_LSB = 12;
  localparam int HOT_ADDR_W = $clog2(HOT_WORDS);

  // ==========================================================================
  // TABLE DECODE
  // ==========================================================================
  // Loader writes and readback requests are decoded and registered before they reach the
  // lanes, so that no input port drives the map macros' enables through a lane's port
  // arbitration. That path took about a nanosecond of hold buffers and missed setup after
  // layout. Writes and readbacks both take one cycle more and keep their order.
  logic [LAYER_W-1:0] write_layer;
  logic [LAYER_W-1:0] read_layer;
  logic [ LAYERS-1:0] map_write;
  logic [ LAYERS-1:0] hot_write;
  logic [ LAYERS-1:0] map_read;
  logic [ LAYERS-1:0] hot_read;

  assign write_layer = i_table_write.addr[LAYER_LSB+:LAYER_W];
  assign read_layer  = i_table_read.addr[LAYER_LSB+:LAYER_W];

  // Layers past the last one match no lane and are ignored
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      map_write[layer] = i_table_write.valid && i_table_write.target == TGT_MODULE_MAP
          && write_layer == LAYER_W'(layer);
      hot_write[layer] = i_table_write.valid && i_table_write.target == TGT_HOT_MASK
          && write_layer == LAYER_W'(layer);
      map_read[layer] = i_table_read.valid && i_table_read.target == TGT_MODULE_MAP
          && read_layer == LAYER_W'(layer);
      hot_read[layer] = i_table_read.valid && i_table_read.target == TGT_HOT_MASK
          && read_layer == LAYER_W'(layer);
    end
  end

  logic [LAYERS-1:0] map_write_r;
  logic [LAYERS-1:0] hot_write_r;
  logic [LAYERS-1:0] map_read_r;
  logic [LAYERS-1:0] hot_read_r;
  logic [MODULE_W-1:0] write_addr_r;  // also holds the hot word's address
  logic [HOT_WORD_W-1:0] write_data_r;  // also holds the map entry
  logic [MODULE_W-1:0] read_addr_r;

  // The write registers have no reset. A write that cfg presents in the first cycle of a reset
  // is a beat taken before it, and the tables keep it through the reset.
  always_ff @(posedge i_clk) begin
    map_write_r  <= map_write;
    hot_write_r  <= hot_write;
    write_addr_r <= i_table_write.addr[MODULE_W-1:0];
    write_data_r <= i_table_write.data[HOT_WORD_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_read_r  <= '0;
      hot_read_r  <= '0;
      read_addr_r <= '0;
    end else begin
      map_read_r  <= map_read;
      hot_read_r  <= hot_read;
      read_addr_r <= i_table_read.addr[MODULE_W-1:0];
    end
  end

  // ==========================================================================
  // LANES
  // ==========================================================================
  logic [LAYERS-1:0] read_valid;
  logic [LAYERS-1:0][LOADER_DATA_W-1:0] read_data;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_lane
    eam_ssid_map_lane u_lane (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_token(i_token[layer]),
        .o_token(o_token[layer]),
        .i_map_write(map_write_r[layer]),
        .i_map_write_addr(write_addr_r),
        .i_map_write_data(write_data_r[MAP_ENTRY_W-1:0]),
        .i_hot_write(hot_write_r[layer]),
        .i_hot_write_addr(write_addr_r[HOT_ADDR_W-1:0]),
        .i_hot_write_data(write_data_r),
        .i_map_read(map_read_r[layer]),
        .i_map_read_addr(read_addr_r),
        .i_hot_read(hot_read_r[layer]),
        .i_hot_read_addr(read_addr_r[HOT_ADDR_W-1:0]),
        .o_read_valid(read_valid[layer]),
        .o_read_data(read_data[layer]),
        .o_strobe(o_strobe[layer])
    );
  end

  // ==========================================================================
  // READBACK
  // ==========================================================================
  // An idle lane answers zero, so the lanes are ORed without a select
  logic [LOADER_DATA_W-1:0] merged;
  table_rdata_t rdata_r;

  always_comb begin
    merged = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      merged = merged | read_data[layer];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else begin
      rdata_r <= '{valid: |read_valid, data: merged};
    end
  end

  assign o_table_rdata = rdata_r;

  // Upper data bits and the address bits between the fields are ignored
  logic unused_fields;
  assign unused_fields = ^{i_table_write.data[LOADER_DATA_W-1:HOT_WORD_W],
      i_table_write.addr[LOADER_ADDR_W-1:LAYER_LSB+LAYER_W],
      i_table_read.addr[LOADER_ADDR_W-1:LAYER_LSB+LAYER_W]};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(read_valid));

  a_rdata_zero_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !o_table_rdata.valid |-> o_table_rdata.data == '0);
`endif

endmodule
