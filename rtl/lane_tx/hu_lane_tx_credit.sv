// Credit counters of one lane egress: a signed credit and a pending count per
// output HopID, and one shared free count for the partner's pool. Every
// event is registered with its HopID decoded to one-hot and applied a cycle
// later, so the late crossbar and link inputs meet only a decoder. The shared
// count follows the entries two cycles behind.
module hu_lane_tx_credit
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,
    input logic link_up,
    input logic link_recovery,
    input logic link_up_pin,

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
    input logic   cut_valid,
    input hopid_t cut_hopid,

    output logic [NumHopIds-1:0] ded_ok,
    output logic [NumHopIds-1:0] ded_last,
    output logic                 shared_ok,
    output logic                 synced,
    output logic                 credits_clear
);

  localparam int unsigned CreditBits = 10;
  localparam int unsigned DeltaBits = CreditBits + 1;
  localparam int unsigned WideBits = CreditBits + 2;
  localparam int unsigned PendBits = 8;
  localparam int unsigned SharedBits = 10;
  localparam int unsigned NumEvents = 3;
  localparam int unsigned GroupSize = 16;
  localparam int unsigned Groups = (NumHopIds + GroupSize - 1) / GroupSize;

  typedef logic signed [CreditBits-1:0] credit_t;
  typedef logic signed [DeltaBits-1:0] delta_t;
  typedef logic signed [WideBits-1:0] wide_t;
  typedef logic [PendBits-1:0] pend_t;
  typedef logic signed [SharedBits-1:0] shared_t;
  typedef logic [NumHopIds-1:0] hops_t;

  typedef enum logic [1:0] {
    SyncNone,
    SyncBusy,
    SyncDone
  } sync_e;

  // event order in the per-cycle arrays
  localparam int unsigned EvCrec = 0;
  localparam int unsigned EvRefund = 1;
  localparam int unsigned EvSelf = 2;

  // HopID 0 carries no credit, so no decode reaches its entry
  function automatic hops_t decode(input logic valid, input hopid_t hopid);
    hops_t hit;
    hit = valid ? (NumHopIds'(1) << hopid) : '0;
    hit[0] = 1'b0;
    return hit;
  endfunction

  // ---------------------------------------------------------------------
  // Event registers

  logic   accept;
  logic   rec_accept;

  logic   rec_early_valid;
  crec_t  rec_early;
  hops_t  rec_early_hit;
  logic   early_set;
  logic   early_shared_set;
  logic   rec_set;
  logic   rec_shared_set;
  logic   rec_add;
  logic   rec_sync;
  hops_t  set_hold;
  sync_e  sync_state;
  logic   rec_sync_done;
  logic   busy_next;
  logic   done_next;
  logic   crec_q_valid;
  crec_t  crec_q;
  hops_t  crec_hit_q;

  logic   debit_q;
  hopid_t debit_hopid_q;
  hops_t  debit_hit_q;
  logic   debit_shared;
  hops_t  pos_next;
  logic   refund_q;
  hopid_t refund_hopid_q;
  hops_t  refund_hit_q;
  logic   self_q;
  hopid_t self_hopid_q;
  hops_t  self_hit_q;
  logic   handover_q;
  hops_t  handover_hit_q;
  logic   cut_q;
  hops_t  cut_hit_q;

  // Events of a clear cycle or of a down link are dropped here. Events
  // already registered are dropped by the counter reset, which reads the
  // link a cycle late for the same reason. SET and SHARED_SET are decoded
  // ahead of both record registers, as they hold ded_ok and shared_ok, and
  // ADD and SYNC ahead of the second, so every entry update selects on a
  // flop. A SYNC counts only if the sync state will be busy as it applies.
  //
  // A record counts by the pin level of its own cycle, because the partner
  // may send SHARED_SET in the first cycle of link up, where the link unit's
  // copy is still low. The second stage reads that copy, which is then the
  // same level a cycle later. Debits and refunds keep the copy, as none can
  // be live in that first cycle.
  assign accept = link_up && !clear;
  assign rec_accept = link_up_pin && !clear;

  always_ff @(posedge clk) begin
    if (rst) begin
      rec_early_valid <= 1'b0;
      rec_early <= '0;
      rec_early_hit <= '0;
      early_set <= 1'b0;
      early_shared_set <= 1'b0;
      rec_set <= 1'b0;
      rec_shared_set <= 1'b0;
      rec_add <= 1'b0;
      rec_sync <= 1'b0;
      set_hold <= '0;
      crec_q_valid <= 1'b0;
      crec_q <= '0;
      crec_hit_q <= '0;
      debit_q <= 1'b0;
      debit_hopid_q <= '0;
      debit_hit_q <= '0;
      debit_shared <= 1'b0;
      refund_q <= 1'b0;
      refund_hopid_q <= '0;
      refund_hit_q <= '0;
      self_q <= 1'b0;
      self_hopid_q <= '0;
      self_hit_q <= '0;
      handover_q <= 1'b0;
      handover_hit_q <= '0;
      cut_q <= 1'b0;
      cut_hit_q <= '0;
    end else begin
      rec_early_valid <= crec_valid && rec_accept;
      rec_early <= crec;
      rec_early_hit <= decode(1'b1, crec.hopid);
      early_set <= crec_valid && rec_accept && (crec.op == CrecSet);
      early_shared_set <= crec_valid && rec_accept && (crec.op == CrecSharedSet);
      rec_set <= early_set && accept;
      rec_shared_set <= early_shared_set && accept;
      rec_add <= rec_early_valid && accept && (rec_early.op == CrecAdd);
      rec_sync <= rec_early_valid && accept && (rec_early.op == CrecSync) && busy_next;
      set_hold <= decode(
          crec_valid && rec_accept && (crec.op == CrecSet), crec.hopid
      ) | ((early_set && accept) ? rec_early_hit : '0);
      crec_q_valid <= rec_early_valid && accept;
      crec_q <= rec_early;
      crec_hit_q <= rec_early_hit;

      debit_q <= debit_valid && accept;
      debit_hopid_q <= debit_hopid;
      debit_hit_q <= decode(debit_valid && accept, debit_hopid);
      debit_shared <= debit_valid && accept && (debit_hopid != '0) && !pos_next[debit_hopid];
      refund_q <= refund_valid && accept;
      refund_hopid_q <= refund_hopid;
      refund_hit_q <= decode(refund_valid && accept, refund_hopid);
      self_q <= self_refund_valid && accept;
      self_hopid_q <= self_refund_hopid;
      self_hit_q <= decode(self_refund_valid && accept, self_refund_hopid);
      handover_q <= handover_valid && accept;
      handover_hit_q <= decode(handover_valid && accept, handover_hopid);
      cut_q <= cut_valid && accept;
      cut_hit_q <= decode(cut_valid && accept, cut_hopid);
    end
  end

  // Each group of entries resets from its own copy of the link state, which
  // keeps the link unit's flop off the counters' reset tree.
  logic link_up_q[Groups];

  always_ff @(posedge clk) begin
    for (int g = 0; g < Groups; g++) begin
      if (rst) link_up_q[g] <= 1'b0;
      else link_up_q[g] <= link_up;
    end
  end

  // ---------------------------------------------------------------------
  // Entry update

  credit_t credit[NumHopIds];
  credit_t credit_next[NumHopIds];
  pend_t pending[NumHopIds];
  pend_t pending_next[NumHopIds];
  logic [7:0] alloc[NumHopIds];
  logic [7:0] alloc_next[NumHopIds];

  logic ev_valid[NumEvents];
  hopid_t ev_hopid[NumEvents];
  logic ev_first[NumEvents];
  delta_t ev_delta[NumEvents];
  shared_t shared_free;

  hops_t hop_synced;
  logic all_synced;
  hops_t credit_pos;
  hops_t credit_many;
  hops_t credit_two;
  hops_t credit_one;
  hops_t add_hit_q;
  hops_t set_hit_q;
  hops_t sync_hit_q;
  hops_t synced_next;
  logic shared_gate;
  logic shared_pos;
  logic shared_many;
  logic shrink_next;
  shared_t shared_next;
  hops_t entry_zero;
  logic at_zero;
  logic any_event;

  // Records that do not fit the sync state are ignored. A sequence cut by
  // Recovery can still deliver its tail, and a late SYNC or SYNC_DONE must
  // not release flows whose credits were never set. Each entry checks its
  // own synced bit below, so these decodes need no HopID select.
  assign all_synced = &hop_synced[NumHopIds-1:1];
  assign rec_sync_done = crec_q_valid && (crec_q.op == CrecSyncDone) && (sync_state == SyncBusy)
      && all_synced;

  typedef struct packed {
    logic       rec_add;
    logic       rec_set;
    logic       rec_sync;
    logic [7:0] rec_count;
    logic [7:0] rec_held;
  } events_t;

  typedef struct packed {
    logic crec;
    logic debit;
    logic refund;
    logic self_refund;
    logic handover;
    logic cut;
  } hits_t;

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

  // Hits of one entry, the records already qualified by the entry's sync
  typedef struct packed {
    logic add;
    logic set;
    logic sync;
    logic debit;
    logic refund;
    logic self_refund;
    logic handover;
    logic cut;
  } entry_hits_t;

  function automatic update_t entry_update(input entry_hits_t hit, input entry_t entry,
                                           input logic [7:0] count, input logic [7:0] held);
    update_t update;
    logic hit_refund;
    logic hit_self;
    credit_t base;
    credit_t late;

    // A refund with nothing pending belongs to a debit that a link drop
    // has already written off, so it is ignored. The crossbar settles
    // every request within a few dozen cycles, long before the resync
    // lets a new debit of the HopID through, so a refund that meets a
    // debit in its cycle is always a live one.
    hit_refund = hit.refund && ((entry.pending != '0) || hit.debit);
    hit_self = hit.self_refund && entry.synced;

    update.pending = entry.pending + pend_t'(hit.debit) - pend_t'(hit_refund)
        - pend_t'(hit.handover) - pend_t'(hit.cut);

    // A SYNC recomputes the credit from pending, so a refund of a HopID that
    // is not synced only lowers pending.
    if (hit.sync) begin
      base = credit_t'(count) - credit_t'(held) - credit_t'(entry.pending);
      late = credit_t'(hit_refund) + credit_t'(hit.handover) + credit_t'(hit.cut)
          - credit_t'(hit.debit);
    end else begin
      base = entry.credit;
      if (hit.add) base = entry.credit + credit_t'(count);
      if (hit.set) base = entry.credit + credit_t'(count) - credit_t'(entry.alloc);
      late = credit_t'(hit_refund && entry.synced) + credit_t'(hit_self) - credit_t'(hit.debit);
    end
    update.credit = base + late;

    update.alloc  = entry.alloc;
    if (hit.set || hit.sync) update.alloc = count;
    return update;
  endfunction

  events_t events;
  entry_t entry_of[NumHopIds];
  entry_t picked[NumEvents];
  hits_t picked_hits[NumEvents];
  events_t events_q;
  entry_t picked_q[NumEvents];
  hits_t picked_hits_q[NumEvents];
  logic picked_first_q[NumEvents];

  assign events = '{
          rec_add: rec_add,
          rec_set: rec_set,
          rec_sync: rec_sync,
          rec_count: crec_q.count,
          rec_held: crec_q.held
      };

  always_comb begin
    for (int h = 0; h < NumHopIds; h++) begin
      update_t update;
      entry_hits_t hit;
      entry_of[h] = '{
          credit: credit[h],
          pending: pending[h],
          alloc: alloc[h],
          synced: hop_synced[h]
      };
      hit = '{
          add: add_hit_q[h],
          set: set_hit_q[h],
          sync: sync_hit_q[h],
          debit: debit_hit_q[h],
          refund: refund_hit_q[h],
          self_refund: self_hit_q[h],
          handover: handover_hit_q[h],
          cut: cut_hit_q[h]
      };
      update = entry_update(hit, entry_of[h], crec_q.count, crec_q.held);
      credit_next[h] = update.credit;
      pending_next[h] = update.pending;
      alloc_next[h] = update.alloc;
    end
  end

  // ---------------------------------------------------------------------
  // Shared count

  // Two events of one cycle may name the same HopID. Only the first of them
  // carries that entry's change into the shared count.
  assign ev_valid[EvCrec]   = rec_add || rec_set || rec_sync;
  assign ev_hopid[EvCrec]   = crec_q.hopid;
  assign ev_valid[EvRefund] = refund_q;
  assign ev_hopid[EvRefund] = refund_hopid_q;
  assign ev_valid[EvSelf]   = self_q;
  assign ev_hopid[EvSelf]   = self_hopid_q;

  // Each event picks its entry by AND-OR on its registered one-hot, and the
  // next cycle repeats that entry's update from a register. The debit's own
  // share is taken by debit_shared below, so it is left out of the change.
  always_comb begin
    for (int k = 0; k < NumEvents; k++) picked[k] = '0;
    for (int h = 0; h < NumHopIds; h++) begin
      if (crec_hit_q[h]) picked[EvCrec] = picked[EvCrec] | entry_of[h];
      if (refund_hit_q[h]) picked[EvRefund] = picked[EvRefund] | entry_of[h];
      if (self_hit_q[h]) picked[EvSelf] = picked[EvSelf] | entry_of[h];
    end

    for (int k = 0; k < NumEvents; k++) begin
      picked_hits[k] = '{
          crec: (k == EvCrec) || (ev_hopid[k] == crec_q.hopid),
          debit: debit_q && (debit_hopid_q == ev_hopid[k]),
          refund: refund_q && (refund_hopid_q == ev_hopid[k]),
          self_refund: self_q && (self_hopid_q == ev_hopid[k]),
          handover: 1'b0,
          cut: 1'b0
      };
    end
  end

  // The change of one event is od(x) - od(y), with x the entry's credit
  // less its debit, y the credit after the update and od(v) = max(0, -v).
  // We form y, -x and y - x as three sums side by side and register them
  // with the signs of x and y, and the next cycle selects one of them on
  // its way into the shared count.
  typedef struct packed {
    logic   valid;
    logic   x_neg;
    logic   y_neg;
    delta_t y;
    delta_t neg_x;
    delta_t inc;
  } part_t;

  function automatic delta_t part_delta(input part_t part);
    if (!part.valid) return '0;
    if (part.x_neg && part.y_neg) return part.inc;
    if (part.x_neg) return part.neg_x;
    if (part.y_neg) return part.y;
    return '0;
  endfunction

  part_t part  [NumEvents];
  part_t part_q[NumEvents];

  always_comb begin
    for (int k = 0; k < NumEvents; k++) begin
      hits_t  hit;
      entry_t entry;
      logic   crec_synced;
      logic   sync;
      logic   refund;
      logic   add_count;
      logic   sub_alloc;
      wide_t  value;
      wide_t  count;
      wide_t  plus;
      wide_t  minus_a;
      wide_t  minus_b;
      wide_t  bits;
      wide_t  debit;
      wide_t  y;

      hit = picked_hits_q[k];
      entry = picked_q[k];
      crec_synced = hit.crec && entry.synced;
      sync = events_q.rec_sync && hit.crec && !entry.synced;
      refund = hit.refund && ((entry.pending != '0) || hit.debit);
      add_count = (events_q.rec_add || events_q.rec_set) && crec_synced;
      sub_alloc = events_q.rec_set && crec_synced;

      value = wide_t'(entry.credit);
      count = wide_t'(events_q.rec_count);
      debit = wide_t'(hit.debit);
      plus = (!sync && add_count) ? count : '0;
      minus_a = sync ? wide_t'(events_q.rec_held) : (sub_alloc ? wide_t'(entry.alloc) : '0);
      minus_b = sync ? wide_t'(entry.pending) : '0;
      bits = sync ? wide_t'(refund) + wide_t'(hit.handover) + wide_t'(hit.cut) :
          wide_t'(refund && entry.synced) + wide_t'(hit.self_refund && entry.synced);

      y = (sync ? count : value) + plus - minus_a - minus_b + bits - debit;
      part[k].valid = picked_first_q[k];
      part[k].x_neg = (entry.credit < 0) || ((entry.credit == '0) && hit.debit);
      part[k].y_neg = y[WideBits-1];
      part[k].y = delta_t'(y);
      part[k].neg_x = delta_t'(debit - value);
      part[k].inc = delta_t'((sync ? count : '0) + plus - minus_a - minus_b + bits
          - (sync ? value : '0));
    end
  end

  // The change in its pipeline register is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  delta_t delta[NumEvents];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < NumEvents; k++) begin
      delta[k] = part_delta(part[k]);
      ev_delta[k] = part_delta(part_q[k]);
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

  // A registered debit is shared when its entry has no credit as it is
  // applied. That is decided as the debit is registered, from the value the
  // entry takes at the same edge, so shared_ok reads one flop.
  always_comb begin
    for (int h = 0; h < NumHopIds; h++) begin
      pos_next[h] = (h != 0) && link_up_q[h/GroupSize] && !rec_shared_set && (credit_next[h] > 0);
    end
  end

  // ---------------------------------------------------------------------
  // State

  // Upstream loss returns the counters to their link-down values, as the
  // packets it removes from the buffer would otherwise stay pending.
  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHopIds; h++) begin
      if (rst || !link_up_q[h/GroupSize] || clear) begin
        credit[h]  <= '0;
        pending[h] <= '0;
        alloc[h]   <= '0;
      end else if (h == 0) begin
        credit[h]  <= '0;
        pending[h] <= '0;
        alloc[h]   <= '0;
      end else if (rec_shared_set) begin
        // A resync rewrites every entry, so drop the old credits now and let
        // each SYNC start from zero; pending packets are still owed.
        credit[h]  <= '0;
        pending[h] <= pending_next[h];
        alloc[h]   <= '0;
      end else begin
        credit[h]  <= credit_next[h];
        pending[h] <= pending_next[h];
        alloc[h]   <= alloc_next[h];
      end
    end
  end

  // Credit thresholds of each entry follow its credit register, so ded_ok
  // and ded_last leave through a few gates
  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHopIds; h++) begin
      if (rst || clear || !pos_next[h]) begin
        credit_pos[h]  <= 1'b0;
        credit_many[h] <= 1'b0;
        credit_one[h]  <= 1'b0;
        credit_two[h]  <= 1'b0;
      end else begin
        credit_pos[h]  <= 1'b1;
        credit_many[h] <= (credit_next[h] > credit_t'(1));
        credit_one[h]  <= (credit_next[h] == credit_t'(1));
        credit_two[h]  <= (credit_next[h] == credit_t'(2));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !link_up_q[0] || clear) begin
      events_q <= '0;
      for (int k = 0; k < NumEvents; k++) begin
        picked_q[k] <= '0;
        picked_hits_q[k] <= '0;
        picked_first_q[k] <= 1'b0;
        part_q[k] <= '0;
      end
      shared_free <= '0;
      shared_pos  <= 1'b0;
      shared_many <= 1'b0;
    end else begin
      events_q <= events;
      for (int k = 0; k < NumEvents; k++) begin
        picked_q[k] <= picked[k];
        picked_hits_q[k] <= picked_hits[k];
        picked_first_q[k] <= ev_first[k] && !rec_shared_set;
        part_q[k] <= part[k];
      end

      shared_free <= shared_next;
      shared_pos  <= (shared_next > 0);
      shared_many <= (shared_next > shared_t'(1));
    end
  end

  assign shared_next = rec_shared_set ? shared_t'(crec_q.count) :
      shared_free + shared_t'(ev_delta[EvCrec]) + shared_t'(ev_delta[EvRefund])
      + shared_t'(ev_delta[EvSelf]) - shared_t'(debit_shared);

  // Sync state. Recovery and link down drop it at once, so a packet cannot
  // start before the partner's SHARED_SET.
  always_ff @(posedge clk) begin
    if (rst || !link_up || link_recovery || clear) begin
      sync_state <= SyncNone;
      hop_synced <= '0;
    end else if (rec_shared_set) begin
      sync_state <= SyncBusy;
      hop_synced <= '0;
    end else begin
      hop_synced <= hop_synced | (rec_sync ? crec_hit_q : '0);
      if (rec_sync_done) sync_state <= SyncDone;
    end
  end

  assign synced = (sync_state == SyncDone);

  // sync state after this cycle, for the decodes registered ahead of it
  assign busy_next = link_up && !link_recovery && !clear
      && (rec_shared_set || ((sync_state == SyncBusy) && !rec_sync_done));
  assign done_next = link_up && !link_recovery && !clear && !rec_shared_set
      && (rec_sync_done || (sync_state == SyncDone));

  // Record hits of each entry, registered with the crec_q stage and
  // qualified by the sync bit the entry will have, so the entry update
  // selects its sum on a flop of its own
  always_comb begin
    for (int h = 0; h < NumHopIds; h++) begin
      synced_next[h] = link_up && !link_recovery && !clear && !rec_shared_set
          && (hop_synced[h] || (rec_sync && crec_hit_q[h]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      add_hit_q  <= '0;
      set_hit_q  <= '0;
      sync_hit_q <= '0;
    end else begin
      for (int h = 0; h < NumHopIds; h++) begin
        logic hit;
        hit = rec_early_valid && accept && rec_early_hit[h];
        add_hit_q[h]  <= hit && (rec_early.op == CrecAdd) && synced_next[h];
        set_hit_q[h]  <= hit && (rec_early.op == CrecSet) && synced_next[h];
        sync_hit_q[h] <= hit && (rec_early.op == CrecSync) && busy_next && !synced_next[h];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Crossbar status

  // A decision reads ded_ok one cycle before its debit reaches the event
  // register, and the debit is applied a cycle later. A SET applied in
  // either of the two cycles after the decision would change the credit
  // under it, so ded_ok of that HopID is held low while the SET is in
  // either record register (set_hold), and every HopID is held for a
  // SHARED_SET. Both holds and the sync state meet in one flop per group.
  logic offer[Groups];

  always_ff @(posedge clk) begin
    for (int g = 0; g < Groups; g++) begin
      if (rst) offer[g] <= 1'b0;
      else
        offer[g] <= done_next && !(crec_valid && rec_accept && (crec.op == CrecSharedSet))
            && !(early_shared_set && accept);
    end
  end

  always_comb begin
    for (int h = 0; h < NumHopIds; h++) begin
      logic credit_left;
      logic last_left;
      credit_left = debit_hit_q[h] ? credit_many[h] : credit_pos[h];
      last_left   = debit_hit_q[h] ? credit_two[h] : credit_one[h];
      ded_ok[h]   = (h != 0) && offer[h/GroupSize] && credit_left && !set_hold[h];
      ded_last[h] = ded_ok[h] && last_left;
    end
  end

  // A SET that deepens an overdraft reaches the shared count three cycles
  // after it is applied, so shared_ok is held low from the cycle the SET is
  // registered until its change has landed. A decision in that window could
  // otherwise spend a shared credit that the SET has taken. The hold and
  // the sync state meet in one flop, set from their next values.
  assign shrink_next = part[EvCrec].valid && part[EvCrec].y_neg
      && (!part[EvCrec].x_neg || part[EvCrec].inc[DeltaBits-1]);

  always_ff @(posedge clk) begin
    if (rst) shared_gate <= 1'b0;
    else
      shared_gate <= done_next && !(crec_valid && rec_accept && (crec.op == CrecSet))
          && !(early_set && accept) && !rec_set && !shrink_next;
  end

  assign shared_ok = shared_gate && (debit_shared ? shared_many : shared_pos);

  // Link-down status. Counters at zero stay there unless an event is
  // applied, so the flag follows the state a cycle late on the way up and
  // never on the way down.
  always_comb begin
    for (int h = 0; h < NumHopIds; h++) entry_zero[h] = (credit[h] == '0) && (pending[h] == '0);
  end

  assign at_zero = (&entry_zero) && (shared_free == '0) && (ev_delta[EvCrec] == '0)
      && (ev_delta[EvRefund] == '0) && (ev_delta[EvSelf] == '0) && !picked_first_q[EvCrec]
      && !picked_first_q[EvRefund] && !picked_first_q[EvSelf];
  assign any_event = crec_q_valid || debit_q || refund_q || self_q || handover_q || cut_q;

  always_ff @(posedge clk) begin
    if (rst || !link_up_q[0] || clear) credits_clear <= 1'b1;
    else credits_clear <= at_zero && !any_event;
  end

endmodule
