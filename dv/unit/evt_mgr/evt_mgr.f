+incdir+.
../../../rtl/eam_pkg.sv
../../../rtl/eam_evt_mgr.sv
../../../dv/unit/evt_mgr/tb_eam_evt_mgr.sv
