// Window cover binding

bind sqb_hdr_window sqb_hdr_window_cov u_window_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (cfg.start),
    .width           (cfg.frame.width),
    .row_mirror      (s2_valid && s2_emit),
    .top_is_bottom   (s2_top_is_bottom),
    .top_is_middle   (s2_top_is_middle),
    .bottom_is_middle(s2_bottom_is_middle),
    .bottom_is_top   (s2_bottom_is_top),
    .column_mirror   (s4_valid && s4_emit),
    .left_is_newest  (s4_left_is_newest),
    .left_is_centre  (s4_left_is_centre),
    .right_is_centre (s4_right_is_centre),
    .right_is_oldest (s4_right_is_oldest),
    .reuse_write     (in_write && in_y >= COMPARE_W'(LINE_BUFFERS))
);
