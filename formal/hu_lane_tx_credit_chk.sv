// Credit accounting of the lane egress against its own ghost counters
module hu_lane_tx_credit_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned CreditBits = 10,
    parameter int unsigned PendBits   = 8,
    parameter int unsigned SharedBits = 10,
    parameter int unsigned DeltaBits  = 11
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         clear,
    input logic                         link_up,
    input logic                         counters_up,
    input logic                         link_recovery,
    input logic                         crec_q_valid,
    input crec_t                        crec_q,
    input logic        [ NumHopIds-1:0] debit_hit,
    input logic        [ NumHopIds-1:0] refund_hit,
    input logic                         self_refund_valid,
    input logic                         handover_valid,
    input logic        [ NumHopIds-1:0] handover_hit,
    input logic        [ NumHopIds-1:0] cut_hit,
    input logic                         synced,
    input logic signed [CreditBits-1:0] credit           [NumHopIds],
    input logic        [  PendBits-1:0] pending          [NumHopIds],
    input logic        [           7:0] alloc            [NumHopIds],
    input logic signed [SharedBits-1:0] shared_free,
    input logic signed [ DeltaBits-1:0] ev_delta         [        3],
    input logic                         picked_first     [        3],
    input logic signed [ DeltaBits-1:0] picked_delta     [        3]
);

  typedef logic signed [15:0] sum_t;

  sum_t pool;
  sum_t pend[NumHopIds];
  sum_t owed[NumHopIds];
  sum_t granted[NumHopIds];
  logic delivered;
  logic [NumHopIds-1:0] rogue;
  logic sync_busy;
  logic [NumHopIds-1:0] hop_synced;
  logic all_synced;

  sum_t shared_pipe;
  sum_t overdraft_sum;
  logic [NumHopIds-1:0] pend_bad;
  logic [NumHopIds-1:0] conserve_bad;
  logic [NumHopIds-1:0] above_bad;

  // A packet reaches the partner when its last beat is taken while the
  // credits are in step and it is not poisoned. The events are the ones the
  // counters apply in this cycle, a cycle after they arrive.
  assign delivered  = handover_valid && !self_refund_valid && synced;

  // Resync state. SHARED_SET opens it, each HopID's first SYNC sets that
  // HopID, and only then do its ADD and SET records count.
  assign all_synced = &hop_synced[NumHopIds-1:1];

  always_ff @(posedge clk) begin
    if (rst || !link_up || link_recovery || clear) begin
      sync_busy  <= 1'b0;
      hop_synced <= '0;
    end else if (crec_q_valid && crec_q.op == CrecSharedSet) begin
      sync_busy  <= 1'b1;
      hop_synced <= '0;
    end else if (crec_q_valid && sync_busy) begin
      if (crec_q.op == CrecSync && crec_q.hopid != '0) hop_synced[crec_q.hopid] <= 1'b1;
      if (crec_q.op == CrecSyncDone && all_synced) sync_busy <= 1'b0;
    end
  end

  // ghost counters
  // upstream loss clears the unit as a link drop does
  always_ff @(posedge clk) begin
    if (rst || !counters_up || clear) pool <= '0;
    else if (crec_q_valid && crec_q.op == CrecSharedSet) pool <= sum_t'(crec_q.count);
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHopIds; h++) begin
      if (rst || !counters_up || h == 0) begin
        rogue[h]   <= 1'b0;
        pend[h]    <= '0;
        owed[h]    <= '0;
        granted[h] <= '0;
      end else begin
        logic hit_rec;
        logic hit_debit;
        logic first_sync;
        logic counted;
        hit_rec = crec_q_valid && (crec_q.hopid == hopid_t'(h));
        hit_debit = debit_hit[h];
        first_sync = hit_rec && crec_q.op == CrecSync && sync_busy && !hop_synced[h];
        counted = hit_rec && hop_synced[h];

        // a refund that finds nothing pending was written off by a link drop
        pend[h] <= clear ? '0 : pend[h] + sum_t'(hit_debit)
            - sum_t'(refund_hit[h] && (pend[h] != 0 || hit_debit))
            - sum_t'(handover_hit[h]) - sum_t'(cut_hit[h]);

        // An ADD of more than the partner holds is the partner's fault, so
        // the balance of that HopID is not checked until its next SYNC.
        if (first_sync) rogue[h] <= 1'b0;
        else if (counted && crec_q.op == CrecAdd && sum_t'(crec_q.count) > owed[h])
          rogue[h] <= 1'b1;

        if (first_sync) owed[h] <= sum_t'(crec_q.held);
        else
          owed[h] <= owed[h] + sum_t'(delivered && handover_hit[h])
              - ((counted && crec_q.op == CrecAdd) ? sum_t'(crec_q.count) : '0);

        if (first_sync || (counted && crec_q.op == CrecSet)) granted[h] <= sum_t'(crec_q.count);
        if (crec_q_valid && crec_q.op == CrecSharedSet) granted[h] <= '0;
      end
    end
  end

  always_comb begin
    shared_pipe = sum_t'(shared_free);
    for (int k = 0; k < 3; k++) begin
      shared_pipe = shared_pipe + sum_t'(ev_delta[k]);
      if (picked_first[k]) shared_pipe = shared_pipe + sum_t'(picked_delta[k]);
    end
    overdraft_sum = '0;
    for (int h = 0; h < NumHopIds; h++) begin
      if (credit[h] < 0) overdraft_sum = overdraft_sum - sum_t'(credit[h]);
      pend_bad[h] = (h != 0) && (sum_t'(pending[h]) != pend[h]);
      conserve_bad[h] = (h != 0) && hop_synced[h] && !rogue[h] && (sum_t'(credit[h]) + pend[h] + owed[h] != granted[h]);
      above_bad[h] = (h != 0) && hop_synced[h] && !rogue[h] && (sum_t'(credit[h]) > sum_t'(alloc[h]));
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_shared_identity :
  assert property (shared_pipe == pool - overdraft_sum)
  else
    $error(
        "lane credit: shared count %0d, pool %0d less overdraft %0d",
        shared_pipe,
        pool,
        overdraft_sum
    );

  a_pending :
  assert property (pend_bad == '0)
  else $error("lane credit: pending count wrong, HopIDs %b", pend_bad);

  a_conserved :
  assert property (synced |-> conserve_bad == '0)
  else $error("lane credit: credit, pending and owed do not add up, HopIDs %b", conserve_bad);

  a_credit_bound :
  assert property (synced |-> above_bad == '0)
  else $error("lane credit: credit above the allocation, HopIDs %b", above_bad);

endmodule
