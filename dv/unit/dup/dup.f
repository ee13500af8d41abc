../../../rtl/eam_pkg.sv
../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1r1w.sv
../../../rtl/eam_dup_pkg.sv
../../../rtl/eam_dup_resolve.sv
../../../rtl/eam_dup_list.sv
../../../rtl/eam_dup.sv
../../../dv/unit/dup/tb_eam_dup.sv
