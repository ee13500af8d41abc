eam_pkg.sv
eam_ram_1p.sv
eam_ram_1r1w.sv
eam_link_rx.sv
eam_ssid_map.sv
eam_data_org.sv
eam_evt_mgr.sv
eam_cfg.sv
eam_am_bank.sv
eam_road_enc.sv
eam_comb.sv
eam_fit_const.sv
eam_fit.sv
eam_dup.sv
eam_out.sv
eam_top.sv
