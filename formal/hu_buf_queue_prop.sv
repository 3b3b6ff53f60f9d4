// Proof wrapper of the buffer queues: each queue gives back its cells in
// the order they were pushed, and a detached queue reaches the walker whole
module hu_buf_queue_prop #(
    parameter int unsigned Cells = 2,
    parameter int unsigned NumQueues = 2,
    localparam int unsigned CellBits = $clog2(Cells),
    localparam int unsigned CountBits = $clog2(Cells + 1),
    localparam int unsigned QueueBits = $clog2(NumQueues)
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 clear,
    input logic                 push,
    input logic [QueueBits-1:0] push_queue,
    input logic [ CellBits-1:0] push_cell,
    input logic                 pop,
    input logic [QueueBits-1:0] pop_queue,
    input logic                 detach,
    input logic [QueueBits-1:0] detach_queue,
    input logic                 wr_active,
    input logic [ CellBits-1:0] wr_cell
);

  typedef logic [CellBits-1:0] cell_t;
  typedef logic [CountBits-1:0] count_t;

  logic   [NumQueues-1:0] pop_select;
  cell_t                  pop_cell;
  count_t                 queue_count [NumQueues];
  cell_t                  queue_head  [NumQueues];
  count_t                 walk_count;
  logic                   walk_step;
  logic                   wfree_valid;
  cell_t                  wfree_cell;
  logic   [QueueBits-1:0] wfree_queue;

  // The buffer pops the head it read, with the queue also one-hot
  assign pop_select = NumQueues'(1) << pop_queue;
  assign pop_cell   = queue_head[pop_queue];

  hu_buf_queue #(
      .Cells    (Cells),
      .NumQueues(NumQueues)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .clear       (clear),
      .push        (push),
      .push_select (push ? (NumQueues'(1) << push_queue) : '0),
      .push_queue  (push_queue),
      .push_cell   (push_cell),
      .pop         (pop),
      .pop_queue   (pop_queue),
      .pop_select  (pop_select),
      .pop_cell    (pop_cell),
      .detach      (detach),
      .detach_queue(detach_queue),
      .wr_active   (wr_active),
      .wr_cell     (wr_cell),
      .queue_count (queue_count),
      .queue_head  (queue_head),
      .walk_count  (walk_count),
      .walk_step   (walk_step),
      .wfree_valid (wfree_valid),
      .wfree_cell  (wfree_cell),
      .wfree_queue (wfree_queue)
  );

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (rst);
  end

  // Ghost queues: ref_cell[q][0] is the oldest cell of queue q, and the walk
  // list holds detached cells in the order the walker must free them
  logic   [NumQueues-1:0][    Cells-1:0][CellBits-1:0] ref_cell;
  logic   [NumQueues-1:0][CountBits-1:0]               ref_count;
  logic   [    Cells-1:0][QueueBits-1:0]               ref_queue;
  logic   [    Cells-1:0][ CellBits-1:0]               walk_cell;
  count_t                                              walk_len;
  logic   [    Cells-1:0]                              held;
  logic                                                walked_valid;
  cell_t                                               walked_cell;
  logic   [QueueBits-1:0]                              walked_queue;

  logic   [NumQueues-1:0][    Cells-1:0][CellBits-1:0] ref_cell_next;
  logic   [NumQueues-1:0][CountBits-1:0]               ref_count_next;
  logic   [    Cells-1:0][ CellBits-1:0]               walk_cell_next;
  count_t                                              walk_len_next;
  count_t                                              stepped_len;

  always_comb begin
    ref_cell_next  = ref_cell;
    ref_count_next = ref_count;
    walk_cell_next = walk_cell;
    walk_len_next  = walk_len;

    // walker step, then the detached chain goes behind what is left
    if (walk_step) begin
      for (int i = 0; i < Cells - 1; i++) walk_cell_next[i] = walk_cell[i+1];
      walk_len_next = walk_len - count_t'(1);
    end
    stepped_len = walk_len_next;
    if (detach) begin
      for (int j = 0; j < Cells; j++) begin
        if ((count_t'(j) >= stepped_len) &&
            (count_t'(j) < stepped_len + ref_count[detach_queue])) begin
          walk_cell_next[j] = ref_cell[detach_queue][CellBits'(count_t'(j)-stepped_len)];
        end
      end
      walk_len_next = stepped_len + ref_count[detach_queue];
      ref_count_next[detach_queue] = '0;
    end

    // pop the oldest, then push behind the newest
    if (pop) begin
      for (int i = 0; i < Cells - 1; i++) ref_cell_next[pop_queue][i] = ref_cell[pop_queue][i+1];
      ref_count_next[pop_queue] = ref_count[pop_queue] - count_t'(1);
    end
    if (push) begin
      ref_cell_next[push_queue][CellBits'(ref_count_next[push_queue])] = push_cell;
      ref_count_next[push_queue] = ref_count_next[push_queue] + count_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      ref_count <= '0;
      walk_len <= '0;
      held <= '0;
      walked_valid <= 1'b0;
    end else begin
      ref_cell <= ref_cell_next;
      ref_count <= ref_count_next;
      walk_cell <= walk_cell_next;
      walk_len <= walk_len_next;
      walked_valid <= walk_step;
      if (walked_valid) held[walked_cell] <= 1'b0;
      if (pop) held[pop_cell] <= 1'b0;
      if (push) held[push_cell] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) ref_queue[push_cell] <= push_queue;
    if (walk_step) begin
      walked_cell  <= walk_cell[0];
      walked_queue <= ref_queue[walk_cell[0]];
    end
  end

  // The buffer pushes only a free cell, pops only a queue that holds cells
  // and is not being detached, and never pushes to a queue being detached
  always_comb begin
    if (push) assume (!held[push_cell]);
    if (push) assume (!(detach && (detach_queue == push_queue)));
    if (pop) assume (queue_count[pop_queue] != '0);
    if (pop) assume (!(detach && (detach_queue == pop_queue)));
  end

  // counts and heads follow the ghost queues
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    a_count :
    assert property (@(posedge clk) rst || queue_count[q] == ref_count[q]);
    a_head :
    assert property (@(posedge clk) rst || ref_count[q] == '0 || queue_head[q] == ref_cell[q][0]);
  end

  // the walker frees each detached cell once, in order
  a_walk_count :
  assert property (@(posedge clk) rst || walk_count == walk_len);
  a_walk_cell :
  assert property (@(posedge clk) rst || !wfree_valid || (walked_valid && wfree_cell == walked_cell));
  a_walk_queue :
  assert property (@(posedge clk) rst || !wfree_valid || wfree_queue == walked_queue);

endmodule
