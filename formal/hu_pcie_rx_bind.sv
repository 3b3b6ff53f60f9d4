// Receive side of every PCIe adapter against the segments it was given
bind hu_pcie_rx hu_pcie_rx_chk u_hu_pcie_rx_chk (
    .clk        (clk),
    .rst        (rst),
    .clear      (clear),
    .egr_valid  (in_valid),
    .egr_sop    (in_sop),
    .egr_eop    (in_eop),
    .egr_data   (in_data),
    .egr_desc   (in_desc),
    .egr_poison (in_poison),
    .out_valid  (out_valid),
    .out_sop    (out_sop),
    .out_eop    (out_eop),
    .out_kind   (out_kind),
    .out_len    (out_len),
    .out_data   (out_data),
    .out_last   (out_last),
    .out_nullify(out_nullify)
);
