../../../rtl/eam_pkg.sv
../../../rtl/eam_comb_pkg.sv
../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1p.sv
../../../rtl/eam_ram_1r1w.sv
../../../rtl/eam_comb_count.sv
../../../rtl/eam_comb_grant.sv
../../../rtl/eam_comb_queue.sv
../../../rtl/eam_comb_deal.sv
../../../rtl/eam_comb_ends.sv
../../../rtl/eam_comb_lane.sv
../../../rtl/eam_comb_merge.sv
../../../rtl/eam_comb_walk.sv
../../../rtl/eam_comb_window.sv
../../../rtl/eam_comb.sv
../../../dv/unit/comb/tb_eam_comb_pkg.sv
../../../dv/unit/comb/tb_eam_comb.sv
