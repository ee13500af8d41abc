+define+GATE_LEVEL
../tb/eam_tb_pkg.sv
../tb/eam_tb_probe_pkg.sv
../tb/eam_tb_model_pkg.sv
../tb/eam_tb_env_pkg.sv
../tb/eam_tb_tests_pkg.sv
../tb/eam_tb_sweep_pkg.sv
../tb/eam_tb_rate_pkg.sv
../tb/eam_tb_filter_pkg.sv
../tb/eam_tb_gate_pkg.sv
../tb/eam_tb_edge_pkg.sv
../tb/eam_tb_close_pkg.sv
../tb/eam_tb_reset_pkg.sv
../tb/eam_tb_if.sv
eam_gates_reset_check.sv
../tb/tb_eam_top.sv
../unit/ram/ram_macro_models.sv
