// One-read one-write RAM whose read of the word being written returns the old word.
module eam_ram_1r1w
  import eam_ram_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int GROUP_ROWS = 0  // tile rows per copy of the held write, 0 for one copy
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

`ifdef SYNTHESIS
  localparam bit IN_SYNTHESIS = 1'b1;
`else
  localparam bit IN_SYNTHESIS = 1'b0;
`endif
  localparam bit USE_MACROS = IN_SYNTHESIS && DEPTH * WIDTH > FLOP_MAX_BITS;

  if (GROUP_ROWS < 0) begin : g_group_check
    $error("eam_ram_1r1w: GROUP_ROWS below zero");
  end

  if (USE_MACROS) begin : g_macro
`ifdef SYNTHESIS
    // ========================================================================
    // MACRO TILES
    // ========================================================================
    localparam bit REGISTER_FILE = 1'b1;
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

    localparam int GROUP_SIZE = GROUP_ROWS > 0 && GROUP_ROWS < ROWS ? GROUP_ROWS : ROWS;
    localparam int GROUPS = (ROWS + GROUP_SIZE - 1) / GROUP_SIZE;

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_r;
    logic [ROW_W-1:0] write_row;
    logic [ROW_SLOTS-1:0][WIDE_W-1:0] rdata_wide;  // rows past ROWS read zero

    // ========================================================================
    // DELAYED WRITE
    // ========================================================================
    // The kit does not say what a register file reads from the word it writes
    // in the same cycle. Each write is held for a cycle before it reaches the
    // macros, and a read of the held word takes it from the flops, so the
    // macros never read the word they write and the old word is returned.
    //
    // The held write is kept in one copy per group of tile rows, so that no
    // register drives the pins of more than one group. A copy loads only the
    // writes to its own rows, so copies differ and synthesis keeps them apart.
    logic pending_valid_r;
    logic [GROUPS-1:0] group_hit;
    logic [GROUPS-1:0] group_valid_r;
    logic [GROUPS-1:0][ADDR_W-1:0] group_addr_r;
    logic [GROUPS-1:0][WIDTH-1:0] group_data_r;
    logic [WIDTH-1:0] pending_data;
    logic [ADDR_W-1:0] compare_addr_r;
    logic bypass_r;
    logic [WIDTH-1:0] bypass_data_r;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group_hit
      if (GROUPS == 1) begin : g_all
        assign group_hit[g] = 1'b1;
      end else if (g == GROUPS - 1) begin : g_last
        assign group_hit[g] = write_row >= ROW_W'(g * GROUP_SIZE);
      end else begin : g_range
        assign group_hit[g] = write_row >= ROW_W'(g * GROUP_SIZE)
            && write_row < ROW_W'((g + 1) * GROUP_SIZE);
      end
    end

    always_ff @(posedge i_clk) begin
      pending_valid_r <= i_we;
      group_valid_r   <= {GROUPS{i_we}} & group_hit;
      for (int g = 0; g < GROUPS; g++) begin
        if (i_we && group_hit[g]) begin
          group_addr_r[g] <= i_waddr;
          group_data_r[g] <= i_wdata;
        end
      end
    end

    // At most one group holds a write
    always_comb begin
      pending_data = group_data_r[0];
      for (int g = 1; g < GROUPS; g++) begin
        if (group_valid_r[g]) begin
          pending_data = group_data_r[g];
        end
      end
    end

    // The compare takes its own copy of the write address, loaded in every
    // cycle. Synthesis joins equal registers, and the copy that drives the
    // address pins of the tiles is far too slow for the compare.
    always_ff @(posedge i_clk) begin
      compare_addr_r <= i_waddr;
      bypass_r <= i_re && pending_valid_r && compare_addr_r == i_raddr;
      bypass_data_r <= pending_data;
    end

    // ========================================================================
    // TILE ADDRESSES
    // ========================================================================
    if (ROWS > 1) begin : g_rows
      assign tile_raddr = i_raddr[TILE_ADDR_W-1:0];
      assign read_row   = i_raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row  = i_waddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      always_comb begin
        tile_raddr = '0;
        tile_raddr[ADDR_W-1:0] = i_raddr;
      end
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = bypass_r ? bypass_data_r : rdata_wide[read_row_r][WIDTH-1:0];

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int GROUP = r / GROUP_SIZE;

      logic read_enable;
      logic write_enable;
      logic [TILE_ADDR_W-1:0] tile_waddr;
      logic [WIDE_W-1:0] wdata_wide;

      assign read_enable = i_re && read_row == ROW_W'(r);

      if (ROWS > 1) begin : g_rows
        assign write_enable = group_valid_r[GROUP]
            && group_addr_r[GROUP][ADDR_W-1:TILE_ADDR_W] == ROW_W'(r);
        assign tile_waddr = group_addr_r[GROUP][TILE_ADDR_W-1:0];
      end else begin : g_one_row
        assign write_enable = group_valid_r[GROUP];
        always_comb begin
          tile_waddr = '0;
          tile_waddr[ADDR_W-1:0] = group_addr_r[GROUP];
        end
      end

      always_comb begin
        wdata_wide = '0;
        wdata_wide[WIDTH-1:0] = group_data_r[GROUP];
      end

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] wdata;
        logic [TILE_WIDTH-1:0] rdata;
        assign wdata = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH] = rdata;

        case (SHAPE)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(i_clk),
                .ren_in(read_enable),
                .raddr_in(tile_raddr),
                .rdata_out(rdata),
                .wclk(i_clk),
                .wen_in(write_enable),
                .waddr_in(tile_waddr),
                .wdata_in(wdata),
                .wmask_in('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(i_clk),
                .ren_in(read_enable),
                .raddr_in(tile_raddr),
                .rdata_out(rdata),
                .wclk(i_clk),
                .wen_in(write_enable),
                .waddr_in(tile_waddr),
                .wdata_in(wdata),
                .wmask_in('1)
            );
          end
          2: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(i_clk),
                .ren_in(read_enable),
                .raddr_in(tile_raddr),
                .rdata_out(rdata),
                .wclk(i_clk),
                .wen_in(write_enable),
                .waddr_in(tile_waddr),
                .wdata_in(wdata),
                .wmask_in('1)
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

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    // Take read data in the cycle after the read, because a macro need not hold it
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> int'(i_raddr) < DEPTH)
  else $error("read address %0d past depth %0d", i_raddr, DEPTH);

  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> int'(i_waddr) < DEPTH)
  else $error("write address %0d past depth %0d", i_waddr, DEPTH);
`endif

endmodule
