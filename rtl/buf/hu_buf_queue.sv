// Linked queues of the packet buffer and the walker. Every queue is a chain
// of cells through the link table with a head, a tail and a count. A detach
// hands the whole chain to the walker in one cycle, by linking it behind the
// chain the walker already holds, and the walker frees one cell per cycle.
module hu_buf_queue #(
    parameter int unsigned Cells = 128,
    parameter int unsigned NumQueues = 128,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned CountBits = $clog2(Cells + 1),
    parameter int unsigned QueueBits = $clog2(NumQueues)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    // Enqueue of an admitted cell, with its queue also one-hot
    input logic                 push,
    input logic [NumQueues-1:0] push_select,
    input logic [QueueBits-1:0] push_queue,
    input logic [ CellBits-1:0] push_cell,

    // Dequeue of a head, with its queue also one-hot
    input logic                 pop,
    input logic [QueueBits-1:0] pop_queue,
    input logic [NumQueues-1:0] pop_select,
    input logic [ CellBits-1:0] pop_cell,

    // Path removal
    input logic                 detach,
    input logic [QueueBits-1:0] detach_queue,

    // The walker waits on the cell being written
    input logic                wr_active,
    input logic [CellBits-1:0] wr_cell,

    // The walker also waits while its NoPath count cannot be kept
    input logic walk_hold,

    output logic [CountBits-1:0] queue_count[NumQueues],
    output logic [ CellBits-1:0] queue_head [NumQueues],

    output logic [CountBits-1:0] walk_count,
    output logic                 walk_step,
    output logic                 wfree_valid,
    output logic [ CellBits-1:0] wfree_cell,
    output logic [QueueBits-1:0] wfree_queue
);

  typedef logic [CellBits-1:0] cell_t;
  typedef logic [QueueBits-1:0] queue_t;

  cell_t                  cell_next    [    Cells];
  queue_t                 cell_queue   [    Cells];
  cell_t                  queue_tail   [NumQueues];
  cell_t                  pop_next;
  cell_t                  walk_head;
  cell_t                  walk_tail;
  cell_t                  walk_next;
  logic   [CountBits-1:0] walk_left;
  logic                   detach_cells;

  // Link of a push, written a cycle late
  logic                   link_valid;
  cell_t                  link_from;
  cell_t                  link_to;

  assign detach_cells = detach && (queue_count[detach_queue] != '0);

  // A push finds the old tail through its queue number, which arrives late,
  // so the link to the new cell is written in the next cycle, and a pop or
  // walk step that reads it in that cycle takes it from the pending link.
  // A detach links its chain behind the walker's.
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      link_valid <= 1'b0;
    end else begin
      link_valid <= push && (queue_count[push_queue] != '0) && !(pop && (pop_queue == push_queue) &&
          (queue_count[push_queue] == CountBits'(1)));
    end
  end

  always_ff @(posedge clk) begin
    link_from <= queue_tail[push_queue];
    link_to   <= push_cell;
  end

  always_ff @(posedge clk) begin
    if (link_valid) cell_next[link_from] <= link_to;
    if (detach_cells && (walk_left != '0)) begin
      cell_next[walk_tail] <= queue_head[detach_queue];
    end
  end

  // The queue of a pushed cell is written a cycle late too. The walker reads
  // it only after a detach, which comes a cycle after the push at the soonest.
  logic   queue_write;
  cell_t  queue_write_cell;
  queue_t queue_write_queue;

  always_ff @(posedge clk) begin
    if (rst || clear) queue_write <= 1'b0;
    else queue_write <= push;
  end

  always_ff @(posedge clk) begin
    queue_write_cell  <= push_cell;
    queue_write_queue <= push_queue;
    if (queue_write) cell_queue[queue_write_cell] <= queue_write_queue;
  end

  //--------------------------------------------------------------------------
  // Queues

  assign pop_next = (link_valid && (link_from == pop_cell)) ? link_to : cell_next[pop_cell];

  // Push and pop are both decided late, so each queue registers them as
  // single bits and adds them to its count in the next cycle. queue_count is
  // that sum and always up to date.
  logic [CountBits-1:0] count_base[NumQueues];
  logic [NumQueues-1:0] pushed;
  logic [NumQueues-1:0] popped;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_count[q] = count_base[q] + CountBits'(pushed[q]) - CountBits'(popped[q]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int q = 0; q < NumQueues; q++) begin
        count_base[q] <= '0;
      end
      pushed <= '0;
      popped <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (detach && (detach_queue == queue_t'(q))) count_base[q] <= '0;
        else count_base[q] <= queue_count[q];
      end
      pushed <= push_select;
      popped <= pop ? pop_select : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (push_select[q]) begin
        queue_tail[q] <= push_cell;
        if ((queue_count[q] == '0) ||
            (pop && pop_select[q] && (queue_count[q] == CountBits'(1)))) begin
          queue_head[q] <= push_cell;
        end else if (pop && pop_select[q]) begin
          queue_head[q] <= pop_next;
        end
      end else if (pop && pop_select[q]) begin
        queue_head[q] <= pop_next;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Walker: frees detached chains one cell per cycle

  assign walk_next = (link_valid && (link_from == walk_head)) ? link_to : cell_next[walk_head];
  assign walk_step = (walk_count != '0) && !(wr_active && (wr_cell == walk_head)) && !walk_hold;
  assign walk_left = walk_count - CountBits'(walk_step);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      walk_count <= '0;
    end else if (detach_cells) begin
      walk_count <= walk_left + queue_count[detach_queue];
    end else begin
      walk_count <= walk_left;
    end
  end

  always_ff @(posedge clk) begin
    if (detach_cells) walk_tail <= queue_tail[detach_queue];
  end

  // The head reloads on any detach that finds the walker empty, without
  // waiting for the count test. After an empty queue's detach it holds a
  // stale cell, but the count stays zero, so it is never used.
  always_ff @(posedge clk) begin
    if (detach && (walk_left == '0)) walk_head <= queue_head[detach_queue];
    else if (walk_step) walk_head <= walk_next;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) wfree_valid <= 1'b0;
    else wfree_valid <= walk_step;
  end

  always_ff @(posedge clk) begin
    if (walk_step) begin
      wfree_cell  <= walk_head;
      wfree_queue <= cell_queue[walk_head];
    end
  end

endmodule
