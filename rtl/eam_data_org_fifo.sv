// Broadcast FIFO of one layer, with its first entries held in flops.
module eam_data_org_fifo #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 14
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push,
    input  logic [      WIDTH-1:0] i_push_data,
    input  logic                   i_pop,
    output logic                   o_head_valid,
    output logic [      WIDTH-1:0] o_head_data,
    output logic [$clog2(DEPTH):0] o_count
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = ADDR_W + 1;
  localparam int BUFFER = 3;  // entries past the RAM, one read in flight plus two
  localparam int BUFFER_W = 2;

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic [ADDR_W-1:0] write_ptr_r;
  logic [ADDR_W-1:0] write_ptr_nxt;
  logic [ADDR_W-1:0] read_ptr_r;
  logic [ADDR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] ram_count_r;  // written and not yet read
  logic [COUNT_W-1:0] ram_count_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic in_flight_r;
  logic in_flight_nxt;
  logic [BUFFER_W-1:0] buffer_count_r;
  logic [BUFFER_W-1:0] buffer_count_nxt;
  logic [BUFFER-1:0][WIDTH-1:0] buffer_r;
  logic [BUFFER-1:0][WIDTH-1:0] buffer_nxt;

  logic read;
  logic [WIDTH-1:0] read_data;
  logic [BUFFER_W-1:0] kept;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  eam_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_re(read),
      .i_raddr(read_ptr_r),
      .o_rdata(read_data),
      .i_we(i_push),
      .i_waddr(write_ptr_r),
      .i_wdata(i_push_data)
  );

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  // A read is issued without looking at the pop, so the RAM address does not
  // wait for the consumer's decision. Three buffer entries keep one pop per
  // cycle going with a read in flight.
  always_comb begin
    read = ram_count_r != '0 && 3'(buffer_count_r) + 3'(in_flight_r) < 3'(BUFFER);
    kept = buffer_count_r - BUFFER_W'(i_pop);

    for (int entry = 0; entry < BUFFER; entry++) begin
      if (i_pop && entry < BUFFER - 1) begin
        buffer_nxt[entry] = buffer_r[entry+1];
      end else begin
        buffer_nxt[entry] = buffer_r[entry];
      end
    end
    if (in_flight_r) begin
      buffer_nxt[kept] = read_data;
    end

    buffer_count_nxt = kept + BUFFER_W'(in_flight_r);
    in_flight_nxt = read;
    write_ptr_nxt = write_ptr_r + ADDR_W'(i_push);
    read_ptr_nxt = read_ptr_r + ADDR_W'(read);
    ram_count_nxt = ram_count_r + COUNT_W'(i_push) - COUNT_W'(read);
    count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      ram_count_r <= '0;
      count_r <= '0;
      in_flight_r <= 1'b0;
      buffer_count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      ram_count_r <= ram_count_nxt;
      count_r <= count_nxt;
      in_flight_r <= in_flight_nxt;
      buffer_count_r <= buffer_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    buffer_r <= buffer_nxt;
  end

  assign o_head_valid = buffer_count_r != '0;
  assign o_head_data = buffer_r[0];
  assign o_count = count_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_pop_empty :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_pop |-> o_head_valid)
  else $error("pop of an empty FIFO");

  a_push_full :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_push |-> count_r < COUNT_W'(DEPTH))
  else $error("push into a full FIFO");

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 3'(buffer_count_r) + 3'(in_flight_r) <= 3'(BUFFER));

  a_count_sum :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) count_r == ram_count_r + COUNT_W'(in_flight_r) + COUNT_W'(buffer_count_r));
`endif

endmodule
