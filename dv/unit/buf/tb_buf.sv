// Packet buffer testbench with its own reference model
module tb_buf #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
);

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam adp_role_e Role = adp_role(Build, Adp);
  localparam bit IsLane = (Role == RoleLane0);
  localparam bit IsCtl = (Role == RoleControl);
  localparam int Cells = int'(buf_cells(Build, Adp));
  localparam int Nfc = int'(nfc_cells(Build, Adp));
  localparam int Pool = int'(shared_cells(Build, Adp));
  localparam int Ded = Cells - Nfc - Pool;
  localparam int NumQ = IsCtl ? 8 : 128;
  localparam int MaxHops = 8;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic clear_in = 1'b0;

  always #5 clk = ~clk;

  hu_enq_if enq ();
  hu_enqev_if enqev ();
  hu_deq_if deq ();
  hu_pkt_if rd ();
  hu_pathev_if pathev ();
  hu_cret_if cret ();
  hu_cnt_if cnt ();
  logic buf_empty;

  hu_buf #(
      .Build(Build),
      .Adp  (Adp)
  ) dut (
      .clk   (clk),
      .rst   (rst),
      .clear (clear_in),
      .enq   (enq),
      .enqev (enqev),
      .deq   (deq),
      .rd    (rd),
      .pathev(pathev),
      .cret  (cret),
      .cnt   (cnt),
      .empty (buf_empty)
  );

  //--------------------------------------------------------------------------
  // Packets

  class Pkt;
    int        id;
    pkt_desc_t desc;
    int        queue;
    int        beats;  // beats sent
    int        limit;  // beats the Length asks for
    beat_t     data                                [];
    bit        poison_sop;
    bit        poison_eop;
    int        sop_cycle                               = -1;
    int        eop_cycle                               = -1;
    int        ev_cycle                                = -1;
    int        epoch;
    bit        resolved;
    bit        drop_expected;

    function int delivered();
      return (beats < limit) ? beats : limit;
    endfunction

    function bit final_poison();
      return poison_sop || poison_eop || (beats != limit);
    endfunction

    // Complete as the dequeue stage sees it in cycle c
    function bit done_by(int c);
      if (IsLane) return (eop_cycle >= 0) && (eop_cycle + 2 <= c);
      return (ev_cycle >= 0) && (ev_cycle <= c);
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // Knobs

  int cycles = 4000;
  int ready_pct = 80;
  int req_pct = 60;
  int stray_pct = 5;
  int pev_permille = 10;
  int clear_permille = 0;
  int reset_at = -1;
  int clear_at = -1;
  int short_pct = 5;
  int over_pct = 2;
  int poison_pct = 5;
  int hop0_pct = 5;
  int nopath_pct = 3;
  int gap_max = 3;
  int valid_pct = 80;
  int max_pca = 8;
  int min_pca = IsLane ? 0 : 1;
  int len_small_pct = 30;
  int num_hops = 6;
  int hold_deq = 0;
  int max_reqs = 2;
  int pev_inflight = 0;
  int flush_at = -1;
  int head_pct = IsLane ? 100 : 50;
  int rec_permille = IsLane ? 200 : 0;

  //--------------------------------------------------------------------------
  // Scoreboard state

  int cyc = 0;
  int checks = 0;
  int errors = 0;
  int epoch = 0;
  int next_id = 0;

  // Configuration as the path table holds it
  path_entry_t cfg[128];
  int last_pev[128];
  int last_sop[128];

  // Model of the buffer, lagging the DUT by one cycle
  bit m_valid[NumQ];
  bit m_ise[NumQ];
  bit m_set_on[NumQ];
  int m_set[NumQ];
  int exp_set_drops[CntSets];
  int exp_set_poison[CntSets];
  int got_set_drops[CntSets];
  int got_set_poison[CntSets];
  int m_pca_cfg[NumQ];
  int m_pca[NumQ];
  int m_bound[NumQ];
  bit m_hold[NumQ];
  int m_grant[NumQ];
  int m_commit;
  int m_limit[NumQ];
  int m_held[NumQ];
  int m_held_before[NumQ];
  Pkt m_queue[NumQ][$];
  int m_deq_pend[NumQ];
  int m_flush_pend[NumQ];
  int m_flush_maybe[NumQ];
  int m_last_detach[NumQ];
  Pkt m_granted[$];
  Pkt m_unresolved[$];

  // Conservation since the last clear
  int arrivals[NumQ];
  int freed_deq[NumQ];
  int freed_flush[NumQ];
  int dropped[NumQ];

  // Logs by cycle
  Pkt sop_log[int];
  path_entry_t pev_old_log[int];
  path_entry_t pev_new_log[int];
  int pev_hop_log[int];
  int req_log[int];
  int occ_req_log[int];
  bit clear_log[int];
  bit cret_deq_v[int];
  int cret_deq_h[int];
  bit cret_flush_v[int];
  int cret_flush_h[int];
  crec_t rec_log[int];

  // Observed outputs of the current cycle
  bit o_ev_valid;
  int o_ev_adp;
  int o_ev_out_hopid;
  int o_ev_in_hopid;
  bit o_resp_valid;
  bit o_resp_grant;
  int o_resp_len;
  bit o_resp_head;
  bit o_drop_valid;
  int o_drop_hop;
  bit [NumErrCnt-1:0] o_err;
  bit o_set_valid;
  int o_set_id;
  cnt_set_e o_set_kind;
  int o_occ;
  int o_room;

  // Crossbar side
  int avail[NumQ];
  typedef struct {
    int queue;
    int accept;
    int d1;
    bit seen;
    bit counted;
  } req_t;

  req_t reqs[$];
  bit req_taken;

  // Reader side
  Pkt rx_pkt;
  int rx_beat;

  // Coverage of the scenarios
  int n_admit;
  int n_drop_over;
  int n_drop_nopath;
  int n_grant;
  int n_head_grant;
  int n_plain_grant;
  int n_refuse;
  int n_discard;
  int n_zero_beats;
  int n_flush;
  int n_shared;
  int n_cut_through;
  int n_refuse_removed;
  int n_race;
  int n_first;
  int n_set_events;
  int n_bound;
  int n_room_out;
  int last_event[NumQ];
  int m_nopath_owed;
  int n_nopath_pair;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Internal beats of a packet of len payload bytes. With a head DW the
  // first payload DW rides in the descriptor and each beat holds eight more.
  function automatic int beats_for(int len, bit head);
    int dws;
    dws = (len + 3) / 4;
    if (!head) return (len + BeatBytes - 1) / BeatBytes;
    if (dws <= 9) return 1;
    return (dws - 1 + 7) / 8;
  endfunction

  function automatic int queue_of(pkt_desc_t d);
    return IsCtl ? int'(d.out_adp) : int'(d.in_hopid);
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < NumQ; q++) begin
      m_valid[q] = IsCtl || (q == 0);
      m_ise[q] = 1'b0;
      m_set_on[q] = 1'b0;
      m_set[q] = 0;
      m_pca_cfg[q] = 0;
      m_pca[q] = 0;
      m_bound[q] = 0;
      m_hold[q] = 1'b0;
      m_grant[q] = 0;
      m_limit[q] = 0;
      m_held[q] = 0;
      m_held_before[q] = 0;
      m_queue[q].delete();
      m_deq_pend[q] = 0;
      m_flush_pend[q] = 0;
      m_flush_maybe[q] = 0;
      m_last_detach[q] = -100;
      arrivals[q] = 0;
      freed_deq[q] = 0;
      freed_flush[q] = 0;
      dropped[q] = 0;
      avail[q] = 0;
    end
    m_granted.delete();
    m_unresolved.delete();
    m_nopath_owed = 0;
    m_commit = 0;
    for (int n = 0; n < CntSets; n++) begin
      exp_set_drops[n]  = 0;
      exp_set_poison[n] = 0;
      got_set_drops[n]  = 0;
      got_set_poison[n] = 0;
    end
    for (int h = 0; h < 128; h++) begin
      cfg[h] = '0;
      last_pev[h] = -100;
    end
    rx_pkt = null;
    reqs.delete();
    epoch++;
  endfunction

  //--------------------------------------------------------------------------
  // Reference model, one DUT cycle c per call. Outputs seen in cycle c+1 are
  // the results of decisions taken in cycle c.

  task automatic model_step(int c);
    int held_start[NumQ];
    bit det;
    bit setup;
    int det_q;
    bit det_late;
    int det_late_q;
    bit exp_ev;
    Pkt ev_pkt;
    bit exp_drop;
    int exp_drop_q;
    bit [NumErrCnt-1:0] exp_err;
    int admit_q;
    bit admit_dedicated;
    Pkt p;

    foreach (m_held[q]) held_start[q] = m_held[q];
    exp_ev = 1'b0;
    exp_drop = 1'b0;
    exp_drop_q = 0;
    exp_err = '0;
    admit_q = -1;
    admit_dedicated = 1'b0;
    ev_pkt = null;

    // Path event of cycle c-1 is in the buffer's register in cycle c
    det = 1'b0;
    setup = 1'b0;
    det_q = 0;
    if (pev_hop_log.exists(c - 1)) begin
      path_entry_t o, n;
      o = pev_old_log[c-1];
      n = pev_new_log[c-1];
      det = o.dw1.valid && (!n.dw1.valid || (o.dw0.out_adapter != n.dw0.out_adapter) ||
                            (o.dw0.out_hopid != n.dw0.out_hopid) ||
                            (o.dw0.credits != n.dw0.credits));
      setup = n.dw1.valid && (!o.dw1.valid || (o.dw0.out_adapter != n.dw0.out_adapter) ||
                              (o.dw0.out_hopid != n.dw0.out_hopid) ||
                              (o.dw0.credits != n.dw0.credits));
      det_q = pev_hop_log[c-1];
    end

    // The room of cycle c+1 counts every record sent up to cycle c-2
    if (IsLane) begin
      int room;
      room = (clear_log.exists(c) && clear_log[c]) ? Ded : Ded - m_commit;
      if (room < 0) room = 0;
      check(o_room == room, $sformatf(
            "room %0d, model %0d with %0d cells committed", o_room, room, m_commit));
      if (room == 0) n_room_out++;
    end else begin
      check(o_room == 0, "room of a store that is not a lane store");
    end

    // A lane first beat of cycle c was looked up two cycles earlier, so a
    // removal of the cycle before the detach drops it too
    det_late   = 1'b0;
    det_late_q = 0;
    if (pev_hop_log.exists(c - 2)) begin
      path_entry_t o, n;
      o = pev_old_log[c-2];
      n = pev_new_log[c-2];
      det_late = o.dw1.valid && (!n.dw1.valid || (o.dw0.out_adapter != n.dw0.out_adapter) ||
                                 (o.dw0.out_hopid != n.dw0.out_hopid) ||
                                 (o.dw0.credits != n.dw0.credits));
      det_late_q = pev_hop_log[c-2];
    end

    // First dequeue stage sees the queue in cycle c
    // A request reads its queue in the cycle it is taken
    if (reqs.size() != 0 && reqs[0].d1 < 0 && reqs[0].accept <= c) begin
      reqs[0].d1   = c;
      reqs[0].seen = (reqs[0].queue < NumQ) && (m_queue[reqs[0].queue].size() != 0);
    end

    // Frees reported in cycle c
    if (cret_deq_v.exists(c) && cret_deq_v[c]) begin
      int q = cret_deq_h[c];
      check(q < NumQ && m_deq_pend[q] > 0, $sformatf("dequeue free on queue %0d not expected", q));
      if (q < NumQ) begin
        if (m_deq_pend[q] > 0) m_deq_pend[q]--;
        m_held[q]--;
        freed_deq[q]++;
      end
    end
    if (cret_flush_v.exists(c) && cret_flush_v[c]) begin
      int q = cret_flush_h[c];
      check(q < NumQ && (m_flush_pend[q] > 0 || m_flush_maybe[q] > 0), $sformatf(
            "flush free on queue %0d not expected", q));
      if (q < NumQ) begin
        if (m_flush_pend[q] > 0) m_flush_pend[q]--;
        else if (m_flush_maybe[q] > 0) m_flush_maybe[q]--;
        m_held[q]--;
        freed_flush[q]++;
        n_flush++;
      end
    end

    // Second dequeue stage answers in cycle c
    if (o_resp_valid) begin
      check(reqs.size() != 0 && reqs[0].d1 >= 0 && reqs[0].d1 < c, "response without a request");
      if (reqs.size() != 0) begin
        int q = reqs[0].queue;
        bit ok;
        bit discard;
        ok = (q < NumQ) && reqs[0].seen && (m_last_detach[q] < reqs[0].d1) &&
            !(det && det_q == q) && m_valid[q] && (m_queue[q].size() != 0);
        discard = ok && m_queue[q][0].done_by(c) && m_queue[q][0].final_poison();
        check(o_resp_grant == (ok && !discard), $sformatf(
              "queue %0d: grant %0b, model expects %0b (seen %0d, size %0d)",
              q,
              o_resp_grant,
              ok && !discard,
              reqs[0].seen,
              (q < NumQ) ? m_queue[q].size() : -1
              ));
        if (ok && o_resp_grant == (ok && !discard)) begin
          p = m_queue[q].pop_front();
          m_deq_pend[q]++;
          if (discard) begin
            exp_err[ErrPoisoned] = 1'b1;
            // a lane packet poisoned by the lane ingress is in its set already
            if (m_set_on[q] && !(IsLane && (p.poison_sop || p.poison_eop))) begin
              exp_set_poison[m_set[q]]++;
            end
            n_discard++;
          end else begin
            check(o_resp_len == int'(p.desc.len), $sformatf(
                  "grant length %0d, model expects %0d", o_resp_len, p.desc.len));
            check(o_resp_head == p.desc.head_valid, $sformatf(
                  "grant form %0b, model expects %0b", o_resp_head, p.desc.head_valid));
            if (p.desc.head_valid) n_head_grant++;
            else n_plain_grant++;
            m_granted.push_back(p);
            n_grant++;
            if (!p.done_by(c)) n_cut_through++;
          end
        end else begin
          n_refuse++;
          if (q < NumQ && reqs[0].counted && m_last_detach[q] >= last_event[q]) n_refuse_removed++;
        end
        void'(reqs.pop_front());
      end
    end

    // Classification of a lane first beat in the cycle it arrives
    if (IsLane && sop_log.exists(c)) begin
      int q;
      int free;
      int shared;
      bit path_ok;
      p = sop_log[c];
      q = p.queue;
      free = Cells;
      shared = 0;
      foreach (held_start[h]) begin
        free -= held_start[h];
        if (h != 0 && held_start[h] > m_pca[h]) shared += held_start[h] - m_pca[h];
      end
      path_ok = m_valid[q] && !(det && det_q == q) && !(det_late && det_late_q == q);
      arrivals[q]++;
      if (!path_ok) begin
        exp_drop = 1'b1;
        exp_err[ErrNoPath] = 1'b1;
        n_drop_nopath++;
      end else if (q == 0) begin
        if (held_start[0] < Nfc && free > 0) admit_q = 0;
        else exp_err[ErrOverflow] = 1'b1;
      end else begin
        bit reserve = (free + held_start[0]) > Nfc;
        int top = m_limit[q] > m_pca[q] ? m_limit[q] : m_pca[q];
        if (held_start[q] < top && reserve) begin
          admit_q = q;
          admit_dedicated = 1'b1;
          if (held_start[q] >= m_pca_cfg[q] && m_limit[q] > m_pca_cfg[q]) n_bound++;
        end else if (m_ise[q] && shared < Pool && reserve) begin
          admit_q = q;
          n_shared++;
        end else begin
          exp_err[ErrOverflow] = 1'b1;
        end
      end
      if (exp_err[ErrOverflow]) begin
        exp_drop = 1'b1;
        if (m_set_on[q]) exp_set_drops[m_set[q]]++;
        n_drop_over++;
      end
      if (exp_drop) begin
        exp_drop_q = q;
        dropped[q]++;
      end else begin
        exp_ev = 1'b1;
        ev_pkt = p;
      end
      p.resolved = 1'b1;
    end

    // Protocol and control stores: events and drops resolve packets in send
    // order. Normally the stimulus keeps path events away from packets in
    // flight. With in-flight path events a packet whose path changed after it
    // was sent may end as an event, a drop or a flush, so it may be skipped;
    // the balance at the end still counts every packet once.
    if (!IsLane && o_ev_valid) begin
      Pkt found;
      found = null;
      while (m_unresolved.size() != 0) begin
        p = m_unresolved.pop_front();
        if (int'(p.desc.in_hopid) == o_ev_in_hopid && int'(p.desc.out_adp) == o_ev_adp &&
            int'(p.desc.out_hopid) == o_ev_out_hopid) begin
          found = p;
          break;
        end
        check(pev_inflight && last_pev[p.queue] >= p.sop_cycle, $sformatf(
              "packet %0d on queue %0d has no event (sent %0d, eop %0d, path event %0d, drop expected %0b; event in %0d out %0d/%0d)",
              p.id,
              p.queue,
              p.sop_cycle,
              p.eop_cycle,
              last_pev[p.queue],
              p.drop_expected,
              o_ev_in_hopid,
              o_ev_adp,
              o_ev_out_hopid
              ));
        m_flush_maybe[p.queue]++;
      end
      check(found != null, "event matches no packet in flight");
      if (found != null) begin
        check(!found.drop_expected || (pev_inflight && last_pev[found.queue] >= found.sop_cycle),
              $sformatf("packet %0d on a removed path was enqueued", found.id));
        found.ev_cycle = c + 1;
        found.resolved = 1'b1;
        m_queue[found.queue].push_back(found);
        avail[found.queue]++;
        last_event[found.queue] = c + 1;
        n_admit++;
      end
    end
    if (!IsLane && o_drop_valid) begin
      Pkt found;
      found = null;
      // A packet sent to a removed path goes first; a packet whose path
      // changed in flight may have been flushed instead
      for (int pass = 0; pass < 2 && found == null; pass++) begin
        foreach (m_unresolved[i]) begin
          p = m_unresolved[i];
          if (p.queue == o_drop_hop && (pass == 0 ? p.drop_expected :
                                        (pev_inflight && last_pev[p.queue] >= p.sop_cycle))) begin
            found = p;
            m_unresolved.delete(i);
            break;
          end
        end
      end
      check(found != null, $sformatf(
            "path drop on queue %0d matches no packet in flight", o_drop_hop));
      if (found != null) begin
        found.resolved = 1'b1;
        dropped[found.queue]++;
        n_drop_nopath++;
      end
    end

    // Detach at the end of cycle c
    foreach (reqs[i]) if (reqs[i].queue == det_q && det) n_race++;
    if (det) begin
      m_flush_pend[det_q] += m_queue[det_q].size();
      m_queue[det_q].delete();
      m_last_detach[det_q] = c;
      if (!IsLane) begin
        foreach (m_unresolved[i]) begin
          if (m_unresolved[i].queue == det_q) m_flush_maybe[det_q]++;
        end
      end
    end

    // The allocation the shared count is kept against takes the limit once
    // the queue holds no cell above either, and a cell that is dedicated only
    // by the limit lifts it by one
    for (int q = 0; q < NumQ; q++) begin
      int low = m_limit[q] < m_pca[q] ? m_limit[q] : m_pca[q];
      if (held_start[q] < low || (held_start[q] == low && admit_q != q)) begin
        m_pca[q] = m_limit[q];
      end else if (admit_q == q && admit_dedicated && held_start[q] >= m_pca[q]) begin
        m_pca[q]++;
      end
    end
    // A lane store's bound: a record sent in cycle c-1 counts at the end of
    // cycle c, with the cells held in cycle c-1, and a removal or setup in
    // the same cycle after it
    if (IsLane && rec_log.exists(c - 1) && !(clear_log.exists(c - 1) && clear_log[c-1])) begin
      model_record(rec_log[c-1], m_held_before[int'(rec_log[c-1].hopid)]);
    end
    if (IsLane && det_q != 0 && (det || setup)) begin
      if (m_grant[det_q] > m_bound[det_q]) m_bound[det_q] = m_grant[det_q];
      m_hold[det_q] = 1'b1;
    end
    if (pev_hop_log.exists(c - 1)) begin
      int h = pev_hop_log[c-1];
      m_valid[h] = pev_new_log[c-1].dw1.valid;
      m_ise[h] = pev_new_log[c-1].dw1.ise;
      m_pca_cfg[h] = int'(pev_new_log[c-1].dw0.credits);
      m_set_on[h] = pev_new_log[c-1].dw1.valid && pev_new_log[c-1].dw1.ce &&
          pev_new_log[c-1].dw1.counter_id < 11'(CntSets);
      m_set[h] = int'(pev_new_log[c-1].dw1.counter_id[2:0]);
    end
    for (int q = 0; q < NumQ; q++) begin
      m_limit[q] = (IsLane && m_bound[q] > m_pca_cfg[q]) ? m_bound[q] : m_pca_cfg[q];
    end

    if (admit_q >= 0) begin
      m_held[admit_q]++;
      m_queue[admit_q].push_back(ev_pkt);
      n_admit++;
    end

    // Compare with what the DUT showed in cycle c+1
    if (clear_log.exists(c) && clear_log[c]) begin
      check(!o_ev_valid && !o_resp_valid && !o_drop_valid && o_err == '0,
            "outputs active after clear");
      m_nopath_owed = 0;
    end else begin
      if (IsLane) begin
        check(o_ev_valid == exp_ev, $sformatf(
              "enqueue event %0b, model expects %0b", o_ev_valid, exp_ev));
        if (o_ev_valid && exp_ev) begin
          check(
              o_ev_adp == int'(ev_pkt.desc.out_adp) &&
                    o_ev_out_hopid == int'(ev_pkt.desc.out_hopid) &&
                    o_ev_in_hopid == int'(ev_pkt.desc.in_hopid),
              "enqueue event fields");
          avail[ev_pkt.queue]++;
          last_event[ev_pkt.queue] = c + 1;
        end
        check(o_drop_valid == exp_drop, $sformatf(
              "drop %0b, model expects %0b", o_drop_valid, exp_drop));
        if (o_drop_valid && exp_drop) check(o_drop_hop == exp_drop_q, "drop HopID");
        check(o_err[ErrOverflow] == exp_err[ErrOverflow], "overflow count");
      end else begin
        check(!o_drop_valid || !IsCtl, "control store dropped a packet");
        check(!o_err[ErrOverflow], "protocol store counted an overflow");
      end
      check(o_err[ErrPoisoned] == exp_err[ErrPoisoned], "poisoned discard count");

      // A no-path drop and a walker free both count as NoPath. The counter
      // takes one a cycle, so the second of a pair waits for a quiet cycle.
      begin
        bit drop_np;
        bit walk_np;
        drop_np = IsLane ? exp_err[ErrNoPath] : o_drop_valid;
        walk_np = cret_flush_v.exists(c + 1) && cret_flush_v[c+1];
        check(o_err[ErrNoPath] == (drop_np || walk_np || m_nopath_owed != 0), $sformatf(
              "no-path count %0b with drop %0b, walker free %0b and %0d owed",
              o_err[ErrNoPath],
              drop_np,
              walk_np,
              m_nopath_owed
              ));
        if (drop_np && walk_np) begin
          m_nopath_owed++;
          n_nopath_pair++;
        end else if (!drop_np && !walk_np && m_nopath_owed != 0) begin
          m_nopath_owed--;
        end
      end
      if (o_set_valid) begin
        check(o_set_id < CntSets && o_set_kind inside {SetDrops, SetPoisoned},
              "counter-set event of the wrong kind");
        if (o_set_kind == SetDrops) got_set_drops[o_set_id%CntSets]++;
        else got_set_poison[o_set_id%CntSets]++;
      end
      if (occ_req_log.exists(c) && IsLane) begin
        check(
            o_occ == held_start[occ_req_log[c]], $sformatf(
            "occupancy of %0d is %0d, model %0d", occ_req_log[c], o_occ, held_start[occ_req_log[c]]
            ));
      end
    end

    foreach (held_start[q]) m_held_before[q] = held_start[q];
    if (clear_log.exists(c) && clear_log[c]) model_reset();

    // Old log entries
    sop_log.delete(c - 4);
    pev_hop_log.delete(c - 4);
    pev_old_log.delete(c - 4);
    pev_new_log.delete(c - 4);
    occ_req_log.delete(c - 4);
    clear_log.delete(c - 4);
    cret_deq_v.delete(c - 4);
    cret_deq_h.delete(c - 4);
    cret_flush_v.delete(c - 4);
    cret_flush_h.delete(c - 4);
    rec_log.delete(c - 4);
  endtask

  // A credit record that the lane ingress sent, as the bound takes it. An
  // ADD lowers an unheld bound by its count. A SET or SYNC is the new grant.
  // One above the written allocation holds the bound at least at its value,
  // and one that the written allocation covers releases the hold. Any record
  // of a path that is not valid lowers the bound to the cells held instead
  // and releases it. The committed count follows the larger of grant and
  // bound.
  function automatic void model_record(crec_t r, int held);
    int h;
    int count;
    int kept_before;
    int kept_after;
    h = int'(r.hopid);
    count = int'(r.count);
    if (h == 0) return;
    kept_before = (m_grant[h] > m_bound[h]) ? m_grant[h] : m_bound[h];
    if (r.op == CrecSet || r.op == CrecSync) m_grant[h] = count;
    if (!m_valid[h]) begin
      if (held < m_bound[h]) m_bound[h] = held;
      m_hold[h] = 1'b0;
    end else if (r.op == CrecAdd) begin
      if (!m_hold[h]) m_bound[h] = (count >= m_bound[h]) ? 0 : m_bound[h] - count;
    end else if (r.op == CrecSet || r.op == CrecSync) begin
      m_hold[h] = count > m_pca_cfg[h];
      if (m_hold[h] && count > m_bound[h]) m_bound[h] = count;
    end
    kept_after = (m_grant[h] > m_bound[h]) ? m_grant[h] : m_bound[h];
    m_commit += kept_after - kept_before;
  endfunction

  // Records on the ingress side: ADDs and SETs of the test HopIDs, with
  // SET and SYNC values both at and away from the written allocation. They
  // draw from a generator of their own, so the rest of the stimulus sees
  // the same random numbers as without them.
  bit [31:0] rec_rng = 32'h2545_F491;

  function automatic int rec_pick(int below);
    rec_rng ^= rec_rng << 13;
    rec_rng ^= rec_rng >> 17;
    rec_rng ^= rec_rng << 5;
    return int'(rec_rng % below);
  endfunction

  // The grants sent so far, and the most that the record of the cycle
  // before can have added to the committed cells, which the model has not
  // taken yet. A raise goes out only within the room, and a SYNC never
  // raises, as from the lane ingress.
  int gen_grant [128];
  int gen_raise;

  task automatic drive_rec();
    crec_t r;
    int roll;
    int h;
    int raise;
    cret.rec_valid = 1'b0;
    cret.rec = '0;
    raise = 0;
    if (rst || clear) begin
      foreach (gen_grant[i]) gen_grant[i] = 0;
      gen_raise = 0;
    end
    if (!IsLane || rst || clear || rec_pick(1000) >= rec_permille) begin
      gen_raise = 0;
      return;
    end
    roll = rec_pick(100);
    h = (rec_pick(10) == 0) ? rec_pick(128) : hops[rec_pick(num_hops)];
    r = '0;
    r.hopid = hopid_t'(h);
    if (roll < 55) begin
      r.op = CrecAdd;
      r.count = 8'(1 + rec_pick(4));
    end else if (roll < 92) begin
      int count;
      int room;
      r.op  = (roll < 80) ? CrecSet : CrecSync;
      count = (rec_pick(10) < 7) ? int'(cfg[h].dw0.credits) : rec_pick(max_pca + 1);
      room  = Ded - m_commit - gen_raise;
      if (room < 0) room = 0;
      if (r.op == CrecSync && count > gen_grant[h]) count = gen_grant[h];
      if (count > gen_grant[h] + room) count = gen_grant[h] + room;
      if (h != 0) begin
        if (count > gen_grant[h]) raise = count - gen_grant[h];
        gen_grant[h] = count;
      end
      r.count = 8'(count);
      if (r.op == CrecSync) r.held = 8'(rec_pick(9));
    end else begin
      r.op = (roll < 96) ? CrecSharedSet : CrecSyncDone;
      r.hopid = '0;
      r.count = (r.op == CrecSharedSet) ? 8'(Pool) : 8'd0;
    end
    cret.rec_valid = 1'b1;
    cret.rec = r;
    rec_log[cyc] = r;
    gen_raise = raise;
  endtask

  //--------------------------------------------------------------------------
  // Reader side: every beat on rd against the granted packets

  task automatic check_beat();
    bit exp_zero;
    if (rd.sop) begin
      check(rx_pkt == null, "sop inside a packet");
      check(m_granted.size() != 0, "packet on rd without a grant");
      if (m_granted.size() == 0) return;
      rx_pkt  = m_granted.pop_front();
      rx_beat = 0;
      check(rd.desc == rx_pkt.desc, "descriptor on sop");
      if (rx_pkt.poison_sop) check(rd.poison, "poison known at start missing on sop");
      if (!rx_pkt.final_poison()) check(!rd.poison, "poison on sop of a clean packet");
    end
    if (rx_pkt == null) begin
      fail("beat outside a packet");
      return;
    end
    exp_zero = rx_beat >= rx_pkt.delivered();
    if (exp_zero) n_zero_beats++;
    check(rd.data == (exp_zero ? '0 : rx_pkt.data[rx_beat]), $sformatf(
          "packet %0d beat %0d data", rx_pkt.id, rx_beat));
    check(rd.eop == (rx_beat == rx_pkt.limit - 1), $sformatf(
          "packet %0d eop on beat %0d of %0d", rx_pkt.id, rx_beat, rx_pkt.limit));
    if (rd.eop) begin
      check(rd.poison == rx_pkt.final_poison(), $sformatf(
            "packet %0d final poison %0b, expected %0b", rx_pkt.id, rd.poison, rx_pkt.final_poison()
            ));
      rx_pkt = null;
    end else if (!rd.sop) begin
      check(!rd.poison, "poison on a middle beat");
    end
    rx_beat++;
  endtask

  //--------------------------------------------------------------------------
  // Stimulus

  int hops[MaxHops];
  Pkt tx_pkt;
  bit tx_hold;
  bit first_after;
  int setup_burst;
  int tx_beat;
  int tx_gap;
  bit traffic_on;
  bit pev_on;
  int sent_total;

  function automatic Pkt make_packet(int force_queue);
    Pkt p = new();
    int h;
    int roll;
    p.id = next_id++;
    p.epoch = epoch;
    roll = $urandom_range(99);
    if (force_queue >= 0) begin
      h = force_queue;
    end else if (IsCtl) begin
      h = $urandom_range(7);
    end else if (roll < hop0_pct) begin
      h = 0;
    end else if (roll < hop0_pct + nopath_pct) begin
      h = 100 + $urandom_range(20);
    end else begin
      h = hops[$urandom_range(num_hops-1)];
    end
    p.desc.pdf = 4'($urandom);
    p.desc.suppid = 1'($urandom);
    roll = $urandom_range(99);
    if (roll < len_small_pct) p.desc.len = len_t'($urandom_range(64, 1));
    else if (roll < len_small_pct + 20) p.desc.len = len_t'(256);
    else p.desc.len = len_t'($urandom_range(256, 1));
    p.desc.in_adp = adp_t'(Adp);
    p.desc.in_hopid = IsCtl ? hopid_t'(0) : hopid_t'(h);
    p.desc.out_adp = IsCtl ? adp_t'(h) : adp_t'($urandom);
    p.desc.out_hopid = IsCtl ? hopid_t'(0) : hopid_t'($urandom);
    p.desc.head_valid = ($urandom_range(99) < head_pct);
    p.desc.head = '0;
    if (p.desc.head_valid) begin
      // bytes past Length are zero, byte 0 in bits 31:24
      p.desc.head = $urandom;
      if (p.desc.len < 4) p.desc.head &= ~(32'hffff_ffff >> (8 * p.desc.len));
    end
    p.queue = h;
    p.limit = beats_for(int'(p.desc.len), p.desc.head_valid);
    p.beats = p.limit;
    roll = $urandom_range(99);
    if (roll < short_pct && p.limit > 1) p.beats = $urandom_range(p.limit - 1, 1);
    else if (roll < short_pct + over_pct && p.limit < 8) p.beats = p.limit + 1;
    p.poison_sop = ($urandom_range(99) < poison_pct);
    p.poison_eop = ($urandom_range(99) < poison_pct) || (p.beats < p.limit);
    p.data = new[p.beats];
    foreach (p.data[i]) begin
      for (int w = 0; w < BeatDws; w++) p.data[i][32*w+:32] = $urandom;
    end
    return p;
  endfunction

  task automatic drive_enq();
    if (tx_hold) return;
    enq.valid = 1'b0;
    enq.sop = 1'b0;
    enq.eop = 1'b0;
    enq.poison = 1'b0;
    enq.desc = '0;
    enq.data = '0;
    if (tx_pkt == null) begin
      if (!traffic_on || rst) return;
      if (first_after) begin
        tx_pkt = make_packet(0);
      end else begin
        if (tx_gap > 0) begin
          tx_gap--;
          return;
        end
        tx_pkt = make_packet(-1);
      end
      tx_beat = 0;
    end
    if (!IsLane && !first_after && $urandom_range(99) >= valid_pct) return;
    if (!IsLane && tx_beat == 0 && last_pev[tx_pkt.queue] >= cyc - 2) return;
    enq.valid = 1'b1;
    enq.sop = (tx_beat == 0);
    enq.eop = (tx_beat == tx_pkt.beats - 1);
    enq.data = tx_pkt.data[tx_beat];
    enq.desc = tx_pkt.desc;
    enq.poison = (enq.sop && tx_pkt.poison_sop) || (enq.eop && tx_pkt.poison_eop);
    tx_hold = 1'b1;
  endtask

  function automatic void enq_accepted();
    if (enq.sop) begin
      tx_pkt.sop_cycle = cyc;
      sop_log[cyc] = tx_pkt;
      last_sop[tx_pkt.queue] = cyc;
      sent_total++;
      if (!IsLane) begin
        arrivals[tx_pkt.queue]++;
        tx_pkt.drop_expected = !IsCtl && !cfg[tx_pkt.queue].dw1.valid && tx_pkt.queue != 0;
        m_unresolved.push_back(tx_pkt);
      end
    end
    if (enq.eop) begin
      tx_pkt.eop_cycle = cyc;
      tx_pkt = null;
      tx_gap = $urandom_range(gap_max);
    end else begin
      tx_beat++;
    end
  endfunction

  // A new path never reuses the Output HopID of the entry it replaces, so
  // events of the old and the new path can be told apart
  function automatic hopid_t new_out_hopid(hopid_t old);
    hopid_t pick;
    pick = hopid_t'($urandom_range(127, 8));
    if (pick == old) pick = (old == 7'd127) ? 7'd8 : old + 7'd1;
    return pick;
  endfunction

  // Directed removal: dequeue requests stop until a valid test path holds a
  // linked packet and has nothing in flight, and then that path is removed,
  // so the walker must free at least one cell whatever the random stream did
  bit flush_pending;
  int n_directed;

  task automatic directed_removal();
    int h;
    path_entry_t o, n;
    h = -1;
    if (deq.req_valid || reqs.size() != 0) return;
    for (int i = 0; i < num_hops; i++) begin
      if (cfg[hops[i]].dw1.valid && m_queue[hops[i]].size() != 0 && pev_quiet(hops[i])) begin
        h = hops[i];
      end
    end
    if (h < 0) return;
    o = cfg[h];
    n = o;
    n.dw1.valid = 1'b0;
    flush_pending = 1'b0;
    n_directed++;
    send_pathev(h, o, n);
  endtask

  task automatic send_pathev(int h, path_entry_t o, path_entry_t n);
    cfg[h] = n;
    last_pev[h] = cyc;
    pev_hop_log[cyc] = h;
    pev_old_log[cyc] = o;
    pev_new_log[cyc] = n;
    pathev.valid = 1'b1;
    pathev.hopid = hopid_t'(h);
    pathev.old_entry = o;
    pathev.new_entry = n;
  endtask

  task automatic drive_pathev();
    int h;
    path_entry_t o, n;
    pathev.valid = 1'b0;
    pathev.hopid = '0;
    pathev.old_entry = '0;
    pathev.new_entry = '0;
    if (IsCtl || !pev_on || rst || clear) return;
    if (flush_pending) begin
      directed_removal();
      return;
    end
    h = -1;
    if (setup_burst > 0) begin
      setup_burst--;
      for (int i = 0; i < num_hops; i++) if (!cfg[hops[i]].dw1.valid) h = hops[i];
    end
    if (h < 0) begin
      if ($urandom_range(999) >= pev_permille) return;
      h = hops[$urandom_range(num_hops-1)];
    end
    if (!IsLane && !pev_quiet(h)) return;
    o = cfg[h];
    n = o;
    if (!o.dw1.valid) begin
      n.dw1.valid = 1'b1;
      n.dw0.credits = 7'($urandom_range(max_pca, min_pca));
      n.dw1.ise = 1'($urandom);
      n.dw1.ese = 1'($urandom);
      n.dw1.ce = 1'($urandom);
      n.dw1.counter_id = 11'($urandom_range(9));
      n.dw0.out_adapter = adp_field_t'($urandom_range(7));
      n.dw0.out_hopid = new_out_hopid(o.dw0.out_hopid);
    end else begin
      int roll = $urandom_range(99);
      if (roll < 40) begin
        n.dw1.valid = 1'b0;
      end else if (roll < 70) begin
        n.dw0.credits   = 7'($urandom_range(max_pca, min_pca));
        n.dw0.out_hopid = new_out_hopid(o.dw0.out_hopid);
      end else begin
        n.dw1.ise = !o.dw1.ise;
        n.dw1.weight = 4'($urandom);
        n.dw1.ce = 1'($urandom);
        n.dw1.counter_id = 11'($urandom_range(9));
      end
    end
    send_pathev(h, o, n);
  endtask

  // A protocol store path changes only with none of its packets in flight
  function automatic bit pev_quiet(int h);
    if (pev_inflight) return 1'b1;
    if (tx_pkt != null && tx_pkt.queue == h) return 1'b0;
    foreach (m_unresolved[i]) if (m_unresolved[i].queue == h) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drive_deq();
    if (deq.req_valid) return;  // held until accepted
    if (rst || clear || reqs.size() >= max_reqs || hold_deq || flush_pending) return;
    if (first_after) begin
      deq.req_valid  = 1'b1;
      deq.req_queue  = '0;
      deq.req_egress = '0;
      return;
    end
    if ($urandom_range(99) >= req_pct) return;
    begin
      int cand[$];
      int q;
      for (int i = 0; i < NumQ; i++) if (avail[i] > 0) cand.push_back(i);
      if (cand.size() != 0 && $urandom_range(99) >= stray_pct) begin
        q = cand[$urandom_range(cand.size()-1)];
      end else begin
        q = IsCtl ? $urandom_range(9) :
            (($urandom_range(1)) ? hops[$urandom_range(num_hops-1)] : $urandom_range(127));
      end
      deq.req_valid  = 1'b1;
      deq.req_queue  = hopid_t'(q);
      deq.req_egress = adp_t'($urandom);
    end
  endtask

  // Drain: ask for every queue the model still holds
  task automatic drive_drain_deq();
    if (deq.req_valid || reqs.size() != 0 || rst) return;
    for (int q = 0; q < NumQ; q++) begin
      if (m_queue[q].size() != 0 && (IsLane || m_queue[q][0].ev_cycle >= 0)) begin
        deq.req_valid  = 1'b1;
        deq.req_queue  = hopid_t'(q);
        deq.req_egress = '0;
        return;
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Main loop, at the falling edge: sample, model, drive

  bit draining;
  bit in_reset;
  int reset_left;

  task automatic sample_outputs();
    o_ev_valid = enqev.valid;
    o_ev_adp = int'(enqev.out_adp);
    o_ev_out_hopid = int'(enqev.out_hopid);
    o_ev_in_hopid = int'(enqev.in_hopid);
    o_resp_valid = deq.resp_valid;
    o_resp_grant = deq.resp_grant;
    o_resp_len = int'(deq.resp_len);
    o_resp_head = deq.resp_head;
    o_drop_valid = cret.drop_valid;
    o_drop_hop = int'(cret.drop_hopid);
    o_err = cnt.err_inc;
    o_set_valid = cnt.set_valid;
    o_set_id = int'(cnt.set_id);
    o_set_kind = cnt.set_kind;
    o_occ = int'(cret.occ_count);
    o_room = int'(cret.room);
    cret_deq_v[cyc] = cret.deq_valid;
    cret_deq_h[cyc] = int'(cret.deq_hopid);
    cret_flush_v[cyc] = cret.flush_valid;
    cret_flush_h[cyc] = int'(cret.flush_hopid);
  endtask

  task automatic do_clear();
    clear_in = 1'b1;
  endtask

  // The unit acts on its registered copy of the clear, so the model clears
  // a cycle after the input rises
  task automatic clear_now();
    clear_in = 1'b0;
    clear = 1'b1;
    clear_log[cyc] = 1'b1;
    tx_pkt = null;
    tx_hold = 1'b0;
    tx_gap = 0;
    enq.valid = 1'b0;
    deq.req_valid = 1'b0;
  endtask

  // Sets up every test HopID quickly after a reset or clear
  task automatic setup_paths();
    pev_on = !draining;
    setup_burst = 2 * num_hops;
  endtask

  initial begin
    string test;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("req_pct=%d", req_pct));
    void'($value$plusargs("stray_pct=%d", stray_pct));
    void'($value$plusargs("pev_permille=%d", pev_permille));
    void'($value$plusargs("clear_permille=%d", clear_permille));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("clear_at=%d", clear_at));
    void'($value$plusargs("short_pct=%d", short_pct));
    void'($value$plusargs("over_pct=%d", over_pct));
    void'($value$plusargs("poison_pct=%d", poison_pct));
    void'($value$plusargs("hop0_pct=%d", hop0_pct));
    void'($value$plusargs("nopath_pct=%d", nopath_pct));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("valid_pct=%d", valid_pct));
    void'($value$plusargs("max_pca=%d", max_pca));
    void'($value$plusargs("len_small_pct=%d", len_small_pct));
    void'($value$plusargs("num_hops=%d", num_hops));
    void'($value$plusargs("hold_deq=%d", hold_deq));
    void'($value$plusargs("max_reqs=%d", max_reqs));
    void'($value$plusargs("pev_inflight=%d", pev_inflight));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("head_pct=%d", head_pct));
    void'($value$plusargs("rec_permille=%d", rec_permille));
    void'($value$plusargs("rec_seed=%d", rec_rng));
    if (rec_rng == 0) rec_rng = 32'h2545_F491;
    if (num_hops > MaxHops) num_hops = MaxHops;
    for (int i = 0; i < MaxHops; i++) hops[i] = IsLane ? 1 + i : 8 + i;

    model_reset();
    for (int h = 0; h < 128; h++) last_sop[h] = -100;
    enq.valid = 1'b0;
    deq.req_valid = 1'b0;
    deq.req_queue = '0;
    deq.req_egress = '0;
    rd.ready = 1'b0;
    pathev.valid = 1'b0;
    cret.occ_req = 1'b0;
    cret.occ_hopid = '0;
    cret.rec_valid = 1'b0;
    cret.rec = '0;
    traffic_on = 1'b0;
    pev_on = 1'b0;
    in_reset = 1'b1;
    reset_left = 4;
  end

  always @(negedge clk) begin
    cyc++;
    sample_outputs();
    if (cyc > 1) model_step(cyc - 1);
    if (cyc > 1) check_empty();

    // Resets and clears
    first_after = clear;
    if (clear) setup_paths();
    clear = 1'b0;
    if (clear_in) clear_now();
    if (cyc == reset_at) begin
      in_reset   = 1'b1;
      reset_left = 3;
    end
    if (in_reset) begin
      rst = 1'b1;
      clear_in = 1'b0;
      clear_log[cyc] = 1'b1;
      deq.req_valid = 1'b0;
      enq.valid = 1'b0;
      tx_pkt = null;
      tx_hold = 1'b0;
      if (reset_left == 0) begin
        in_reset = 1'b0;
        rst = 1'b0;
        clear_log.delete(cyc);
        traffic_on  = !draining;
        first_after = 1'b1;
        setup_paths();
      end else begin
        reset_left--;
      end
    end else if (!draining && (cyc == clear_at || (clear_permille != 0 && $urandom_range(
            999
        ) < clear_permille))) begin
      do_clear();
    end

    if (cyc == flush_at && !draining) flush_pending = 1'b1;

    // Drive the inputs of this cycle
    if (req_taken) deq.req_valid = 1'b0;
    req_taken = 1'b0;
    drive_enq();
    drive_pathev();
    if (draining) drive_drain_deq();
    else drive_deq();
    rd.ready = ($urandom_range(99) < ready_pct);
    cret.occ_req = IsLane && !rst && ($urandom_range(3) == 0);
    cret.occ_hopid = hopid_t'(($urandom_range(3) == 0) ? 0 : hops[$urandom_range(num_hops-1)]);
    if (cret.occ_req) occ_req_log[cyc] = int'(cret.occ_hopid);
    drive_rec();

    // Transfers at the next rising edge
    #1;
    if (enq.valid && enq.ready && !clear && !rst) begin
      if (first_after && enq.sop) n_first++;
      tx_hold = 1'b0;
      enq_accepted();
    end
    if (enq.valid && !enq.ready && IsLane && !rst && !clear) fail("lane beat refused");
    if (rd.valid && rd.ready && !clear && !rst) check_beat();
    if (deq.req_valid && deq.req_ready) begin
      req_t r;
      r.queue = int'(deq.req_queue);
      r.accept = cyc;
      r.d1 = -1;
      r.seen = 1'b0;
      r.counted = r.queue < NumQ && avail[r.queue] > 0;
      if (r.counted) avail[r.queue]--;
      reqs.push_back(r);
      if (first_after) n_first++;
      req_taken = 1'b1;
    end
    if (clear || rst) begin
      reqs.delete();
      rx_pkt = null;
    end
  end

  // Sequence: traffic, then drain, then the final balance
  initial begin
    int drain_cycles;
    wait (!in_reset);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    pev_on = 1'b0;
    draining = 1'b1;
    ready_pct = 100;
    wait (tx_pkt == null);
    drain_cycles = 0;
    while (drain_cycles < 20000) begin
      bit busy;
      @(posedge clk);
      drain_cycles++;
      busy = reqs.size() != 0 || deq.req_valid || m_granted.size() != 0 || rx_pkt != null;
      for (int q = 0; q < NumQ; q++) begin
        if (m_queue[q].size() != 0 || m_deq_pend[q] != 0 || m_flush_pend[q] != 0 ||
            m_held[q] != 0 && IsLane)
          busy = 1'b1;
      end
      if (!IsLane) begin
        foreach (m_unresolved[i]) begin
          if (!(pev_inflight && last_pev[m_unresolved[i].queue] >= m_unresolved[i].sop_cycle))
            busy = 1'b1;
        end
      end
      if (!busy && drain_cycles > 40) break;
    end
    // the last beat and its free reach the empty flag a few cycles later
    repeat (4) @(posedge clk);
    final_checks();
    $finish;
  end

  // The empty flag may lag, but it is never high while the model holds a cell
  // or a packet is on its way out
  int n_empty;

  function automatic void check_empty();
    int held;
    held = 0;
    foreach (m_held[q])
    held += IsLane ? m_held[q] : m_queue[q].size() + m_deq_pend[q] + m_flush_pend[q];
    if (buf_empty && !rst) begin
      n_empty++;
      check(held == 0 && rx_pkt == null && m_granted.size() == 0, $sformatf(
            "empty flag high with %0d cells held", held));
    end
  endfunction

  // A directed test names the cases it must reach
  function automatic void need(string arg, int count, string what);
    int minimum;
    if ($value$plusargs({arg, "=%d"}, minimum)) begin
      check(count >= minimum, $sformatf("reached %0d times, needed %0d: %s", count, minimum, what));
    end
  endfunction

  task automatic final_checks();
    int total_in;
    int total_out;
    check(reqs.size() == 0 && m_granted.size() == 0 && rx_pkt == null,
          "dequeue side did not drain");
    total_in  = 0;
    total_out = 0;
    for (int q = 0; q < NumQ; q++) begin
      check(m_queue[q].size() == 0, $sformatf("queue %0d still holds packets", q));
      check(m_deq_pend[q] == 0 && m_flush_pend[q] == 0, $sformatf(
            "queue %0d: %0d dequeue and %0d flush frees missing", q, m_deq_pend[q], m_flush_pend[q]
            ));
      if (IsLane) check(m_held[q] == 0, $sformatf("queue %0d holds %0d cells", q, m_held[q]));
      // Every arrival is returned once: freed by dequeue or flush, or dropped
      check(arrivals[q] == freed_deq[q] + freed_flush[q] + dropped[q], $sformatf(
            "queue %0d: %0d arrivals, %0d dequeued, %0d flushed, %0d dropped",
            q,
            arrivals[q],
            freed_deq[q],
            freed_flush[q],
            dropped[q]
            ));
      total_in += arrivals[q];
      total_out += freed_deq[q] + freed_flush[q] + dropped[q];
    end
    check(!cret.flush_busy, "flush still busy after the drain");
    check(buf_empty, "empty flag low after the drain");
    check(m_nopath_owed == 0, $sformatf("%0d no-path counts still owed", m_nopath_owed));
    for (int n = 0; n < CntSets; n++) begin
      check(got_set_drops[n] == exp_set_drops[n] && got_set_poison[n] == exp_set_poison[n],
            $sformatf(
            "counter set %0d: drops %0d/%0d, poisoned %0d/%0d",
            n,
            got_set_drops[n],
            exp_set_drops[n],
            got_set_poison[n],
            exp_set_poison[n]
            ));
      n_set_events += got_set_drops[n] + got_set_poison[n];
    end
    $display("tb_buf: adapter %0d, %0d packets sent, %0d arrivals since the last clear", Adp,
             sent_total, total_in);
    $display("tb_buf: admitted %0d, overflow drops %0d, path drops %0d, shared %0d, flushed %0d",
             n_admit, n_drop_over, n_drop_nopath, n_shared, n_flush);
    $display("tb_buf: granted %0d (%0d cut-through), refused %0d, discarded %0d, zero beats %0d",
             n_grant, n_cut_through, n_refuse, n_discard, n_zero_beats);
    $display("tb_buf: granted %0d with a head DW and %0d without", n_head_grant, n_plain_grant);
    need("need_cut", n_cut_through, "a grant before the packet was complete");
    need("need_zero", n_zero_beats, "beats past an early end");
    need("need_discard", n_discard, "a poisoned head discarded");
    need("need_overflow", n_drop_over, "an overflow drop");
    need("need_shared", n_shared, "a shared cell");
    need("need_flush", n_flush, "a flushed cell");
    need("need_removed", n_refuse_removed, "a request refused after its path was removed");
    need("need_race", n_race, "a removal while a request was in flight");
    need("need_first", n_first, "transfers in the first cycle after reset or clear");
    need("need_sets", n_set_events, "counter-set events");
    need("need_head", n_head_grant, "grants of packets with a head DW");
    need("need_plain", n_plain_grant, "grants of packets without a head DW");
    need("need_bound", n_bound, "a cell above the written allocation kept dedicated by the bound");
    need("need_room_out", n_room_out, "cycles with every dedicated cell committed");
    $display("tb_buf: removed-path refusals %0d, removal races %0d, first-cycle transfers %0d",
             n_refuse_removed, n_race, n_first);
    $display("tb_buf: empty flag high in %0d cycles, directed removals %0d", n_empty, n_directed);
    $display("tb_buf: walker frees in no-path drop cycles %0d", n_nopath_pair);
    $display("tb_buf: cells above the written allocation kept dedicated by the bound %0d", n_bound);
    $display("tb_buf: cycles with no room for a raise %0d", n_room_out);
    if (flush_at >= 0)
      check(n_directed != 0, "directed removal never found a path holding packets");
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
  endtask

  // Watchdog
  initial begin
    int limit;
    limit = 200000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_buf: watchdog expired after %0d cycles", limit);
  end

endmodule
