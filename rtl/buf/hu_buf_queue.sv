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

    // Enqueue of an admitted cell
    input logic                 push,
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
  logic   [CountBits-1:0] walk_left;
  logic                   detach_cells;

  assign detach_cells = detach && (queue_count[detach_queue] != '0);

  // Links: a push writes the old tail's link, a detach links its chain
  // behind the walker's
  always_ff @(posedge clk) begin
    if (push && (queue_count[push_queue] != '0) && !(pop && (pop_queue == push_queue) &&
        (queue_count[push_queue] == CountBits'(1)))) begin
      cell_next[queue_tail[push_queue]] <= push_cell;
    end
    if (detach_cells && (walk_left != '0)) begin
      cell_next[walk_tail] <= queue_head[detach_queue];
    end
  end

  always_ff @(posedge clk) begin
    if (push) cell_queue[push_cell] <= push_queue;
  end

  //--------------------------------------------------------------------------
  // Queues

  assign pop_next = cell_next[pop_cell];

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int q = 0; q < NumQueues; q++) begin
        queue_count[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (detach && (detach_queue == queue_t'(q))) begin
          queue_count[q] <= '0;
        end else begin
          // Push and pop are both late, so they pick among sums formed early
          logic pushed;
          logic popped;
          pushed = push && (push_queue == queue_t'(q));
          popped = pop && pop_select[q];
          if (pushed && !popped) queue_count[q] <= queue_count[q] + CountBits'(1);
          else if (popped && !pushed) queue_count[q] <= queue_count[q] - CountBits'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (push && (push_queue == queue_t'(q))) begin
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

  assign walk_step = (walk_count != '0) && !(wr_active && (wr_cell == walk_head));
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
    if (detach_cells) begin
      walk_tail <= queue_tail[detach_queue];
      if (walk_left == '0) walk_head <= queue_head[detach_queue];
      else if (walk_step) walk_head <= cell_next[walk_head];
    end else if (walk_step) begin
      walk_head <= cell_next[walk_head];
    end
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
