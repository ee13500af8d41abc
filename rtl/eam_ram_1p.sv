// One-port RAM with registered read data that returns the old word on a write (read-first).
module eam_ram_1p
  import eam_ram_pkg::*;
#(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    parameter int LATENCY = 1,  // cycles from request to read data, 2 registers the request
    parameter int GROUP_ROWS = 0  // tile rows per copy of the registered request, 0 for one copy
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS
  localparam bit IN_SYNTHESIS = 1'b1;
`else
  localparam bit IN_SYNTHESIS = 1'b0;
`endif
  localparam bit USE_MACROS = IN_SYNTHESIS && DEPTH * WIDTH > FLOP_MAX_BITS;

  if (LATENCY < 1 || LATENCY > 2 || GROUP_ROWS < 0) begin : g_param_check
    $error("eam_ram_1p: LATENCY must be 1 or 2 and GROUP_ROWS at least 0");
  end

  if (USE_MACROS) begin : g_macro
`ifdef SYNTHESIS
    // ========================================================================
    // MACRO TILES
    // ========================================================================
    localparam bit REGISTER_FILE = 1'b0;
    localparam int SHAPE = best_shape(REGISTER_FILE, DEPTH, WIDTH);
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int TILE_DEPTH = shape_depth(REGISTER_FILE, SHAPE);
    localparam int TILE_WIDTH = shape_width(REGISTER_FILE, SHAPE);
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int ROW_SLOTS = 2 ** ROW_W;
    localparam int WIDE_W = COLS * TILE_WIDTH;

    localparam int GROUP_SIZE = LATENCY == 2 && GROUP_ROWS > 0 && GROUP_ROWS < ROWS ? GROUP_ROWS
        : ROWS;
    localparam int GROUPS = (ROWS + GROUP_SIZE - 1) / GROUP_SIZE;

    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [ROW_SLOTS-1:0][WIDE_W-1:0] rdata_wide;  // rows past ROWS read zero

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    // ========================================================================
    // REQUEST
    // ========================================================================
    // The tiles take the request either straight from the ports or from a
    // register stage. The stage is kept in one copy per group of tile rows, so
    // that no register drives the pins of more than one group. A copy loads
    // only the requests to its own rows, so copies differ and synthesis keeps
    // them apart.
    logic [GROUPS-1:0] group_en;
    logic [GROUPS-1:0] group_we;
    logic [GROUPS-1:0][ADDR_W-1:0] group_addr;
    logic [GROUPS-1:0][WIDTH-1:0] group_wdata;
    logic access;  // the tiles are enabled in this cycle
    logic [ROW_W-1:0] access_row;

    if (LATENCY == 2) begin : g_staged
      logic [GROUPS-1:0] group_hit;
      logic [GROUPS-1:0] group_en_r;
      logic [GROUPS-1:0] group_we_r;
      logic [GROUPS-1:0][ADDR_W-1:0] group_addr_r;
      logic [GROUPS-1:0][WIDTH-1:0] group_wdata_r;
      logic access_r;
      logic [ROW_W-1:0] access_row_r;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group_hit
        if (GROUPS == 1) begin : g_all
          assign group_hit[g] = 1'b1;
        end else if (g == GROUPS - 1) begin : g_last
          assign group_hit[g] = row >= ROW_W'(g * GROUP_SIZE);
        end else begin : g_range
          assign group_hit[g] = row >= ROW_W'(g * GROUP_SIZE) && row < ROW_W'((g + 1) * GROUP_SIZE);
        end
      end

      always_ff @(posedge i_clk) begin
        access_r   <= i_en;
        group_en_r <= {GROUPS{i_en}} & group_hit;
        if (i_en) begin
          access_row_r <= row;
        end
        for (int g = 0; g < GROUPS; g++) begin
          if (i_en && group_hit[g]) begin
            group_we_r[g]   <= i_we;
            group_addr_r[g] <= i_addr;
          end
          if (i_en && i_we && group_hit[g]) begin
            group_wdata_r[g] <= i_wdata;
          end
        end
      end

      assign group_en = group_en_r;
      assign group_we = group_we_r;
      assign group_addr = group_addr_r;
      assign group_wdata = group_wdata_r;
      assign access = access_r;
      assign access_row = access_row_r;
    end else begin : g_direct
      assign group_en = i_en;
      assign group_we = i_we;
      assign group_addr = i_addr;
      assign group_wdata = i_wdata;
      assign access = i_en;
      assign access_row = row;
    end

    // ========================================================================
    // TILES
    // ========================================================================
    always_ff @(posedge i_clk) begin
      if (access) begin
        row_r <= access_row;
      end
    end

    assign o_rdata = rdata_wide[row_r][WIDTH-1:0];

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int GROUP = r / GROUP_SIZE;

      logic enable;
      logic write;
      logic [TILE_ADDR_W-1:0] tile_addr;
      logic [WIDE_W-1:0] wdata_wide;

      assign write = group_we[GROUP];

      if (ROWS > 1) begin : g_rows
        assign enable = group_en[GROUP] && group_addr[GROUP][ADDR_W-1:TILE_ADDR_W] == ROW_W'(r);
        assign tile_addr = group_addr[GROUP][TILE_ADDR_W-1:0];
      end else begin : g_one_row
        assign enable = group_en[GROUP];
        always_comb begin
          tile_addr = '0;
          tile_addr[ADDR_W-1:0] = group_addr[GROUP];
        end
      end

      always_comb begin
        wdata_wide = '0;
        wdata_wide[WIDTH-1:0] = group_wdata[GROUP];
      end

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] wdata;
        logic [TILE_WIDTH-1:0] rdata;
        assign wdata = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH] = rdata;

        case (SHAPE)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(write),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(write),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          2: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(write),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(write),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(write),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(write),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
        endcase
      end
    end
`endif
  end else begin : g_model
    // ========================================================================
    // BEHAVIOURAL ARRAY
    // ========================================================================
    logic [WIDTH-1:0] mem[DEPTH];
    logic en;
    logic we;
    logic [$clog2(DEPTH)-1:0] addr;
    logic [WIDTH-1:0] wdata;

    if (LATENCY == 2) begin : g_staged
      always_ff @(posedge i_clk) begin
        en <= i_en;
        if (i_en) begin
          we <= i_we;
          addr <= i_addr;
          wdata <= i_wdata;
        end
      end
    end else begin : g_direct
      assign en = i_en;
      assign we = i_we;
      assign addr = i_addr;
      assign wdata = i_wdata;
    end

    // Take read data in the cycle after the read, because a macro need not hold it
    always_ff @(posedge i_clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        o_rdata <= mem[addr];
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH)
  else $error("address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
