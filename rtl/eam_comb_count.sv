// Count stage of the combination builder: pattern fetch, head rows and combinations per road.
module eam_comb_count
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int PATTERNS = 16384
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  road_beat_t                      i_road,
    input  logic                            i_accept,
    input  snapshot_t     [ SLOTS-1:0]      i_snapshot,
    input  slot_status_t  [ SLOTS-1:0]      i_slot_status,
    output head_read_t    [LAYERS-1:0][1:0] o_head_read,
    input  head_row_t     [LAYERS-1:0][1:0] i_head_row,
    input  table_write_t                    i_table_write,
    input  table_read_t                     i_table_read,
    output table_rdata_t                    o_table_rdata,
    output logic                            o_road_hold,
    output counted_beat_t                   o_counted
);

  localparam int ADDR_W = $clog2(PATTERNS);
  localparam int WORD_W = PATTERN_W + 1;  // six layer words and the loaded bit
  localparam int HEAD_DELAY = HEAD_READ_LATENCY + 1;  // the head rows are registered on entry
  localparam logic [SAT_W-1:0] SAT_MAX = SAT_W'(ROAD_COMB_CAP + 1);

  typedef struct packed {
    logic [DC_W-1:0] dc;
    logic [SS_W-1:0] ss;
  } word_t;

  typedef struct packed {
    logic valid;
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [ROADS_PER_CYCLE-1:0] road_valid;
    logic [ROADS_PER_CYCLE-1:0][ROAD_ID_W-1:0] road;
  } beat_meta_t;

  // ==========================================================================
  // FUNCTIONS
  // ==========================================================================
  function automatic logic [SAT_W-1:0] sat_mul(input logic [SAT_W-1:0] a,
                                               input logic [SAT_W-1:0] b);
    logic [2*SAT_W-1:0] product;
    product = a * b;
    return product > (2 * SAT_W)'(SAT_MAX) ? SAT_MAX : product[SAT_W-1:0];
  endfunction

  function automatic logic [SS_PER_ROW-1:0] covered_entries(input word_t word);
    case (word.dc)
      2'd0: covered_entries = SS_PER_ROW'(1) << word.ss[1:0];
      2'd1: covered_entries = word.ss[1] ? 4'b1100 : 4'b0011;
      2'd2: covered_entries = 4'b1111;
      default: covered_entries = 4'b0000;
    endcase
  endfunction

  // ==========================================================================
  // PATTERN COPIES
  // ==========================================================================
  logic pattern_write;
  logic [ADDR_W-1:0] write_addr;
  logic read_request;
  logic read_in_range;
  logic read_pending_r;
  logic read_pending_nxt;
  logic [ADDR_W-1:0] read_addr_r;
  logic [ADDR_W-1:0] read_addr_nxt;
  logic read_serve;
  logic [READBACK_WAIT_W-1:0] read_wait_r;
  logic [READBACK_WAIT_W-1:0] read_wait_nxt;
  logic read_hold_r;
  logic read_hold_nxt;
  logic read_served_r;
  logic read_done_r;
  logic read_empty_r;
  logic [ROADS_PER_CYCLE-1:0] road_read;
  logic [ROADS_PER_CYCLE-1:0] ram_en;
  logic [ROADS_PER_CYCLE-1:0][ADDR_W-1:0] ram_addr;
  logic [ROADS_PER_CYCLE-1:0][WORD_W-1:0] ram_rdata;

  assign pattern_write = i_table_write.valid && i_table_write.target == TGT_PATTERN
      && i_table_write.addr < LOADER_ADDR_W'(PATTERNS);
  assign write_addr = i_table_write.addr[ADDR_W-1:0];
  assign read_request = i_table_read.valid && i_table_read.target == TGT_PATTERN;
  assign read_in_range = i_table_read.addr < LOADER_ADDR_W'(PATTERNS);

  for (genvar k = 0; k < ROADS_PER_CYCLE; k++) begin : g_road_read
    assign road_read[k] = i_accept && i_road.valid[k];
  end

  // A readback waits while copy 0 serves a road or a write to another word. The road beat
  // reaches this stage a cycle after the port, so the readback holds the port in the last
  // cycle of its READBACK_WAIT-cycle wait and takes the empty road cycle that follows, unless a
  // write to another word comes then. Until served it holds the port every other cycle.
  assign read_serve = read_pending_r && !road_read[0]
      && (!pattern_write || write_addr == read_addr_r);

  assign read_wait_nxt = !read_pending_nxt || read_request ? '0
      : read_wait_r == READBACK_WAIT_W'(READBACK_WAIT) ? read_wait_r : read_wait_r + 1'b1;
  assign read_hold_nxt = read_pending_nxt && !read_hold_r
      && read_wait_nxt >= READBACK_WAIT_W'(READBACK_WAIT - 1);

  always_comb begin
    read_pending_nxt = read_pending_r;
    read_addr_nxt = read_addr_r;
    if (read_serve) begin
      read_pending_nxt = 1'b0;
    end
    if (read_request && read_in_range) begin
      read_pending_nxt = 1'b1;
      read_addr_nxt = i_table_read.addr[ADDR_W-1:0];
    end
  end

  always_comb begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      ram_en[k]   = pattern_write || road_read[k];
      ram_addr[k] = pattern_write ? write_addr : i_road.road[k].id[ADDR_W-1:0];
    end
    if (read_serve) begin
      ram_en[0]   = 1'b1;
      ram_addr[0] = read_addr_r;
    end
  end

  for (genvar k = 0; k < ROADS_PER_CYCLE; k++) begin : g_copy
    eam_ram_1p #(
        .DEPTH(PATTERNS),
        .WIDTH(WORD_W),
        .LATENCY(2),
        .GROUP_ROWS(2)
    ) u_pattern (
        .i_clk(i_clk),
        .i_en(ram_en[k]),
        .i_we(pattern_write),
        .i_addr(ram_addr[k]),
        .i_wdata(i_table_write.data[WORD_W-1:0]),
        .o_rdata(ram_rdata[k])
    );
  end

  // The table ports are registered ahead of this stage, so a request seen here in reset was
  // made while the block was in reset, and it is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_wait_r <= '0;
      read_hold_r <= 1'b0;
      read_served_r <= 1'b0;
      read_done_r <= 1'b0;
      read_empty_r <= 1'b0;
    end else begin
      read_pending_r <= read_pending_nxt;
      read_wait_r <= read_wait_nxt;
      read_hold_r <= read_hold_nxt;
      read_served_r <= read_serve;
      read_done_r <= read_served_r;
      read_empty_r <= read_request && !read_in_range;
    end
  end

  always_ff @(posedge i_clk) begin
    read_addr_r <= read_addr_nxt;
  end

  // The data is zero unless valid, because the top ORs the readback of every table owner
  table_rdata_t table_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_rdata_r <= '0;
    end else begin
      table_rdata_r.valid <= read_done_r || read_empty_r;
      table_rdata_r.data  <= read_done_r ? LOADER_DATA_W'(ram_rdata[0]) : '0;
    end
  end

  assign o_table_rdata = table_rdata_r;
  assign o_road_hold   = read_hold_r;

  // ==========================================================================
  // HEAD ROW READS
  // ==========================================================================
  beat_meta_t request_r;  // in the pattern copies' request registers
  beat_meta_t fetch_r;
  beat_meta_t fetch_nxt;
  beat_meta_t [HEAD_DELAY:0] head_meta_r;
  word_t [HEAD_DELAY:0][ROADS_PER_CYCLE-1:0][LAYERS-1:0] head_word_r;
  head_read_t [LAYERS-1:0][1:0] head_read_r;
  head_row_t [LAYERS-1:0][1:0] head_row_r;

  always_comb begin
    fetch_nxt = '0;
    fetch_nxt.valid = i_accept;
    fetch_nxt.last = i_road.last;
    fetch_nxt.slot = i_road.slot;
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      fetch_nxt.road_valid[k] = road_read[k];
      fetch_nxt.road[k] = i_road.road[k].id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
      fetch_r <= '0;
      head_meta_r <= '0;
      head_read_r <= '0;
    end else begin
      request_r <= fetch_nxt;
      fetch_r <= request_r;
      head_meta_r[0] <= fetch_r;
      for (int d = 1; d <= HEAD_DELAY; d++) begin
        head_meta_r[d] <= head_meta_r[d-1];
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
          head_read_r[layer][k].valid <= fetch_r.road_valid[k];
          head_read_r[layer][k].slot  <= fetch_r.slot;
          head_read_r[layer][k].row   <= ram_rdata[k][layer*PATTERN_WORD_W+SS_W-SS_ROW_W+:SS_ROW_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        head_word_r[0][k][layer] <= ram_rdata[k][layer*PATTERN_WORD_W+:PATTERN_WORD_W];
      end
    end
    for (int d = 1; d <= HEAD_DELAY; d++) begin
      head_word_r[d] <= head_word_r[d-1];
    end
  end

  assign o_head_read = head_read_r;

  // Input register, because the row read and the stub sums did not fit one cycle
  always_ff @(posedge i_clk) begin
    head_row_r <= i_head_row;
  end

  // ==========================================================================
  // USABLE STUBS PER LAYER
  // ==========================================================================
  beat_meta_t meta_head;
  word_t [ROADS_PER_CYCLE-1:0][LAYERS-1:0] word_head;
  logic [LAYERS-1:0] usable;
  logic [2:0] majority;
  beat_meta_t sum_meta_r;
  head_row_t [ROADS_PER_CYCLE-1:0][LAYERS-1:0] sum_row_r;
  head_row_t [ROADS_PER_CYCLE-1:0][LAYERS-1:0] sum_row_nxt;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][SUM_W-1:0] sum_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][SUM_W-1:0] sum_nxt;
  logic [2:0] sum_majority_r;

  assign meta_head = head_meta_r[HEAD_DELAY];
  assign word_head = head_word_r[HEAD_DELAY];
  assign usable = ~i_snapshot[meta_head.slot].dead_layers
      & ~i_slot_status[meta_head.slot].invalid_layers;
  assign majority = i_snapshot[meta_head.slot].majority;

  always_comb begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [SS_PER_ROW-1:0] covered;
        covered = usable[layer] ? covered_entries(word_head[k][layer]) : '0;
        sum_nxt[k][layer] = '0;
        for (int entry = 0; entry < SS_PER_ROW; entry++) begin
          sum_row_nxt[k][layer][entry].head = head_row_r[layer][k][entry].head;
          sum_row_nxt[k][layer][entry].count =
              covered[entry] ? head_row_r[layer][k][entry].count : '0;
          sum_nxt[k][layer] += SUM_W'(sum_row_nxt[k][layer][entry].count);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_meta_r <= '0;
    end else begin
      sum_meta_r <= meta_head;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_row_r <= sum_row_nxt;
    sum_r <= sum_nxt;
    sum_majority_r <= majority;
  end

  // ==========================================================================
  // MISSING LAYERS AND PAIR PRODUCTS
  // ==========================================================================
  beat_meta_t pair_meta_r;
  head_row_t [ROADS_PER_CYCLE-1:0][LAYERS-1:0] pair_row_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] present_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] present_nxt;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][RADIX_W-1:0] radix_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][RADIX_W-1:0] radix_nxt;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][SAT_W-1:0] sat_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][SAT_W-1:0] sat_nxt;
  logic [ROADS_PER_CYCLE-1:0][LAYERS/2-1:0][SAT_W-1:0] pair_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS/2-1:0][SAT_W-1:0] pair_nxt;
  logic [ROADS_PER_CYCLE-1:0] unfittable_r;
  logic [ROADS_PER_CYCLE-1:0] unfittable_nxt;
  logic [ROADS_PER_CYCLE-1:0] left_out_r;
  logic [ROADS_PER_CYCLE-1:0] left_out_nxt;

  always_comb begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      int missing;
      missing = 0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        present_nxt[k][layer] = sum_r[k][layer] != '0;
        radix_nxt[k][layer] = sum_r[k][layer] > SUM_W'(FETCH_CAP) ? RADIX_W'(FETCH_CAP)
            : RADIX_W'(sum_r[k][layer]);
        if (!present_nxt[k][layer]) begin
          sat_nxt[k][layer] = SAT_W'(1);
          missing++;
        end else begin
          sat_nxt[k][layer] = sum_r[k][layer] > SUM_W'(SAT_MAX) ? SAT_MAX : SAT_W'(sum_r[k][layer]);
        end
      end
      unfittable_nxt[k] = missing >= 2;
      left_out_nxt[k]   = missing == 0 && sum_majority_r < 3'(LAYERS);
      for (int pair = 0; pair < LAYERS / 2; pair++) begin
        pair_nxt[k][pair] = sat_mul(sat_nxt[k][2*pair], sat_nxt[k][2*pair+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_meta_r <= '0;
    end else begin
      pair_meta_r <= sum_meta_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_row_r <= sum_row_r;
    present_r <= present_nxt;
    radix_r <= radix_nxt;
    sat_r <= sat_nxt;
    pair_r <= pair_nxt;
    unfittable_r <= unfittable_nxt;
    left_out_r <= left_out_nxt;
  end

  // ==========================================================================
  // PRODUCTS PER ROAD
  // ==========================================================================
  // The full combinations and the six left-out blocks are counted in parallel and registered
  // before their sum, because two saturated products, the sum and the cap compare did not fit
  // one cycle.
  beat_meta_t product_meta_r;
  head_row_t [ROADS_PER_CYCLE-1:0][LAYERS-1:0] product_row_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] product_present_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][RADIX_W-1:0] product_radix_r;
  logic [ROADS_PER_CYCLE-1:0] product_unfittable_r;
  logic [ROADS_PER_CYCLE-1:0][SAT_W-1:0] full_r;
  logic [ROADS_PER_CYCLE-1:0][SAT_W-1:0] full_nxt;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][SAT_W-1:0] others_r;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0][SAT_W-1:0] others_nxt;

  always_comb begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      full_nxt[k] = sat_mul(sat_mul(pair_r[k][0], pair_r[k][1]), pair_r[k][2]);
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [SAT_W-1:0] others;
        others = sat_r[k][layer^1];
        for (int pair = 0; pair < LAYERS / 2; pair++) begin
          if (pair != layer / 2) begin
            others = sat_mul(others, pair_r[k][pair]);
          end
        end
        others_nxt[k][layer] = left_out_r[k] ? others : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_meta_r <= '0;
    end else begin
      product_meta_r <= pair_meta_r;
    end
  end

  always_ff @(posedge i_clk) begin
    product_row_r <= pair_row_r;
    product_present_r <= present_r;
    product_radix_r <= radix_r;
    product_unfittable_r <= unfittable_r;
    full_r <= full_nxt;
    others_r <= others_nxt;
  end

  // ==========================================================================
  // COMBINATIONS PER ROAD
  // ==========================================================================
  counted_beat_t counted_r;
  counted_beat_t counted_nxt;

  always_comb begin
    counted_nxt = '0;
    counted_nxt.valid = product_meta_r.valid;
    counted_nxt.last = product_meta_r.last;
    counted_nxt.slot = product_meta_r.slot;
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      logic [7:0] total;
      total = 8'(full_r[k]);
      for (int layer = 0; layer < LAYERS; layer++) begin
        total += 8'(others_r[k][layer]);
      end
      counted_nxt.road[k].valid = product_meta_r.road_valid[k];
      counted_nxt.road[k].road = product_meta_r.road[k];
      counted_nxt.road[k].unfittable = product_unfittable_r[k];
      counted_nxt.road[k].truncated = !product_unfittable_r[k] && total > 8'(ROAD_COMB_CAP);
      counted_nxt.road[k].combs = product_unfittable_r[k] ? '0
          : total > 8'(ROAD_COMB_CAP) ? GRANT_W'(ROAD_COMB_CAP) : GRANT_W'(total);
      for (int layer = 0; layer < LAYERS; layer++) begin
        counted_nxt.road[k].layer[layer].present = product_present_r[k][layer];
        counted_nxt.road[k].layer[layer].radix = product_radix_r[k][layer];
        counted_nxt.road[k].layer[layer].row = product_row_r[k][layer];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r <= '0;
    end else begin
      counted_r <= counted_nxt;
    end
  end

  assign o_counted = counted_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_write_with_road :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) pattern_write |-> !(|road_read))
  else $error("pattern write while a road is read");

  a_one_readback :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_request |-> !read_pending_r)
  else $error("pattern readback while one is pending");

  a_readback_served :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_pending_r |-> ##[0:READBACK_WAIT] read_serve)
  else $error("pattern readback starved");

  a_readback_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_serve |-> ##READBACK_LATENCY table_rdata_r.valid)
  else $error("pattern readback data not in the output register after the copy's latency");

  a_hold_no_road :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) read_hold_r |=> !i_accept)
  else $error("road taken in a cycle held for a readback");

  a_hold_served :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_hold_r ##1 read_pending_r && !(pattern_write && write_addr != read_addr_r) |-> read_serve)
  else $error("readback not served in the road cycle freed by its hold");

  a_hold_after_wait :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_hold_r |-> read_pending_r && read_wait_r >= READBACK_WAIT_W'(READBACK_WAIT - 1))
  else $error("road port held without a readback that waited");

  a_unfittable_no_combs :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) counted_r.valid |-> (!counted_r.road[0].unfittable || counted_r.road[0].combs == '0) &&
      (!counted_r.road[1].unfittable || counted_r.road[1].combs == '0))
  else $error("unfittable road with combinations");
`endif

endmodule
