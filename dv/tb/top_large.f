-F ../../rtl/eam.f
-GBANKS=16
-GPATTERNS_PER_BANK=1024
-GLANES=4
-GCOMB_CAP=512
eam_tb_pkg.sv
eam_tb_probe_pkg.sv
eam_tb_model_pkg.sv
eam_tb_env_pkg.sv
eam_tb_tests_pkg.sv
eam_tb_sweep_pkg.sv
eam_tb_rate_pkg.sv
eam_tb_filter_pkg.sv
eam_tb_gate_pkg.sv
eam_tb_edge_pkg.sv
eam_tb_close_pkg.sv
eam_tb_reset_pkg.sv
eam_tb_if.sv
eam_tb_stream_monitor.sv
eam_tb_dup_monitor.sv
eam_tb_filter_monitor.sv
eam_tb_gate_monitor.sv
eam_tb_road_side_monitor.sv
eam_tb_road_enc_check.sv
eam_tb_road_enc_bind.sv
tb_eam_top.sv
