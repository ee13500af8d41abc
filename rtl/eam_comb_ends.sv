// Road-order queue between the deal and the merge, in flops.
module eam_comb_order
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic         [  $clog2(LANES+2)-1:0] i_write_count,
    input  order_entry_t [              LANES:0] i_write,
    output logic         [$clog2(ORDER_DEPTH):0] o_free,
    output logic         [              LANES:0] o_valid,
    output order_entry_t [              LANES:0] o_window,
    input  logic         [  $clog2(LANES+2)-1:0] i_pop_count
);

  localparam int WINDOW = LANES + 1;
  localparam int COUNT_W = $clog2(LANES + 2);
  localparam int ADDR_W = $clog2(ORDER_DEPTH);

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  order_entry_t [ORDER_DEPTH-1:0] entry_r;
  logic [ADDR_W-1:0] write_r;
  logic [ADDR_W-1:0] read_r;
  logic [ADDR_W:0] stored_r;
  logic [ADDR_W:0] free_r;
  logic [COUNT_W-1:0] popped_r;

  // Write k of the cycle lands k entries past the write pointer
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
      logic [ADDR_W-1:0] offset;
      offset = ADDR_W'(entry) - write_r;
      if (offset < ADDR_W'(i_write_count)) begin
        entry_r[entry] <= i_write[offset[COUNT_W-1:0]];
      end
    end
  end

  // The pops come late in the cycle from the merge, so the free count takes them a cycle later
  // and the deal sees up to a window of entries less room for that cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r  <= '0;
      read_r   <= '0;
      stored_r <= '0;
      free_r   <= (ADDR_W + 1)'(ORDER_DEPTH);
      popped_r <= '0;
    end else begin
      write_r  <= write_r + ADDR_W'(i_write_count);
      read_r   <= read_r + ADDR_W'(i_pop_count);
      stored_r <= stored_r + (ADDR_W + 1)'(i_write_count) - (ADDR_W + 1)'(i_pop_count);
      free_r   <= free_r - (ADDR_W + 1)'(i_write_count) + (ADDR_W + 1)'(popped_r);
      popped_r <= i_pop_count;
    end
  end

  assign o_free = free_r;

  // ==========================================================================
  // WINDOW
  // ==========================================================================
  always_comb begin
    for (int k = 0; k < WINDOW; k++) begin
      o_valid[k]  = stored_r > (ADDR_W + 1)'(k);
      o_window[k] = entry_r[read_r+ADDR_W'(k)];
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ADDR_W + 1)'(i_write_count) <= free_r)
  else $error("road-order queue overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ADDR_W + 1)'(i_pop_count) <= stored_r)
  else $error("road-order queue popped past its head");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stored_r + free_r + (ADDR_W + 1)'(popped_r) == (ADDR_W + 1)'(ORDER_DEPTH))
  else $error("road-order queue count and free space disagree");

  a_write_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_write_count) <= WINDOW)
  else $error("more road-order writes than one cycle holds");

  a_pop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_pop_count) <= WINDOW)
  else $error("more road-order pops than the window shows");
`endif

endmodule
