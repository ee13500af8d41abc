../../../rtl/eam_pkg.sv
../../../rtl/eam_table_readback.sv
../../../rtl/eam_fit_const.sv
../../../rtl/eam_fit.sv
../../../rtl/eam_filter_const.sv
../../../rtl/eam_filter.sv
../../../dv/tb/eam_tb_pkg.sv
../../../dv/tb/eam_tb_model_pkg.sv
../../../dv/unit/filter/tb_eam_filter.sv
