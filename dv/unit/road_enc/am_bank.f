../../../rtl/eam_pkg.sv
../../../rtl/eam_am_bank.sv
../../../dv/unit/road_enc/tb_eam_am_bank.sv
