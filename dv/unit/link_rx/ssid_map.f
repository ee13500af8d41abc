../../../rtl/eam_pkg.sv
../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1p.sv
../../../rtl/eam_ssid_map_cam.sv
../../../rtl/eam_ssid_map_lane.sv
../../../rtl/eam_ssid_map.sv
../../../dv/unit/link_rx/tb_eam_ssid_map.sv
