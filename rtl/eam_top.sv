// Etsch-AM top level: six stub links to fitted tracks at a fixed latency.
module eam_top
  import eam_pkg::*;
#(
    parameter int BANKS = 16,
    parameter int PATTERNS_PER_BANK = 1024,
    parameter int LANES = 4,
    parameter int COMB_CAP = 512
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_test_mode,     // every clock gate open
    // Stub streams, one per layer
    input  logic [       LAYERS-1:0]             i_stub_tvalid,
    output logic [       LAYERS-1:0]             o_stub_tready,
    input  logic [       LAYERS-1:0][STUB_W-1:0] i_stub_tdata,
    input  logic [       LAYERS-1:0][       1:0] i_stub_tuser,
    input  logic [       LAYERS-1:0]             i_stub_tlast,
    // Track stream
    output logic                                 o_trk_tvalid,
    input  logic                                 i_trk_tready,
    output logic [             63:0]             o_trk_tdata,
    output logic [              1:0]             o_trk_tuser,
    output logic                                 o_trk_tlast,
    // Loader stream
    input  logic                                 i_ld_tvalid,
    output logic                                 o_ld_tready,
    input  logic [     LOADER_W-1:0]             i_ld_tdata,
    input  logic                                 i_ld_tlast,
    // AXI4-Lite control
    input  logic                                 i_axil_awvalid,
    output logic                                 o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0]             i_axil_awaddr,
    input  logic [              2:0]             i_axil_awprot,
    input  logic                                 i_axil_wvalid,
    output logic                                 o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0]             i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0]             i_axil_wstrb,
    output logic                                 o_axil_bvalid,
    input  logic                                 i_axil_bready,
    output logic [              1:0]             o_axil_bresp,
    input  logic                                 i_axil_arvalid,
    output logic                                 o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0]             i_axil_araddr,
    input  logic [              2:0]             i_axil_arprot,
    output logic                                 o_axil_rvalid,
    input  logic                                 i_axil_rready,
    output logic [  AXIL_DATA_W-1:0]             o_axil_rdata,
    output logic [              1:0]             o_axil_rresp
);

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int REPORTERS = LAYERS + 3;
  localparam int REP_ENC = LAYERS;
  localparam int REP_COMB = LAYERS + 1;
  localparam int REP_DUP = LAYERS + 2;
  localparam int INDEX_W = $clog2(PATTERNS_PER_BANK);
  localparam int BANK_W = ROAD_ID_W - INDEX_W;

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  snapshot_t active_cfg;
  logic run;
  logic flush;
  table_write_t table_write;
  table_read_t table_read;
  table_rdata_t map_rdata;
  table_rdata_t pattern_rdata;
  table_rdata_t const_rdata;
  table_rdata_t filter_rdata;

  hdr_req_t [LAYERS-1:0] hdr_req;
  hdr_rsp_t [LAYERS-1:0] hdr_rsp;
  layer_close_t [LAYERS-1:0] layer_close;
  logic [LAYERS-1:0] layer_abort;
  link_token_t [LAYERS-1:0] link_token;
  ss_token_t [LAYERS-1:0] ss_token;

  snapshot_t [SLOTS-1:0] snapshot;
  slot_status_t [SLOTS-1:0] slot_status;
  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] input_closed;
  logic [SLOTS-1:0] input_settled;
  logic [SLOTS-1:0][LAYERS-1:0] joined;
  logic [SLOTS-1:0] abort_enc;
  logic [SLOTS-1:0] abort_comb;
  logic [SLOTS-1:0] abort_dup;
  logic [SLOTS-1:0] flushed;
  logic [SLOTS-1:0] due;
  stage_report_t [REPORTERS-1:0] report;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic out_start_valid;
  logic [SLOT_W-1:0] out_start_slot;
  logic out_close_valid;
  logic [SLOT_W-1:0] out_close_slot;

  bcast_t [LAYERS-1:0] bcast;
  match_end_t match_end;
  head_read_t [LAYERS-1:0][1:0] head_read;
  head_row_t [LAYERS-1:0][1:0] head_row;
  stub_read_t [LAYERS-1:0][LANES-1:0] stub_read;
  stub_entry_t [LAYERS-1:0][LANES-1:0] stub_entry;

  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0] flags;
  logic [BANKS-1:0] flag_full;
  logic [BANKS-1:0][SLOT_W-1:0] flag_slot;
  logic flag_release;
  logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][$clog2(PATTERNS_PER_BANK)-1:0] mask_addr;
  logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][LAYERS-1:0] mask_data;

  logic count_sweep;
  logic [BANKS-1:0] sweep_busy;
  logic [BANKS-1:0] copy_hold;
  logic [BANKS-1:0] not_scanned;
  logic count_read;
  logic [ROAD_ID_W-1:0] count_addr;
  logic [BANKS-1:0] bank_read_r;
  logic [INDEX_W-1:0] bank_addr_r;
  logic [BANKS-1:0] count_valid;
  logic [BANKS-1:0][USAGE_COUNT_W-1:0] count_data;
  logic [USAGE_COUNT_W-1:0] count_answer;
  logic count_valid_r;
  logic [USAGE_COUNT_W-1:0] count_data_r;

  road_beat_t road;
  logic road_valid;
  logic road_ready;
  comb_beat_t [LANES-1:0] comb;
  logic comb_ready;
  logic [FIT_SETS-1:0][FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] coef;
  logic [FIT_SETS-1:0][FIT_ROWS-1:0][OFFSET_W-1:0] offset;
  logic [FIT_SETS-1:0] fit_kind;
  filter_set_t [FIT_SETS-1:0] filter_set;
  logic [LANES-1:0] veto;
  track_beat_t [LANES-1:0] fitted;
  track_beat_t kept;
  logic kept_ready;
  logic discard_valid;
  logic [SLOT_W-1:0] discard_slot;

  layer_strobes_t [LAYERS-1:0] link_strobe;
  layer_strobes_t [LAYERS-1:0] map_strobe;
  layer_strobes_t [LAYERS-1:0] org_strobe;
  layer_strobes_t [LAYERS-1:0] mgr_strobe;
  logic [EV_STROBES-1:0] mgr_event_strobe;
  logic [REFUSALS_W-1:0] mgr_refused_count;
  logic [EV_STROBES-1:0] enc_event_strobe;
  logic [EV_STROBES-1:0] comb_event_strobe;
  logic [EV_STROBES-1:0] dup_event_strobe;
  logic [EV_STROBES-1:0] out_event_strobe;
  logic [HWM_COUNT-1:0][15:0] hwm;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  // cfg merges the read data and strobes of their owners in its first stage
  eam_cfg #(
      .BANKS(BANKS),
      .PATTERNS_PER_BANK(PATTERNS_PER_BANK),
      .LANES(LANES),
      .COMB_CAP(COMB_CAP)
  ) u_cfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(i_axil_awprot),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(o_axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(o_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arprot(i_axil_arprot),
      .o_axil_rvalid(o_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .i_ld_tvalid(i_ld_tvalid),
      .o_ld_tready(o_ld_tready),
      .i_ld_tdata(i_ld_tdata),
      .i_ld_tlast(i_ld_tlast),
      .o_active(active_cfg),
      .o_run(run),
      .o_flush(flush),
      .o_count_sweep(count_sweep),
      .i_sweep_busy(sweep_busy[0]),
      .i_copy_hold(copy_hold[0]),
      .i_scan_frozen(not_scanned[0]),
      .o_count_read(count_read),
      .o_count_addr(count_addr),
      .i_count_valid(count_valid_r),
      .i_count_data(count_data_r),
      .o_table_write(table_write),
      .o_table_read(table_read),
      .i_table_rdata({filter_rdata, const_rdata, pattern_rdata, map_rdata}),
      .i_slot_busy(slot_busy),
      .i_slot_status(slot_status),
      .i_layer_strobe({mgr_strobe, org_strobe, map_strobe, link_strobe}),
      .i_event_strobe({
        out_event_strobe, dup_event_strobe, comb_event_strobe, enc_event_strobe, mgr_event_strobe
      }),
      .i_refused_count(mgr_refused_count),
      .i_hwm(hwm),
      .i_veto(veto)
  );

  eam_evt_mgr #(
      .BANKS(BANKS)
  ) u_evt_mgr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_active(active_cfg),
      .i_run(run),
      .i_flush(flush),
      .i_hdr_req(hdr_req),
      .o_hdr_rsp(hdr_rsp),
      .i_close(layer_close),
      .o_layer_abort(layer_abort),
      .i_report(report),
      .i_release_valid(release_valid),
      .i_release_slot(release_slot),
      .i_out_start_valid(out_start_valid),
      .i_out_start_slot(out_start_slot),
      .i_out_close_valid(out_close_valid),
      .i_out_close_slot(out_close_slot),
      .o_snapshot(snapshot),
      .o_slot_status(slot_status),
      .o_slot_busy(slot_busy),
      .o_input_closed(input_closed),
      .o_input_settled(input_settled),
      .o_joined(joined),
      .o_abort_enc(abort_enc),
      .o_abort_comb(abort_comb),
      .o_abort_dup(abort_dup),
      .o_flushed(flushed),
      .o_due(due),
      .o_layer_strobe(mgr_strobe),
      .o_event_strobe(mgr_event_strobe),
      .o_refused_count(mgr_refused_count),
      .o_hwm_slots(hwm[HWM_SLOTS-EV_STROBES]),
      .o_hwm_latency(hwm[HWM_LATENCY-EV_STROBES])
  );

  // ==========================================================================
  // INPUT PATH
  // ==========================================================================
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_link
    eam_link_rx u_link_rx (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_tvalid(i_stub_tvalid[layer]),
        .o_tready(o_stub_tready[layer]),
        .i_tdata(i_stub_tdata[layer]),
        .i_tuser(i_stub_tuser[layer]),
        .i_tlast(i_stub_tlast[layer]),
        .o_hdr_req(hdr_req[layer]),
        .i_hdr_rsp(hdr_rsp[layer]),
        .o_close(layer_close[layer]),
        .i_abort(layer_abort[layer]),
        .o_token(link_token[layer]),
        .o_strobe(link_strobe[layer])
    );
  end

  eam_ssid_map u_ssid_map (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_token(link_token),
      .o_token(ss_token),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(map_rdata),
      .o_strobe(map_strobe)
  );

  eam_data_org #(
      .LANES(LANES)
  ) u_data_org (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_token(ss_token),
      .i_snapshot(snapshot),
      .i_slot_status(slot_status),
      .i_slot_busy(slot_busy),
      .i_input_closed(input_closed),
      .i_joined(joined),
      .i_abort(abort_enc),
      .o_bcast(bcast),
      .o_match_end(match_end),
      .i_flags_full(copy_hold[0]),
      .i_head_read(head_read),
      .o_head_row(head_row),
      .i_stub_read(stub_read),
      .o_stub(stub_entry),
      .o_report(report[LAYERS-1:0]),
      .o_strobe(org_strobe),
      .o_hwm_fifo(hwm[HWM_FIFO-EV_STROBES])
  );

  // ==========================================================================
  // MATCH AND ROADS
  // ==========================================================================
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    eam_am_bank #(
        .BANK_INDEX(bank),
        .PATTERNS  (PATTERNS_PER_BANK)
    ) u_am_bank (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_test_mode(i_test_mode),
        .i_bcast(bcast),
        .i_match_end(match_end),
        .i_table_write(table_write),
        .o_flags(flags[bank]),
        .o_flag_full(flag_full[bank]),
        .o_flag_slot(flag_slot[bank]),
        .i_release(flag_release),
        .i_mask_addr(mask_addr[bank]),
        .o_mask(mask_data[bank]),
        .i_count_sweep(count_sweep),
        .o_sweep_busy(sweep_busy[bank]),
        .o_copy_hold(copy_hold[bank]),
        .i_count_read(bank_read_r[bank]),
        .i_count_addr(bank_addr_r),
        .o_count_valid(count_valid[bank]),
        .o_count_data(count_data[bank]),
        .o_not_scanned(not_scanned[bank])
    );
  end

  // Usage count reads go to the bank of the address, and the one answer comes back
  always_comb begin
    count_answer = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (count_valid[bank]) begin
        count_answer = count_answer | count_data[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_read_r   <= '0;
      count_valid_r <= 1'b0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_read_r[bank] <= count_read && count_addr[INDEX_W+:BANK_W] == BANK_W'(bank);
      end
      count_valid_r <= |count_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_addr_r  <= count_addr[INDEX_W-1:0];
    count_data_r <= count_answer;
  end

  eam_road_enc #(
      .BANKS(BANKS),
      .PATTERNS_PER_BANK(PATTERNS_PER_BANK)
  ) u_road_enc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flags(flags),
      .i_flag_full(flag_full[0]),
      .i_flag_slot(flag_slot[0]),
      .o_release(flag_release),
      .o_mask_addr(mask_addr),
      .i_mask(mask_data),
      .i_abort(abort_enc),
      .o_road(road),
      .o_road_valid(road_valid),
      .i_road_ready(road_ready),
      .o_report(report[REP_ENC]),
      .o_event_strobe(enc_event_strobe),
      .o_hwm_roads(hwm[HWM_ROADS-EV_STROBES])
  );

  // ==========================================================================
  // COMBINATIONS, FITS, DUPLICATES, OUTPUT
  // ==========================================================================
  eam_comb #(
      .LANES(LANES),
      .COMB_CAP(COMB_CAP),
      .PATTERNS(PATTERNS)
  ) u_comb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_road(road),
      .i_road_valid(road_valid),
      .o_road_ready(road_ready),
      .i_snapshot(snapshot),
      .i_slot_status(slot_status),
      .i_abort(abort_comb),
      .o_head_read(head_read),
      .i_head_row(head_row),
      .o_stub_read(stub_read),
      .i_stub(stub_entry),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(pattern_rdata),
      .o_comb(comb),
      .i_comb_ready(comb_ready),
      .o_report(report[REP_COMB]),
      .o_event_strobe(comb_event_strobe),
      .o_hwm_combs(hwm[HWM_COMBS-EV_STROBES])
  );

  eam_fit_const u_fit_const (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(const_rdata),
      .o_coef(coef),
      .o_offset(offset),
      .o_kind(fit_kind)
  );

  eam_filter_const u_filter_const (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(filter_rdata),
      .o_set(filter_set)
  );

  // Each filter takes its fitter's combination and vetoes at the fitter's cut
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fit
    eam_filter u_filter (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_comb(comb[lane]),
        .i_set(filter_set),
        .i_snapshot(snapshot),
        .o_veto(veto[lane])
    );

    eam_fit u_fit (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_comb(comb[lane]),
        .i_coef(coef),
        .i_offset(offset),
        .i_kind(fit_kind),
        .i_snapshot(snapshot),
        .i_veto(veto[lane]),
        .o_track(fitted[lane])
    );
  end

  eam_dup #(
      .LANES(LANES)
  ) u_dup (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_track(fitted),
      .o_comb_ready(comb_ready),
      .i_snapshot(snapshot),
      .i_abort(abort_dup),
      .o_track(kept),
      .i_track_ready(kept_ready),
      .i_discard_valid(discard_valid),
      .i_discard_slot(discard_slot),
      .o_report(report[REP_DUP]),
      .o_event_strobe(dup_event_strobe)
  );

  eam_out u_out (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_track(kept),
      .o_track_ready(kept_ready),
      .i_slot_status(slot_status),
      .i_due(due),
      .i_input_closed(input_closed),
      .i_input_settled(input_settled),
      .i_flush(flush),
      .i_flushed(flushed),
      .o_release_valid(release_valid),
      .o_release_slot(release_slot),
      .o_start_valid(out_start_valid),
      .o_start_slot(out_start_slot),
      .o_close_valid(out_close_valid),
      .o_close_slot(out_close_slot),
      .o_discard_valid(discard_valid),
      .o_discard_slot(discard_slot),
      .o_tvalid(o_trk_tvalid),
      .i_tready(i_trk_tready),
      .o_tdata(o_trk_tdata),
      .o_tuser(o_trk_tuser),
      .o_tlast(o_trk_tlast),
      .o_event_strobe(out_event_strobe)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Banks take, skip and sweep in lockstep, so bank 0's hold and skips stand for all of them
  for (genvar bank = 1; bank < BANKS; bank++) begin : g_bank_lockstep
    a_banks_skip_together :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) not_scanned[bank] == not_scanned[0]);

    a_banks_hold_together :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) copy_hold[bank] == copy_hold[0] && sweep_busy[bank] == sweep_busy[0]);
  end
`endif

endmodule
