// Queue order checker on every buffer's linked queues
bind hu_buf_queue hu_buf_queue_chk #(
    .Cells    (Cells),
    .NumQueues(NumQueues)
) u_hu_buf_queue_chk (
    .clk         (clk),
    .rst         (rst),
    .clear       (clear),
    .push        (push),
    .push_queue  (push_queue),
    .push_cell   (push_cell),
    .pop         (pop),
    .pop_queue   (pop_queue),
    .pop_cell    (pop_cell),
    .detach      (detach),
    .detach_queue(detach_queue),
    .queue_count (queue_count),
    .queue_head  (queue_head),
    .walk_count  (walk_count),
    .walk_step   (walk_step),
    .wfree_valid (wfree_valid),
    .wfree_cell  (wfree_cell),
    .wfree_queue (wfree_queue)
);
