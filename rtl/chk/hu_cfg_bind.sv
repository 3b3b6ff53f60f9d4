// Checker of the configuration unit
bind hu_cfg hu_cfg_chk #(
    .Build(Build)
) u_cfg_chk (
    .clk(clk),
    .rst(rst),
    .upstream_loss(loss_q),
    .req_valid(req.req_valid),
    .req_ready(req.req_ready),
    .skid_full(skid_full_q),
    .cur_valid(cur_valid),
    .taken(accept),
    .hold_ready(pt_ready_next[hold_adp_q]),
    .resp_valid(req.resp_valid),
    .path_missing(path_missing),
    .hold_valid(hold_valid_q),
    .partner(partner),
    .pt_wr_valid(pt_wr_valid),
    .pt_wr_mask(pt_wr_mask),
    .pt_rd_valid(pt_rd_valid),
    .topo_valid(rtr.topo_valid),
    .depth(rtr.depth),
    .topo_id(rtr.topo_id),
    .sleep_ready(sleep_ready),
    .asleep(rtr.asleep),
    .stores_idle(stores_idle),
    .wake(wake),
    .hotplug(hotplug),
    .usb3_activity(usb3_activity),
    .wake_kept(u_rtr.wake_kept_q),
    .sleep_clear_write(rtr_write && (cur_addr[3:0] == 4'h5) && !cur_wdata[0])
);
