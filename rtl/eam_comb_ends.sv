// Queue of event ends between the deal and the merge, in flops.
module eam_comb_ends
  import eam_pkg::*;
  import eam_comb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_write,
    input  end_entry_t                       i_write_entry,
    output logic       [$clog2(END_DEPTH):0] o_free,
    output logic                             o_valid,
    output end_entry_t                       o_head,
    input  logic                             i_pop
);

  localparam int ADDR_W = $clog2(END_DEPTH);

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  end_entry_t [END_DEPTH-1:0] entry_r;
  logic [ADDR_W-1:0] write_r;
  logic [ADDR_W-1:0] read_r;
  logic [ADDR_W:0] stored_r;
  logic [ADDR_W:0] free_r;
  logic popped_r;

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      entry_r[write_r] <= i_write_entry;
    end
  end

  // The pop comes late in the cycle from the merge, so the free count takes it a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r  <= '0;
      read_r   <= '0;
      stored_r <= '0;
      free_r   <= (ADDR_W + 1)'(END_DEPTH);
      popped_r <= 1'b0;
    end else begin
      write_r  <= write_r + ADDR_W'(i_write);
      read_r   <= read_r + ADDR_W'(i_pop);
      stored_r <= stored_r + (ADDR_W + 1)'(i_write) - (ADDR_W + 1)'(i_pop);
      free_r   <= free_r - (ADDR_W + 1)'(i_write) + (ADDR_W + 1)'(popped_r);
      popped_r <= i_pop;
    end
  end

  assign o_free  = free_r;
  assign o_valid = stored_r != '0;
  assign o_head  = entry_r[read_r];

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_write |-> free_r != '0)
  else $error("event end queue overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_pop |-> stored_r != '0)
  else $error("event end queue popped while empty");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) stored_r + free_r + (ADDR_W + 1)'(popped_r) == (ADDR_W + 1)'(END_DEPTH))
  else $error("event end queue count and free space disagree");
`endif

endmodule
