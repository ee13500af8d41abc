// Binds the road encoder checker into the encoder of the top-level tests.
bind eam_road_enc eam_tb_road_enc_check #(
    .BANKS(BANKS),
    .PATTERNS_PER_BANK(PATTERNS_PER_BANK)
) u_road_enc_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_flags(i_flags),
    .i_flag_full(i_flag_full),
    .i_flag_slot(i_flag_slot),
    .i_release(o_release),
    .i_road(o_road),
    .i_road_valid(o_road_valid),
    .i_road_ready(i_road_ready),
    .i_report(o_report)
);
