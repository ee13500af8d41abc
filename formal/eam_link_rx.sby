# The link receiver with its token queue, with beats, header responses and aborts all free
# after the first cycle's reset. The proof is unbounded, by k-induction of depth 4.
[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 10
timeout 900

[engines]
proof: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang eam_pkg.sv eam_link_rx_pkg.sv eam_link_rx_crc.sv eam_link_rx_frame.sv eam_link_rx_fifo.sv eam_link_rx.sv eam_link_rx_formal.sv --top eam_link_rx_formal
prep -top eam_link_rx_formal

[files]
rtl/eam_pkg.sv
rtl/eam_link_rx_pkg.sv
rtl/eam_link_rx_crc.sv
rtl/eam_link_rx_frame.sv
rtl/eam_link_rx_fifo.sv
rtl/eam_link_rx.sv
formal/eam_link_rx_formal.sv
