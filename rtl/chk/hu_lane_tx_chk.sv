// Assertions of the lane egress
module hu_lane_tx_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned BufBeats   = 32,
    parameter int unsigned CarryDws   = 10,
    parameter int unsigned CreditBits = 10,
    parameter int unsigned PendBits   = 8,
    parameter int unsigned SharedBits = 10,
    parameter int unsigned OutDepth   = 4
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic link_up,
    input logic link_recovery,
    input logic link_up_pin,
    input logic link_recovery_pin,
    input logic egr_valid,
    input logic egr_sop,
    input logic egr_eop,
    input len_t egr_len,
    input logic egr_head_valid,
    input logic room_ret,
    input logic hold,
    input logic discard,
    input logic lane_valid,
    input logic lane_ready,
    input logic lane_sop,
    input logic lane_eop,
    input beat_t lane_data,
    input dwidx_t lane_sop_dw,
    input dwidx_t lane_eop_dw,
    input logic lane_poison,
    input logic [$clog2(BufBeats+1)-1:0] count,
    input logic [3:0] carry_dws,
    input dw_t carry[CarryDws],
    input logic cut_valid,
    input logic [NumHopIds-1:0] handover_applied,
    input logic synced,
    input logic all_hops_synced,
    input logic empty,
    input logic staged,
    input logic part_sent,
    input logic credits_clear,
    input logic signed [CreditBits-1:0] credit[NumHopIds],
    input logic [PendBits-1:0] pending[NumHopIds],
    input logic signed [SharedBits-1:0] shared_free,
    input logic signed [CreditBits:0] shared_change[3],
    input logic debit_valid,
    input hopid_t debit_hopid,
    input logic [NumHopIds-1:0] ded_ok,
    input logic [NumHopIds-1:0] ded_last,
    input logic refund_valid,
    input hopid_t refund_hopid,
    input logic self_refund_valid,
    input hopid_t self_refund_hopid,
    input logic rec_valid,
    input crec_t rec,
    input logic [5:0] discard_owed,
    input logic bypass,
    input logic info_head_valid,
    input logic [$clog2(BufBeats+1)-1:0] tail_fill,
    input logic out_push,
    input logic [2:0] out_fill
);

  int occupancy;
  logic egr_in_pkt;
  int egr_beats;
  beatcnt_t egr_expect;
  logic lane_in_pkt;
  logic resumed;
  int lane_dws;
  int lane_expect;
  logic counters_zero;
  logic [NumHopIds-1:0] ded_ok_q;
  logic [NumHopIds-1:0] ded_ok_decided;
  logic synced_q;
  logic synced_decided;
  logic [NumHopIds-1:0] pending_nz;
  logic [NumHopIds-1:0] last_wrong;
  logic shared_debit;
  logic returned;
  int shared_now;

  always_comb begin
    counters_zero = (shared_free == '0);
    for (int h = 0; h < NumHopIds; h++) begin
      if (credit[h] != '0 || pending[h] != '0) counters_zero = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Crossbar side

  // beats the crossbar has put in and not had back
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      occupancy <= 0;
    end else begin
      occupancy <= occupancy + int'(egr_valid) - int'(room_ret);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      egr_in_pkt <= 1'b0;
      egr_beats  <= 0;
      egr_expect <= '0;
    end else if (egr_valid) begin
      egr_in_pkt <= !egr_eop;
      egr_beats  <= egr_sop ? 1 : egr_beats + 1;
      if (egr_sop) egr_expect <= pkt_beats(egr_len, egr_head_valid);
    end
  end

  a_room_bound :
  assert property (@(posedge clk) disable iff (rst || clear) occupancy <= BufBeats);
  a_room_ret_backed :
  assert property (@(posedge clk) disable iff (rst || clear) room_ret |-> occupancy > 0 || egr_valid);
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= BufBeats);
  // owed LinkDiscard counts never near the counter's wrap
  a_owed_bound :
  assert property (@(posedge clk) disable iff (rst) discard_owed <= BufBeats);
  // The egress writes the tail's free slot and the packer's output queue in
  // every cycle and moves only the pointers on a push, so both must keep a
  // free slot. The tail is left out while the buffer is empty.
  a_tail_room :
  assert property (@(posedge clk) disable iff (rst) tail_fill < BufBeats);
  a_bypass_info_empty :
  assert property (@(posedge clk) disable iff (rst) bypass |-> !info_head_valid && tail_fill == '0);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_fill < 3'(OutDepth));
  a_egr_framing :
  assert property (@(posedge clk) disable iff (rst || clear) egr_valid |-> (egr_sop == !egr_in_pkt));
  a_egr_len :
  assert property (@(posedge clk) disable iff (rst || clear)
      egr_valid && egr_sop |-> egr_len >= 1 && egr_len <= MaxPayloadBytes);
  // every packet comes in its own form's number of internal beats
  a_egr_beats :
  assert property (@(posedge clk) disable iff (rst || clear)
      egr_valid && egr_eop |-> (egr_sop ? 1 == int'(pkt_beats(
      egr_len, egr_head_valid
  )) : egr_beats + 1 == int'(egr_expect)));
  // the crossbar sees the link state through a flop
  a_hold_up :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) |-> hold == $past(
      link_up && link_recovery
  ));
  a_discard_down :
  assert property (@(posedge clk) disable iff (rst) $past(!rst) |-> discard == $past(!link_up));

  // ---------------------------------------------------------------------
  // Lane side

  logic [BeatDws-1:0] owned;
  logic ends_open;
  logic one_beat;
  dw_t header;

  // A sop in a beat with an open packet needs that packet's end before it
  assign ends_open = lane_eop && lane_in_pkt;
  assign one_beat = lane_sop && lane_eop && !lane_in_pkt;
  assign header = lane_data[32*lane_sop_dw+:32];

  always_comb begin
    for (int k = 0; k < BeatDws; k++) begin
      owned[k] = (lane_in_pkt && (!lane_eop || dwidx_t'(k) <= lane_eop_dw))
          || (lane_sop && dwidx_t'(k) >= lane_sop_dw && (!one_beat || dwidx_t'(k) <= lane_eop_dw));
    end
  end

  // Packet open on the lane and the DWs it has taken. A packet cut by
  // Recovery never ends, and the next start may then sit behind idle DWs.
  always_ff @(posedge clk) begin
    if (rst || !link_up || link_recovery) begin
      lane_in_pkt <= 1'b0;
      lane_dws <= 0;
      lane_expect <= 0;
    end else if (lane_valid && lane_ready) begin
      lane_in_pkt <= lane_sop ? !one_beat : lane_in_pkt && !lane_eop;
      if (lane_sop) begin
        lane_dws <= int'(BeatDws) - int'(lane_sop_dw);
        lane_expect <= 1 + (int'(hdr_len(header[15:8])) + 3) / 4;
      end else begin
        lane_dws <= lane_dws + int'(BeatDws);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) resumed <= 1'b0;
    else if (link_recovery && lane_in_pkt) resumed <= 1'b1;
    else if (lane_valid && lane_ready) resumed <= 1'b0;
  end

  a_lane_stable :
  assert property (@(posedge clk)
      disable iff (rst || !link_up || link_recovery || !link_up_pin || link_recovery_pin)
      !rst && lane_valid && !lane_ready |=> lane_valid && $stable(
      lane_data
  ) && $stable(
      lane_sop
  ) && $stable(
      lane_eop
  ) && $stable(
      lane_sop_dw
  ) && $stable(
      lane_eop_dw
  ) && $stable(
      lane_poison
  ));
  a_lane_poison_eop :
  assert property (@(posedge clk) disable iff (rst) lane_valid && lane_poison |-> lane_eop);
  // one start and one end per beat, the start after the open packet's end
  a_lane_start_after_end :
  assert property (@(posedge clk) disable iff (rst || !link_up || link_recovery)
      lane_valid && lane_sop && lane_in_pkt |-> lane_eop && lane_sop_dw == lane_eop_dw + 3'd1);
  a_lane_end_open :
  assert property (@(posedge clk) disable iff (rst || !link_up || link_recovery)
      lane_valid && lane_eop && !lane_in_pkt |-> lane_sop && lane_eop_dw >= lane_sop_dw);
  a_lane_start_fresh :
  assert property (@(posedge clk) disable iff (rst || !link_up || link_recovery)
      lane_valid && lane_sop && !lane_in_pkt && !resumed |-> lane_sop_dw == '0);
  a_lane_header :
  assert property (@(posedge clk) disable iff (rst || !link_up || link_recovery)
      lane_valid && lane_sop |-> header[7:0] == hec_calc(
      header[31:8]
  ) && header[26:23] == '0);
  a_lane_length :
  assert property (@(posedge clk) disable iff (rst || !link_up || link_recovery)
      lane_valid && lane_eop && ends_open |-> lane_dws + int'(lane_eop_dw) + 1 == lane_expect);
  a_lane_length_one :
  assert property (@(posedge clk) disable iff (rst || !link_up || link_recovery)
      lane_valid && one_beat |->
      int'(lane_eop_dw) - int'(lane_sop_dw) + 1 == 1 + (int'(hdr_len(
      header[15:8]
  )) + 3) / 4);
  a_lane_quiet_down :
  assert property (@(posedge clk) disable iff (rst) !link_up |-> !lane_valid);
  a_lane_quiet_recovery :
  assert property (@(posedge clk) disable iff (rst) link_recovery |-> !lane_valid);
  // the beat leaves in the cycle the pins show the link lost
  a_lane_quiet_pins :
  assert property (@(posedge clk) disable iff (rst)
      !link_up_pin || link_recovery_pin |-> !lane_valid);

  for (genvar k = 0; k < BeatDws; k++) begin : g_idle
    a_lane_idle_dw :
    assert property (@(posedge clk) disable iff (rst || !link_up || link_recovery)
        lane_valid && !owned[k] |-> lane_data[32*k+:32] == '0);
  end

  // The packer keeps DWs past its count at zero, so idle DWs go out as zero
  a_carry_bound :
  assert property (@(posedge clk) disable iff (rst) carry_dws <= 4'(CarryDws));
  for (genvar k = 0; k < CarryDws; k++) begin : g_carry
    a_carry_zero :
    assert property (@(posedge clk) disable iff (rst) 4'(k) >= carry_dws |-> carry[k] == '0);
  end

  // ---------------------------------------------------------------------
  // Credits

  // Shared count with the changes still in its pipeline, as the credit
  // rules define it
  assign shared_now = int'(shared_free) + int'(shared_change[0]) + int'(shared_change[1])
      + int'(shared_change[2]);

  // The debit, refund and record inputs are the ones applied to the counters
  // this cycle. A debit applied now was decided two cycles earlier, so the
  // offer and the sync state are read as of that decision. A decision in
  // the first Recovery cycle is applied after the sender has left synced,
  // and no decision comes out of reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      ded_ok_q <= '0;
      ded_ok_decided <= '0;
      synced_q <= 1'b0;
      synced_decided <= 1'b0;
    end else begin
      ded_ok_q <= ded_ok;
      ded_ok_decided <= ded_ok_q;
      synced_q <= synced;
      synced_decided <= synced_q;
    end
  end

  // ded_last marks exactly one credit left once the debit in flight is
  // counted, as the crossbar reads it
  always_comb begin
    for (int h = 0; h < NumHopIds; h++) begin
      pending_nz[h] = (pending[h] != '0);
      last_wrong[h] = ded_last[h] && (!ded_ok[h] || (int'(credit[h]) - int'(
          debit_valid && (debit_hopid == hopid_t'(h))
      ) != 1));
    end
  end

  assign shared_debit = debit_valid && (debit_hopid != '0) && (credit[debit_hopid] <= 0);
  assign returned = (rec_valid && (rec.op inside {CrecAdd, CrecSet}) && (rec.hopid == debit_hopid))
      || (refund_valid && (refund_hopid == debit_hopid))
      || (self_refund_valid && (self_refund_hopid == debit_hopid));

  a_pending_handover :
  assert property (@(posedge clk) disable iff (rst || clear || !link_up)
      (handover_applied & ~pending_nz) == '0);
  a_ded_last :
  assert property (@(posedge clk) disable iff (rst) last_wrong == '0);

  a_synced_all_hops :
  assert property (@(posedge clk) disable iff (rst) synced |-> all_hops_synced);
  a_synced_quiet_recovery :
  assert property (@(posedge clk) disable iff (rst) link_recovery |=> !synced);

  // Packets outstanding on a HopID stay within its allocation plus the
  // shared credits it holds. A debit past the allocation must find a shared
  // credit free, with every applied SET counted, unless the crossbar decided
  // on dedicated credit or a grant of the HopID meets the debit in its cycle.
  // The sender must have been synced when the packet was decided.
  a_outstanding_within_credit :
  assert property (@(posedge clk) disable iff (rst || !link_up)
      shared_debit && !returned && !ded_ok_decided[debit_hopid] |-> synced_decided
      && shared_now > 0);

  // A flow with ESE clear is decided on ded_ok alone, so a debit that
  // follows a dedicated offer must never be booked as shared.
  a_dedicated_debit :
  assert property (@(posedge clk) disable iff (rst || !link_up || clear)
      debit_valid && (debit_hopid != '0) && ded_ok_decided[debit_hopid] |-> !shared_debit);

  // A packet cut by Recovery leaves pending in the first Recovery cycle,
  // ahead of any SYNC of the resynchronization
  a_cut_handover :
  assert property (@(posedge clk) disable iff (rst)
      cut_valid |-> link_up && link_recovery && !$past(
      link_recovery
  ));

  // ---------------------------------------------------------------------
  // Status

  a_empty :
  assert property (@(posedge clk) disable iff (rst)
      empty |-> count == '0 && !staged && !part_sent && !lane_valid);
  a_empty_rises :
  assert property (@(posedge clk) disable iff (rst)
      count == '0 && !staged && !part_sent && !egr_valid |=> empty);
  a_credits_clear :
  assert property (@(posedge clk) disable iff (rst) credits_clear |-> counters_zero);
  a_credits_clear_down :
  assert property (@(posedge clk) disable iff (rst) !link_up |-> ##2 credits_clear);
  a_credits_clear_loss :
  assert property (@(posedge clk) disable iff (rst) clear |=> credits_clear && !synced);
  a_status_reset :
  assert property (@(posedge clk) rst |=> empty && credits_clear);

  a_lane_reset :
  assert property (@(posedge clk) rst |=> !lane_valid);

endmodule
