// HDR host port cover binding

bind sqb_hdr_regs sqb_hdr_host_cov u_host_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_rresp     (s_axil_rresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .push_request     (push_request),
    .push_reason      (push_reason_e'(u_queue.push_reason)),
    .level            (level),
    .take             (take),
    .aborting         (ctl.aborting),
    .curve_write      (write_commit && write_access.key == KEY_CURVE),
    .global_write     (write_commit && (write_access.key == KEY_BLACK ||
                       write_access.key == KEY_SAT_LEVEL || write_access.key == KEY_DARK_LEVEL ||
                       write_access.key == KEY_SIGMA_K)),
    .ctrl_write       (write_commit && write_access.key == KEY_CTRL),
    .write_data       (w_data),
    .write_bank       (write_bank),
    .run_valid        (ctl.run_valid),
    .run_bank         (ctl.run_bank),
    .entry_bank_first (entry[0].bank),
    .entry_bank_second(entry[1].bank)
);
