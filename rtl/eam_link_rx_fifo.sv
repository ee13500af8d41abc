// Token queue of a layer link: one entry, one push and one pop per cycle.
module eam_link_rx_fifo
  import eam_pkg::*;
  import eam_link_rx_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_push,
    input  token_entry_t i_push_entry,
    output link_token_t  o_token
);

  // The link pushes at most one token per cycle and the entry is popped in the cycle after its
  // push, so one entry holds the stream at any input. The pop does not wait for ssid_map, which
  // takes a token every cycle.

  token_entry_t entry_r;
  logic held_r;  // entries held, 0 or 1
  link_token_t token_r;
  logic pop;

  assign pop = held_r;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r <= i_push_entry;
    end
  end

  // ==========================================================================
  // OCCUPANCY AND OUTPUT
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= 1'b0;
      token_r <= '0;
    end else begin
      held_r <= i_push;
      token_r.valid <= pop;
      if (pop) begin
        token_r.kind <= entry_r.kind;
        token_r.ends <= entry_r.ends;
        token_r.slot <= entry_r.slot;
        token_r.stub <= entry_r.stub;
      end
    end
  end

  assign o_token = token_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 32'(held_r) - 32'(pop) + 32'(i_push) <= TOKEN_QUEUE_DEPTH)
  else $error("link token queue overflow");

  // Each token leaves two cycles after its push, unchanged, and no other token leaves
  a_token_delay :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_push |=> ##1 o_token.valid &&
      token_entry_t'({o_token.kind, o_token.ends, o_token.slot, o_token.stub}) == $past(
      i_push_entry, 2
  ));

  a_token_pushed :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !i_push |=> ##1 !o_token.valid);
`endif

endmodule
