rtl/post/sqb_post_thresh.sv
rtl/post/sqb_post_pool.sv
rtl/post/sqb_post_pack.sv
rtl/post/sqb_cand.sv
rtl/post/sqb_post.sv
