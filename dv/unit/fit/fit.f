../../../rtl/eam_pkg.sv
../../../rtl/eam_table_readback.sv
../../../rtl/eam_fit_const.sv
../../../rtl/eam_fit.sv
../../../dv/unit/fit/tb_eam_fit.sv
