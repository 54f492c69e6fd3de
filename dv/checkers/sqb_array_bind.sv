// Array checker binding

bind sqb_array sqb_array_chk u_array_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (layer.flush),
    .plane_mode(s3_plane_mode),
    .vec_valid (vec.valid),
    .wrow_valid(wrow.valid),
    .acc_valid (s3_valid),
    .tile_end  (s3_valid && s3_ctl.last),
    .emitting  (emit_left != '0),
    .acc_next  (acc_next)
);
