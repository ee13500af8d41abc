# The proof is unbounded, by k-induction of depth 3. The cover of a reused slot takes 24 steps,
# because a slot is released only once its input has settled.
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 26
timeout 600

[engines]
smtbmc yices

[script]
read_slang eam_pkg.sv eam_evt_mgr_compare.sv eam_evt_mgr_layer.sv eam_evt_mgr_header.sv eam_evt_mgr_table.sv eam_evt_mgr_release.sv eam_evt_mgr.sv eam_evt_mgr_formal.sv --top eam_evt_mgr_formal
prep -top eam_evt_mgr_formal

[files]
rtl/eam_pkg.sv
rtl/eam_evt_mgr_compare.sv
rtl/eam_evt_mgr_layer.sv
rtl/eam_evt_mgr_header.sv
rtl/eam_evt_mgr_table.sv
rtl/eam_evt_mgr_release.sv
rtl/eam_evt_mgr.sv
formal/eam_evt_mgr_formal.sv
