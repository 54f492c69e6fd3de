// Tone checker binding

bind sqb_hdr_tone sqb_hdr_tone_chk #(
    .LATENCY(LATENCY)
) u_tone_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lin_valid     (lin.valid),
    .lin_pos       (lin.pos),
    .lin_reference (lin.reference),
    .tone_valid    (tone.valid),
    .tone_pos      (tone.pos),
    .tone_reference(tone.reference)
);
