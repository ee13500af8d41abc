// Fit constant store: seven sets of coefficients, offsets and kind bits in flops.
module eam_fit_const
  import eam_pkg::*;
(
    input  logic                                                                  i_clk,
    input  logic                                                                  i_rst_n,
    input  table_write_t                                                          i_table_write,
    input  table_read_t                                                           i_table_read,
    output table_rdata_t                                                          o_table_rdata,
    output logic         [FIT_SETS-1:0][FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] o_coef,
    output logic         [FIT_SETS-1:0][FIT_ROWS-1:0][  OFFSET_W-1:0]             o_offset,
    output logic         [FIT_SETS-1:0]                                           o_kind
);

  localparam int GROUP_W = 2;
  localparam int ROW_W = 4;
  localparam int GROUP_LSB = 0;
  localparam int ROW_LSB = GROUP_LSB + GROUP_W;
  localparam int SET_LSB = ROW_LSB + ROW_W;
  localparam int OFFSET_GROUP = FIT_GROUPS - 1;

  typedef struct packed {
    logic               valid;
    logic [SET_W-1:0]   set;
    logic [ROW_W-1:0]   row;
    logic [GROUP_W-1:0] group;
  } const_addr_t;


  const_addr_t write_addr;
  const_addr_t read_addr;
  logic write_hit;
  logic read_hit;

  logic [FIT_SETS-1:0][FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] coef_r;
  logic [FIT_SETS-1:0][FIT_ROWS-1:0][OFFSET_W-1:0] offset_r;
  logic [FIT_SETS-1:0] kind_r;  // 1 for a five-parameter set
  logic [LOADER_DATA_W-1:0] read_data;
  table_rdata_t rdata_r;  // registered in the readback

  // ==========================================================================
  // ADDRESS DECODE
  // ==========================================================================
  assign write_addr.set = i_table_write.addr[SET_LSB+:SET_W];
  assign write_addr.row = i_table_write.addr[ROW_LSB+:ROW_W];
  assign write_addr.group = i_table_write.addr[GROUP_LSB+:GROUP_W];
  assign write_addr.valid = 32'(write_addr.set) < FIT_SETS && 32'(write_addr.row) < FIT_ROWS;

  assign read_addr.set = i_table_read.addr[SET_LSB+:SET_W];
  assign read_addr.row = i_table_read.addr[ROW_LSB+:ROW_W];
  assign read_addr.group = i_table_read.addr[GROUP_LSB+:GROUP_W];
  assign read_addr.valid = 32'(read_addr.set) < FIT_SETS && 32'(read_addr.row) < FIT_ROWS;

  assign write_hit = i_table_write.valid && i_table_write.target == TGT_FIT_CONST
      && write_addr.valid;
  assign read_hit = i_table_read.valid && i_table_read.target == TGT_FIT_CONST;

  // ==========================================================================
  // TABLE WRITE
  // ==========================================================================
  // The tables keep their contents through reset.
  always_ff @(posedge i_clk) begin
    if (write_hit) begin
      if (write_addr.group == GROUP_W'(OFFSET_GROUP)) begin
        offset_r[write_addr.set][write_addr.row] <= i_table_write.data[OFFSET_W-1:0];
        if (write_addr.row == ROW_W'(FIT_KIND_ROW)) begin
          kind_r[write_addr.set] <= i_table_write.data[FIT_KIND_BIT];
        end
      end else begin
        for (int i = 0; i < FIT_GROUP_COEFS; i++) begin
          coef_r[write_addr.set][write_addr.row][FIT_GROUP_COEFS*write_addr.group+i] <=
              i_table_write.data[COEF_W*i+:COEF_W];
        end
      end
    end
  end

  assign o_coef   = coef_r;
  assign o_offset = offset_r;
  assign o_kind   = kind_r;

  // ==========================================================================
  // READBACK
  // ==========================================================================
  // An address outside the table still answers, with zero data, so that a
  // readback never waits.
  always_comb begin
    read_data = '0;
    if (read_addr.valid) begin
      if (read_addr.group == GROUP_W'(OFFSET_GROUP)) begin
        read_data[OFFSET_W-1:0] = offset_r[read_addr.set][read_addr.row];
        if (read_addr.row == ROW_W'(FIT_KIND_ROW)) begin
          read_data[FIT_KIND_BIT] = kind_r[read_addr.set];
        end
      end else begin
        for (int i = 0; i < FIT_GROUP_COEFS; i++) begin
          read_data[COEF_W*i+:COEF_W] =
              coef_r[read_addr.set][read_addr.row][FIT_GROUP_COEFS*read_addr.group+i];
        end
      end
    end
  end

  eam_table_readback u_readback (
      .i_clk,
      .i_rst_n,
      .i_read_hit   (read_hit),
      .i_read_data  (read_data),
      .o_table_rdata(rdata_r)
  );

  assign o_table_rdata = rdata_r;

endmodule
