../../../rtl/eam_pkg.sv
../../../rtl/eam_ram_pkg.sv
../../../rtl/eam_ram_1r1w.sv
../../../rtl/eam_data_org_fifo.sv
../../../rtl/eam_data_org_lane.sv
../../../rtl/eam_data_org_bcast.sv
../../../rtl/eam_data_org.sv
../../../dv/unit/data_org/tb_eam_data_org.sv
