../../../rtl/eam_pkg.sv
../../../rtl/eam_cfg_table_range.sv
../../../rtl/eam_cfg_axil.sv
../../../rtl/eam_cfg_loader.sv
../../../rtl/eam_cfg_counters.sv
../../../rtl/eam_cfg.sv
../../../dv/unit/cfg/tb_eam_cfg.sv
