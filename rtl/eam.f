eam_pkg.sv
eam_link_rx_pkg.sv
eam_comb_pkg.sv
eam_dup_pkg.sv
eam_ram_pkg.sv
eam_ram_1p.sv
eam_ram_1r1w.sv
eam_clock_gate.sv
eam_link_rx_crc.sv
eam_link_rx_frame.sv
eam_link_rx_fifo.sv
eam_link_rx.sv
eam_ssid_map_cam.sv
eam_ssid_map_lane.sv
eam_ssid_map.sv
eam_data_org_fifo.sv
eam_data_org_lane.sv
eam_data_org_bcast.sv
eam_data_org.sv
eam_evt_mgr_compare.sv
eam_evt_mgr_layer.sv
eam_evt_mgr_header.sv
eam_evt_mgr_table.sv
eam_evt_mgr_release.sv
eam_evt_mgr.sv
eam_cfg_table_range.sv
eam_cfg_axil.sv
eam_cfg_loader.sv
eam_cfg_counters.sv
eam_cfg.sv
eam_am_bank_count.sv
eam_am_bank.sv
eam_road_enc_prefix.sv
eam_road_enc_count.sv
eam_road_enc_lane.sv
eam_road_enc.sv
eam_comb_count.sv
eam_comb_grant.sv
eam_comb_queue.sv
eam_comb_deal.sv
eam_comb_ends.sv
eam_comb_lane.sv
eam_comb_merge.sv
eam_comb_walk.sv
eam_comb_window.sv
eam_comb.sv
eam_table_readback.sv
eam_fit_const.sv
eam_fit.sv
eam_filter_const.sv
eam_filter.sv
eam_dup_resolve.sv
eam_dup_list.sv
eam_dup.sv
eam_out.sv
eam_top.sv
