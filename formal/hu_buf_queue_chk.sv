// Queue order of the buffer against ghost queues, as the proof states it
module hu_buf_queue_chk #(
    parameter int unsigned Cells = 128,
    parameter int unsigned NumQueues = 128,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned CountBits = $clog2(Cells + 1),
    parameter int unsigned QueueBits = $clog2(NumQueues)
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 clear,
    input logic                 push,
    input logic [QueueBits-1:0] push_queue,
    input logic [ CellBits-1:0] push_cell,
    input logic                 pop,
    input logic [QueueBits-1:0] pop_queue,
    input logic [ CellBits-1:0] pop_cell,
    input logic                 detach,
    input logic [QueueBits-1:0] detach_queue,
    input logic [CountBits-1:0] queue_count [NumQueues],
    input logic [ CellBits-1:0] queue_head  [NumQueues],
    input logic [CountBits-1:0] walk_count,
    input logic                 walk_step,
    input logic                 wfree_valid,
    input logic [ CellBits-1:0] wfree_cell,
    input logic [QueueBits-1:0] wfree_queue
);

  // Ghost queues and walk list, updated as in the proof wrapper: walker step,
  // detach behind what is left, pop, then push
  int ref_cells[NumQueues][$];
  int walk_cells[$];
  int cell_owner[Cells];
  logic walked_valid;
  int walked_cell;
  int walked_queue;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int q = 0; q < NumQueues; q++) ref_cells[q].delete();
      walk_cells.delete();
      walked_valid <= 1'b0;
    end else begin
      walked_valid <= walk_step;
      if (walk_step && walk_cells.size() != 0) begin
        walked_cell  <= walk_cells[0];
        walked_queue <= cell_owner[walk_cells[0]];
        void'(walk_cells.pop_front());
      end
      if (detach) begin
        foreach (ref_cells[detach_queue][i]) walk_cells.push_back(ref_cells[detach_queue][i]);
        ref_cells[detach_queue].delete();
      end
      if (pop && ref_cells[pop_queue].size() != 0) void'(ref_cells[pop_queue].pop_front());
      if (push) begin
        ref_cells[push_queue].push_back(int'(push_cell));
        cell_owner[push_cell] = int'(push_queue);
      end
    end
  end

  // Values of the ghost for the concurrent assertions
  logic count_match;
  logic head_match;
  logic pop_match;
  int   walk_len;

  always_comb begin
    count_match = 1'b1;
    head_match  = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      if (int'(queue_count[q]) != ref_cells[q].size()) count_match = 1'b0;
      if (ref_cells[q].size() != 0 && int'(queue_head[q]) != ref_cells[q][0]) head_match = 1'b0;
    end
    pop_match = !pop ||
        (ref_cells[pop_queue].size() != 0 && int'(pop_cell) == ref_cells[pop_queue][0]);
    walk_len = walk_cells.size();
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || clear); a_count :
  assert property (count_match)
  else $error("buffer queues: a count differs from the ghost queue");

  a_head :
  assert property (head_match)
  else $error("buffer queues: a head differs from the oldest cell of its ghost queue");

  a_pop_head :
  assert property (pop_match)
  else $error("buffer queues: queue %0d popped cell %0d out of order", pop_queue, pop_cell);

  a_walk_count :
  assert property (int'(walk_count) == walk_len)
  else $error("buffer queues: walker holds %0d cells, ghost %0d", walk_count, walk_len);

  a_walk_cell :
  assert property (wfree_valid |-> walked_valid && int'(wfree_cell) == walked_cell)
  else $error("buffer queues: walker freed cell %0d, ghost %0d", wfree_cell, walked_cell);

  a_walk_queue :
  assert property (wfree_valid |-> int'(wfree_queue) == walked_queue)
  else
    $error("buffer queues: walker freed cell of queue %0d, ghost %0d", wfree_queue, walked_queue);

endmodule
