// One-port RAM with registered read data that returns the old word on a write (read-first).
module eam_ram_1p
  import eam_ram_pkg::*;
#(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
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

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [WIDE_W-1:0] wdata_wide;
    logic [ROW_SLOTS-1:0][WIDE_W-1:0] rdata_wide;  // rows past ROWS read zero

    if (ROWS > 1) begin : g_rows
      assign tile_addr = i_addr[TILE_ADDR_W-1:0];
      assign row = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      always_comb begin
        tile_addr = '0;
        tile_addr[ADDR_W-1:0] = i_addr;
      end
      assign row = '0;
    end

    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_r <= row;
      end
    end

    assign o_rdata = rdata_wide[row_r][WIDTH-1:0];

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;
      assign enable = i_en && row == ROW_W'(r);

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
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          2: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(i_we),
                .addr_in(tile_addr),
                .wd_in(wdata),
                .rd_out(rdata)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(i_clk),
                .ce_in(enable),
                .we_in(i_we),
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

    // Take read data in the cycle after the read, because a macro need not hold it
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end
        o_rdata <= mem[i_addr];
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
