// One crossbar ingress. The egresses' registered requests are granted round
// robin and go to the buffer's dequeue port through a register, with a
// two-entry queue behind it, and a small ring follows every request the
// buffer takes through its answer and its stream. Each scheduler registers
// its own copy of the request for every ingress, already decoded by target,
// so the grant starts from lightly loaded registers. Strays are asked for
// here with the discard flag, when the ingress is idle or once StrayWait
// cycles have passed since the last one. An ask decided before the
// schedulers applied the removal of its queue never reaches the buffer and
// is answered as refused, because the queue may already hold the new path's
// packets.
module hu_xbar_ingress
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Xp = 0,
    localparam int unsigned NumXp = num_xbar_ports(Build),
    localparam int unsigned XpBits = $clog2(NumXp),
    localparam int unsigned NumSlots = 4,
    localparam int unsigned SlotBits = $clog2(NumSlots)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    // registered requests of every egress to this ingress, and the grant a
    // cycle later
    input  logic   [   NumXp-1:0] req_valid,
    input  hopid_t                req_queue  [NumXp],
    input  logic   [SlotBits-1:0] req_slot   [NumXp],
    input  logic                  req_discard[NumXp],
    output logic   [   NumXp-1:0] win,
    output logic                  win_stray,

    // strays waiting per queue, and the next one to drain
    input  logic   [NumHopIds-1:0] stray_waiting,
    input  logic                   drain_valid,
    input  hopid_t                 drain_queue,
    input  logic   [   XpBits-1:0] drain_egress,
    output logic                   stray_take,
    output hopid_t                 stray_take_queue,

    // removal of a path of this ingress, in the cycle the buffer detaches
    input logic   removed_valid,
    input hopid_t removed_queue,

    // buffer dequeue port
    output logic   deq_req_valid,
    input  logic   deq_req_ready,
    output hopid_t deq_req_queue,
    output adp_t   deq_req_egress,
    input  logic   deq_resp_valid,
    input  logic   deq_resp_grant,
    input  len_t   deq_resp_len,
    input  logic   deq_resp_head,

    // answer to the requesting egress
    output logic                res_valid,
    output logic [  XpBits-1:0] res_egress,
    output logic [SlotBits-1:0] res_slot,
    output logic                res_grant,
    output len_t                res_len,
    output logic                res_head,

    // packets asked for, in stream order
    output logic              head_valid,
    output logic [XpBits-1:0] head_egress,
    output logic              head_discard,
    output logic              next_valid,
    output logic [XpBits-1:0] next_egress,

    // read handshake of the buffer's stream
    input logic rd_valid,
    input logic rd_ready,
    input logic rd_eop
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned RingDepth = 4;
  localparam int unsigned RingBits = $clog2(RingDepth);
  localparam int unsigned StrayWait = 32;
  localparam int unsigned AgeBits = $clog2(StrayWait + 1);

  typedef logic [XpBits-1:0] xp_t;
  typedef logic [RingBits-1:0] ring_ptr_t;
  typedef logic [RingBits:0] ring_count_t;
  typedef logic [$clog2(QueueDepth)-1:0] queue_ptr_t;
  typedef logic [$clog2(QueueDepth+1)-1:0] queue_count_t;

  typedef struct packed {
    hopid_t              hop;
    xp_t                 egress;
    logic [SlotBits-1:0] slot;
    logic                discard;
    logic                stray;
  } ask_t;

  typedef struct packed {
    xp_t                 egress;
    logic [SlotBits-1:0] slot;
    logic                discard;
    logic                stray;
  } entry_t;

  function automatic adp_t egress_adp(input xp_t egress);
    adp_t adp;
    adp = '0;
    for (int unsigned x = 0; x < NumXp; x++) begin
      if (egress == xp_t'(x)) adp = adp_t'(xbar_adapter(Build, x));
    end
    return adp;
  endfunction

  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  logic [NumXp-1:0] asking;
  logic [NumXp-1:0] blocked;
  logic [NumXp-1:0] rr_mask;
  logic [NumXp-1:0] ahead;
  logic [NumXp-1:0] grant;
  logic any_pick;
  xp_t pick;
  ask_t pick_ask;
  logic pick_blocked;
  logic use_drain;
  logic any_win;
  logic any_ask;
  ask_t win_ask;
  logic [NumXp-1:0] win_next;
  logic win_stray_next;
  logic take_next;

  logic idle;
  logic drain_issue;
  logic stray_due;
  logic [AgeBits-1:0] stray_age;

  // Asks of a removed queue
  logic removed_late_valid;
  hopid_t removed_late_queue;
  logic [NumXp-1:0] req_stale;
  logic drain_stale;
  logic win_stale;

  // Request queue
  ask_t queue_ask[QueueDepth];
  logic [QueueDepth-1:0] queue_stale;
  queue_ptr_t queue_write;
  queue_ptr_t queue_read;
  queue_count_t q_count;
  logic q_in_valid;
  logic q_in_ready;
  logic q_out_valid;
  logic q_out_ready;
  ask_t q_out;
  logic q_out_stale;

  // Registered dequeue request
  logic out_valid;
  ask_t out_ask;
  adp_t out_adp;
  logic out_stale;
  logic out_stale_next;
  logic out_free;
  logic out_load;
  ask_t out_next;
  logic accept;
  logic refuse;

  // Ring of requests taken by the buffer
  entry_t ring[RingDepth];
  logic [RingDepth-1:0] answered;
  logic [RingDepth-1:0] granted;
  ring_ptr_t write_ptr;
  ring_ptr_t answer_ptr;
  ring_ptr_t head_ptr;
  ring_ptr_t next_ptr;
  ring_count_t ring_count;
  ring_count_t ring_count_next;
  logic head_refused;
  logic head_pop;
  logic pop;

  // Asks for this ingress. A queue we took a stray from in the previous
  // cycle may have just lost its last one, which stray_waiting shows only
  // from the next cycle, so an ask for it loses rather than risk a wrong
  // discard or a packet sent ahead of a stray.
  always_comb begin
    for (int unsigned e = 0; e < NumXp; e++) begin
      asking[e] = req_valid[e] && !(stray_take && (stray_take_queue == req_queue[e]));
      blocked[e] = stray_waiting[req_queue[e]];
    end
  end

  assign stray_due = drain_valid && (stray_age == AgeBits'(StrayWait));

  // A removal reaches the schedulers' flow tables at the end of the cycle in
  // which we see it, so the asks granted in that cycle and the next were
  // decided on the old path. Each ask is compared beside the pick, so only
  // the one-hot select follows it.
  always_ff @(posedge clk) begin
    if (rst || clear_q) removed_late_valid <= 1'b0;
    else removed_late_valid <= removed_valid;
  end

  // qualified by removed_late_valid
  always_ff @(posedge clk) begin
    removed_late_queue <= removed_queue;
  end

  always_comb begin
    for (int unsigned e = 0; e < NumXp; e++) begin
      req_stale[e] = (removed_valid && (req_queue[e] == removed_queue)) ||
          (removed_late_valid && (req_queue[e] == removed_late_queue));
    end
    drain_stale = (removed_valid && (drain_queue == removed_queue)) ||
        (removed_late_valid && (drain_queue == removed_late_queue));
  end

  // Round-robin grant. An ask for a queue that still holds strays is granted
  // as a discard of the oldest stray and reported as lost, so the strays of
  // a path that took over a flow leave first. The grant is found one-hot,
  // and every field is selected from it by AND-OR, so no encoded index sits
  // between the asks and the dequeue request.
  always_comb begin
    logic [NumXp-1:0] first_ahead;
    logic [NumXp-1:0] first_any;

    // lowest asking egress at or after the pointer, else the lowest
    ahead = asking & rr_mask;
    for (int e = 0; e < NumXp; e++) begin
      logic [NumXp-1:0] below;
      below = (NumXp'(1) << e) - NumXp'(1);
      first_ahead[e] = ahead[e] && ((ahead & below) == '0);
      first_any[e] = asking[e] && ((asking & below) == '0);
    end
    grant = (ahead != '0) ? first_ahead : first_any;
    any_pick = (asking != '0);
    pick = '0;
    for (int e = 0; e < NumXp; e++) pick |= xp_t'(e) & {XpBits{grant[e]}};

    pick_ask = '0;
    pick_blocked = 1'b0;
    win_stale = 1'b0;
    for (int e = 0; e < NumXp; e++) begin
      logic hit;
      hit = grant[e];
      win_stale |= req_stale[e] && hit;
      pick_ask.hop |= req_queue[e] & {$bits(hopid_t) {hit}};
      pick_ask.slot |= req_slot[e] & {SlotBits{hit}};
      pick_ask.discard |= req_discard[e] && hit;
      pick_blocked |= blocked[e] && hit;
    end
    pick_ask.egress = pick;
    pick_ask.discard |= pick_blocked;
    pick_ask.stray = pick_blocked;

    // An idle ingress drains a stray at once, since no flow could use the
    // slot. The drain candidate of the cycle after a take was chosen before
    // the take was counted, so it waits.
    use_drain = stray_due || !any_pick;
    any_win = q_in_ready && !stray_due && any_pick;
    drain_issue = q_in_ready && drain_valid && !stray_take && (stray_due || (!any_pick && idle));
    win_next = grant & {NumXp{any_win}};
    win_stray_next = any_win && pick_blocked;

    win_ask = pick_ask;
    if (use_drain) begin
      win_ask = '0;
      win_ask.hop = drain_queue;
      win_ask.egress = drain_egress;
      win_ask.discard = 1'b1;
      win_ask.stray = 1'b1;
      win_stale = drain_stale;
    end
    any_ask   = any_win || drain_issue;
    take_next = drain_issue || win_stray_next;
  end

  assign idle = !out_valid && !q_out_valid && (ring_count == '0);

  // Pointer as a mask of the egresses after the last winner. After the
  // highest it is empty, which grants the lowest asking egress as a full
  // mask would.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      rr_mask <= '0;
    end else if (any_win) begin
      for (int e = 0; e < NumXp; e++) begin
        rr_mask[e] <= ((grant & ((NumXp'(1) << e) - NumXp'(1))) != '0);
      end
    end
  end

  // Cycles since the last stray taken, saturating
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      stray_age <= AgeBits'(StrayWait);
    end else if (take_next) begin
      stray_age <= '0;
    end else if (stray_age != AgeBits'(StrayWait)) begin
      stray_age <= stray_age + AgeBits'(1);
    end
  end

  // Grant and take, registered for the schedulers and the stray counts
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      win <= '0;
      win_stray <= 1'b0;
      stray_take <= 1'b0;
    end else begin
      win <= win_next;
      win_stray <= win_stray_next;
      stray_take <= take_next;
    end
  end

  // qualified by stray_take
  always_ff @(posedge clk) begin
    stray_take_queue <= win_ask.hop;
  end

  // Dequeue request register, loaded from the queue, or straight from the
  // grant when the queue is empty. A stale ask is never shown to the buffer.
  // It leaves in a cycle without a buffer answer and is answered as refused.
  assign accept = deq_req_valid && deq_req_ready;
  assign refuse = out_valid && out_stale && !deq_resp_valid;
  assign out_free = !out_valid || accept || refuse;
  assign out_load = out_free && (q_out_valid || any_ask);
  assign out_next = q_out_valid ? q_out : win_ask;
  assign q_out_ready = out_free;
  assign q_in_valid = any_ask && !(out_free && !q_out_valid);

  // The grant arrives last, so it only picks between finished terms. With
  // the register free and the queue empty the stale flag follows the grant
  // even when nothing is granted, because out_valid then falls.
  always_comb begin
    if (!out_free) begin
      out_stale_next = out_stale || (removed_valid && (out_ask.hop == removed_queue));
    end else if (q_out_valid) begin
      out_stale_next = q_out_stale || (removed_valid && (q_out.hop == removed_queue));
    end else begin
      out_stale_next = win_stale;
    end
  end

  // Request queue. Its asks are marked stale in place by a removal.
  assign q_in_ready = (q_count != queue_count_t'(QueueDepth));
  assign q_out_valid = (q_count != '0);
  assign q_out = queue_ask[queue_read];
  assign q_out_stale = queue_stale[queue_read];

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      queue_write <= '0;
      queue_read <= '0;
      q_count <= '0;
      queue_stale <= '0;
    end else begin
      if (q_in_valid && q_in_ready) queue_write <= queue_write + queue_ptr_t'(1);
      if (q_out_valid && q_out_ready) queue_read <= queue_read + queue_ptr_t'(1);
      q_count <= q_count + queue_count_t'(q_in_valid && q_in_ready) -
          queue_count_t'(q_out_valid && q_out_ready);
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        if (q_in_valid && q_in_ready && (queue_write == queue_ptr_t'(k))) begin
          queue_stale[k] <= win_stale;
        end else if (removed_valid && (queue_ask[k].hop == removed_queue)) begin
          queue_stale[k] <= 1'b1;
        end
      end
    end
  end

  // Qualified by the queue count. The entry at the write pointer is free
  // while the queue has room, so it takes every ask, granted or not.
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      if (q_in_ready && (queue_write == queue_ptr_t'(k))) queue_ask[k] <= win_ask;
    end
  end

  // The request is presented only while the ring will have an entry free
  // for it, so the ring never overflows.
  assign ring_count_next = ring_count + ring_count_t'(accept) - ring_count_t'(pop);

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      out_valid <= 1'b0;
      out_stale <= 1'b0;
      deq_req_valid <= 1'b0;
    end else begin
      out_valid <= out_load || !out_free;
      out_stale <= out_stale_next;
      deq_req_valid <= (ring_count_next != ring_count_t'(RingDepth)) &&
          ((!out_free || q_out_valid) ? !out_stale_next : (any_ask && !win_stale));
    end
  end

  // Qualified by out_valid. It loads whenever the register is free, so the
  // late grant reaches only its data inputs and not their enable.
  always_ff @(posedge clk) begin
    if (out_free) begin
      out_ask <= out_next;
      out_adp <= egress_adp(out_next.egress);
    end
  end

  assign deq_req_queue = out_ask.hop;
  assign deq_req_egress = out_adp;

  // Ring. An entry is written when the buffer takes its request, marked
  // when the answer comes, and leaves when its last beat is taken or, if
  // the buffer refused it, once it reaches the head.
  assign head_refused = (ring_count != '0) && answered[head_ptr] && !granted[head_ptr];
  assign head_pop = rd_valid && rd_ready && rd_eop;
  assign pop = head_pop || head_refused;
  assign next_ptr = head_ptr + ring_ptr_t'(1);

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      write_ptr <= '0;
      answer_ptr <= '0;
      head_ptr <= '0;
      ring_count <= '0;
      answered <= '0;
      granted <= '0;
    end else begin
      if (accept) begin
        answered[write_ptr] <= 1'b0;
        write_ptr <= write_ptr + ring_ptr_t'(1);
      end
      if (deq_resp_valid) begin
        answered[answer_ptr] <= 1'b1;
        granted[answer_ptr] <= deq_resp_grant;
        answer_ptr <= answer_ptr + ring_ptr_t'(1);
      end
      if (pop) head_ptr <= next_ptr;
      ring_count <= ring_count_next;
    end
  end

  // qualified by the ring count
  always_ff @(posedge clk) begin
    if (accept) begin
      ring[write_ptr] <= '{
          egress: out_ask.egress,
          slot: out_ask.slot,
          discard: out_ask.discard,
          stray: out_ask.stray
      };
    end
  end

  // Answers, registered on their way to the schedulers. A stray's answer
  // goes to no scheduler.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= (deq_resp_valid && !ring[answer_ptr].stray) || (refuse && !out_ask.stray);
    end
  end

  always_ff @(posedge clk) begin
    res_egress <= deq_resp_valid ? ring[answer_ptr].egress : out_ask.egress;
    res_slot <= deq_resp_valid ? ring[answer_ptr].slot : out_ask.slot;
    res_grant <= deq_resp_valid && deq_resp_grant;
    res_len <= deq_resp_len;
    res_head <= deq_resp_head;
  end

  // Stream order from registers only. The head shows while its answer is
  // still owed, since the buffer never streams ahead of its answer and
  // never streams a refused packet.
  assign head_valid = (ring_count != '0) && !head_refused;
  assign head_egress = ring[head_ptr].egress;
  assign head_discard = ring[head_ptr].discard;
  assign next_valid = (ring_count > ring_count_t'(1)) && !(answered[next_ptr] && !granted[next_ptr]);
  assign next_egress = ring[next_ptr].egress;

endmodule
