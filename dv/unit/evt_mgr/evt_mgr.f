+incdir+.
../../../rtl/eam_pkg.sv
../../../rtl/eam_evt_mgr_compare.sv
../../../rtl/eam_evt_mgr_layer.sv
../../../rtl/eam_evt_mgr_header.sv
../../../rtl/eam_evt_mgr_table.sv
../../../rtl/eam_evt_mgr_release.sv
../../../rtl/eam_evt_mgr.sv
../../../dv/unit/evt_mgr/tb_eam_evt_mgr.sv
