../../../rtl/eam_pkg.sv
../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1r1w.sv
../../../rtl/eam_out.sv
../../../dv/unit/out/tb_eam_out.sv
