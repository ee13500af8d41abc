// Combination window of a lane: rows of one group each, written by running index, read by the merge.
module eam_comb_window
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_write,
    input  logic  [              INDEX_W-1:0] i_write_index,  // running index
    input  comb_t                             i_write_comb,
    input  logic  [                SLOTS-1:0] i_abort,
    input  logic  [INDEX_W-$clog2(LANES)-1:0] i_group,
    input  logic  [ $clog2(WINDOW_DEPTH)-1:0] i_read_row,     // i_group's row, for the RAMs
    output logic  [                LANES-1:0] o_row_valid,
    output slot_t [                LANES-1:0] o_row_slot,
    input  logic                              i_row_take,
    output comb_t [                LANES-1:0] o_take_comb,
    output logic  [                SLOTS-1:0] o_busy
);

  localparam int LANE_BITS = $clog2(LANES);
  localparam int GROUP_W = INDEX_W - LANE_BITS;
  localparam int ROW_W = $clog2(WINDOW_DEPTH);
  localparam int COMB_W = $bits(comb_t);

  if (WINDOW_DEPTH != 2 ** ROW_W || WINDOW_DEPTH >= 2 ** (GROUP_W - 1)) begin : g_depth_check
    $error("eam_comb_window: WINDOW_DEPTH must be a power of two well inside the group range");
  end

  logic [GROUP_W-1:0] write_group;
  logic [ROW_W-1:0] write_row;
  logic [LANE_BITS-1:0] write_position;
  logic [ROW_W-1:0] take_row;

  assign write_group = i_write_index[INDEX_W-1:LANE_BITS];
  assign write_row = write_group[ROW_W-1:0];
  assign write_position = i_write_index[LANE_BITS-1:0];
  assign take_row = i_group[ROW_W-1:0];

  // ==========================================================================
  // ENTRY STATE
  // ==========================================================================
  // Valid bits and slots stay in flops, so the merge's decision, the abort and busy never wait
  // on a RAM read
  logic  [WINDOW_DEPTH-1:0][LANES-1:0] valid_r;
  slot_t [WINDOW_DEPTH-1:0][LANES-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int row = 0; row < WINDOW_DEPTH; row++) begin
        for (int position = 0; position < LANES; position++) begin
          if (i_write && write_row == ROW_W'(row) && write_position == LANE_BITS'(position)) begin
            valid_r[row][position] <= 1'b1;
          end else if ((i_row_take && take_row == ROW_W'(row))
              || i_abort[slot_r[row][position]]) begin
            valid_r[row][position] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      slot_r[write_row][write_position] <= i_write_comb.slot;
    end
  end

  assign o_row_valid = valid_r[take_row];
  assign o_row_slot  = slot_r[take_row];

  // ==========================================================================
  // COMBINATION RAMS
  // ==========================================================================
  // One RAM per position, written by the lane and read at the row the merge takes. The data
  // comes in the next cycle.
  for (genvar position = 0; position < LANES; position++) begin : g_position
    logic write_enable;

    assign write_enable = i_write && write_position == LANE_BITS'(position);

    eam_ram_1r1w #(
        .DEPTH(WINDOW_DEPTH),
        .WIDTH(COMB_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_row_take),
        .i_raddr(i_read_row),
        .o_rdata(o_take_comb[position]),
        .i_we   (write_enable),
        .i_waddr(write_row),
        .i_wdata(i_write_comb)
    );
  end

  // ==========================================================================
  // BUSY
  // ==========================================================================
  always_comb begin
    o_busy = '0;
    for (int row = 0; row < WINDOW_DEPTH; row++) begin
      for (int position = 0; position < LANES; position++) begin
        if (valid_r[row][position]) begin
          o_busy[slot_r[row][position]] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Groups unwrapped from i_group's steps, so that a write can be told from an earlier write of
  // the same group a full wrap of the running index before
  logic [WINDOW_DEPTH-1:0][LANES-1:0][GROUP_W-1:0] group_r;  // group of the last write
  longint unsigned last_write[WINDOW_DEPTH][LANES];
  longint unsigned base_r;
  logic [GROUP_W-1:0] group_before_r;
  logic [GROUP_W-1:0] write_ahead;
  longint unsigned base;
  longint unsigned write_number;

  assign write_ahead = write_group - i_group;
  assign base = base_r + longint'(GROUP_W'(i_group - group_before_r));
  assign write_number = base + longint'(write_ahead) + 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= 0;
      group_before_r <= i_group;
      for (int row = 0; row < WINDOW_DEPTH; row++) begin
        for (int position = 0; position < LANES; position++) begin
          last_write[row][position] <= 0;
        end
      end
    end else begin
      base_r <= base;
      group_before_r <= i_group;
      if (i_write) begin
        last_write[write_row][write_position] <= write_number;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      group_r[write_row][write_position] <= write_group;
    end
  end

  // Shadow of the RAMs in flops, and the row that the last take should return
  comb_t [WINDOW_DEPTH-1:0][LANES-1:0] shadow_r;
  comb_t [LANES-1:0] shadow_take_r;
  logic [LANES-1:0] shadow_valid_r;

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      shadow_r[write_row][write_position] <= i_write_comb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      shadow_valid_r <= i_row_take ? valid_r[take_row] : '0;
    end
    shadow_take_r <= shadow_r[take_row];
  end

  a_write_in_window :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_write |-> write_ahead < GROUP_W'(WINDOW_DEPTH))
  else $error("group %0d written with the merge at group %0d", write_group, i_group);

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_write |-> !valid_r[write_row][write_position])
  else $error("row %0d position %0d written while full", write_row, write_position);

  a_write_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_write |-> write_number > last_write[write_row][write_position])
  else $error("group %0d position %0d written twice", write_group, write_position);

  a_write_not_aborted :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_write |-> !i_abort[i_write_comb.slot])
  else $error("combination of aborted slot %0d written", i_write_comb.slot);

  a_read_row :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_row_take && o_row_valid != '0 |-> i_read_row == take_row)
  else $error("row %0d taken with the RAMs reading row %0d", take_row, i_read_row);

  a_write_take_apart :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_write && i_row_take |-> write_row != take_row)
  else $error("row %0d written and taken in one cycle", write_row);

  for (genvar row = 0; row < WINDOW_DEPTH; row++) begin : g_assert_row
    for (genvar position = 0; position < LANES; position++) begin : g_assert_position
      a_entry_in_window :
      assert property (@(posedge i_clk) disable iff (!$sampled(
          i_rst_n
      )) valid_r[row][position] |-> group_r[row][position] - i_group < GROUP_W'(WINDOW_DEPTH))
      else
        $error(
            "row %0d position %0d holds group %0d, outside the window at %0d",
            row,
            position,
            group_r[row][position],
            i_group
        );

      a_entry_not_aborted :
      assert property (@(posedge i_clk) disable iff (!$sampled(
          i_rst_n
      )) valid_r[row][position] && i_abort[slot_r[row][position]] |=> !valid_r[row][position])
      else $error("row %0d position %0d kept an aborted combination", row, position);

      a_slot_copy :
      assert property (@(posedge i_clk) disable iff (!$sampled(
          i_rst_n
      )) valid_r[row][position] |-> slot_r[row][position] == shadow_r[row][position].slot)
      else $error("row %0d position %0d slot copy differs from its combination", row, position);
    end
  end

  for (genvar position = 0; position < LANES; position++) begin : g_assert_take
    a_take_data :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) shadow_valid_r[position] |-> o_take_comb[position] == shadow_take_r[position])
    else
      $error(
          "position %0d read road %0h index %0d, written road %0h index %0d",
          position,
          o_take_comb[position].road,
          o_take_comb[position].index,
          shadow_take_r[position].road,
          shadow_take_r[position].index
      );
  end
`endif

endmodule
