../../../rtl/eam_pkg.sv
../../../rtl/eam_comb_pkg.sv
../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1r1w.sv
../../../rtl/eam_comb_walk.sv
../../../rtl/eam_comb_window.sv
../../../rtl/eam_comb_lane.sv
tb_eam_comb_lane.sv
