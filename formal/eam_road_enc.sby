# The instance has 2 banks of 32 patterns, the smallest the encoder takes, with all 64 flags
# free and a cap of 4 roads. The proof is bounded at 18 cycles from reset, which holds a whole
# event from its start to its report. A capped event with every flag set completes at step 15,
# and one whose output is held for 2 cycles at step 16. An event queued behind another one does
# not finish within the bound, so the cover runs to 26 cycles to reach one.
[tasks]
proof
cover

[options]
proof: mode bmc
cover: mode cover
proof: depth 18
cover: depth 26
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
