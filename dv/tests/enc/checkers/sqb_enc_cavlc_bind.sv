// Entropy coder checker binding

bind sqb_enc_cavlc sqb_enc_cavlc_chk u_cavlc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (frame.start),
    .commit       (coef.commit),
    .space        (coef.space),
    .taken        (coef.taken),
    .taken_last   (coef.taken_last),
    .filled       (filled),
    .header_taken ((state == MB_DONE) && advance),
    .header_addr  (header.addr),
    .header_last  (header.last_in_frame),
    .bits_valid   (bits.valid),
    .bits_ready   (bits.ready),
    .bits_op      (bits.op),
    .bits_code    (bits.code),
    .bits_length  (bits.length),
    .bits_first_mb(bits.first_mb),
    .bits_mb_end  (bits.mb_end),
    .block_load   (issue_wait),
    .block_kind   (issue_kind),
    .block_levels (issue_levels),
    .block_step   (issue_step),
    .header       (header),
    .emit_primed  (u_block.emit_primed),
    .emit_full    (u_block.set_full[u_block.emit_set])
);
