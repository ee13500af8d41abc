// Token queue of a layer link: up to three pushes and one pop per cycle.
module eam_link_rx_fifo
  import eam_pkg::*;
  import eam_link_rx_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic         [$clog2(TOKEN_PUSHES+1)-1:0] i_push_count,
    input  token_entry_t [          TOKEN_PUSHES-1:0] i_push,
    output link_token_t                               o_token
);

  localparam int PTR_W = $clog2(TOKEN_FIFO_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int PUSH_W = $clog2(TOKEN_PUSHES + 1);

  // The queue covers the extra tokens of headers that enter a slot while the layer is
  // still in another one. A layer enters each of the eight slots at most once per slot
  // lifetime, and a slot lives far longer than the queue takes to drain.

  token_entry_t [TOKEN_FIFO_DEPTH-1:0] entry_r;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  link_token_t token_r;
  logic pop;

  assign pop = count_r != '0;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    for (int push = 0; push < TOKEN_PUSHES; push++) begin
      if (PUSH_W'(push) < i_push_count) begin
        entry_r[write_ptr_r+PTR_W'(push)] <= i_push[push];
      end
    end
  end

  // ==========================================================================
  // POINTERS AND OUTPUT
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      token_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(i_push_count);
      read_ptr_r <= read_ptr_r + PTR_W'(pop);
      count_r <= count_r + COUNT_W'(i_push_count) - COUNT_W'(pop);
      token_r.valid <= pop;
      if (pop) begin
        token_r.kind <= entry_r[read_ptr_r].kind;
        token_r.slot <= entry_r[read_ptr_r].slot;
        token_r.stub <= entry_r[read_ptr_r].stub;
      end
    end
  end

  assign o_token = token_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) - 32'(pop) + 32'(i_push_count) <= TOKEN_FIFO_DEPTH)
  else $error("link token queue overflow");

  a_push_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_push_count) <= TOKEN_PUSHES);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= TOKEN_FIFO_DEPTH);
`endif

endmodule
