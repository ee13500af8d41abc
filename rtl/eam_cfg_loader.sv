// Loader stream: gates beats on run and busy slots and turns them into table writes.
module eam_cfg_loader
  import eam_pkg::*;
#(
    parameter int PATTERNS = MAX_PATTERNS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_ld_tvalid,
    output logic                        o_ld_tready,
    input  logic         [LOADER_W-1:0] i_ld_tdata,
    input  logic                        i_run,
    input  logic         [   SLOTS-1:0] i_slot_busy,
    input  logic                        i_count_clear,
    input  logic                        i_hold,
    output table_write_t                o_table_write,
    output logic                        o_discard,
    output logic                        o_waiting,
    output logic         [        15:0] o_written
);

  loader_word_t beat;
  logic idle;
  logic take;
  logic in_range;

  logic write_r;
  logic discard_r;
  logic [3:0] target_r;
  logic [LOADER_ADDR_W-1:0] addr_r;
  logic [LOADER_DATA_W-1:0] data_r;
  logic [15:0] written_r;
  logic [15:0] written_nxt;

  // ==========================================================================
  // GATING
  // ==========================================================================
  localparam int TARGET_LSB = LOADER_W - 4;
  localparam int ADDR_LSB = LOADER_DATA_W;

  // Bits 123:120 sit between target and address and are ignored
  logic unused_gap;
  assign unused_gap = ^i_ld_tdata[TARGET_LSB-1:ADDR_LSB+LOADER_ADDR_W];
  assign beat = '{
          target: i_ld_tdata[TARGET_LSB+:4],
          addr: i_ld_tdata[ADDR_LSB+:LOADER_ADDR_W],
          data: i_ld_tdata[LOADER_DATA_W-1:0]
      };
  assign idle = (i_slot_busy == '0);

  // While run is set beats drain into the discard path, and only a hold stops them
  assign o_ld_tready = i_rst_n && (i_run || idle) && !i_hold;
  assign take = i_ld_tvalid && o_ld_tready;
  assign o_waiting = !i_run && !idle;

  eam_cfg_table_range #(
      .PATTERNS(PATTERNS)
  ) u_range (
      .i_target(beat.target),
      .i_addr(beat.addr),
      .o_in_range(in_range)
  );

  // ==========================================================================
  // TABLE WRITE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r   <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      write_r   <= take && !i_run && in_range;
      discard_r <= take && (i_run || !in_range);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      target_r <= beat.target;
      addr_r   <= beat.addr;
      data_r   <= beat.data;
    end
  end

  assign o_table_write = '{valid: write_r, target: target_r, addr: addr_r, data: data_r};
  assign o_discard = discard_r;

  // ==========================================================================
  // BEATS WRITTEN
  // ==========================================================================
  always_comb begin
    written_nxt = written_r;
    if (i_count_clear) begin
      written_nxt = '0;
    end else if (write_r) begin
      written_nxt = written_r + 16'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      written_r <= written_nxt;
    end
  end

  assign o_written = written_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Armed one cycle after reset, so no attempt starts on the reset edge
  logic check_armed_r;
  always_ff @(posedge i_clk) check_armed_r <= i_rst_n;

  a_write_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) write_r |-> $past(
      !i_run && i_slot_busy == '0
  ));

  a_write_or_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) !(write_r && discard_r));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ld_tready);

  a_ready_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      i_run && !i_hold |-> o_ld_tready);

  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      i_hold |-> !o_ld_tready);

  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      i_ld_tvalid && !o_ld_tready |=> i_ld_tvalid && $stable(
      i_ld_tdata
  ));
`endif

endmodule
