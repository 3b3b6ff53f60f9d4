// Request side of one crossbar ingress. Egresses that request this ingress
// in the same cycle are granted round robin, and the winner is registered
// for the buffer's dequeue port, with a two-entry queue behind the register
// while the buffer is not ready. Each accepted request is remembered in
// order until the buffer answers, and each granted packet in order until it
// has streamed. Stray packets, which no egress flow owns, are asked for here
// with the discard flag when the ingress is idle, and ahead of the egresses
// once StrayWait cycles have passed since the last one. The stream head sits
// in a register, and its next value goes to the crossbar, which registers
// the buffer's read ready from it.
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

    // requests from every egress
    input  logic                  req_valid  [NumXp],
    input  logic   [  XpBits-1:0] req_src    [NumXp],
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

    // granted packets in stream order
    output logic              head_valid,
    output logic [XpBits-1:0] head_egress,
    output logic              head_discard,
    input  logic              head_pop,
    output logic              head_next_valid,
    output logic [XpBits-1:0] head_next_egress
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned PendDepth = 4;
  localparam int unsigned StreamDepth = PendDepth;
  localparam int unsigned StrayWait = 32;
  localparam int unsigned AgeBits = $clog2(StrayWait + 1);
  localparam int unsigned RoomBits = $clog2(StreamDepth + 1);

  typedef logic [XpBits-1:0] xp_t;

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
  } pend_t;

  typedef struct packed {
    xp_t  egress;
    logic discard;
  } stream_t;

  function automatic adp_t egress_adp(input xp_t egress);
    adp_t adp;
    adp = '0;
    for (int unsigned x = 0; x < NumXp; x++) begin
      if (egress == xp_t'(x)) adp = adp_t'(xbar_adapter(Build, x));
    end
    return adp;
  endfunction

  logic [NumXp-1:0] asking;
  logic [NumXp-1:0] blocked;
  xp_t rr_next;
  logic any_pick;
  xp_t pick;
  ask_t pick_ask;
  logic pick_blocked;
  logic use_drain;
  logic any_win;
  logic any_ask;
  ask_t win_ask;

  logic idle;
  logic drain_issue;
  logic stray_due;
  logic [AgeBits-1:0] stray_age;

  logic q_in_valid;
  logic q_in_ready;
  logic q_out_valid;
  logic q_out_ready;
  ask_t q_out;

  // Registered dequeue request
  logic out_valid;
  ask_t out_ask;
  adp_t out_adp;
  logic out_free;
  logic out_load;
  ask_t out_next;

  // Fill levels that the request gating already bounds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueDepth+1)-1:0] q_count;
  logic stream_ready;
  logic pend_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pend_valid;
  pend_t pend_head;
  logic [$clog2(PendDepth+1)-1:0] pend_count;
  logic accept;

  logic stream_push;
  stream_t stream_in;
  stream_t head;
  stream_t head_next;
  logic head_load;
  logic rest_valid;
  stream_t rest_head;
  logic rest_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(StreamDepth)-1:0] rest_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RoomBits-1:0] room_out;
  logic [RoomBits-1:0] room_next;

  // Round-robin grant among asking egresses. An ask for a queue that still
  // holds strays is granted as a discard of the oldest stray and reported
  // as lost, so the strays of a path that took over a flow leave first.
  always_comb begin
    for (int unsigned e = 0; e < NumXp; e++) begin
      asking[e]  = req_valid[e] && (req_src[e] == xp_t'(Xp));
      blocked[e] = stray_waiting[req_queue[e]];
    end
  end

  assign stray_due = drain_valid && (stray_age == AgeBits'(StrayWait));

  // An ask's valid arrives late, after the scheduler's credit recheck, but
  // its queue is settled early, so the blocked lookups run beside the
  // recheck. Room in the request queue gates only the grant itself.
  always_comb begin
    // lowest asking egress at or after the pointer, else the lowest
    any_pick = 1'b0;
    pick = '0;
    for (int e = NumXp - 1; e >= 0; e--) begin
      if (asking[e]) begin
        any_pick = 1'b1;
        pick = xp_t'(e);
      end
    end
    for (int e = NumXp - 1; e >= 0; e--) begin
      if (asking[e] && (xp_t'(e) >= rr_next)) pick = xp_t'(e);
    end

    pick_ask = '0;
    pick_blocked = 1'b0;
    for (int e = 0; e < NumXp; e++) begin
      logic hit;
      hit = (pick == xp_t'(e));
      pick_ask.hop |= req_queue[e] & {$bits(hopid_t) {hit}};
      pick_ask.slot |= req_slot[e] & {SlotBits{hit}};
      pick_ask.discard |= req_discard[e] && hit;
      pick_blocked |= blocked[e] && hit;
    end
    pick_ask.egress = pick;
    pick_ask.discard |= pick_blocked;
    pick_ask.stray = pick_blocked;

    // an idle ingress drains a stray at once, since no flow could use the slot
    use_drain = stray_due || !any_pick;
    any_win = q_in_ready && !stray_due && any_pick;
    drain_issue = q_in_ready && drain_valid && (stray_due || (!any_pick && idle));
    for (int e = 0; e < NumXp; e++) win[e] = any_win && (pick == xp_t'(e));
    win_stray = any_win && pick_blocked;

    win_ask   = pick_ask;
    if (use_drain) begin
      win_ask = '0;
      win_ask.hop = drain_queue;
      win_ask.egress = drain_egress;
      win_ask.discard = 1'b1;
      win_ask.stray = 1'b1;
    end
    any_ask = any_win || drain_issue;
    stray_take = drain_issue || win_stray;
    stray_take_queue = win_ask.hop;
  end

  assign idle = !out_valid && !q_out_valid && (pend_count == '0) && !head_valid;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      rr_next <= '0;
    end else if (any_win) begin
      rr_next <= (pick == xp_t'(NumXp - 1)) ? '0 : pick + xp_t'(1);
    end
  end

  // Cycles since the last stray taken, saturating
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      stray_age <= AgeBits'(StrayWait);
    end else if (stray_take) begin
      stray_age <= '0;
    end else if (stray_age != AgeBits'(StrayWait)) begin
      stray_age <= stray_age + AgeBits'(1);
    end
  end

  // Dequeue request register, loaded from the queue, or straight from the
  // grant when the queue is empty
  assign accept = deq_req_valid && deq_req_ready;
  assign out_free = !out_valid || accept;
  assign out_load = out_free && (q_out_valid || any_ask);
  assign out_next = q_out_valid ? q_out : win_ask;
  assign q_out_ready = out_free;
  assign q_in_valid = any_ask && !(out_free && !q_out_valid);

  hu_fifo #(
      .Width($bits(ask_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (q_in_valid),
      .in_ready (q_in_ready),
      .in_data  (win_ask),
      .out_valid(q_out_valid),
      .out_ready(q_out_ready),
      .out_data (q_out),
      .count    (q_count)
  );

  // Slots for answers still owed and packets not yet streamed, as they will
  // stand after this cycle. The request is presented only while one is free,
  // so the answer queue and the stream queue never overflow.
  always_comb begin
    room_next = room_out - RoomBits'(accept) + RoomBits'(head_pop) +
        RoomBits'(deq_resp_valid && pend_valid && !deq_resp_grant);
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      out_valid <= 1'b0;
      deq_req_valid <= 1'b0;
      room_out <= RoomBits'(StreamDepth);
    end else begin
      out_valid <= out_load || !out_free;
      deq_req_valid <= (out_load || !out_free) && (room_next != '0);
      room_out <= room_next;
    end
  end

  // qualified by out_valid
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_ask <= out_next;
      out_adp <= egress_adp(out_next.egress);
    end
  end

  assign deq_req_queue  = out_ask.hop;
  assign deq_req_egress = out_adp;

  // Requests waiting for the buffer's answer
  hu_fifo #(
      .Width($bits(pend_t)),
      .Depth(PendDepth)
  ) u_pend (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (accept),
      .in_ready (pend_ready),
      .in_data  ({out_ask.egress, out_ask.slot, out_ask.discard, out_ask.stray}),
      .out_valid(pend_valid),
      .out_ready(deq_resp_valid),
      .out_data (pend_head),
      .count    (pend_count)
  );

  // a stray's answer goes to no scheduler
  assign res_valid = deq_resp_valid && pend_valid && !pend_head.stray;
  assign res_egress = pend_head.egress;
  assign res_slot = pend_head.slot;
  assign res_grant = deq_resp_grant;
  assign res_len = deq_resp_len;
  assign res_head = deq_resp_head;

  // Granted packets in stream order, the head in a register and the rest
  // queued behind it. The room count bounds the total to StreamDepth.
  assign stream_push = deq_resp_valid && pend_valid && deq_resp_grant;
  assign stream_in = {pend_head.egress, pend_head.discard};
  assign head_load = !head_valid || head_pop;
  assign stream_ready = head_load || rest_ready;

  hu_fifo #(
      .Width($bits(stream_t)),
      .Depth(StreamDepth - 1)
  ) u_stream (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (stream_push && !(head_load && !rest_valid)),
      .in_ready (rest_ready),
      .in_data  (stream_in),
      .out_valid(rest_valid),
      .out_ready(head_load),
      .out_data (rest_head),
      .count    (rest_count)
  );

  assign head_next_valid = head_load ? (rest_valid || stream_push) : 1'b1;
  assign head_next = !head_load ? head : (rest_valid ? rest_head : stream_in);
  assign head_next_egress = head_next.egress;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      head_valid <= 1'b0;
      head <= '0;
    end else begin
      head_valid <= head_next_valid;
      head <= head_next;
    end
  end

  assign head_egress  = head.egress;
  assign head_discard = head.discard;

endmodule
