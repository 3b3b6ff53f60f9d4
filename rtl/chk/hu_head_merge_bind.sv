// Checker binding of the head DW merge, in every unit that has one
bind hu_head_merge hu_head_merge_chk u_hu_head_merge_chk (
    .clk       (clk),
    .rst       (rst),
    .flush     (flush),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_sop    (in_sop),
    .in_eop    (in_eop),
    .in_desc   (in_desc),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_sop   (out_sop),
    .out_eop   (out_eop),
    .out_data  (out_data),
    .out_desc  (out_desc),
    .out_poison(out_poison),
    .busy_next (busy_next)
);
