../../../rtl/eam_pkg.sv
../../../rtl/eam_road_enc_prefix.sv
../../../rtl/eam_road_enc_count.sv
../../../rtl/eam_road_enc_lane.sv
../../../rtl/eam_road_enc.sv
../../../dv/unit/road_enc/tb_eam_road_enc_env.sv
../../../dv/unit/road_enc/tb_eam_road_enc.sv
