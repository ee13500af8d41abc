../../../rtl/eam_pkg.sv
../../../rtl/eam_link_rx_pkg.sv
../../../rtl/eam_link_rx_crc.sv
../../../rtl/eam_link_rx_frame.sv
../../../rtl/eam_link_rx_fifo.sv
../../../rtl/eam_link_rx.sv
../../../dv/unit/link_rx/link_rx_tb_pkg.sv
../../../dv/unit/link_rx/link_rx_tb_stim.sv
../../../dv/unit/link_rx/tb_eam_link_rx.sv
