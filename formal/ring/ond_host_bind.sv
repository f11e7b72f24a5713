bind ond_ring_mgr ond_host_props #(
    .RingCount (RingCount),
    .IndexWidth(IndexWidth)
) u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_valid_i   (job_valid_o),
    .job_ready_i   (job_ready_i),
    .job_i         (job_o),
    .job_retry_i   (job_retry_q),
    .result_valid_i(result_valid_i),
    .result_i      (result_i),
    .ring_prod_i   (ring_prod_i),
    .ring_cons_i   (cons_q),
    .fetch_error_i (fetch_error_done),
    .fetch_ring_i  (pf_ring_q),
    .fetch_index_i (pf_index_q),
    .rec_done_i    (rec_done_i),
    .rec_last_i    (rec_done_entry.last),
    .rec_ring_i    (rec_done_entry.record.ring),
    .rec_index_i   (rec_done_entry.record.index),
    .stop_i        (stop_i),
    .fatal_i       (fatal_q),
    .ring_enable_i (ring_enable_i),
    .ring_halted_i (halted_q),
    .ring_discard_i(ring_discard_i)
);
