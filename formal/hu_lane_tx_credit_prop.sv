// Proof wrapper of the lane egress credit counters. The partner's receiver
// and the crossbar are modelled by assumptions on the inputs, and ghost
// counters track what each side owes, so the credit of every HopID can be
// checked against its allocation. Run with a reduced HopID count.
module hu_lane_tx_credit_prop
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned MaxPool = 4,
    parameter int unsigned MaxAlloc = 3,
    parameter bit CutBeforeSync = 1'b1,
    parameter int unsigned Part = 0
) (
    input logic   clk,
    input logic   rst,
    input logic   clear,
    input logic   link_up,
    input logic   link_recovery,
    input logic   link_up_pin,
    input logic   crec_valid,
    input crec_t  crec,
    input logic   debit_valid,
    input hopid_t debit_hopid,
    input logic   refund_valid,
    input hopid_t refund_hopid,
    input logic   self_refund_valid,
    input logic   handover_valid,
    input hopid_t handover_hopid,
    input logic   cut_valid,
    input hopid_t cut_hopid
);

  localparam int unsigned Flows = NumHopIds;
  localparam int unsigned GhostBits = 8;
  localparam int unsigned SumBits = 14;

  typedef logic [GhostBits-1:0] ghost_t;
  typedef logic signed [SumBits-1:0] sum_t;

  logic [NumHopIds-1:0] ded_ok;
  logic shared_ok;
  logic synced;

  hu_lane_tx_credit u_dut (
      .clk              (clk),
      .rst              (rst),
      .clear            (clear),
      .link_up          (link_up),
      .link_recovery    (link_recovery),
      .link_up_pin      (link_up_pin),
      .crec_valid       (crec_valid),
      .crec             (crec),
      .debit_valid      (debit_valid),
      .debit_hopid      (debit_hopid),
      .refund_valid     (refund_valid),
      .refund_hopid     (refund_hopid),
      .self_refund_valid(self_refund_valid),
      .self_refund_hopid(handover_hopid),
      .handover_valid   (handover_valid),
      .handover_hopid   (handover_hopid),
      .cut_valid        (cut_valid),
      .cut_hopid        (cut_hopid),
      .ded_ok           (ded_ok),
      .shared_ok        (shared_ok),
      .synced           (synced)
  );

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (rst);
  end

  // The link unit's copy follows the pin by a cycle, in reset too
  logic pin_q;

  always_ff @(posedge clk) pin_q <= link_up_pin;

  always_comb begin
    if (!initial_cycle) assume (link_up == pin_q);
  end

  // Ghost state. A debit, refund or handover is applied one cycle after it
  // arrives and a record two cycles after, as in the unit, so every ghost
  // counter changes in the cycle the unit's does.
  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseSync,
    PhaseUp
  } phase_e;

  phase_e phase;
  hopid_t sync_next;
  logic accept;
  logic rec_accept;
  logic link_up_q;
  logic rec_early_valid;
  crec_t rec_early;
  logic rec_valid;
  crec_t rec;
  logic ev_debit;
  hopid_t ev_debit_hopid;
  logic ev_refund;
  hopid_t ev_refund_hopid;
  logic ev_handover;
  hopid_t ev_handover_hopid;
  logic ev_delivered;
  logic ev_cut;
  hopid_t ev_cut_hopid;
  logic recovery_q;
  ghost_t pool;
  ghost_t [Flows-1:0] owed;
  ghost_t [Flows-1:0] pend;
  ghost_t [Flows-1:0] alloc;
  logic delivered;
  logic [Flows-1:0] sync_seen;

  assign accept = link_up && !clear;
  assign rec_accept = link_up_pin && !clear;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_up_q <= 1'b0;
      rec_early_valid <= 1'b0;
      rec_early <= '0;
      rec_valid <= 1'b0;
      rec <= '0;
      ev_debit <= 1'b0;
      ev_debit_hopid <= '0;
      ev_refund <= 1'b0;
      ev_refund_hopid <= '0;
      ev_handover <= 1'b0;
      ev_handover_hopid <= '0;
      ev_delivered <= 1'b0;
      ev_cut <= 1'b0;
      ev_cut_hopid <= '0;
      recovery_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
      rec_early_valid <= crec_valid && rec_accept;
      rec_early <= crec;
      rec_valid <= rec_early_valid && accept;
      rec <= rec_early;
      ev_debit <= debit_valid && accept && (debit_hopid != '0);
      ev_debit_hopid <= debit_hopid;
      ev_refund <= refund_valid && accept && (refund_hopid != '0);
      ev_refund_hopid <= refund_hopid;
      ev_handover <= handover_valid && accept && (handover_hopid != '0);
      ev_handover_hopid <= handover_hopid;
      ev_delivered <= delivered && accept;
      ev_cut <= cut_valid && accept && (cut_hopid != '0);
      ev_cut_hopid <= cut_hopid;
      recovery_q <= link_recovery;
    end
  end

  // the partner's record sequence
  always_ff @(posedge clk) begin
    if (rst || !link_up_pin || link_recovery) begin
      phase <= PhaseIdle;
      sync_next <= 7'd1;
    end else if (crec_valid) begin
      if (crec.op == CrecSharedSet) begin
        phase <= PhaseSync;
        sync_next <= 7'd1;
      end else if (crec.op == CrecSync) begin
        sync_next <= sync_next + 7'd1;
      end else if (crec.op == CrecSyncDone) begin
        phase <= PhaseUp;
      end
    end
  end

  assign delivered = handover_valid && !self_refund_valid && synced && (handover_hopid != '0);

  // HopIDs whose SYNC the unit has applied since Recovery or link up
  always_ff @(posedge clk) begin
    for (int h = 0; h < Flows; h++) begin
      if (rst || !link_up || link_recovery || clear) sync_seen[h] <= 1'b0;
      else if (rec_valid && rec.op == CrecSharedSet) sync_seen[h] <= 1'b0;
      else if (rec_valid && rec.op == CrecSync && rec.hopid == hopid_t'(h)) sync_seen[h] <= 1'b1;
    end
  end

  // upstream loss clears the unit as a link drop does
  always_ff @(posedge clk) begin
    if (rst || !link_up_q || clear) pool <= '0;
    else if (rec_valid && rec.op == CrecSharedSet) pool <= rec.count;
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < Flows; h++) begin
      if (rst || !link_up_q) begin
        owed[h]  <= '0;
        pend[h]  <= '0;
        alloc[h] <= '0;
      end else begin
        logic hit_rec;
        hit_rec = rec_valid && (rec.hopid == hopid_t'(h)) && (h != 0);

        // a refund that finds nothing pending was written off by a link drop
        // or upstream loss
        pend[h] <= clear ? '0 : pend[h]
            + ghost_t'(ev_debit && ev_debit_hopid == hopid_t'(h))
            - ghost_t'(ev_refund && ev_refund_hopid == hopid_t'(h) && (pend[h] != '0 ||
            (ev_debit && ev_debit_hopid == hopid_t'(h))))
            - ghost_t'(ev_handover && ev_handover_hopid == hopid_t'(h))
            - ghost_t'(ev_cut && ev_cut_hopid == hopid_t'(h));

        if (hit_rec && rec.op == CrecSync) owed[h] <= rec.held;
        else
          owed[h] <= owed[h] + ghost_t'(ev_delivered && ev_handover_hopid == hopid_t'(h))
              - ((hit_rec && rec.op == CrecAdd) ? ghost_t'(rec.count) : '0);

        if (hit_rec && (rec.op == CrecSet || rec.op == CrecSync)) alloc[h] <= rec.count;
        if ((rec_valid && rec.op == CrecSharedSet) || clear) alloc[h] <= '0;
      end
    end
  end

  // Inputs. Every HopID is in the reduced table.
  always_comb begin
    assume (crec.hopid < hopid_t'(Flows));
    assume (debit_hopid < hopid_t'(Flows));
    assume (refund_hopid < hopid_t'(Flows));
    assume (handover_hopid < hopid_t'(Flows));
    assume (cut_hopid < hopid_t'(Flows));
  end

  // Partner: SHARED_SET, SYNC for HopIDs 1 upwards, SYNC_DONE, then ADD and
  // SET only, never in Recovery. A record may come in the first cycle the
  // pin shows the link up, and one in the cycle it falls is ignored. An ADD
  // returns no more than the partner holds of that HopID.
  ghost_t in_flight_add;

  assign in_flight_add = ((rec_valid && rec.op == CrecAdd && rec.hopid == crec.hopid) ?
      rec.count : '0) + ((rec_early_valid && rec_early.op == CrecAdd &&
      rec_early.hopid == crec.hopid) ? rec_early.count : '0);

  always_comb begin
    if (!(link_up_pin || link_up) || link_recovery) assume (!crec_valid);
    if (crec_valid) begin
      assume (crec.op inside {CrecAdd, CrecSet, CrecSharedSet, CrecSync, CrecSyncDone});
      if (phase == PhaseIdle) assume (crec.op == CrecSharedSet);
      if (phase == PhaseSync) begin
        if (sync_next == hopid_t'(Flows))
          assume (crec.op == CrecSyncDone);
          else assume (crec.op == CrecSync && crec.hopid == sync_next);
      end
      if (phase == PhaseUp) assume (crec.op inside {CrecAdd, CrecSet} && crec.hopid != '0);
      if (crec.op == CrecSharedSet) assume (crec.count <= 8'(MaxPool));
      if (crec.op inside {CrecSet, CrecSync}) assume (crec.count <= 8'(MaxAlloc));
      if (crec.op == CrecSync) assume (crec.held <= 8'(MaxAlloc));
      if (crec.op == CrecAdd) begin
        assume (crec.count != '0);
        // a SYNC still on its way will reset what the partner holds
        assume (!(rec_valid && rec.op == CrecSync && rec.hopid == crec.hopid));
        assume (!(rec_early_valid && rec_early.op == CrecSync && rec_early.hopid == crec.hopid));
        assume (in_flight_add <= owed[crec.hopid]);
        assume (crec.count <= owed[crec.hopid] - in_flight_add);
      end
    end
  end

  // Crossbar and logical layer: a debit only for an eligible flow, a refund
  // or handover only of a packet still pending (or a stale refund of one
  // that a link drop wrote off), and a self refund only with
  // the handover of a poisoned packet. A packet reaches the partner only
  // while the credits are in step.
  always_comb begin
    if (debit_valid && debit_hopid != '0) assume (ded_ok[debit_hopid] || shared_ok);
    for (int h = 1; h < Flows; h++) begin
      logic   hit_debit;
      logic   hit_refund;
      logic   hit_handover;
      logic   hit_cut;
      ghost_t pend_now;
      hit_debit = debit_valid && debit_hopid == hopid_t'(h);
      hit_refund = refund_valid && refund_hopid == hopid_t'(h);
      hit_handover = handover_valid && handover_hopid == hopid_t'(h);
      hit_cut = cut_valid && cut_hopid == hopid_t'(h);
      // pending once the events already registered are applied
      pend_now = pend[h] + ghost_t'(ev_debit && ev_debit_hopid == hopid_t'(h))
          - ghost_t'(ev_refund && ev_refund_hopid == hopid_t'(h) && (pend[h] != '0 ||
          (ev_debit && ev_debit_hopid == hopid_t'(h))))
          - ghost_t'(ev_handover && ev_handover_hopid == hopid_t'(h))
          - ghost_t'(ev_cut && ev_cut_hopid == hopid_t'(h));
      assume ((pend_now >= ghost_t'(hit_refund) + ghost_t'(hit_handover) + ghost_t'(hit_cut))
          || (pend_now == '0 && hit_refund && !hit_handover && !hit_debit && !hit_cut));
    end
    if (!link_up) assume (!refund_valid && !handover_valid && !debit_valid && !cut_valid);

    // A cut packet started on the lane while the credits were in step, and
    // it leaves pending in the first Recovery cycle
    if (cut_valid) assume (link_recovery && !recovery_q && synced);
    if (self_refund_valid) assume (handover_valid && synced && !link_recovery);
    if (handover_valid && synced) assume (!link_recovery);

    // A handover while the credits are out of step is the last beat of a
    // packet cut by Recovery. SYNC counted that packet as pending, so the
    // balance holds only if the cut ends before the SYNC of its HopID.
    // The handover is applied a cycle after it is presented, so that SYNC
    // must not be in either record register yet.
    if (CutBeforeSync && handover_valid && !synced) begin
      assume (!sync_seen[handover_hopid]);
      assume (!(rec_valid && rec.op == CrecSync && rec.hopid == handover_hopid));
      assume (!(rec_early_valid && rec_early.op == CrecSync && rec_early.hopid == handover_hopid));
    end
  end

  // Sums over the table
  sum_t shared_pipe;
  sum_t overdraft_sum;
  sum_t [Flows-1:0] credit;
  ghost_t [Flows-1:0] pending;
  ghost_t [Flows-1:0] granted;

  always_comb begin
    for (int h = 0; h < Flows; h++) begin
      credit[h]  = sum_t'(u_dut.credit[h]);
      pending[h] = ghost_t'(u_dut.pending[h]);
      granted[h] = ghost_t'(u_dut.alloc[h]);
    end
    shared_pipe = sum_t'(u_dut.shared_free);
    for (int k = 0; k < 3; k++) begin
      shared_pipe = shared_pipe + sum_t'(u_dut.ev_delta[k]);
      if (u_dut.picked_first_q[k]) shared_pipe = shared_pipe + sum_t'(u_dut.delta[k]);
    end
    overdraft_sum = '0;
    for (int h = 0; h < Flows; h++) begin
      if (credit[h] < 0) overdraft_sum = overdraft_sum - credit[h];
    end
  end

  // Part 1 proves the pending and allocation lemmas, part 2 the shared
  // count and part 3 the balance, which takes the lemmas of part 1 as
  // assumptions. Part 0 asserts everything at once.
  localparam bit CheckLemmas = (Part == 0) || (Part == 1);
  localparam bit CheckShared = (Part == 0) || (Part == 2);
  localparam bit CheckBalance = (Part == 0) || (Part == 3);

  // Shared count is the pool less every HopID's overdraft, counting the
  // changes still on their way to the shared count
  if (CheckShared) begin : g_shared
    a_shared_identity :
    assert property (@(posedge clk) rst || shared_pipe == sum_t'(pool) - overdraft_sum);

    a_shared_bound :
    assert property (@(posedge clk) rst || shared_pipe <= sum_t'(pool));
  end

  // per HopID: pending exact, credits kept, never above the allocation
  for (genvar h = 1; h < Flows; h++) begin : g_flow
    logic pending_ok;
    logic alloc_ok;

    assign pending_ok = rst || pending[h] == pend[h];
    assign alloc_ok   = rst || !synced || granted[h] == alloc[h];

    if (CheckLemmas) begin : g_lemma
      a_pending :
      assert property (@(posedge clk) pending_ok);

      a_alloc :
      assert property (@(posedge clk) alloc_ok);
    end else if (CheckBalance) begin : g_lemma
      m_pending :
      assume property (@(posedge clk) pending_ok);

      m_alloc :
      assume property (@(posedge clk) alloc_ok);
    end

    if (CheckBalance) begin : g_balance
      a_conserved :
      assert property (@(posedge clk) rst || !synced ||
          credit[h] + sum_t'(pend[h]) + sum_t'(owed[h]) == sum_t'(alloc[h]));

      a_credit_bound :
      assert property (@(posedge clk) rst || !synced || credit[h] <= sum_t'(alloc[h]));
    end
  end

endmodule
