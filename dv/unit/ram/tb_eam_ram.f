../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1p.sv
../../../rtl/eam_ram_1r1w.sv
tb_eam_ram.sv
