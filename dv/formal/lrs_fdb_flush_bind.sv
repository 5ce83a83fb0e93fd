// Flush checker on the forwarding database
bind lrs_fdb lrs_fdb_flush_props u_flush_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_valid_i    (flush_valid_i),
    .flush_mask_i     (flush_mask_i),
    .init_busy        (init_busy),
    .s2_valid_q       (s2_valid_q),
    .s2_lookup        (s2_op_q.lookup),
    .s2_uses_snapshot (s2_op_q.uses_snapshot),
    .s2_takes_snapshot(s2_op_q.takes_snapshot),
    .s2_set           (s2_op_q.set),
    .live             (live),
    .s3_we_q          (s3_we_q),
    .s3_set_q         (s3_set_q),
    .s3_wdata_q       (s3_wdata_q),
    .dead             (dead),
    .pass_start       (pass_start),
    .pass_end         (pass_end),
    .scrub_needed     (scrub_needed)
);
