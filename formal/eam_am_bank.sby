# A bank with reset, test mode, beats and their bank enables, match ends, loader writes,
# release, count sweeps and reads all free after the first cycle's reset.
#
# proof: 16 patterns, one gate group. groups: 128 patterns, two gate groups, so that a loader
# write into one group is seen beside the other's closed gate. Both are unbounded, by
# k-induction of depth 6.
#
# cover shows every gate opening for a change and all of them closed with a pattern loaded and
# a road flagged. groups_cover shows a loader write into the second group while the first
# group's gate stays closed. It leaves out the covers that need a whole event, which cover
# reaches, because at 128 patterns they cost minutes of solver time.
[tasks]
groups
proof
cover
groups_cover

[options]
proof: mode prove
proof: depth 6
groups: mode prove
groups: depth 6
cover: mode cover
cover: depth 12
groups_cover: mode cover
groups_cover: depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
proof: read_slang eam_pkg.sv eam_ram_pkg.sv eam_ram_1r1w.sv eam_clock_gate.sv eam_am_bank_count.sv eam_am_bank.sv eam_am_bank_formal.sv --top eam_am_bank_formal
cover: read_slang eam_pkg.sv eam_ram_pkg.sv eam_ram_1r1w.sv eam_clock_gate.sv eam_am_bank_count.sv eam_am_bank.sv eam_am_bank_formal.sv --top eam_am_bank_formal
groups: read_slang -G PATTERNS=128 eam_pkg.sv eam_ram_pkg.sv eam_ram_1r1w.sv eam_clock_gate.sv eam_am_bank_count.sv eam_am_bank.sv eam_am_bank_formal.sv --top eam_am_bank_formal
groups_cover: read_slang -G PATTERNS=128 eam_pkg.sv eam_ram_pkg.sv eam_ram_1r1w.sv eam_clock_gate.sv eam_am_bank_count.sv eam_am_bank.sv eam_am_bank_formal.sv --top eam_am_bank_formal
prep -top eam_am_bank_formal
groups_cover: chformal -cover -remove eam_am_bank_formal/c_latch_set eam_am_bank_formal/c_road eam_am_bank_formal/c_scan_take eam_am_bank_formal/c_all_closed

[files]
rtl/eam_pkg.sv
rtl/eam_ram_pkg.sv
rtl/eam_ram_1r1w.sv
formal/eam_clock_gate.sv
rtl/eam_am_bank_count.sv
rtl/eam_am_bank.sv
formal/eam_am_bank_formal.sv
