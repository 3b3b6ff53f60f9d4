// Assertions on the control unit
module hu_ctl_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned RingBeats = 16,
    parameter int unsigned Ports = 3,
    parameter int unsigned UpAdp = 1,
    parameter logic [NumAdp-1:0] DownPorts = '0,
    parameter int unsigned UpShare = 6,
    parameter int unsigned DownShare = 5
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic upstream_loss,

    // Crossbar side
    input logic      egr_valid,
    input logic      egr_sop,
    input logic      egr_eop,
    input logic      room_ret,
    input logic      enq_valid,
    input logic      enq_ready,
    input logic      enq_sop,
    input logic      enq_eop,
    input beat_t     enq_data,
    input pkt_desc_t enq_desc,
    input logic      cret_valid,
    input adp_t      cret_adp,

    // Internals
    input logic crc_valid,
    input logic rec_ready,
    input logic cfg_req_valid,
    input logic cfg_req_ready,
    input logic cfg_req_last,
    input cfg_addr_t cfg_req_addr,
    input logic notif_valid,
    input logic notif_take,
    input logic eng_mid,
    input seq_t notif_seq,
    input logic ack_match,
    input logic [NumErrCnt-1:0] err_inc,
    input logic idle,
    input logic state_idle,
    input logic hotplug_hold,
    input logic hotplug_taken,
    input logic [Ports-1:0] notify_ready,
    input logic [Ports-1:0] intake_full,
    input logic intake_ready[Ports]
);

  localparam int unsigned CountBits = $clog2(RingBeats + 1) + 1;

  logic [CountBits-1:0] held_q;
  logic in_egr_q;
  logic in_enq_q;

  // Beats held against the crossbar's room count
  always_ff @(posedge clk) begin
    if (rst || clear) held_q <= '0;
    else held_q <= held_q + CountBits'(egr_valid) - CountBits'(room_ret);
  end

  a_room_bounded :
  assert property (@(posedge clk) disable iff (rst || clear) held_q <= CountBits'(RingBeats));

  a_no_spare_room :
  assert property (@(posedge clk) disable iff (rst || clear) room_ret |-> (held_q != '0));

  // The crossbar shares the reset and sends nothing while it lasts
  a_no_egr_in_reset :
  assert property (@(posedge clk) rst && $past(rst) |-> !egr_valid);

  // Every finished CRC check finds a free record
  a_record_room :
  assert property (@(posedge clk) disable iff (rst) crc_valid |-> rec_ready);

  // Input and output framing
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      in_egr_q <= 1'b0;
      in_enq_q <= 1'b0;
    end else begin
      if (egr_valid) in_egr_q <= !egr_eop;
      if (enq_valid && enq_ready) in_enq_q <= !enq_eop;
    end
  end

  a_egr_framing :
  assert property (@(posedge clk) disable iff (rst || clear) egr_valid |-> (egr_sop == !in_egr_q));

  a_enq_framing :
  assert property (@(posedge clk) disable iff (rst || clear) enq_valid |-> (enq_sop == !in_enq_q));

  a_enq_hold :
  assert property (@(posedge clk) disable iff (rst || clear)
      !rst && !clear && enq_valid && !enq_ready |=> enq_valid && $stable(
      enq_data
  ) && $stable(
      enq_desc
  ) && $stable(
      enq_sop
  ) && $stable(
      enq_eop
  ));

  a_enq_hop0 :
  assert property (@(posedge clk) disable iff (rst) enq_valid && enq_sop |->
      (enq_desc.out_hopid == '0) && !enq_desc.suppid);

  // Reset and clear act at the edge that samples them, so the properties
  // below that look one cycle ahead leave those cycles out of the antecedent.

  // Configuration words of one request go to consecutive addresses
  a_cfg_consecutive :
  assert property (@(posedge clk) disable iff (rst || clear)
      !rst && !clear && cfg_req_valid && cfg_req_ready && !cfg_req_last |=>
      cfg_req_valid && (cfg_req_addr == $past(
      cfg_req_addr
  ) + 1'b1));

  // Notifications go out only between engine packets
  a_notif_between :
  assert property (@(posedge clk) disable iff (rst) notif_take |-> notif_valid && !eng_mid);

  // The sequence number moves only when an event is retired. A reset of one
  // cycle leaves $past with the number from before it, so the cycle after a
  // reset is left out like those after a loss or clear.
  a_seq_step :
  assert property (@(posedge clk) disable iff (rst || clear || upstream_loss) !$past(
      rst || upstream_loss || clear
  ) && (notif_seq != $past(
      notif_seq
  )) |-> $past(
      ack_match
  ) && (notif_seq == $past(
      notif_seq
  ) + 1'b1));

  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle == state_idle);

  // Every packet whose check completed is counted as Ctl at most once. The
  // tallies ignore the clear because a count can leave a cycle after it.
  int unsigned checked_q;
  int unsigned counted_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      checked_q <= 0;
      counted_q <= 0;
    end else begin
      checked_q <= checked_q + 32'(crc_valid);
      counted_q <= counted_q + 32'(err_inc[ErrCtl]);
    end
  end

  a_ctl_count_per_packet :
  assert property (@(posedge clk) disable iff (rst) counted_q <= checked_q);

  // Store cells held per destination, from the packets written and the
  // cells freed, never above the destination's share
  int unsigned cells_q[NumAdp];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAdp; a++) begin
      if (rst || clear) begin
        cells_q[a] <= 0;
      end else begin
        cells_q[a] <= cells_q[a] +
            32'(enq_valid && enq_ready && enq_sop && (enq_desc.out_adp == adp_t'(a))) -
            32'(cret_valid && (cret_adp == adp_t'(a)));
      end
    end
  end

  for (genvar a = 0; a < NumAdp; a++) begin : g_share
    localparam int unsigned Limit = (a == UpAdp) ? UpShare : (DownPorts[a] ? DownShare : 0);

    a_share_bounded :
    assert property (@(posedge clk) disable iff (rst || clear) cells_q[a] <= Limit);

    a_no_spare_cell :
    assert property (@(posedge clk) disable iff (rst || clear)
        cret_valid && (cret_adp == adp_t'(a)) |-> (cells_q[a] != 0));
  end

  // No Hot Plug Event enters the queue while the router is in Sleep
  a_hotplug_held :
  assert property (@(posedge clk) disable iff (rst) hotplug_hold |-> !hotplug_taken);

  // The registered notify ready is exactly the intake rule: not held, and
  // the port's register empty or moving to the queue in this cycle
  for (genvar p = 0; p < Ports; p++) begin : g_ready
    a_notify_ready :
    assert property (@(posedge clk) disable iff (rst)
        notify_ready[p] == (!hotplug_hold && (!intake_full[p] || intake_ready[p])));
  end

endmodule
