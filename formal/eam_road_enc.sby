# Two instances of 2 banks of 32 patterns, the smallest the encoder takes, with a cap of 4 roads.
#
# proof: all 64 flags free, bounded at 16 cycles from reset. A capped event with every flag set
# completes at step 15, so the bound holds one whole event from its start to its report.
#
# queued: only flags 0, 7, 8 and 15 of each group of 16 can be set, 8 in each bank, bounded at
# 28 cycles. A capped event with every free flag set, queued behind another capped event,
# completes at step 25, and at step 27 when its output is held for 2 cycles. With all 64 flags
# free each cycle past 16 costs more than a minute of solver time.
#
# Each cover task runs to the depth of its proof, so it fails if a longer pipeline moves the
# event that the bound must hold past it.
[tasks]
queued
proof
cover
queued_cover

[options]
proof: mode bmc
proof: depth 16
cover: mode cover
cover: depth 16
queued: mode bmc
queued: depth 28
queued_cover: mode cover
queued_cover: depth 28
timeout 900

[engines]
smtbmc bitwuzla

[script]
proof: read_slang eam_pkg.sv eam_road_enc_prefix.sv eam_road_enc_count.sv eam_road_enc_lane.sv eam_road_enc.sv eam_road_enc_formal.sv --top eam_road_enc_formal
cover: read_slang eam_pkg.sv eam_road_enc_prefix.sv eam_road_enc_count.sv eam_road_enc_lane.sv eam_road_enc.sv eam_road_enc_formal.sv --top eam_road_enc_formal
queued: read_slang -G FREE_FLAGS=32'h81818181 eam_pkg.sv eam_road_enc_prefix.sv eam_road_enc_count.sv eam_road_enc_lane.sv eam_road_enc.sv eam_road_enc_formal.sv --top eam_road_enc_formal
queued_cover: read_slang -G FREE_FLAGS=32'h81818181 eam_pkg.sv eam_road_enc_prefix.sv eam_road_enc_count.sv eam_road_enc_lane.sv eam_road_enc.sv eam_road_enc_formal.sv --top eam_road_enc_formal
prep -top eam_road_enc_formal
cover: chformal -cover -remove eam_road_enc_formal/c_behind_*

[files]
rtl/eam_pkg.sv
rtl/eam_road_enc_prefix.sv
rtl/eam_road_enc_count.sv
rtl/eam_road_enc_lane.sv
rtl/eam_road_enc.sv
formal/eam_road_enc_formal.sv
