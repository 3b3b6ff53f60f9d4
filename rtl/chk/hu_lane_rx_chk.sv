// Lane ingress checker
module hu_lane_rx_chk #(
    parameter int unsigned Adp = 1
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    clear,
    input logic                    link_up,
    input logic                    link_recovery,
    input logic                    look_req,
    input logic                    look_valid,
    input logic                    enq_valid,
    input logic                    enq_ready,
    input logic                    enq_sop,
    input logic                    enq_eop,
    input logic                    enq_poison,
    input hu_pkg::beat_t           enq_data,
    input hu_pkg::pkt_desc_t       enq_desc,
    input logic                    start_accept,
    input logic                    sending_more,
    input logic                    crec_valid,
    input hu_own_pkg::crec_t       crec,
    input logic                    buf_rec_valid,
    input hu_own_pkg::crec_t       buf_rec,
    input logic              [7:0] rel_counter,
    input logic                    rel_stage,
    input logic                    rel_restart,
    input logic                    occ_req,
    input logic                    raise_set,
    input logic              [6:0] raise_room,
    input logic                    lr_req,
    input logic              [7:0] err_inc
);

  import hu_pkg::*;
  import hu_own_pkg::*;

  localparam hopid_t LastHopId = hopid_t'(NumHopIds - 1);

  // A disable condition reads current values, and clear has already fallen
  // at the edge that closes its cycle, so a registered copy masks the clear
  // cycle itself, whose beats are dropped. A reset is not masked that way,
  // so the properties that look ahead carry the sampled reset in their
  // antecedent.
  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || clear || clear_q);

  logic     link_ok;
  logic     open_q;
  beatcnt_t beats_q;
  len_t     len_q;
  beatcnt_t beats;
  len_t     len;

  assign link_ok = link_up && !link_recovery;

  function automatic dw_t head_mask(input len_t length);
    dw_t mask;
    for (int b = 0; b < 4; b++) mask[31-8*b-:8] = (b < int'(length)) ? 8'hFF : 8'h00;
    return mask;
  endfunction

  // Bytes of the last internal beat of the head form that the Length covers
  function automatic beat_t tail_mask(input len_t length);
    beat_t mask;
    int    used;
    used = int'(length) - 4 - 32 * (int'(pkt_beats(length, 1'b1)) - 1);
    for (int b = 0; b < BeatBytes; b++) begin
      mask[32*(b/4)+31-8*(b%4)-:8] = (b < used) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction
  assign beats = enq_sop ? beatcnt_t'(1) : beats_q + beatcnt_t'(1);
  assign len   = enq_sop ? enq_desc.len : len_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      open_q  <= 1'b0;
      beats_q <= '0;
      len_q   <= '0;
    end else if (enq_valid) begin
      open_q  <= !enq_eop;
      beats_q <= beats;
      len_q   <= len;
    end
  end

  // The buffer never holds back a lane, and the table never waits
  a_enq_ready :
  assert property (enq_valid |-> enq_ready)
  else $error("lane ingress: buffer not ready");

  a_lookup :
  assert property (!rst && look_req |=> look_valid)
  else $error("lane ingress: lookup without a result");

  // Internal packets: framed, consecutive, never longer than their Length
  a_enq_sop :
  assert property (enq_valid && !enq_sop |-> open_q)
  else $error("lane ingress: beat outside a packet");

  a_enq_nested :
  assert property (enq_valid && enq_sop |-> !open_q)
  else $error("lane ingress: sop inside a packet");

  a_enq_consecutive :
  assert property (!rst && enq_valid && !enq_eop |=> enq_valid && !enq_sop)
  else $error("lane ingress: gap inside a packet");

  a_enq_beats :
  assert property (enq_valid |-> beats <= pkt_beats(len, 1'b1))
  else $error("lane ingress: packet longer than its Length");

  a_enq_whole :
  assert property (enq_valid && enq_eop && !enq_poison |-> beats == pkt_beats(len, 1'b1))
  else $error("lane ingress: short packet not poisoned");

  a_enq_desc :
  assert property (enq_valid && enq_sop |-> enq_desc.in_adp == adp_t'(Adp) && enq_desc.len != '0)
  else $error("lane ingress: bad descriptor");

  // The lane ingress always sends the head form, with zeros past the Length
  a_enq_head :
  assert property (enq_valid && enq_sop |-> enq_desc.head_valid)
  else $error("lane ingress: first beat without its head DW");

  a_enq_head_pad :
  assert property (enq_valid && enq_sop |-> (enq_desc.head & ~head_mask(enq_desc.len)) == '0)
  else $error("lane ingress: head DW bytes past the Length");

  a_enq_pad :
  assert property (enq_valid && beats == pkt_beats(
      len, 1'b1
  ) |-> (enq_data & ~tail_mask(
      len
  )) == '0)
  else $error("lane ingress: beat bytes past the Length");

  // A spacing overrun is dropped whole, and the spacing rule keeps a new
  // packet from starting before the last one has left
  a_overrun_drop :
  assert property (err_inc[ErrRxOverrun] |-> !(enq_valid && enq_sop))
  else $error("lane ingress: overrun start enqueued");

  a_start_alone :
  assert property (start_accept |-> !sending_more)
  else $error("lane ingress: start accepted while a packet is still being sent");

  a_sop_poison :
  assert property (enq_valid && enq_sop && !enq_eop |-> !enq_poison)
  else $error("lane ingress: poison on sop");

  // Link Recovery request goes with the HecDropped count
  a_lr_req :
  assert property (lr_req |-> err_inc[ErrHecDropped])
  else $error("lane ingress: lr_req without an uncorrectable header");

  // Credit records: decided on a working link, well formed, resync in order
  a_crec_link :
  assert property (crec_valid |-> $past(link_ok))
  else $error("lane ingress: credit record while the link is down");

  a_crec_add :
  assert property (crec_valid && crec.op == CrecAdd |-> crec.hopid != '0 && crec.count != '0)
  else $error("lane ingress: empty or HopID 0 ADD");

  a_crec_op :
  assert property (crec_valid |-> crec.op inside {CrecAdd, CrecSet, CrecSharedSet, CrecSync,
                                                  CrecSyncDone})
  else $error("lane ingress: unknown credit record");

  a_resync_first :
  assert property (disable iff (rst || clear || clear_q || !link_ok)
                   !rst && crec_valid && crec.op == CrecSharedSet |=>
                   crec_valid && crec.op == CrecSync && crec.hopid == hopid_t'(1))
  else $error("lane ingress: SHARED_SET not followed by SYNC of HopID 1");

  a_resync_next :
  assert property (disable iff (rst || clear || clear_q || !link_ok)
                   !rst && crec_valid && crec.op == CrecSync && crec.hopid != LastHopId |=>
                   crec_valid && crec.op == CrecSync && crec.hopid == $past(
      crec.hopid
  ) + 1'b1)
  else $error("lane ingress: SYNC records out of order");

  a_resync_done :
  assert property (disable iff (rst || clear || clear_q || !link_ok)
                   !rst && crec_valid && crec.op == CrecSync && crec.hopid == LastHopId |=>
                   crec_valid && crec.op == CrecSyncDone)
  else $error("lane ingress: SYNC_DONE missing after the last SYNC");

  // A raise is sized by a room that shows every raise before it
  a_set_apart :
  assert property (crec_valid && crec.op == CrecSet |=> !(crec_valid && crec.op == CrecSet))
  else $error("lane ingress: SET right behind a SET");

  a_raise_wait :
  assert property (raise_set |=> !raise_set [* 6])
  else $error("lane ingress: raise SET before the room showed the last one");

  a_raise_room :
  assert property (raise_set |-> raise_room != '0)
  else $error("lane ingress: raise SET without room");

  // The buffer port carries every record of the link port, and RELEASEs alone
  a_crec_no_release :
  assert property (crec_valid |-> crec.op != CrecRelease)
  else $error("lane ingress: RELEASE on the link");

  a_buf_rec :
  assert property (crec_valid |-> buf_rec_valid && buf_rec == crec)
  else $error("lane ingress: record on the link but not to the buffer");

  a_buf_rec_only :
  assert property (buf_rec_valid && !crec_valid |-> buf_rec.op == CrecRelease)
  else $error("lane ingress: record to the buffer alone that is not a RELEASE");

  a_release_form :
  assert property (buf_rec_valid && buf_rec.op == CrecRelease |-> buf_rec.hopid != '0 &&
                   buf_rec.held == '0)
  else $error("lane ingress: RELEASE of HopID 0 or with cells held");

  // A RELEASE carries the return count as it stands and leaves it there
  a_release_count :
  assert property (buf_rec_valid && buf_rec.op == CrecRelease |-> buf_rec.count == rel_counter)
  else $error("lane ingress: RELEASE count is not the return count");

  a_release_keep :
  assert property (rel_stage |-> !rel_restart)
  else $error("lane ingress: RELEASE restarted the return counter");

  // Working cycles since the last stop of the link and since the last SET
  // or SYNC of each HopID, counted from the cycle after the record
  int unsigned work_q;
  int unsigned stop_work_q;
  int unsigned grant_work_q[NumHopIds];
  int unsigned work_next;

  assign work_next = work_q + (link_ok ? 1 : 0);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      work_q <= 0;
      stop_work_q <= 0;
      for (int h = 0; h < NumHopIds; h++) grant_work_q[h] <= 0;
    end else begin
      work_q <= work_next;
      if (!link_ok) stop_work_q <= work_q;
      if (crec_valid && crec.op inside {CrecSet, CrecSync}) grant_work_q[crec.hopid] <= work_next;
    end
  end

  a_release_wait :
  assert property (buf_rec_valid && buf_rec.op == CrecRelease |->
                   work_q - grant_work_q[buf_rec.hopid] >= ReleaseEpoch &&
                   work_q - stop_work_q >= ReleaseEpoch)
  else $error("lane ingress: RELEASE too soon after a SET, SYNC or stop of its HopID");

  a_occ_link :
  assert property (occ_req |-> $past(link_ok))
  else $error("lane ingress: occupancy read while the link is down");

endmodule
