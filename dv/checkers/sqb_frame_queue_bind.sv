// Frame queue checker binding, for every instance

bind sqb_frame_queue sqb_frame_queue_chk #(
    .ENTRY_W    (ENTRY_W),
    .DEPTH      (DEPTH),
    .REASON_W   (REASON_W),
    .REASON_OK  (REASON_OK),
    .REASON_FULL(REASON_FULL),
    .ID_W       (ID_W)
) u_frame_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_request (push_request),
    .push_accept  (push_accept),
    .push_reason  (push_reason),
    .staged_reason(staged_reason),
    .staged_entry (staged_entry),
    .take         (take),
    .level        (level),
    .entries      (entries),
    .ctrl_abort   (ctrl_abort),
    .ctrl_resume  (ctrl_resume),
    .int_status   (int_status),
    .int_enable   (int_enable),
    .irq          (irq),
    .frame_done   (frame_done),
    .frame_error  (frame_error),
    .abort_done   (abort_done),
    .err_valid    (err_valid),
    .done_count   (done_count)
);
