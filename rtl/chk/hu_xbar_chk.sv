// Crossbar invariants: room, framing, one source per egress, stray drain order
module hu_xbar_chk
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    localparam int unsigned NumXp = num_xbar_ports(Build),
    localparam int unsigned XpBits = $clog2(NumXp),
    localparam int unsigned NumQueues = 128
) (
    input logic clk,
    input logic rst,
    input logic clear,

    input logic      [NumXp-1:0] egr_valid,
    input logic      [NumXp-1:0] egr_sop,
    input logic      [NumXp-1:0] egr_eop,
    input logic      [NumXp-1:0] egr_room_ret,
    input pkt_desc_t             egr_desc    [NumXp],

    input logic [ NumXp-1:0] take,
    input logic [ NumXp-1:0] head_pop,
    input logic [ NumXp-1:0] rd_ready,
    input logic              head_valid [NumXp],
    input logic [XpBits-1:0] head_egress[NumXp],
    input logic [ NumXp-1:0] busy,
    input logic [ NumXp-1:0] owned,
    input logic [XpBits-1:0] owner      [NumXp],

    input logic [NumQueues-1:0] stray_waiting   [NumXp],
    input logic                 stray_take      [NumXp],
    input logic                 win_stray       [NumXp],
    input logic [          6:0] stray_take_queue[NumXp],
    input logic                 drain_valid     [NumXp],
    input logic [          6:0] drain_queue     [NumXp],
    input logic [XpBits-1:0]    drain_egress    [NumXp],
    input logic                 stray_valid     [NumXp],
    input logic [XpBits-1:0]    stray_egress    [NumXp],
    input logic [          6:0] stray_queue     [NumXp],
    input logic                 removal         [NumXp]
);

  // A disable reads current values, and the registered clear has already
  // fallen at the edge that closes its cycle, so a copy of it masks the
  // cycle whose values that edge samples. A reset is not masked that way,
  // so the properties that look ahead carry the sampled reset in their
  // antecedent.
  logic clear_d;
  logic off;

  always_ff @(posedge clk) clear_d <= !rst && clear;

  assign off = rst || clear || clear_d;

  // Each queue holding strays has one taken within 127 takes of its
  // ingress that answer no egress, and a candidate follows every cycle with
  // strays and no take or removal.
  for (genvar i = 0; i < NumXp; i++) begin : g_stray
    int others[NumQueues];
    logic [NumQueues-1:0] starved;
    logic [NumQueues-1:0] waiting_before;

    always_ff @(posedge clk) waiting_before <= stray_waiting[i];

    always_ff @(posedge clk) begin
      for (int h = 0; h < NumQueues; h++) begin
        if (rst || clear || !stray_waiting[i][h] ||
            (stray_take[i] && (stray_take_queue[i] == 7'(h)))) begin
          others[h] <= 0;
        end else if (stray_take[i] && !win_stray[i]) begin
          others[h] <= others[h] + 1;
        end
      end
    end

    always_comb begin
      for (int h = 0; h < NumQueues; h++) starved[h] = others[h] >= NumQueues - 1;
    end

    a_stray_rotation :
    assert property (@(posedge clk) disable iff (off) starved == '0);

    a_stray_candidate :
    assert property (@(posedge clk) disable iff (off)
        !rst && (stray_waiting[i] != '0) && !stray_take[i] && !removal[i] |=> drain_valid[i]);

    // the ingress registers its take, so the count it read is a cycle old
    a_stray_take_counted :
    assert property (@(posedge clk) disable iff (off)
        stray_take[i] |-> waiting_before[stray_take_queue[i]]);

    // A drain names the egress that refused the last stray of its queue
    logic [XpBits-1:0] refused_by[NumQueues];
    logic [6:0] stray_queue_q;

    always_ff @(posedge clk) begin
      stray_queue_q <= stray_queue[i];
      if (stray_valid[i]) refused_by[stray_queue_q] <= stray_egress[i];
    end

    a_drain_egress :
    assert property (@(posedge clk) disable iff (off)
        drain_valid[i] |-> (drain_egress[i] == refused_by[drain_queue[i]]));
  end

  // A beat is taken only while the ingress owns the egress of its head
  // packet, and the registered read ready follows a head and an owner that
  // held since the cycle before, with no reset or clear between, since both
  // clear the ready. The head may show while the buffer's answer is still
  // owed, and the ready can then rise for a packet that is refused in that
  // cycle, but the buffer sends no beat for it.
  for (genvar i = 0; i < NumXp; i++) begin : g_ready
    logic owns_head;

    always_comb begin
      owns_head = 1'b0;
      for (int e = 0; e < NumXp; e++) begin
        if (head_egress[i] == XpBits'(e)) owns_head = owned[e] && (owner[e] == XpBits'(i));
      end
    end

    a_take_owner :
    assert property (@(posedge clk) disable iff (rst) take[i] |-> head_valid[i] && owns_head);

    logic held_before;
    logic [XpBits-1:0] egress_before;

    always_ff @(posedge clk) begin
      held_before   <= head_valid[i] && owns_head && !head_pop[i] && !rst && !clear;
      egress_before <= head_egress[i];
    end

    a_ready_owner :
    assert property (@(posedge clk) disable iff (off)
        held_before && head_valid[i] && owns_head && (head_egress[i] == egress_before) |->
        rd_ready[i]);
  end

  for (genvar e = 0; e < NumXp; e++) begin : g_egress
    localparam int RoomInit = int'(tx_buf_beats(Build, xbar_adapter(Build, e)));
    localparam adp_t EgressAdp = adp_t'(xbar_adapter(Build, e));
    int space;
    logic in_packet;
    logic [NumXp-1:0] sources;
    logic [XpBits-1:0] owner_last;
    int beats_want;
    int beats_seen;
    int want_now;
    int seen_now;

    // Output buffer space as the egress frees it, kept apart from the
    // scheduler's reservations
    always_ff @(posedge clk) begin
      if (rst || clear) begin
        space <= RoomInit;
        owner_last <= '0;
        in_packet <= 1'b0;
      end else begin
        space <= space - int'(egr_valid[e]) + int'(egr_room_ret[e]);
        owner_last <= owner[e];
        if (egr_valid[e]) in_packet <= !egr_eop[e];
      end
    end

    // Beats of the open packet against its length and form, which the
    // scheduler trimmed its room reservation to
    always_comb begin
      want_now = egr_sop[e] ? int'(pkt_beats(egr_desc[e].len, egr_desc[e].head_valid)) : beats_want;
      seen_now = egr_sop[e] ? 1 : beats_seen + 1;
    end

    always_ff @(posedge clk) begin
      if (egr_valid[e]) begin
        beats_want <= want_now;
        beats_seen <= seen_now;
      end
    end

    always_comb begin
      for (int i = 0; i < NumXp; i++) begin
        sources[i] = take[i] && (head_egress[i] == XpBits'(e));
      end
    end

    a_beat_has_room :
    assert property (@(posedge clk) disable iff (off) egr_valid[e] |-> space > 0);

    a_space_bounded :
    assert property (@(posedge clk) disable iff (off) space <= RoomInit);

    a_sop_first :
    assert property (@(posedge clk) disable iff (off) egr_valid[e] && !in_packet |-> egr_sop[e]);

    // A packet leaves at the adapter its descriptor names
    a_right_egress :
    assert property (@(posedge clk) disable iff (off)
        egr_valid[e] && egr_sop[e] |-> egr_desc[e].out_adp == EgressAdp);

    a_no_sop_inside :
    assert property (@(posedge clk) disable iff (off) egr_valid[e] && in_packet |-> !egr_sop[e]);

    a_packet_beats :
    assert property (@(posedge clk) disable iff (off)
        egr_valid[e] |-> (egr_eop[e] ? seen_now == want_now : seen_now < want_now));

    a_one_source :
    assert property (@(posedge clk) disable iff (off) $onehot0(sources));

    a_owner_kept_in_packet :
    assert property (@(posedge clk) disable iff (off) busy[e] |-> owner[e] == owner_last);

    a_idle_in_reset :
    assert property (@(posedge clk) rst |=> !egr_valid[e]);
  end

endmodule
