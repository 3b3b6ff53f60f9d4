// Crossbar testbench: packet buffers, egress units and their credit counters
// are modelled here from the interface rules, and every beat, debit and
// refund the crossbar produces is checked against the model.
module tb_hu_xbar
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost
);

  localparam int unsigned N = num_xbar_ports(Build);
  localparam int unsigned Queues = NumHopIds;
  localparam int unsigned Watchdog = 400000;

  // Test knobs
  string test_name;
  int ready_pct[N];  // buffer dequeue ready, percent of cycles
  int bubble_pct;  // buffer stream gaps, percent of beats
  int drain_pct[N];  // egress drain rate, percent of cycles
  int resp_lat_max;  // buffer answer latency, cycles
  int ret_min;  // credit return delay after a packet leaves
  int ret_max;
  bit returns_on;
  int head_pct;  // packets carrying a head DW, percent

  logic clk;
  logic rst;
  logic clear;
  logic clear_q;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;

  hu_enqev_if enqev[N] ();
  hu_deq_if deq[N] ();
  hu_pkt_if rd[N] ();
  hu_egr_if egr[N] ();
  hu_pathev_if pathev[N] ();
  logic [N-1:0] discard_pulse;

  hu_xbar #(
      .Build(Build)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .enqev        (enqev),
      .deq          (deq),
      .rd           (rd),
      .egr          (egr),
      .pathev       (pathev),
      .discard_pulse(discard_pulse)
  );

  // Driven by the models
  logic ev_valid[N];
  adp_t ev_out_adp[N];
  hopid_t ev_out_hopid[N];
  hopid_t ev_in_hopid[N];
  logic pe_valid[N];
  hopid_t pe_hopid[N];
  path_entry_t pe_old[N];
  path_entry_t pe_new[N];
  logic dq_ready[N];
  logic dq_resp_valid[N];
  logic dq_resp_grant[N];
  len_t dq_resp_len[N];
  logic dq_resp_head[N];
  logic rd_valid_m[N];
  logic rd_sop_m[N];
  logic rd_eop_m[N];
  beat_t rd_data_m[N];
  pkt_desc_t rd_desc_m[N];
  logic rd_poison_m[N];
  logic room_ret_m[N];
  logic hold_m[N];
  logic discard_m[N];
  logic hold_s[N];
  logic discard_s[N];
  logic [NumHopIds-1:0] ded_ok_m[N];
  logic [NumHopIds-1:0] ded_last_m[N];
  logic shared_ok_m[N];

  // Seen from the crossbar
  logic dq_req_valid[N];
  hopid_t dq_req_queue[N];
  adp_t dq_req_egress[N];
  logic rd_ready_s[N];
  logic eg_valid[N];
  logic eg_sop[N];
  logic eg_eop[N];
  beat_t eg_data[N];
  pkt_desc_t eg_desc[N];
  logic eg_poison[N];
  logic eg_debit_valid[N];
  hopid_t eg_debit_hopid[N];
  logic eg_refund_valid[N];
  hopid_t eg_refund_hopid[N];

  for (genvar x = 0; x < N; x++) begin : g_wire
    assign enqev[x].valid = ev_valid[x];
    assign enqev[x].out_adp = ev_out_adp[x];
    assign enqev[x].out_hopid = ev_out_hopid[x];
    assign enqev[x].in_hopid = ev_in_hopid[x];
    for (genvar e = 0; e < MaxXbarPorts; e++) begin : g_copy
      for (genvar c = 0; c < HopIdCopies; c++) begin : g_part
        assign enqev[x].in_hopid_copy[e][c] = ev_in_hopid[x];
      end
    end
    assign pathev[x].valid = pe_valid[x];
    assign pathev[x].hopid = pe_hopid[x];
    assign pathev[x].old_entry = pe_old[x];
    assign pathev[x].new_entry = pe_new[x];
    assign deq[x].req_ready = dq_ready[x];
    assign deq[x].resp_valid = dq_resp_valid[x];
    assign deq[x].resp_grant = dq_resp_grant[x];
    assign deq[x].resp_len = dq_resp_len[x];
    assign deq[x].resp_head = dq_resp_head[x];
    assign rd[x].valid = rd_valid_m[x];
    assign rd[x].sop = rd_sop_m[x];
    assign rd[x].eop = rd_eop_m[x];
    assign rd[x].data = rd_data_m[x];
    assign rd[x].desc = rd_desc_m[x];
    assign rd[x].poison = rd_poison_m[x];
    assign egr[x].room_ret = room_ret_m[x];
    assign egr[x].hold = hold_s[x];
    assign egr[x].discard = discard_s[x];
    assign egr[x].ded_ok = ded_ok_m[x];
    assign egr[x].ded_last = ded_last_m[x];
    assign egr[x].shared_ok = shared_ok_m[x];

    assign dq_req_valid[x] = deq[x].req_valid;
    assign dq_req_queue[x] = deq[x].req_queue;
    assign dq_req_egress[x] = deq[x].req_egress;
    assign rd_ready_s[x] = rd[x].ready;
    assign eg_valid[x] = egr[x].valid;
    assign eg_sop[x] = egr[x].sop;
    assign eg_eop[x] = egr[x].eop;
    assign eg_data[x] = egr[x].data;
    assign eg_desc[x] = egr[x].desc;
    assign eg_poison[x] = egr[x].poison;
    assign eg_debit_valid[x] = egr[x].debit_valid;
    assign eg_debit_hopid[x] = egr[x].debit_hopid;
    assign eg_refund_valid[x] = egr[x].refund_valid;
    assign eg_refund_hopid[x] = egr[x].refund_hopid;
  end

  // Packets
  typedef struct {
    int ing;
    int qid;
    int in_hopid;
    int egress;
    int out_hopid;
    int len;
    bit head;  // first payload DW rides in the descriptor
    int seq;
    bit bad;  // poisoned and complete at the head: the buffer refuses it
    bit gone;  // flushed, refused or delivered
    bit streamed;
    bit stray;  // its path does not own the egress flow
    bit sent;  // left the egress whole
    int born;  // cycle of its enqueue event
    int answered;  // cycle its grant was presented
    int done;  // cycle its last beat left the buffer stream
  } pkt_t;

  pkt_t pkts[int];
  int next_uid;

  // Buffer model, per ingress
  int bq[N][Queues][$];
  bit attached[N][Queues];
  int path_seq[N][Queues];
  typedef struct {
    int due;
    bit grant;
    int uid;
  } resp_t;
  resp_t resp_q[N][$];
  int stream_q[N][$];
  int beat_idx[N];
  int granted_to[N];

  // Path tables as the test sets them, by ingress and input HopID
  path_entry_t ptab[N][Queues];

  // Owner of each egress flow: the first path to become valid on it
  int owner_ing[N][Queues];
  int owner_hop[N][Queues];

  // The buffer detaches a removed queue a cycle after its event, and refuses
  // requests taken in the event's cycle and the next
  bit detach_seen[N];
  int detach_queue[N];

  function automatic bit owns(input int ing, input int hop, input int egress, input int out_hop);
    return owner_ing[egress][out_hop] == ing && owner_hop[egress][out_hop] == hop;
  endfunction

  // Egress model
  int occ[N];
  int cap[N];
  bit in_pkt[N];
  int cur_uid[N];
  int cur_beat[N];
  int last_seq[N][N][Queues];
  int delivered[N];
  int discarded[N];
  int granted_eg[N];
  int delivered_flow[N][Queues];
  longint lane_bytes[N];  // header and padded payload, as the lane will carry them

  // Credit model of a lane egress
  int credit[N][Queues];
  int alloc[N][Queues];
  // ESE as the flow tables hold it, which take a path event at the end of
  // the cycle it is presented in
  bit ese_now[N][Queues];
  bit ese_before[N][Queues];
  int ese_edge[N][Queues];
  int shared_free[N];
  int pool[N];
  int debits[N][Queues];
  int refunds[N][Queues];
  int returns[N][Queues];
  typedef struct {
    int due;
    int eg;
    int hop;
  } ret_t;
  ret_t ret_q[$];

  function automatic bit is_lane(input int x);
    return adp_role(Build, xbar_adapter(Build, x)) == RoleLane0;
  endfunction

  function automatic bit is_ctl(input int x);
    return xbar_adapter(Build, x) == 0;
  endfunction

  function automatic int port_of(input int adp);
    return xbar_port(Build, adp);
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  function automatic beat_t beat_of(input int uid, input int k);
    beat_t d;
    for (int j = 0; j < 8; j++) d[32*j+:32] = {uid[23:0], 8'(k * 8 + j)};
    return d;
  endfunction

  function automatic dw_t head_of(input int uid);
    return {8'hd5, uid[23:0]};
  endfunction

  // Internal beats: with a head DW the beats carry payload DWs 2 to D, at
  // least one beat, and without it all D payload DWs
  function automatic int beats_of(input int len, input bit head);
    int dws;
    int rest;
    dws = (len + 3) / 4;
    if (!head) return (dws + 7) / 8;
    rest = dws - 1;
    return (rest <= 8) ? 1 : (rest + 7) / 8;
  endfunction

  // Egress state toward the crossbar. The model and the tests move the
  // credit counts, hold and discard with blocking writes at the rising edge,
  // so the crossbar takes them from copies made at the falling edge. A debit
  // is then seen in the cycle after it, and no register of the crossbar
  // races the model at the edge.
  always @(negedge clk) begin
    for (int x = 0; x < N; x++) begin
      for (int h = 0; h < NumHopIds; h++) begin
        ded_ok_m[x][h]   <= is_lane(x) ? (credit[x][h] > 0) : 1'b1;
        ded_last_m[x][h] <= is_lane(x) && (h != 0) && (credit[x][h] == 1);
      end
      shared_ok_m[x] <= is_lane(x) ? (shared_free[x] > 0) : 1'b1;
      hold_s[x] <= hold_m[x];
      discard_s[x] <= discard_m[x];
    end
  end

  // Path setup and removal. Returns the event so one cycle can carry it.
  task automatic set_path(input int ing, input int hop, input int egress, input int out_hop,
                          input int prio, input int weight, input bit ese, input int credits);
    path_entry_t e;
    e = '0;
    e.dw0.out_adapter = adp_field_t'(xbar_adapter(Build, egress));
    e.dw0.out_hopid = hopid_t'(out_hop);
    e.dw0.credits = 7'(credits);
    e.dw1.valid = 1'b1;
    e.dw1.priority_ = 3'(prio);
    e.dw1.weight = 4'(weight);
    e.dw1.ese = ese;
    @(posedge clk);
    pe_valid[ing] <= 1'b1;
    pe_hopid[ing] <= hopid_t'(hop);
    pe_old[ing]   <= ptab[ing][hop];
    pe_new[ing]   <= e;
    ptab[ing][hop] = e;
    if (!is_ctl(egress) && owner_ing[egress][out_hop] < 0) begin
      owner_ing[egress][out_hop] = ing;
      owner_hop[egress][out_hop] = hop;
    end
    // the partner's SET moves the counter by the change in allocation
    if (is_lane(egress) && out_hop != 0) begin
      credit[egress][out_hop] += credits - alloc[egress][out_hop];
      alloc[egress][out_hop] = credits;
    end
    @(posedge clk);
    pe_valid[ing] <= 1'b0;
    // Packets for the path follow its event, as they do behind the lookup,
    // which shows a new entry a cycle after the event like every unit
    // applies it
    @(posedge clk);
    attached[ing][hop] = 1'b1;
  endtask

  // Live rewrite of fields that keep the path. A rewrite of a valid path
  // whose flow has no owner takes the flow over.
  task automatic rewrite_path(input int ing, input int hop, input path_entry_t e);
    int egress;
    int out_hop;
    egress  = port_of(int'(e.dw0.out_adapter));
    out_hop = int'(e.dw0.out_hopid);
    @(posedge clk);
    pe_valid[ing] <= 1'b1;
    pe_hopid[ing] <= hopid_t'(hop);
    pe_old[ing]   <= ptab[ing][hop];
    pe_new[ing]   <= e;
    ptab[ing][hop] = e;
    @(posedge clk);
    pe_valid[ing] <= 1'b0;
    // the flow tables take the event a cycle after it is shown, so the
    // takeover counts a cycle later
    @(posedge clk);
    if (e.dw1.valid && !is_ctl(egress) && owner_ing[egress][out_hop] < 0) begin
      owner_ing[egress][out_hop] = ing;
      owner_hop[egress][out_hop] = hop;
    end
  endtask

  // Live change of Weight or ESE
  task automatic change_path(input int ing, input int hop, input int weight, input bit ese);
    path_entry_t e;
    e = ptab[ing][hop];
    e.dw1.weight = 4'(weight);
    e.dw1.ese = ese;
    rewrite_path(ing, hop, e);
  endtask

  // Removal detaches the queue and flushes it, as the buffer does
  task automatic remove_path(input int ing, input int hop);
    path_entry_t e;
    e = ptab[ing][hop];
    e.dw1.valid = 1'b0;
    @(posedge clk);
    if (owns(ing, hop, port_of(int'(e.dw0.out_adapter)), int'(e.dw0.out_hopid))) begin
      owner_ing[port_of(int'(e.dw0.out_adapter))][int'(e.dw0.out_hopid)] = -1;
    end
    pe_valid[ing] <= 1'b1;
    pe_hopid[ing] <= hopid_t'(hop);
    pe_old[ing]   <= ptab[ing][hop];
    pe_new[ing]   <= e;
    ptab[ing][hop] = e;
    attached[ing][hop] = 1'b0;
    for (int k = 0; k < bq[ing][hop].size(); k++) pkts[bq[ing][hop][k]].gone = 1'b1;
    bq[ing][hop].delete();
    @(posedge clk);
    pe_valid[ing] <= 1'b0;
  endtask

  // Traffic sources: one enqueue per ingress per cycle at most
  int want[N][$];  // queue ids with a packet to enqueue, in order
  int want_len[N][$];
  bit want_head[N][$];

  task automatic offer_form(input int ing, input int qid, input int len, input bit head);
    want[ing].push_back(qid);
    want_len[ing].push_back(len);
    want_head[ing].push_back(head);
  endtask

  task automatic offer(input int ing, input int qid, input int len);
    offer_form(ing, qid, len, $urandom_range(99) < head_pct);
  endtask

  function automatic int egress_of_queue(input int ing, input int qid);
    if (is_ctl(ing)) return port_of(qid);
    return port_of(int'(ptab[ing][qid].dw0.out_adapter));
  endfunction

  function automatic int out_hop_of_queue(input int ing, input int qid);
    if (is_ctl(ing)) return 0;
    return int'(ptab[ing][qid].dw0.out_hopid);
  endfunction

  int bad_pct;

  // The crossbar and the units around it act on their own registered copy
  // of the clear
  always @(posedge clk) clear_q <= !rst && clear;

  // Model clock edge
  // Reset or clear empties every buffer, output buffer and path, as the
  // units around the crossbar do in the same cycle. What the crossbar
  // presents in that cycle is dropped.
  task automatic model_flush();
    for (int x = 0; x < N; x++) begin
      for (int q = 0; q < Queues; q++) begin
        for (int k = 0; k < bq[x][q].size(); k++) pkts[bq[x][q][k]].gone = 1'b1;
        bq[x][q].delete();
        if (q != 0) begin
          ptab[x][q] = '0;
          attached[x][q] = 1'b0;
        end
        owner_ing[x][q] = -1;
        credit[x][q] = 0;
        alloc[x][q] = 0;
        debits[x][q] = 0;
        refunds[x][q] = 0;
        returns[x][q] = 0;
        delivered_flow[x][q] = 0;
      end
      for (int k = 0; k < stream_q[x].size(); k++) pkts[stream_q[x][k]].gone = 1'b1;
      stream_q[x].delete();
      for (int k = 0; k < resp_q[x].size(); k++) begin
        if (resp_q[x][k].grant) pkts[resp_q[x][k].uid].gone = 1'b1;
      end
      resp_q[x].delete();
      beat_idx[x] = 0;
      detach_seen[x] = 1'b0;
      occ[x] = 0;
      in_pkt[x] = 1'b0;
      shared_free[x] = 0;
      pool[x] = 0;
      delivered[x] = 0;
      discarded[x] = 0;
      granted_eg[x] = 0;
      dq_ready[x] <= 1'b0;
      dq_resp_valid[x] <= 1'b0;
      rd_valid_m[x] <= 1'b0;
      rd_sop_m[x] <= 1'b0;
      rd_eop_m[x] <= 1'b0;
      room_ret_m[x] <= 1'b0;
    end
    ret_q.delete();
  endtask

  always @(posedge clk) begin
    if (rst || clear_q) model_flush();
    begin
      cycle++;

      // Enqueue events
      for (int i = 0; i < N; i++) begin
        ev_valid[i] <= 1'b0;
        if (want[i].size() != 0) begin
          int qid;
          int len;
          bit head;
          int uid;
          qid  = want[i].pop_front();
          len  = want_len[i].pop_front();
          head = want_head[i].pop_front();
          if (is_ctl(i) || attached[i][qid]) begin
            uid = next_uid++;
            pkts[uid] = '{
                ing: i,
                qid: qid,
                in_hopid: is_ctl(i) ? 0 : qid,
                egress: egress_of_queue(i, qid),
                out_hopid: out_hop_of_queue(i, qid),
                len: len,
                head: head,
                seq: path_seq[i][qid]++,
                bad: ($urandom_range(99) < bad_pct),
                gone: 1'b0,
                streamed: 1'b0,
                stray: 1'b0,
                sent: 1'b0,
                born: cycle,
                answered: -1,
                done: -1
            };
            pkts[uid].stray = !is_ctl(i) && !is_ctl(pkts[uid].egress) &&
                !owns(i, qid, pkts[uid].egress, pkts[uid].out_hopid);
            bq[i][qid].push_back(uid);
            ev_valid[i] <= 1'b1;
            ev_out_adp[i] <= adp_t'(xbar_adapter(Build, pkts[uid].egress));
            ev_out_hopid[i] <= hopid_t'(pkts[uid].out_hopid);
            ev_in_hopid[i] <= hopid_t'(pkts[uid].in_hopid);
          end
        end
      end

      // Dequeue requests and answers, in order per ingress
      if (!(rst || clear_q))
        for (int i = 0; i < N; i++) begin
          bit removal;
          removal = pe_valid[i] && path_removed(pe_old[i], pe_new[i]);
          if (dq_req_valid[i] && dq_ready[i]) begin
            int qid;
            resp_t r;
            int last_due;
            bit detached;
            qid = int'(dq_req_queue[i]);
            detached = (removal && qid == int'(pe_hopid[i])) ||
                (detach_seen[i] && qid == detach_queue[i]);
            last_due = (resp_q[i].size() != 0) ? resp_q[i][$].due : 0;
            r.due = cycle + $urandom_range(resp_lat_max - 1, 0);
            if (r.due < last_due) r.due = last_due;
            r.grant = 1'b0;
            r.uid   = -1;
            if (!detached && (is_ctl(i) || attached[i][qid]) && bq[i][qid].size() != 0) begin
              int uid;
              uid = bq[i][qid].pop_front();
              check(port_of(int'(dq_req_egress[i])) == pkts[uid].egress, $sformatf(
                    "ingress %0d queue %0d asked by the wrong egress", i, qid));
              if (pkts[uid].bad) begin
                pkts[uid].gone = 1'b1;
              end else begin
                r.grant = 1'b1;
                r.uid   = uid;
              end
            end else if (!detached && (is_ctl(i) || attached[i][qid])) begin
              fail($sformatf("ingress %0d queue %0d asked while empty", i, qid));
            end
            resp_q[i].push_back(r);
          end
          detach_seen[i]  = removal;
          detach_queue[i] = int'(pe_hopid[i]);
          dq_ready[i] <= ($urandom_range(99) < ready_pct[i]);

          dq_resp_valid[i] <= 1'b0;
          if (resp_q[i].size() != 0 && resp_q[i][0].due <= cycle) begin
            resp_t r;
            r = resp_q[i].pop_front();
            dq_resp_valid[i] <= 1'b1;
            dq_resp_grant[i] <= r.grant;
            dq_resp_len[i]   <= r.grant ? len_t'(pkts[r.uid].len) : len_t'($urandom_range(256, 1));
            dq_resp_head[i]  <= r.grant ? pkts[r.uid].head : 1'($urandom_range(1));
            if (r.grant) begin
              pkts[r.uid].answered = cycle;
              stream_q[i].push_back(r.uid);
              granted_eg[pkts[r.uid].egress]++;
            end
          end
        end

      // Buffer read streams
      if (!(rst || clear_q))
        for (int i = 0; i < N; i++) begin
          bit taken;
          taken = rd_valid_m[i] && rd_ready_s[i];
          if (taken) begin
            beat_idx[i]++;
            if (rd_eop_m[i]) begin
              pkts[stream_q[i][0]].streamed = 1'b1;
              pkts[stream_q[i][0]].done = cycle;
              void'(stream_q[i].pop_front());
              beat_idx[i] = 0;
            end
          end
          // the first beat comes no earlier than the cycle after the answer
          if ((taken || !rd_valid_m[i]) && stream_q[i].size() != 0 &&
              (beat_idx[i] != 0 || pkts[stream_q[i][0]].answered < cycle) &&
              $urandom_range(
                  99
              ) >= bubble_pct) begin
            int uid;
            pkt_desc_t d;
            uid = stream_q[i][0];
            d = '0;
            d.head_valid = pkts[uid].head;
            d.head = pkts[uid].head ? head_of(uid) : '0;
            d.len = len_t'(pkts[uid].len);
            d.in_adp = adp_t'(xbar_adapter(Build, i));
            d.in_hopid = hopid_t'(pkts[uid].in_hopid);
            d.out_adp = adp_t'(xbar_adapter(Build, pkts[uid].egress));
            d.out_hopid = hopid_t'(pkts[uid].out_hopid);
            d.pdf = 4'(uid);
            rd_valid_m[i] <= 1'b1;
            rd_sop_m[i] <= (beat_idx[i] == 0);
            rd_eop_m[i] <= (beat_idx[i] == beats_of(pkts[uid].len, pkts[uid].head) - 1);
            rd_data_m[i] <= beat_of(uid, beat_idx[i]);
            rd_desc_m[i] <= d;
            rd_poison_m[i] <= 1'b0;
          end else if (taken || !rd_valid_m[i]) begin
            rd_valid_m[i] <= 1'b0;
            rd_sop_m[i]   <= 1'b0;
            rd_eop_m[i]   <= 1'b0;
          end
        end

      // Egress sinks
      if (!(rst || clear_q))
        for (int e = 0; e < N; e++) begin
          room_ret_m[e] <= 1'b0;
          if (occ[e] > 0 && $urandom_range(99) < drain_pct[e]) begin
            occ[e]--;
            room_ret_m[e] <= 1'b1;
          end

          if (discard_pulse[e]) discarded[e]++;

          if (eg_valid[e]) begin
            check(occ[e] < cap[e], $sformatf("egress %0d beat sent without room", e));
            occ[e]++;
            if (eg_sop[e]) begin
              int uid;
              check(!in_pkt[e], $sformatf("egress %0d sop inside a packet", e));
              uid = int'(eg_data[e][31:8]);
              check(pkts.exists(uid), $sformatf("egress %0d unknown packet %0d", e, uid));
              in_pkt[e]   = 1'b1;
              cur_uid[e]  = uid;
              cur_beat[e] = 0;
              if (pkts.exists(uid)) begin
                pkt_t p;
                p = pkts[uid];
                check(p.egress == e, $sformatf(
                      "packet %0d at egress %0d, wanted %0d", uid, e, p.egress));
                check(
                    eg_desc[e].len == len_t'(p.len) && eg_desc[e].out_hopid == hopid_t'
                    (p.out_hopid) && eg_desc[e].in_hopid == hopid_t'(p.in_hopid),
                    $sformatf("egress %0d descriptor of packet %0d", e, uid));
                check(eg_desc[e].head_valid == p.head && eg_desc[e].head == (p.head ? head_of(uid
                      ) : '0), $sformatf("egress %0d head DW of packet %0d", e, uid));
                check(p.seq > last_seq[e][p.ing][p.qid], $sformatf(
                      "egress %0d packet %0d out of order on ingress %0d queue %0d",
                      e,
                      uid,
                      p.ing,
                      p.qid
                      ));
                last_seq[e][p.ing][p.qid] = p.seq;
                check(!p.gone, $sformatf("egress %0d packet %0d was flushed", e, uid));
                check(!p.stray, $sformatf(
                      "egress %0d sent packet %0d of a path without its flow", e, uid));
              end
            end else begin
              check(in_pkt[e], $sformatf("egress %0d beat outside a packet", e));
            end
            if (in_pkt[e]) begin
              check(eg_data[e] == beat_of(cur_uid[e], cur_beat[e]), $sformatf(
                    "egress %0d data of packet %0d beat %0d", e, cur_uid[e], cur_beat[e]));
              cur_beat[e]++;
              if (eg_eop[e]) begin
                int uid;
                uid = cur_uid[e];
                in_pkt[e] = 1'b0;
                if (pkts.exists(uid)) begin
                  check(cur_beat[e] == beats_of(pkts[uid].len, pkts[uid].head), $sformatf(
                        "egress %0d packet %0d has %0d beats", e, uid, cur_beat[e]));
                  delivered[e]++;
                  delivered_flow[e][pkts[uid].out_hopid]++;
                  pkts[uid].sent = 1'b1;
                  lane_bytes[e] += 4 + 4 * ((pkts[uid].len + 3) / 4);
                  if (is_lane(e) && pkts[uid].out_hopid != 0) begin
                    ret_q.push_back('{due: cycle + $urandom_range(ret_max, ret_min), eg: e,
                                    hop: pkts[uid].out_hopid});
                  end
                  pkts[uid].gone = 1'b1;
                end
              end
            end
          end
        end

      // Sender credit counters: debit, refund and returns from the partner
      if (!(rst || clear_q))
        for (int e = 0; e < N; e++) begin
          if (eg_debit_valid[e]) begin
            int h;
            h = int'(eg_debit_hopid[e]);
            check(is_lane(e) && h != 0, $sformatf("egress %0d debit of HopID %0d", e, h));
            // the decision was made two edges back, with the ESE of that cycle
            check(credit[e][h] > 0 || (ese_at(e, h, cycle - 2) && shared_free[e] > 0), $sformatf(
                  "egress %0d debit of HopID %0d without credit", e, h));
            if (credit[e][h] <= 0) shared_free[e]--;
            credit[e][h]--;
            debits[e][h]++;
          end
          if (eg_refund_valid[e]) begin
            int h;
            h = int'(eg_refund_hopid[e]);
            check(refunds[e][h] + returns[e][h] < debits[e][h], $sformatf(
                  "egress %0d refund of HopID %0d never debited", e, h));
            credit_add(e, h);
            refunds[e][h]++;
          end
        end
      if (!(rst || clear_q))
        for (int i = 0; i < N; i++) begin
          if (pe_valid[i] && pe_new[i].dw1.valid && owns(
                  i,
                  int'(pe_hopid[i]),
                  port_of(
                      int'(pe_new[i].dw0.out_adapter)
                  ),
                  int'(pe_new[i].dw0.out_hopid)
              )) begin
            int e;
            int h;
            e = port_of(int'(pe_new[i].dw0.out_adapter));
            h = int'(pe_new[i].dw0.out_hopid);
            // the flow table takes the event a cycle after it is shown
            ese_before[e][h] = ese_at(e, h, cycle);
            ese_now[e][h] = pe_new[i].dw1.ese;
            ese_edge[e][h] = cycle + 1;
          end
        end

      if (returns_on) begin
        for (int k = ret_q.size() - 1; k >= 0; k--) begin
          if (ret_q[k].due <= cycle) begin
            credit_add(ret_q[k].eg, ret_q[k].hop);
            returns[ret_q[k].eg][ret_q[k].hop]++;
            ret_q.delete(k);
          end
        end
      end
    end
  end

  function automatic bit ese_at(input int e, input int h, input int when);
    return (when >= ese_edge[e][h]) ? ese_now[e][h] : ese_before[e][h];
  endfunction

  function automatic void credit_add(input int e, input int h);
    if (credit[e][h] < 0) shared_free[e]++;
    credit[e][h]++;
  endfunction

  // Clock, reset, watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(Watchdog * 10);
    $fatal(1, "watchdog: test %s stuck at cycle %0d", test_name, cycle);
  end

  task automatic init_model();
    for (int x = 0; x < N; x++) begin
      pe_valid[x] = 1'b0;
      pe_hopid[x] = '0;
      pe_old[x] = '0;
      pe_new[x] = '0;
      hold_m[x] = 1'b0;
      discard_m[x] = 1'b0;
      rd_sop_m[x] = 1'b0;
      rd_eop_m[x] = 1'b0;
      rd_data_m[x] = '0;
      rd_desc_m[x] = '0;
      rd_poison_m[x] = 1'b0;
      ev_out_adp[x] = '0;
      ev_out_hopid[x] = '0;
      ev_in_hopid[x] = '0;
      dq_resp_grant[x] = 1'b0;
      dq_resp_len[x] = '0;
      dq_resp_head[x] = 1'b0;
      cap[x] = tx_buf_beats(Build, xbar_adapter(Build, x));
      drain_pct[x] = 100;
      ready_pct[x] = 100;
      shared_free[x] = 0;
      pool[x] = 0;
      for (int q = 0; q < Queues; q++) begin
        ptab[x][q] = '0;
        attached[x][q] = 1'b0;
        owner_ing[x][q] = -1;
        credit[x][q] = 0;
        alloc[x][q] = 0;
        for (int i = 0; i < N; i++) last_seq[x][i][q] = -1;
      end
      // entry 0 is fixed to control packets for the control unit
      if (!is_ctl(x)) begin
        ptab[x][0].dw1.valid = 1'b1;
        ptab[x][0].dw1.priority_ = 3'd7;
        attached[x][0] = 1'b1;
      end
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every queue, answer, stream and sink is empty. A last beat
  // spends one cycle in the crossbar output register where none of these
  // see it, so the quiet must last a few cycles.
  task automatic quiesce(input int limit);
    int waited;
    int quiet;
    bit busy;
    waited = 0;
    quiet  = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (want[i].size() || resp_q[i].size() || stream_q[i].size() || rd_valid_m[i]) busy = 1;
        if (occ[i] != 0 || in_pkt[i]) busy = 1;
        for (int q = 0; q < Queues; q++) if (bq[i][q].size()) busy = 1;
      end
      if (ret_q.size() != 0) busy = 1;
      quiet = busy ? 0 : quiet + 1;
    end while (quiet < 4 && waited < limit);
    check(!busy, $sformatf("traffic did not drain in %0d cycles", limit));
    wait_cycles(20);
  endtask

  // Every packet enqueued was delivered, discarded or flushed, and every
  // lane path's credits are back at its allocation.
  task automatic final_checks();
    int lost;
    lost = 0;
    foreach (pkts[uid]) begin
      if (!pkts[uid].gone && !pkts[uid].streamed) begin
        lost++;
        if (lost <= 8) begin
          $display("stuck packet %0d: ingress %0d queue %0d egress %0d HopID %0d", uid,
                   pkts[uid].ing, pkts[uid].qid, pkts[uid].egress, pkts[uid].out_hopid);
        end
      end
    end
    check(lost == 0, $sformatf("%0d packets never left their queue", lost));
    for (int e = 0; e < N; e++) begin
      check(granted_eg[e] == delivered[e] + discarded[e], $sformatf(
            "egress %0d granted %0d, delivered %0d, discarded %0d",
            e,
            granted_eg[e],
            delivered[e],
            discarded[e]
            ));
      if (!is_lane(e)) continue;
      check(shared_free[e] == pool[e], $sformatf(
            "egress %0d shared %0d of %0d", e, shared_free[e], pool[e]));
      for (int h = 1; h < NumHopIds; h++) begin
        if (debits[e][h] == 0 && refunds[e][h] == 0) continue;
        check(credit[e][h] == alloc[e][h], $sformatf(
              "egress %0d HopID %0d credit %0d of %0d", e, h, credit[e][h], alloc[e][h]));
        check(debits[e][h] - refunds[e][h] == delivered_flow[e][h], $sformatf(
              "egress %0d HopID %0d debited %0d refunded %0d delivered %0d",
              e,
              h,
              debits[e][h],
              refunds[e][h],
              delivered_flow[e][h]
              ));
      end
    end
  endtask

  `include "tb_hu_xbar_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    bubble_pct = 0;
    resp_lat_max = 1;
    ret_min = 4;
    ret_max = 20;
    returns_on = 1'b1;
    head_pct = 50;
    bad_pct = 0;
    cycle = 0;
    checks = 0;
    errors = 0;
    next_uid = 1;
    init_model();
    rst   = 1'b1;
    clear = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    run_test(test_name);
    if (errors == 0 && checks > 0) $display("TEST PASSED %s: %0d checks", test_name, checks);
    else $display("TEST FAILED %s: %0d errors, %0d checks", test_name, errors, checks);
    $finish;
  end

endmodule
