# The proof is bounded at 26 cycles from reset, which covers two back-to-back events, the second
# one behind the first in the output FIFO. The instance has 2 banks of 32 patterns with 8 of the
# 64 flags free and a cap of 4 roads, so events below, at and past the cap are all reached.
[tasks]
proof
cover

[options]
proof: mode bmc
cover: mode cover
depth 26
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang eam_pkg.sv eam_road_enc_prefix.sv eam_road_enc_count.sv eam_road_enc_lane.sv eam_road_enc.sv eam_road_enc_formal.sv --top eam_road_enc_formal
prep -top eam_road_enc_formal

[files]
rtl/eam_pkg.sv
rtl/eam_road_enc_prefix.sv
rtl/eam_road_enc_count.sv
rtl/eam_road_enc_lane.sv
rtl/eam_road_enc.sv
formal/eam_road_enc_formal.sv
