// Filter constant store: seven sets of line coefficients, windows and seeds in flops.
module eam_filter_const
  import eam_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  table_write_t                i_table_write,
    input  table_read_t                 i_table_read,
    output table_rdata_t                o_table_rdata,
    output filter_set_t  [FIT_SETS-1:0] o_set
);

  localparam int ENTRY_LSB = 0;
  localparam int SET_LSB = ENTRY_LSB + FILTER_ENTRY_W;
  localparam int SEEDS_W = $bits(filter_seeds_t);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(FIT_SETS - 1);
  localparam logic [FILTER_ENTRY_W-1:0] SEED_ENTRY = FILTER_ENTRY_W'(FILTER_SEED_ENTRY);

  typedef struct packed {
    logic                      valid;
    logic [SET_W-1:0]          set;
    logic [FILTER_ENTRY_W-1:0] entry;
  } const_addr_t;

  const_addr_t write_addr;
  logic [SET_W-1:0] read_set;
  logic [FILTER_ENTRY_W-1:0] read_entry;
  logic write_hit;
  logic read_hit;

  filter_coef_t [FIT_SETS-1:0][FILTER_ENTRIES-1:0] coef_r;
  filter_seeds_t [FIT_SETS-1:0] seeds_r;
  logic [LOADER_DATA_W-1:0] read_data;
  table_rdata_t rdata_r;  // registered in the readback

  // ==========================================================================
  // ADDRESS DECODE
  // ==========================================================================
  assign write_addr.set = i_table_write.addr[SET_LSB+:SET_W];
  assign write_addr.entry = i_table_write.addr[ENTRY_LSB+:FILTER_ENTRY_W];
  assign write_addr.valid = write_addr.set <= LAST_SET && write_addr.entry <= SEED_ENTRY;

  assign read_set = i_table_read.addr[SET_LSB+:SET_W];
  assign read_entry = i_table_read.addr[ENTRY_LSB+:FILTER_ENTRY_W];

  assign write_hit = i_table_write.valid && i_table_write.target == TGT_FILTER && write_addr.valid;
  assign read_hit = i_table_read.valid && i_table_read.target == TGT_FILTER;

  // ==========================================================================
  // TABLE WRITE
  // ==========================================================================
  // The tables keep their contents through reset.
  always_ff @(posedge i_clk) begin
    if (write_hit) begin
      if (write_addr.entry == SEED_ENTRY) begin
        seeds_r[write_addr.set] <= i_table_write.data[SEEDS_W-1:0];
      end else begin
        coef_r[write_addr.set][write_addr.entry] <= i_table_write.data[FILTER_COEF_W-1:0];
      end
    end
  end

  always_comb begin
    for (int set = 0; set < FIT_SETS; set++) begin
      o_set[set].seeds = seeds_r[set];
      o_set[set].entry = coef_r[set];
    end
  end

  // ==========================================================================
  // READBACK
  // ==========================================================================
  // An address outside the table still answers, with zero data, so that a
  // readback never waits. Set 7 and entries 13 to 15 match no flops.
  always_comb begin
    read_data = '0;
    for (int set = 0; set < FIT_SETS; set++) begin
      if (read_set == SET_W'(set)) begin
        if (read_entry == SEED_ENTRY) begin
          read_data[SEEDS_W-1:0] = seeds_r[set];
        end
        for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
          if (read_entry == FILTER_ENTRY_W'(entry)) begin
            read_data[FILTER_COEF_W-1:0] = coef_r[set][entry];
          end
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

  // Bits above the set field are ignored
  logic unused_addr;
  assign unused_addr = ^{
    i_table_write.addr[LOADER_ADDR_W-1:SET_LSB+SET_W], i_table_read.addr[LOADER_ADDR_W-1:SET_LSB+SET_W]
  };

endmodule
