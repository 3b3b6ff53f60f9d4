// Committed cells of a lane store. The testbench sends the credit records
// that the lane ingress would send, raising a grant only within the room
// that the store presents, and a partner sender spends every credit it is
// given. A small model of grant, bound and committed cells, written from
// the specification, predicts the room and the bound of every HopID in
// every cycle. +case=cut runs the cut of one allocation while the store is
// full and a new path waits for room, +case=removal a removal with cells
// still held and two paths set up again. The release cases present RELEASE
// records on an idle cut path that a new path waits for (release), while
// the bound is held (release_held), with returns not yet sent
// (release_count), on a removed path (release_invalid), and next to records
// and events of the same HopID (release_bypass).
module tb_buf_commit;

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
  import hu_ref_pkg::*;

  localparam build_e Build = BuildHost;
  localparam int unsigned Adp = 1;
  localparam int Ded = int'(buf_cells(
      Build, Adp
  ) - nfc_cells(
      Build, Adp
  ) - shared_cells(
      Build, Adp
  ));
  localparam int Pool = int'(shared_cells(Build, Adp));
  localparam int Watchdog = 40000;
  localparam adp_t OutAdp = adp_t'(3);

  // Link latency each way, and the cycles after a raise SET before the next
  // raise reads the room
  localparam int Latency = 3;
  localparam int RaiseGap = 4;

  string test_case = "cut";

  logic  clk = 1'b0;
  logic  rst = 1'b1;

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
      .clear (1'b0),
      .enq   (enq),
      .enqev (enqev),
      .deq   (deq),
      .rd    (rd),
      .pathev(pathev),
      .cret  (cret),
      .cnt   (cnt),
      .empty (buf_empty)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  //--------------------------------------------------------------------------
  // Counts of the store

  int admitted[128];
  int admitted_all = 0;
  int overflows = 0;
  int drops = 0;
  int granted = 0;
  int flushed = 0;

  //--------------------------------------------------------------------------
  // Receiver side. Scripted records go first, one a cycle, each with the
  // path change event of its cycle if it has one. In any other cycle one ADD
  // returns what a HopID has had freed or dropped, round robin, unless its
  // returns are kept back. A RELEASE goes to the store only.

  typedef struct {
    bit          rec_valid;
    crec_t       rec;
    bit          event_valid;
    int          event_hopid;
    path_entry_t event_entry;
  } script_item_t;

  script_item_t script[$];
  path_entry_t entry[128];
  int returns[128];
  bit keep_returns[128];
  int add_next = 1;
  int grant_sent[128];
  int last_raise = -100;
  int release_cycle = -1;
  bit event_driven = 1'b0;

  function automatic crec_t make_rec(input crec_op_e op, input int hopid, input int count);
    crec_t r;
    r = '0;
    r.op = op;
    r.hopid = hopid_t'(hopid);
    r.count = 8'(count);
    return r;
  endfunction

  function automatic void queue_rec(input crec_op_e op, input int hopid, input int count);
    script.push_back('{rec_valid: 1'b1, rec: make_rec(op, hopid, count), event_valid: 1'b0,
                     event_hopid: 0, event_entry: '0});
    if (op == CrecSet || op == CrecSync) grant_sent[hopid] = count;
  endfunction

  // The event goes with the record queued last, or alone in a cycle of its
  // own if there is none
  function automatic void queue_event(input int hopid, input path_entry_t e, input bit alone);
    if (alone || script.size() == 0) begin
      script.push_back('{rec_valid: 1'b0, rec: '0, event_valid: 1'b0, event_hopid: 0,
                       event_entry: '0});
    end
    script[script.size()-1].event_valid = 1'b1;
    script[script.size()-1].event_hopid = hopid;
    script[script.size()-1].event_entry = e;
  endfunction

  task automatic run_script();
    while (script.size() != 0) @(negedge clk);
  endtask

  task automatic send(input crec_op_e op, input int hopid, input int count);
    queue_rec(op, hopid, count);
    run_script();
  endtask

  // ADD of the returns kept back
  task automatic send_returns(input int hopid);
    int count;
    count = returns[hopid];
    returns[hopid] = 0;
    send(CrecAdd, hopid, count);
  endtask

  // A raise goes out in parts, each as far as the room allows, and reads the
  // room again only once the last raise has reached it
  task automatic raise(input int hopid, input int target);
    while (grant_sent[hopid] < target) begin
      int step;
      @(negedge clk);
      if (cycle - last_raise <= RaiseGap || cret.room == '0) continue;
      step = grant_sent[hopid] + int'(cret.room);
      if (step > target) step = target;
      last_raise = cycle;
      send(CrecSet, hopid, step);
    end
  endtask

  //--------------------------------------------------------------------------
  // Partner: records reach it and its packets reach the store after the link
  // latency. It sends the packets it has waiting as its credits allow, one
  // packet at a time, beat by beat.

  ref_credit_tx partner = new("partner");

  typedef struct {
    int        due;
    bit [25:0] rec;
  } timed_rec_t;

  typedef struct {
    int due;
    int hopid;
    int len;
    int beat;
    int beats;
  } timed_beat_t;

  timed_rec_t  rec_line         [  $];
  timed_beat_t beat_line        [  $];
  int          waiting          [128];
  int          pkt_len          [128];
  bit          ese              [128];
  int          sent             [128];
  int          sent_all = 0;
  int          send_next = 1;
  int          beats_queued = 0;

  task automatic partner_step();
    while (rec_line.size() != 0 && rec_line[0].due <= cycle)
      partner.apply(rec_line.pop_front().rec);

    // One packet at a time, round robin over the HopIDs with packets waiting
    if (beats_queued == 0) begin
      for (int i = 0; i < 127; i++) begin
        int h;
        h = 1 + (send_next - 1 + i) % 127;
        if (waiting[h] != 0 && partner.can_send(h, ese[h])) begin
          int beats;
          beats = (pkt_len[h] + 31) / 32;
          partner.debit(h);
          waiting[h]--;
          sent[h]++;
          sent_all++;
          for (int b = 0; b < beats; b++) begin
            beat_line.push_back('{due: cycle + Latency + b, hopid: h, len: pkt_len[h], beat: b,
                                beats: beats});
          end
          beats_queued = beats;
          send_next = 1 + h % 127;
          break;
        end
      end
    end
    if (beats_queued != 0) beats_queued--;

    enq.valid = 1'b0;
    enq.sop   = 1'b0;
    enq.eop   = 1'b0;
    if (beat_line.size() != 0 && beat_line[0].due <= cycle) begin
      timed_beat_t b;
      b = beat_line.pop_front();
      enq.valid = 1'b1;
      enq.sop = (b.beat == 0);
      enq.eop = (b.beat == b.beats - 1);
      enq.poison = 1'b0;
      enq.data = {8{32'(b.beat)}};
      enq.desc = '0;
      enq.desc.len = len_t'(b.len);
      enq.desc.in_adp = adp_t'(Adp);
      enq.desc.in_hopid = hopid_t'(b.hopid);
      enq.desc.out_adp = OutAdp;
      enq.desc.out_hopid = hopid_t'(b.hopid);
    end
  endtask

  //--------------------------------------------------------------------------
  // Model of grant, bound and committed cells. Records and events presented
  // in cycle t reach the bound in cycle t + 2, the record first, and a
  // record reaches the room in cycle t + 3.

  bit          m_valid             [128];
  int          m_pca               [128];
  int          m_grant             [128];
  int          m_bound             [128];
  bit          m_hold              [128];
  int          m_freed             [128];
  int          m_commit = 0;
  int          commit_seen = 0;
  bit          rec_valid_q = 1'b0;
  crec_t       rec_q;
  int          rec_held_q;
  bit          pev_valid_q = 1'b0;
  int          pev_hopid_q;
  path_entry_t pev_old_q;
  path_entry_t pev_new_q;
  int          most_commit = 0;
  int          room_zero = 0;
  int          room_log            [int];
  int          lowered_to_held = 0;

  function automatic int kept(input int h);
    return (m_grant[h] > m_bound[h]) ? m_grant[h] : m_bound[h];
  endfunction

  function automatic bit removed(input path_entry_t was, input path_entry_t now);
    return was.dw1.valid && (!now.dw1.valid || (was.dw0.out_adapter != now.dw0.out_adapter) ||
                             (was.dw0.out_hopid != now.dw0.out_hopid) ||
                             (was.dw0.credits != now.dw0.credits));
  endfunction

  function automatic void model_record(input crec_t r, input int held);
    int h;
    int count;
    int old_kept;
    h = int'(r.hopid);
    count = int'(r.count);
    if (h == 0) return;
    old_kept = kept(h);
    if (r.op == CrecSet || r.op == CrecSync) m_grant[h] = count;
    if (!m_valid[h]) begin
      // a path that is not valid keeps only the cells it holds
      if (held < m_bound[h]) begin
        m_bound[h] = held;
        lowered_to_held++;
      end
      m_hold[h] = 1'b0;
    end else if (r.op == CrecAdd) begin
      if (!m_hold[h]) m_bound[h] = (count > m_bound[h]) ? 0 : m_bound[h] - count;
    end else if (r.op == CrecRelease) begin
      if (!m_hold[h] && held + count < m_bound[h]) m_bound[h] = held + count;
    end else if (r.op == CrecSet || r.op == CrecSync) begin
      if (count > m_pca[h]) begin
        m_hold[h] = 1'b1;
        if (count > m_bound[h]) m_bound[h] = count;
      end else begin
        m_hold[h] = 1'b0;
      end
    end
    m_commit += kept(h) - old_kept;
  endfunction

  function automatic void model_event(input int h, input path_entry_t was, input path_entry_t now);
    if (removed(was, now) || removed(now, was)) begin
      if (m_grant[h] > m_bound[h]) m_bound[h] = m_grant[h];
      m_hold[h] = 1'b1;
    end
    m_valid[h] = now.dw1.valid;
    m_pca[h]   = int'(now.dw0.credits);
  endfunction

  // Called in the middle of every cycle, after the inputs of the cycle are
  // driven. A record of a path that is not valid takes the cells held in
  // the cycle it is presented.
  task automatic model_step();
    int room;
    int held;

    // What the store shows in this cycle
    room = Ded - commit_seen;
    if (room < 0) room = 0;
    check(int'(cret.room) == room && !$isunknown(cret.room), $sformatf(
          "room %0d, model %0d", cret.room, room));
    room_log[cycle] = int'(cret.room);
    if (room == 0) room_zero++;
    for (int h = 1; h < 128; h++) begin
      int limit;
      limit = (m_pca[h] > m_bound[h]) ? m_pca[h] : m_bound[h];
      check(int'(dut.bound[h]) == m_bound[h] && int'(dut.pca_limit[h]) == limit, $sformatf(
            "HopID %0d: bound %0d and limit %0d, model %0d and %0d",
            h,
            dut.bound[h],
            dut.pca_limit[h],
            m_bound[h],
            limit
            ));
    end
    commit_seen = m_commit;

    // Admissions are shown the cycle after they are taken, and frees count
    // from the cycle after they are shown
    if (enqev.valid) begin
      admitted[int'(enqev.in_hopid)]++;
      admitted_all++;
    end

    held = admitted[int'(cret.rec.hopid)] - m_freed[int'(cret.rec.hopid)];

    // The record and event of the cycle before
    if (rec_valid_q) model_record(rec_q, rec_held_q);
    if (pev_valid_q) model_event(pev_hopid_q, pev_old_q, pev_new_q);
    if (m_commit > most_commit) most_commit = m_commit;

    // Frees and drops of this cycle, which the receiver returns
    if (cret.deq_valid && cret.deq_hopid != '0) begin
      m_freed[int'(cret.deq_hopid)]++;
      returns[int'(cret.deq_hopid)]++;
    end
    if (cret.flush_valid && cret.flush_hopid != '0) begin
      m_freed[int'(cret.flush_hopid)]++;
      returns[int'(cret.flush_hopid)]++;
    end
    if (cret.flush_valid) flushed++;
    if (cret.drop_valid && cret.drop_hopid != '0) returns[int'(cret.drop_hopid)]++;
    if (cnt.err_inc[ErrOverflow]) overflows++;
    if (cret.drop_valid) drops++;
    if (deq.resp_valid && deq.resp_grant) granted++;

    rec_valid_q = cret.rec_valid;
    rec_q = cret.rec;
    rec_held_q = held;
    pev_valid_q = pathev.valid;
    pev_hopid_q = int'(pathev.hopid);
    pev_old_q = pathev.old_entry;
    pev_new_q = pathev.new_entry;
  endtask

  // The record and scripted event of this cycle
  task automatic drive_rec();
    crec_t r;
    cret.rec_valid = 1'b0;
    cret.rec = '0;
    if (event_driven) begin
      pathev.valid = 1'b0;
      event_driven = 1'b0;
    end
    if (script.size() != 0) begin
      script_item_t item;
      item = script.pop_front();
      if (item.event_valid) begin
        pathev.valid = 1'b1;
        pathev.hopid = hopid_t'(item.event_hopid);
        pathev.old_entry = entry[item.event_hopid];
        pathev.new_entry = item.event_entry;
        entry[item.event_hopid] = item.event_entry;
        event_driven = 1'b1;
      end
      if (!item.rec_valid) return;
      r = item.rec;
    end else begin
      int h;
      h = 0;
      for (int i = 0; i < 127 && h == 0; i++) begin
        int k;
        k = 1 + (add_next - 1 + i) % 127;
        if (returns[k] != 0 && !keep_returns[k]) h = k;
      end
      if (h == 0) return;
      r = make_rec(CrecAdd, h, returns[h]);
      returns[h] = 0;
      add_next = 1 + h % 127;
    end
    cret.rec_valid = 1'b1;
    cret.rec = r;
    if (r.op == CrecRelease) release_cycle = cycle;
    else rec_line.push_back('{due: cycle + Latency, rec: r});
  endtask

  // The wait at the end lets the inputs driven here settle within their own
  // time step, which Verilator needs for the checker's sampled values
  always @(negedge clk) begin
    if (!rst) begin
      drive_rec();
      partner_step();
      model_step();
    end
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    #1;
  end

  //--------------------------------------------------------------------------
  // Connection manager and crossbar side

  function automatic path_entry_t make_entry(input int hopid, input int credits, input bit ise);
    path_entry_t e;
    e = '0;
    e.dw0.out_adapter = adp_field_t'(OutAdp);
    e.dw0.out_hopid = hopid_t'(hopid);
    e.dw0.credits = 7'(credits);
    e.dw1.valid = 1'b1;
    e.dw1.ise = ise;
    e.dw1.priority_ = 3'd2;
    return e;
  endfunction

  task automatic path_event(input int hopid, input path_entry_t e);
    @(posedge clk);
    #1;
    pathev.valid = 1'b1;
    pathev.hopid = hopid_t'(hopid);
    pathev.old_entry = entry[hopid];
    pathev.new_entry = e;
    entry[hopid] = e;
    @(posedge clk);
    #1;
    pathev.valid = 1'b0;
  endtask

  task automatic remove(input int hopid);
    path_entry_t e;
    e = entry[hopid];
    e.dw1.valid = 1'b0;
    path_event(hopid, e);
  endtask

  task automatic request(input int hopid);
    @(negedge clk);
    deq.req_valid  = 1'b1;
    deq.req_queue  = hopid_t'(hopid);
    deq.req_egress = OutAdp;
    @(negedge clk);
    while (!deq.req_ready) @(negedge clk);
    deq.req_valid = 1'b0;
    while (!deq.resp_valid) @(negedge clk);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Until the flush has ended and every return is sent
  task automatic wait_returns();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      bit busy;
      @(negedge clk);
      busy = cret.flush_busy || script.size() != 0;
      for (int h = 1; h < 128; h++) if (returns[h] != 0 && !keep_returns[h]) busy = 1'b1;
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  task automatic wait_arrivals(input int hopid, input int count, input string what);
    for (int i = 0; i < 2000 && admitted[hopid] < count; i++) @(negedge clk);
    check(admitted[hopid] == count, $sformatf(
          "%s: %0d of %0d packets of HopID %0d taken", what, admitted[hopid], count, hopid));
  endtask

  task automatic drain(input int hopid);
    while (admitted[hopid] - m_freed[hopid] > 0 && granted < admitted_all) request(hopid);
  endtask

  //--------------------------------------------------------------------------
  // Cut of an allocation while the store is full. HopID 11 has PCA 84 with
  // ISE set and HopID 10 PCA 8, both granted and filled. HopID 10 is cut to
  // 1, and the partner spends its old allocation again on the ADDs that the
  // flush sends ahead of SET(10, 1). HopID 12 is then set up with PCA 7 and
  // must wait for the room that the egress of HopID 10 gives back.

  task automatic run_cut();
    ese[11] = 1'b1;
    path_event(11, make_entry(11, 84, 1'b1));
    path_event(10, make_entry(10, 8, 1'b0));
    raise(11, 84);
    raise(10, 8);
    waiting[11] = 116;
    waiting[10] = 8;
    wait_arrivals(11, 116, "store filled");
    wait_arrivals(10, 8, "store filled");
    wait_cycles(10);
    check(cret.room == '0, "room left with every dedicated cell granted");

    // Cut, with the old allocation spent again before the SET
    waiting[10] = 8;
    path_event(10, make_entry(10, 1, 1'b0));
    wait_returns();
    wait_arrivals(10, 16, "old allocation spent again");
    send(CrecSet, 10, 1);
    wait_cycles(10);
    check(cret.room == '0, "room left while the cut allocation can still be spent");

    // The new path waits for room
    set_up_waiting(12, 7);

    // The egress of HopID 10 gives the room back
    rd.ready = 1'b1;
    drain(10);
    for (int i = 0; i < 400 && grant_sent[12] < 7; i++) @(negedge clk);
    check(grant_sent[12] == 7, $sformatf("SET(12, 7) never went out, at %0d", grant_sent[12]));
    wait_arrivals(12, 7, "new path");
    check(overflows == 0, $sformatf("%0d packets within credit dropped as Overflow", overflows));

    // Drain the rest, after which the partner holds every credit again
    drain(11);
    drain(12);
    wait_returns();
    wait_cycles(20);
    check(m_commit == 84 + 1 + 7, $sformatf("%0d cells committed at the end", m_commit));
  endtask

  //--------------------------------------------------------------------------
  // Removal with cells still held. HopID 20 (PCA 6) is removed while the
  // reader holds three of its packets, and its records while invalid lower
  // the bound to the cells held. It is set up again with PCA 4 after its
  // SET(20, 0). HopID 21 (PCA 5) is removed and set up again with PCA 2
  // before its SET(21, 0), so the old grant stays in the bound.

  task automatic run_removal();
    pkt_len[20] = 256;
    path_event(20, make_entry(20, 6, 1'b0));
    path_event(21, make_entry(21, 5, 1'b0));
    raise(20, 6);
    raise(21, 5);
    waiting[20] = 6;
    waiting[21] = 5;
    wait_arrivals(20, 6, "first allocation");
    wait_arrivals(21, 5, "first allocation");

    // The reader takes three packets of HopID 20 and keeps them
    rd.ready = 1'b0;
    for (int k = 0; k < 3; k++) request(20);
    wait_cycles(20);
    check(m_freed[20] == 0, $sformatf(
          "%0d cells of HopID 20 freed by a reader that is held", m_freed[20]));

    // Both removed. The flush returns what the queues held.
    remove(20);
    remove(21);
    wait_returns();
    check(m_bound[20] == 3 && admitted[20] - m_freed[20] == 3, $sformatf(
          "HopID 20 after the flush: bound %0d with %0d cells held",
          m_bound[20],
          admitted[20] - m_freed[20]
          ));

    // HopID 21 set up again before its SET(21, 0), and the partner spends
    // the old grant on the returns
    waiting[21] = 5;
    path_event(21, make_entry(21, 2, 1'b0));
    wait_arrivals(21, 10, "old grant spent on the new path");
    send(CrecSet, 21, 2);

    // SET(20, 0), then the setup with PCA 4
    send(CrecSet, 20, 0);
    wait_cycles(6);
    check(kept(20) == 3, $sformatf("HopID 20 keeps %0d cells after SET(20, 0)", kept(20)));
    waiting[20] = 4;
    pkt_len[20] = 16;
    path_event(20, make_entry(20, 4, 1'b0));
    raise(20, 4);
    wait_arrivals(20, 7, "new allocation less the held cells");

    // The reader lets go, and the returns give the partner the rest
    rd.ready = 1'b1;
    wait_arrivals(20, 10, "new allocation");
    drain(20);
    drain(21);
    wait_returns();
    wait_cycles(20);
    check(overflows == 0, $sformatf("%0d packets within credit dropped as Overflow", overflows));
    check(m_commit == 4 + 2, $sformatf("%0d cells committed at the end", m_commit));
  endtask

  //--------------------------------------------------------------------------
  // Release of a replaced allocation

  task automatic set_up(input int hopid, input int credits);
    path_event(hopid, make_entry(hopid, credits, 1'b0));
    raise(hopid, credits);
  endtask

  // A new path with as many packets waiting as its allocation, which must
  // get no grant and send nothing while the store has no room
  task automatic set_up_waiting(input int hopid, input int credits);
    waiting[hopid] = credits;
    path_event(hopid, make_entry(hopid, credits, 1'b0));
    fork
      raise(hopid, credits);
    join_none
    wait_cycles(60);
    check(grant_sent[hopid] == 0 && sent[hopid] == 0, $sformatf(
          "SET(%0d, %0d) sent and %0d packets sent without room", hopid, grant_sent[hopid],
          sent[hopid]));
  endtask

  // A cut while the path is idle, answered by the SET of the new allocation
  task automatic cut(input int hopid, input int credits);
    path_event(hopid, make_entry(hopid, credits, 1'b0));
    wait_returns();
    send(CrecSet, hopid, credits);
  endtask

  task automatic expect_bound(input int hopid, input int bound, input bit hold, input int grant,
                              input string what);
    int seen_bound;
    int seen_grant;
    bit seen_hold;
    wait_cycles(4);
    seen_bound = int'(dut.bound[hopid]);
    seen_grant = int'(dut.grant[hopid]);
    seen_hold  = dut.bound_hold[hopid];
    check(seen_bound == bound && seen_hold == hold && seen_grant == grant, $sformatf(
          "%s: HopID %0d has bound %0d, hold %0b and grant %0d, expected %0d, %0b and %0d",
          what,
          hopid,
          seen_bound,
          seen_hold,
          seen_grant,
          bound,
          hold,
          grant
          ));
  endtask

  // The room in the cycles before and after a record presented in cycle t
  // reaches it, from cycle t + 3
  task automatic expect_room(input int t, input int old_room, input int new_room,
                             input string what);
    int seen_old;
    int seen_new;
    while (cycle <= t + 3) @(negedge clk);
    seen_old = room_log.exists(t + 2) ? room_log[t+2] : -1;
    seen_new = room_log.exists(t + 3) ? room_log[t+3] : -1;
    check(seen_old == old_room && seen_new == new_room, $sformatf(
          "%s: room %0d and %0d in cycles %0d and %0d, expected %0d and %0d",
          what,
          seen_old,
          seen_new,
          t + 2,
          t + 3,
          old_room,
          new_room
          ));
  endtask

  // HopID 32 (PCA 52) carries 20 packets and HopID 30 (PCA 40) none, so the
  // store is fully committed. HopID 30 is cut to 10, and HopID 31 (PCA 30)
  // then waits for room until RELEASE(30, 0) lowers B(30) from 40 to 0,
  // which takes C from 92 to 62.
  task automatic run_release();
    set_up(32, 52);
    set_up(30, 40);
    waiting[32] = 20;
    wait_arrivals(32, 20, "first packets");
    drain(32);
    wait_returns();
    cut(30, 10);
    expect_bound(30, 40, 1'b0, 10, "after the cut");
    check(cret.room == '0, "room left with the cut allocation committed");

    set_up_waiting(31, 30);

    send(CrecRelease, 30, 0);
    expect_room(release_cycle, 0, 30, "RELEASE(30, 0)");
    expect_bound(30, 0, 1'b0, 10, "after RELEASE(30, 0)");

    for (int i = 0; i < 400 && grant_sent[31] < 30; i++) @(negedge clk);
    check(grant_sent[31] == 30, $sformatf("SET(31, 30) never went out, at %0d", grant_sent[31]));
    wait_arrivals(31, 30, "new path");
    drain(31);
    wait_returns();
    wait_cycles(20);
    check(overflows == 0, $sformatf("%0d packets within credit dropped as Overflow", overflows));
    check(m_commit == 52 + 10 + 30, $sformatf("%0d cells committed at the end", m_commit));
  endtask

  // A RELEASE while the event of a cut holds the bound changes nothing. Once
  // the SET has released the hold, the next one lowers it.
  task automatic run_release_held();
    set_up(30, 40);
    path_event(30, make_entry(30, 10, 1'b0));
    wait_returns();
    expect_bound(30, 40, 1'b1, 40, "after the event of the cut");

    send(CrecRelease, 30, 0);
    expect_room(release_cycle, 52, 52, "RELEASE(30, 0) while held");
    expect_bound(30, 40, 1'b1, 40, "after RELEASE(30, 0) while held");

    send(CrecSet, 30, 10);
    expect_bound(30, 40, 1'b0, 10, "after SET(30, 10)");
    check(cret.room == 7'd52, $sformatf("room %0d after SET(30, 10), expected 52", cret.room));

    send(CrecRelease, 30, 0);
    expect_room(release_cycle, 52, 82, "RELEASE(30, 0)");
    expect_bound(30, 0, 1'b0, 10, "after RELEASE(30, 0)");
  endtask

  // After a cut from 40 to 10 the partner sends 8 packets, and the egress
  // frees 3 whose returns are kept back. RELEASE(30, 3) with occ(30) = 5
  // takes B(30) to 8, and the ADD of those returns then to 5.
  task automatic run_release_count();
    set_up(30, 40);
    cut(30, 10);
    keep_returns[30] = 1'b1;
    waiting[30] = 8;
    wait_arrivals(30, 8, "new allocation");
    for (int k = 0; k < 3; k++) request(30);
    wait_cycles(10);
    check(returns[30] == 3 && admitted[30] - m_freed[30] == 5, $sformatf(
          "HopID 30 has %0d returns kept and %0d cells, expected 3 and 5",
          returns[30],
          admitted[30] - m_freed[30]
          ));

    send(CrecRelease, 30, returns[30]);
    expect_bound(30, 8, 1'b0, 10, "after RELEASE(30, 3) with 5 cells held");
    send_returns(30);
    expect_bound(30, 5, 1'b0, 10, "after ADD(30, 3)");

    keep_returns[30] = 1'b0;
    drain(30);
    wait_returns();
    wait_cycles(20);
    expect_bound(30, 0, 1'b0, 10, "after the drain");
    check(overflows == 0, $sformatf("%0d packets within credit dropped as Overflow", overflows));
    check(m_commit == 10, $sformatf("%0d cells committed at the end", m_commit));
  endtask

  // HopID 30 is removed while the reader holds 3 of its 6 packets and the
  // returns of the 3 that the flush frees are kept back. A RELEASE(30, 3)
  // then takes the rule of a path that is not valid: B(30) falls to the 3
  // cells held, not 6, and the hold ends.
  task automatic run_release_invalid();
    pkt_len[30] = 256;
    set_up(30, 40);
    waiting[30] = 6;
    wait_arrivals(30, 6, "first allocation");
    rd.ready = 1'b0;
    for (int k = 0; k < 3; k++) request(30);
    wait_cycles(20);
    check(m_freed[30] == 0, $sformatf(
          "%0d cells of HopID 30 freed by a reader that is held", m_freed[30]));

    keep_returns[30] = 1'b1;
    remove(30);
    wait_returns();
    check(returns[30] == 3 && admitted[30] - m_freed[30] == 3, $sformatf(
          "HopID 30 has %0d returns kept and %0d cells, expected 3 and 3",
          returns[30],
          admitted[30] - m_freed[30]
          ));
    expect_bound(30, 40, 1'b1, 40, "after the removal");

    send(CrecRelease, 30, returns[30]);
    expect_bound(30, 3, 1'b0, 40, "after RELEASE(30, 3) on the removed path");

    keep_returns[30] = 1'b0;
    wait_returns();
    send(CrecSet, 30, 0);
    expect_bound(30, 3, 1'b0, 0, "after SET(30, 0)");
    rd.ready = 1'b1;
    wait_returns();
    wait_cycles(20);
    expect_bound(30, 0, 1'b0, 0, "after the reader let go");
    check(m_commit == 0, $sformatf("%0d cells committed at the end", m_commit));
  endtask

  // A RELEASE in the cycle after a SET, an ADD or a path change event of the
  // same HopID, in the same cycle as an event of it, and in the cycle before
  // one. The event of the same cycle applies after the record.
  task automatic run_release_bypass();
    // SET(30, 5) releases the hold, so the RELEASE right behind it lowers
    set_up(30, 20);
    path_event(30, make_entry(30, 5, 1'b0));
    wait_returns();
    queue_rec(CrecSet, 30, 5);
    queue_rec(CrecRelease, 30, 0);
    run_script();
    expect_bound(30, 0, 1'b0, 5, "RELEASE(30, 0) right after SET(30, 5)");

    // ADD(33, 6) takes B(33) from 2 to 0, below the 4 cells held, so the
    // RELEASE right behind it keeps 0
    set_up(33, 12);
    cut(33, 10);
    waiting[33] = 2;
    wait_arrivals(33, 2, "first packets after the cut");
    send(CrecRelease, 33, 0);
    expect_bound(33, 2, 1'b0, 10, "RELEASE(33, 0) with 2 cells held");
    keep_returns[33] = 1'b1;
    waiting[33] = 8;
    wait_arrivals(33, 10, "rest of the allocation");
    for (int k = 0; k < 6; k++) request(33);
    wait_cycles(10);
    check(returns[33] == 6 && admitted[33] - m_freed[33] == 4, $sformatf(
          "HopID 33 has %0d returns kept and %0d cells, expected 6 and 4",
          returns[33],
          admitted[33] - m_freed[33]
          ));
    queue_rec(CrecAdd, 33, 6);
    returns[33] = 0;
    queue_rec(CrecRelease, 33, 0);
    run_script();
    expect_bound(33, 0, 1'b0, 10, "RELEASE(33, 0) right after ADD(33, 6)");
    keep_returns[33] = 1'b0;
    drain(33);
    wait_returns();

    // RELEASE(34, 0) lowers B(34) from 20 to 0 before the event of its cycle
    // raises it to G(34) = 5 and holds it
    set_up(34, 20);
    cut(34, 5);
    queue_rec(CrecRelease, 34, 0);
    queue_event(34, make_entry(34, 8, 1'b0), 1'b0);
    run_script();
    expect_bound(34, 5, 1'b1, 5, "RELEASE(34, 0) with an event of HopID 34");
    check(int'(dut.pca_limit[34]) == 8, $sformatf(
          "HopID 34 has limit %0d, expected 8", dut.pca_limit[34]));
    raise(34, 8);
    expect_bound(34, 5, 1'b0, 8, "SET(34, 8)");

    // The event of the cut holds B(35) at 20 in time for the RELEASE right
    // behind it
    set_up(35, 20);
    queue_event(35, make_entry(35, 5, 1'b0), 1'b1);
    queue_rec(CrecRelease, 35, 0);
    run_script();
    expect_bound(35, 20, 1'b1, 20, "RELEASE(35, 0) right after an event of HopID 35");
    wait_returns();
    send(CrecSet, 35, 5);
    send(CrecRelease, 35, 0);
    expect_bound(35, 0, 1'b0, 5, "RELEASE(35, 0) after SET(35, 5)");

    // The event right behind RELEASE(36, 0) finds B(36) at 0 and raises it
    // to G(36) = 5
    set_up(36, 20);
    cut(36, 5);
    queue_rec(CrecRelease, 36, 0);
    queue_event(36, make_entry(36, 3, 1'b0), 1'b1);
    run_script();
    expect_bound(36, 5, 1'b1, 5, "event of HopID 36 right after RELEASE(36, 0)");
    wait_returns();
    send(CrecSet, 36, 3);
    send(CrecRelease, 36, 0);
    expect_bound(36, 0, 1'b0, 3, "RELEASE(36, 0) after SET(36, 3)");

    wait_cycles(20);
    check(overflows == 0, $sformatf("%0d packets within credit dropped as Overflow", overflows));
    check(m_commit == 5 + 10 + 8 + 5 + 3, $sformatf("%0d cells committed at the end", m_commit));
  endtask

  initial begin
    void'($value$plusargs("case=%s", test_case));
    for (int h = 0; h < 128; h++) begin
      entry[h] = '0;
      m_valid[h] = (h == 0);
      m_pca[h] = 0;
      m_grant[h] = 0;
      m_bound[h] = 0;
      m_hold[h] = 1'b0;
      m_freed[h] = 0;
      admitted[h] = 0;
      returns[h] = 0;
      grant_sent[h] = 0;
      keep_returns[h] = 1'b0;
      waiting[h] = 0;
      pkt_len[h] = 16;
      ese[h] = 1'b0;
      sent[h] = 0;
    end
    enq.valid = 1'b0;
    enq.sop = 1'b0;
    enq.eop = 1'b0;
    enq.poison = 1'b0;
    enq.data = '0;
    enq.desc = '0;
    pathev.valid = 1'b0;
    pathev.hopid = '0;
    pathev.old_entry = '0;
    pathev.new_entry = '0;
    deq.req_valid = 1'b0;
    deq.req_queue = '0;
    deq.req_egress = '0;
    rd.ready = 1'b1;
    cret.occ_req = 1'b0;
    cret.occ_hopid = '0;
    cret.rec_valid = 1'b0;
    cret.rec = '0;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    // The partner's resynchronization, of which the store reads nothing
    send(CrecSharedSet, 0, Pool);
    send(CrecSyncDone, 0, 0);
    wait_cycles(Latency + 2);
    check(partner.synced, "partner not synced");

    if (test_case == "cut") run_cut();
    else if (test_case == "removal") run_removal();
    else if (test_case == "release") run_release();
    else if (test_case == "release_held") run_release_held();
    else if (test_case == "release_count") run_release_count();
    else if (test_case == "release_invalid") run_release_invalid();
    else if (test_case == "release_bypass") run_release_bypass();
    else $fatal(1, "unknown case %s", test_case);

    check(drops == 0, $sformatf("%0d packets dropped", drops));
    check(admitted_all == sent_all && granted + flushed == sent_all, $sformatf(
          "%0d packets sent, %0d taken, %0d granted, %0d flushed",
          sent_all,
          admitted_all,
          granted,
          flushed
          ));
    check(buf_empty, "the store is not empty at the end");
    check(partner.balance_errors() == 0 && partner.errors == 0,
          "partner credits not exact at the end");
    check(room_zero != 0 || test_case != "cut", "the room never ran out");
    check(lowered_to_held != 0 || test_case != "removal",
          "no record of an invalid path lowered a bound to the cells held");
    $display("%s: %0d packets, most cells committed %0d, %0d cycles without room", test_case,
             sent_all, most_commit, room_zero);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
