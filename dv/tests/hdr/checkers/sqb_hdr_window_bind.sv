// Window checker binding

bind sqb_hdr_window sqb_hdr_window_chk #(
    .LATENCY(LATENCY)
) u_window_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (cfg.start),
    .width        (cfg.frame.width),
    .height       (cfg.frame.height),
    .tone_valid   (tone.valid),
    .tone_x       (tone.pos.x),
    .tone_y       (tone.pos.y),
    .win_valid    (win.valid),
    .win_x        (win.pos.x),
    .win_y        (win.pos.y),
    .read_request (read_request),
    .write_request(write_request)
);
