../../../rtl/eam_pkg.sv
../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1r1w.sv
../../../rtl/eam_clock_gate.sv
../../../rtl/eam_am_bank_count.sv
../../../rtl/eam_am_bank.sv
../../../dv/unit/road_enc/tb_eam_am_bank.sv
