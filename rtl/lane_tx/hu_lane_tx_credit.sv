// Credit counters of one lane egress. Each output HopID keeps a signed
// credit (allocation less outstanding) and a pending count, and one shared
// free count covers the partner's pool. Every entry computes its own next
// value from all of the cycle's events, and the shared count follows one
// cycle later from the change in each touched entry's overdraft.
module hu_lane_tx_credit
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,
    input logic link_up,
    input logic link_recovery,

    input logic  crec_valid,
    input crec_t crec,

    input logic   debit_valid,
    input hopid_t debit_hopid,
    input logic   refund_valid,
    input hopid_t refund_hopid,
    input logic   self_refund_valid,
    input hopid_t self_refund_hopid,
    input logic   handover_valid,
    input hopid_t handover_hopid,

    output logic [NumHopIds-1:0] ded_ok,
    output logic                 shared_ok,
    output logic                 synced,
    output logic                 credits_clear
);

  localparam int unsigned CreditBits = 10;
  localparam int unsigned DeltaBits = CreditBits + 1;
  localparam int unsigned PendBits = 8;
  localparam int unsigned SharedBits = 10;
  localparam int unsigned NumEvents = 3;

  typedef logic signed [CreditBits-1:0] credit_t;
  typedef logic signed [DeltaBits-1:0] delta_t;
  typedef logic [PendBits-1:0] pend_t;
  typedef logic signed [SharedBits-1:0] shared_t;

  typedef enum logic [1:0] {
    SyncNone,
    SyncBusy,
    SyncDone
  } sync_e;

  // event order in the per-cycle arrays
  localparam int unsigned EvCrec = 0;
  localparam int unsigned EvRefund = 1;
  localparam int unsigned EvSelf = 2;

  logic crec_q_valid;
  crec_t crec_q;
  logic [NumHopIds-1:0] crec_hit_q;

  credit_t credit[NumHopIds];
  credit_t credit_next[NumHopIds];
  pend_t pending[NumHopIds];
  pend_t pending_next[NumHopIds];
  logic [7:0] alloc[NumHopIds];
  logic [7:0] alloc_next[NumHopIds];
  delta_t delta[NumEvents];

  logic ev_valid[NumEvents];
  hopid_t ev_hopid[NumEvents];
  logic ev_first[NumEvents];
  delta_t ev_delta_q[NumEvents];
  shared_t shared_free;

  logic rec_add;
  logic [NumHopIds-1:0] ded_credit;
  logic debit_shared;
  logic rec_set;
  logic rec_shared_set;
  logic rec_sync;
  logic rec_sync_done;
  sync_e sync_state;
  logic [NumHopIds-1:0] hop_synced;
  logic all_synced;
  logic [NumHopIds-1:0] entry_zero;
  logic at_zero;
  logic any_event;
  logic set_shrink;

  function automatic delta_t overdraft(input credit_t value);
    return (value < 0) ? -delta_t'(value) : '0;
  endfunction

  // input register
  always_ff @(posedge clk) begin
    if (rst) begin
      crec_q_valid <= 1'b0;
      crec_q <= '0;
    end else begin
      crec_q_valid <= crec_valid;
      crec_q <= crec;
    end
  end

  // The record's HopID is decoded ahead of its register, so each entry
  // reads one flop instead of a compare on a bus with 128 loads.
  always_ff @(posedge clk) begin
    if (rst) crec_hit_q <= '0;
    else crec_hit_q <= NumHopIds'(1) << crec.hopid;
  end

  // Records that do not fit the sync state are ignored. A sequence cut by
  // Recovery can still deliver its tail, and a late SYNC or SYNC_DONE must
  // not release flows whose credits were never set. Each entry checks its
  // own synced bit below, so these decodes need no HopID select.
  assign all_synced = &hop_synced[NumHopIds-1:1];
  assign rec_add = crec_q_valid && (crec_q.op == CrecAdd);
  assign rec_set = crec_q_valid && (crec_q.op == CrecSet);
  assign rec_shared_set = crec_q_valid && (crec_q.op == CrecSharedSet);
  assign rec_sync = crec_q_valid && (crec_q.op == CrecSync) && (sync_state == SyncBusy);
  assign rec_sync_done = crec_q_valid && (crec_q.op == CrecSyncDone) && (sync_state == SyncBusy)
      && all_synced;

  // The cycle's events, as every entry sees them
  typedef struct packed {
    logic       debit_valid;
    hopid_t     debit_hopid;
    logic       refund_valid;
    hopid_t     refund_hopid;
    logic       self_valid;
    hopid_t     self_hopid;
    logic       handover_valid;
    hopid_t     handover_hopid;
    logic       rec_add;
    logic       rec_set;
    logic       rec_sync;
    logic [7:0] rec_count;
    logic [7:0] rec_held;
  } events_t;

  typedef struct packed {
    credit_t    credit;
    pend_t      pending;
    logic [7:0] alloc;
    logic       synced;
  } entry_t;

  typedef struct packed {
    credit_t    credit;
    pend_t      pending;
    logic [7:0] alloc;
  } update_t;

  function automatic update_t entry_update(input hopid_t h, input logic hit_crec,
                                           input entry_t entry, input events_t events);
    update_t update;
    logic hit_crec_synced;
    logic hit_debit;
    logic hit_refund;
    logic hit_self;
    logic hit_handover;
    logic hit_sync;
    credit_t base;
    credit_t late;

    hit_crec_synced = hit_crec && entry.synced;
    hit_sync = events.rec_sync && hit_crec && !entry.synced;
    hit_debit = events.debit_valid && (events.debit_hopid == h);
    // A refund with nothing pending belongs to a debit that a link drop
    // has already written off, so it is ignored. The crossbar settles
    // every request within a few dozen cycles, long before the resync
    // lets a new debit of the HopID through, so a refund that meets a
    // debit in its cycle is always a live one.
    hit_refund = events.refund_valid && (events.refund_hopid == h)
        && ((entry.pending != '0) || hit_debit);
    hit_self = events.self_valid && (events.self_hopid == h) && entry.synced;
    hit_handover = events.handover_valid && (events.handover_hopid == h);

    update.pending = entry.pending + pend_t'(hit_debit) - pend_t'(hit_refund)
        - pend_t'(hit_handover);

    // The record's share comes from registers and is summed first, and the
    // late debit, refund and handover hits add at most two either way at
    // the end. A SYNC recomputes the credit from pending, so a refund of a
    // HopID that is not synced only lowers pending.
    if (hit_sync) begin
      base = credit_t'(events.rec_count) - credit_t'(events.rec_held) - credit_t'(entry.pending);
      late = credit_t'(hit_refund) + credit_t'(hit_handover) - credit_t'(hit_debit);
    end else begin
      base = entry.credit;
      if (events.rec_add && hit_crec_synced) base = entry.credit + credit_t'(events.rec_count);
      if (events.rec_set && hit_crec_synced)
        base = entry.credit + credit_t'(events.rec_count) - credit_t'(entry.alloc);
      late = credit_t'(hit_refund && entry.synced) + credit_t'(hit_self) - credit_t'(hit_debit);
    end
    update.credit = base + late;

    update.alloc  = entry.alloc;
    if ((events.rec_set && hit_crec_synced) || hit_sync) update.alloc = events.rec_count;

    // HopID 0 needs no credit
    if (h == 0) begin
      update.credit  = '0;
      update.pending = '0;
      update.alloc   = '0;
    end
    return update;
  endfunction

  events_t events;
  entry_t entry_of[NumHopIds];
  entry_t record_entry;

  always_comb begin
    events = '{
        debit_valid: debit_valid,
        debit_hopid: debit_hopid,
        refund_valid: refund_valid,
        refund_hopid: refund_hopid,
        self_valid: self_refund_valid,
        self_hopid: self_refund_hopid,
        handover_valid: handover_valid,
        handover_hopid: handover_hopid,
        rec_add: rec_add,
        rec_set: rec_set,
        rec_sync: rec_sync,
        rec_count: crec_q.count,
        rec_held: crec_q.held
    };
  end

  // per-entry update
  always_comb begin
    for (int h = 0; h < NumHopIds; h++) begin
      update_t update;
      entry_of[h] = '{
          credit: credit[h],
          pending: pending[h],
          alloc: alloc[h],
          synced: hop_synced[h]
      };
      update = entry_update(hopid_t'(h), crec_hit_q[h], entry_of[h], events);
      credit_next[h] = update.credit;
      pending_next[h] = update.pending;
      alloc_next[h] = update.alloc;
    end
  end

  // Two events of one cycle may name the same HopID. Only the first of them
  // carries that entry's change into the shared count.
  assign ev_valid[EvCrec]   = rec_add || rec_set || rec_sync;
  assign ev_hopid[EvCrec]   = crec_q.hopid;
  assign ev_valid[EvRefund] = refund_valid;
  assign ev_hopid[EvRefund] = refund_hopid;
  assign ev_valid[EvSelf]   = self_refund_valid;
  assign ev_hopid[EvSelf]   = self_refund_hopid;

  // Each event picks its entry from the registers and repeats that entry's
  // update, so the late debit and refund inputs meet only one entry's
  // arithmetic and no 128-way select. The debit's own share is taken on the
  // fast path below.
  // The record's entry is picked by AND-OR on its registered one-hot, which
  // keeps the fan-out of crec_q.hopid small.
  always_comb begin
    record_entry = '0;
    for (int h = 0; h < NumHopIds; h++) begin
      if (crec_hit_q[h]) record_entry = record_entry | entry_of[h];
    end
  end

  always_comb begin
    for (int k = 0; k < NumEvents; k++) begin
      entry_t picked;
      // only the credit of the picked entry feeds the shared count
      /* verilator lint_off UNUSEDSIGNAL */
      update_t update;
      /* verilator lint_on UNUSEDSIGNAL */
      logic debited;
      picked   = (k == EvCrec) ? record_entry : entry_of[ev_hopid[k]];
      update   = entry_update(ev_hopid[k], ev_hopid[k] == crec_q.hopid, picked, events);
      debited  = debit_valid && (debit_hopid == ev_hopid[k]);
      delta[k] = overdraft(picked.credit - credit_t'(debited)) - overdraft(update.credit);
    end
  end

  always_comb begin
    for (int k = 0; k < NumEvents; k++) begin
      ev_first[k] = ev_valid[k] && (ev_hopid[k] != '0);
      for (int j = 0; j < k; j++) begin
        if (ev_valid[j] && (ev_hopid[j] == ev_hopid[k])) ev_first[k] = 1'b0;
      end
    end
  end

  // counter registers
  always_ff @(posedge clk) begin
    if (rst || !link_up) begin
      for (int h = 0; h < NumHopIds; h++) begin
        credit[h]  <= '0;
        pending[h] <= '0;
        alloc[h]   <= '0;
      end
    end else if (rec_shared_set) begin
      // A resync rewrites every entry, so drop the old credits now and let
      // each SYNC start from zero; pending packets are still owed.
      for (int h = 0; h < NumHopIds; h++) begin
        credit[h]  <= '0;
        pending[h] <= clear ? '0 : pending_next[h];
        alloc[h]   <= '0;
      end
    end else begin
      for (int h = 0; h < NumHopIds; h++) begin
        credit[h]  <= credit_next[h];
        pending[h] <= clear ? '0 : pending_next[h];
        alloc[h]   <= alloc_next[h];
      end
    end
  end

  // shared count
  always_ff @(posedge clk) begin
    if (rst || !link_up) begin
      for (int k = 0; k < NumEvents; k++) ev_delta_q[k] <= '0;
      shared_free <= '0;
    end else begin
      for (int k = 0; k < NumEvents; k++) begin
        ev_delta_q[k] <= (ev_first[k] && !rec_shared_set) ? delta[k] : '0;
      end

      // A debit takes its shared credit in its own cycle, so the crossbar's
      // next decision two cycles on already sees it. Grants reach the count
      // a cycle later.
      if (rec_shared_set) shared_free <= shared_t'(crec_q.count);
      else
        shared_free <= shared_free + shared_t'(ev_delta_q[EvCrec])
            + shared_t'(ev_delta_q[EvRefund]) + shared_t'(ev_delta_q[EvSelf])
            - shared_t'(debit_shared);

    end
  end

  // Sync state. Recovery drops it at once, so a packet cannot start between
  // the end of Recovery and the partner's SHARED_SET.
  always_ff @(posedge clk) begin
    if (rst || !link_up || link_recovery) begin
      sync_state <= SyncNone;
      hop_synced <= '0;
    end else if (rec_shared_set) begin
      sync_state <= SyncBusy;
      hop_synced <= '0;
    end else begin
      for (int h = 1; h < NumHopIds; h++) begin
        if (rec_sync && (crec_q.hopid == hopid_t'(h))) hop_synced[h] <= 1'b1;
      end
      if (rec_sync_done) sync_state <= SyncDone;
    end
  end

  assign synced = (sync_state == SyncDone);

  always_comb begin
    ded_ok[0] = 1'b0;
    for (int h = 1; h < NumHopIds; h++) ded_credit[h] = (credit[h] > 0);
    ded_credit[0] = 1'b0;
    for (int h = 1; h < NumHopIds; h++) ded_ok[h] = synced && ded_credit[h];
  end

  // Link-down status. Counters at zero stay there unless some event comes
  // in, so the flag follows the state a cycle late on the way up and never
  // on the way down.
  always_comb begin
    for (int h = 0; h < NumHopIds; h++) entry_zero[h] = (credit[h] == '0) && (pending[h] == '0);
  end

  assign at_zero = (&entry_zero) && (shared_free == '0) && (ev_delta_q[EvCrec] == '0)
      && (ev_delta_q[EvRefund] == '0) && (ev_delta_q[EvSelf] == '0);
  assign any_event = crec_q_valid || debit_valid || refund_valid || self_refund_valid
      || handover_valid;

  always_ff @(posedge clk) begin
    if (rst || !link_up) credits_clear <= 1'b1;
    else credits_clear <= at_zero && !any_event;
  end

  assign debit_shared = debit_valid && (debit_hopid != '0) && !ded_credit[debit_hopid];
  // A SET that deepens an overdraft reaches the shared count two cycles
  // after its record, so shared_ok is held low in the record's cycle and
  // while the negative change is on its way. A crossbar decision in either
  // cycle would otherwise spend a shared credit that the SET has taken.
  assign set_shrink = rec_set || ev_delta_q[EvCrec][DeltaBits-1];
  assign shared_ok = synced && (shared_free > 0) && !set_shrink;

endmodule
