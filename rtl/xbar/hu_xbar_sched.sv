// Scheduler of one crossbar egress. Path change and enqueue events keep a
// flow table and a packet count per flow, from which we register one
// eligible vector per Priority level. A select stage picks the level and the
// 16-flow group from the weighted round robin start point, and the next
// cycle finds the flow, rechecks its credit and commits the count, debit,
// room and request slot before the following select reads them. An idle
// egress skips the select for a lone enqueue event. The commit is registered
// as the request, which the ingress grants in the next cycle, and requests
// that lose the grant or are refused are refunded by one drain per cycle.
module hu_xbar_sched
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Xp = 0,
    localparam int unsigned NumXp = num_xbar_ports(Build),
    localparam int unsigned XpBits = $clog2(NumXp),
    localparam int unsigned NumSlots = 4,
    localparam int unsigned SlotBits = $clog2(NumSlots)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    // enqueue events of every ingress
    input  logic               ev_valid    [NumXp],
    input  adp_t               ev_out_adp  [NumXp],
    input  hopid_t             ev_out_hopid[NumXp],
    input  hopid_t             ev_in_hopid [NumXp][HopIdCopies],
    output logic   [NumXp-1:0] ev_stray,

    // path change events of every ingress
    input logic        pv_valid[NumXp],
    input hopid_t      pv_hopid[NumXp],
    input path_entry_t pv_old  [NumXp],
    input path_entry_t pv_new  [NumXp],

    // egress unit state
    input  logic   [NumHopIds-1:0] ded_ok,
    input  logic   [NumHopIds-1:0] ded_last,
    input  logic                   shared_ok,
    input  logic                   hold,
    input  logic                   discard,
    input  logic                   room_ret,
    output logic                   debit_valid,
    output hopid_t                 debit_hopid,
    output logic                   refund_valid,
    output hopid_t                 refund_hopid,

    // request to an ingress, the cycle after the commit, with one copy for
    // every ingress
    output logic   [   NumXp-1:0] req_valid,
    output hopid_t                req_queue  [NumXp],
    output logic   [SlotBits-1:0] req_slot   [NumXp],
    output logic                  req_discard[NumXp],

    // grants of every ingress, the cycle after the request
    input logic [NumXp-1:0] win      [NumXp],
    input logic             win_stray[NumXp],

    // answers of every ingress
    input logic                res_in_valid [NumXp],
    input logic [  XpBits-1:0] res_in_egress[NumXp],
    input logic [SlotBits-1:0] res_in_slot  [NumXp],
    input logic                res_in_grant [NumXp],
    input len_t                res_in_len   [NumXp],
    input logic                res_in_head  [NumXp]
);

  localparam int unsigned MyAdp = xbar_adapter(Build, Xp);
  localparam bit IsControl = (adp_role(Build, MyAdp) == RoleControl);
  localparam bit HasCredits = (adp_role(Build, MyAdp) == RoleLane0);
  localparam int unsigned CtlXp = xbar_port(Build, 0);
  localparam int unsigned Flows = IsControl ? NumAdp : NumHopIds;
  localparam int unsigned FlowBits = $clog2(Flows);
  localparam int unsigned GroupW = (Flows >= 16) ? 16 : Flows;
  localparam int unsigned Groups = Flows / GroupW;
  localparam int unsigned GroupBits = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned InGroupBits = $clog2(GroupW);
  localparam int unsigned CopyFlows = (Flows + HopIdCopies - 1) / HopIdCopies;
  localparam int unsigned Levels = 8;
  localparam int unsigned LevelBits = 3;
  localparam int unsigned CountBits = 8;
  localparam int unsigned ServedBits = 5;
  localparam int unsigned BackBits = $clog2(NumSlots + 1);
  localparam int unsigned RoomInit = tx_buf_beats(Build, MyAdp);
  localparam int unsigned RoomBits = $clog2(RoomInit + 1) + 1;
  localparam logic [2:0] StaticPrio = 3'd7;

  typedef logic [FlowBits-1:0] flow_t;
  typedef logic [XpBits-1:0] xp_t;
  typedef logic [LevelBits-1:0] level_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [ServedBits-1:0] served_t;
  typedef logic [BackBits-1:0] back_t;
  typedef logic [RoomBits-1:0] room_t;
  typedef logic [GroupW-1:0] slice_t;
  typedef logic [GroupBits-1:0] group_t;
  typedef logic [InGroupBits-1:0] ingroup_t;

  // Static flows: at the control egress one per source adapter, elsewhere
  // flow 0, which carries the control unit's packets for this adapter.
  function automatic bit static_flow(input int unsigned f);
    return IsControl || (f == 0);
  endfunction

  function automatic bit static_valid(input int unsigned f);
    if (!IsControl) return f == 0;
    return (f != 0) && (f <= MaxAdapter) && has_xbar_port(Build, f);
  endfunction

  function automatic xp_t static_src(input int unsigned f);
    if (!IsControl) return xp_t'(CtlXp);
    return static_valid(f) ? xp_t'(xbar_port(Build, f)) : '0;
  endfunction

  function automatic hopid_t static_queue();
    return IsControl ? hopid_t'(0) : hopid_t'(MyAdp);
  endfunction

  function automatic served_t weight_eff(input logic [3:0] weight);
    return (weight == 4'd0) ? served_t'(1) : served_t'(weight);
  endfunction

  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // Path change events, registered with only what this egress needs of
  // them. Every unit applies an event a cycle after the path table shows
  // it, so the flow tables, the buffers and the lane ingresses change
  // together.
  logic pv_q_valid[NumXp];
  hopid_t pv_q_hopid[NumXp];
  logic pv_q_old_mine[NumXp];
  hopid_t pv_q_old_hop[NumXp];
  logic pv_q_new_mine[NumXp];
  hopid_t pv_q_new_hop[NumXp];
  logic pv_q_same_credits[NumXp];
  level_t pv_q_prio[NumXp];
  logic [3:0] pv_q_weight[NumXp];
  logic pv_q_ese[NumXp];

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      if (rst || clear_q) pv_q_valid[i] <= 1'b0;
      else pv_q_valid[i] <= pv_valid[i];
    end
  end

  // qualified by pv_q_valid
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      pv_q_hopid[i] <= pv_hopid[i];
      pv_q_old_mine[i] <= pv_old[i].dw1.valid && (pv_old[i].dw0.out_adapter == adp_field_t'(MyAdp));
      pv_q_old_hop[i] <= pv_old[i].dw0.out_hopid;
      pv_q_new_mine[i] <= pv_new[i].dw1.valid && (pv_new[i].dw0.out_adapter == adp_field_t'(MyAdp));
      pv_q_new_hop[i] <= pv_new[i].dw0.out_hopid;
      pv_q_same_credits[i] <= (pv_old[i].dw0.credits == pv_new[i].dw0.credits);
      pv_q_prio[i] <= pv_new[i].dw1.priority_;
      pv_q_weight[i] <= pv_new[i].dw1.weight;
      pv_q_ese[i] <= pv_new[i].dw1.ese;
    end
  end

  // Flow table and packet counts
  logic fvalid[Flows];
  xp_t fsrc[Flows];
  hopid_t fqueue[Flows];
  level_t fprio[Flows];
  logic [3:0] fweight[Flows];
  logic fese[Flows];
  count_t count[Flows];

  logic [Flows-1:0] ev_hit;
  logic [NumXp-1:0] ev_stray_now;
  logic [Flows-1:0] cnt_nz;
  logic [Flows-1:0] cnt_one;
  logic [Flows-1:0] credit_now;
  logic [Flows-1:0] credit_spent;
  logic [Flows-1:0] fresh;
  logic [Flows-1:0] elig;
  logic [Flows-1:0] lv[Levels];

  // Select and pick pipeline
  logic s_valid;
  level_t s_level;
  group_t s_group;
  slice_t s_slice;

  // The selected group once more, one-hot, for the turns given back. It
  // keeps their select off the group decode that the Weight and the flow
  // fields already load.
  logic [Groups-1:0] s_turn_group;

  // k_valid is read only by the bound checker, which asserts the kill
  // one-hot against it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic k_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Flows-1:0] k_onehot;

  flow_t cur[Levels];
  served_t served[Levels];
  flow_t start[Levels];

  // Weight turns given back by lost or refused requests and not yet used.
  // A flow's own requests in flight and its turns given back never exceed
  // the slots together, so the count cannot wrap.
  back_t turn_back[Flows];
  back_t back_left[Flows];
  logic [Flows-1:0] back_any;
  logic [Flows-1:0] back_more;
  logic used_valid;
  flow_t used_flow;

  // Request slots
  logic [NumSlots-1:0] sl_busy;
  logic [NumSlots-1:0] sl_done;
  logic [NumSlots-1:0] sl_grant;
  logic [NumSlots-1:0] sl_lost;
  logic [NumSlots-1:0] sl_debit;
  logic [NumSlots-1:0] sl_resv;
  beatcnt_t sl_beats[NumSlots];
  flow_t sl_flow[NumSlots];
  level_t sl_level[NumSlots];

  room_t room;

  // Enqueue hits. A flow counts only the packets of the path that owns it,
  // and every other packet for this egress is a stray that its ingress
  // drains. The control unit's queues are the static flows, so its packets
  // are matched on the source alone.
  always_comb begin
    ev_hit = '0;
    ev_stray_now = '0;
    for (int unsigned i = 0; i < NumXp; i++) begin
      if (ev_valid[i] && (ev_out_adp[i] == adp_t'(MyAdp))) begin
        if (IsControl) begin
          for (int unsigned f = 0; f < Flows; f++) begin
            if ((f == xbar_adapter(Build, i)) && static_valid(f)) ev_hit[f] = 1'b1;
          end
        end else if (i == CtlXp) begin
          if (ev_out_hopid[i] == '0) ev_hit[0] = 1'b1;
        end else begin
          ev_stray_now[i] = 1'b1;
          for (int unsigned f = 0; f < Flows; f++) begin
            if ((ev_out_hopid[i] == hopid_t'(f)) && fvalid[f] && (fsrc[f] == xp_t'(i)) &&
                (fqueue[f] == ev_in_hopid[i][f/CopyFlows])) begin
              ev_hit[f] = 1'b1;
              ev_stray_now[i] = 1'b0;
            end
          end
        end
      end
    end
  end

  // The flow match is deep, so the strays leave through a register
  always_ff @(posedge clk) begin
    if (rst || clear_q) ev_stray <= '0;
    else ev_stray <= ev_stray_now;
  end

  // Eligibility, one vector per level
  always_comb begin
    for (int unsigned f = 0; f < Flows; f++) begin
      cnt_nz[f]  = (count[f] != '0);
      cnt_one[f] = (count[f] == count_t'(1));
      if (!HasCredits || (f == 0)) credit_now[f] = 1'b1;
      else credit_now[f] = ded_ok[f] || (fese[f] && shared_ok);
      // the debit of this pick takes the last credit the flow can use
      if (!HasCredits || (f == 0)) credit_spent[f] = 1'b0;
      else credit_spent[f] = ded_last[f] && !(fese[f] && shared_ok);
      fresh[f] = fvalid[f] && cnt_nz[f] && (credit_now[f] || discard);
      elig[f] = fvalid[f] && (cnt_nz[f] || ev_hit[f]) && (credit_now[f] || discard) &&
          (!hold || discard);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      for (int p = 0; p < Levels; p++) lv[p] <= '0;
    end else begin
      for (int p = 0; p < Levels; p++) begin
        for (int unsigned f = 0; f < Flows; f++) lv[p][f] <= elig[f] && (fprio[f] == level_t'(p));
      end
    end
  end

  // Select stage: level, then group from the start point. Each level works
  // out its own candidate group and the flows in it at or after the start,
  // and the level picks one of them, so the pick stage starts from a
  // registered 16-flow slice instead of selecting the level and group
  // itself. The previous pick is killed here when it took the flow's last
  // packet or its last usable credit, because the vector was sampled before
  // the count and the credit came down. The kill one-hot is zero unless
  // k_valid, so k_valid itself stays off this path.
  logic [Flows-1:0] lvk[Levels];
  logic [Groups-1:0] gany[Levels];
  logic [Levels-1:0] lany;
  group_t cand_group[Levels];
  slice_t cand_slice[Levels];
  logic sel_found;
  level_t sel_level;

  always_comb begin
    for (int p = 0; p < Levels; p++) begin
      group_t   gs;
      group_t   gn;
      ingroup_t is;
      slice_t   slice;
      slice_t   ge_mask;
      lvk[p] = lv[p] & ~k_onehot;
      for (int g = 0; g < Groups; g++) gany[p][g] = |lvk[p][g*GroupW+:GroupW];
      lany[p] = |gany[p];
      gs = (Groups > 1) ? group_t'(start[p] >> InGroupBits) : '0;
      is = ingroup_t'(start[p]);
      slice = lvk[p][gs*GroupW+:GroupW];
      ge_mask = ~((slice_t'(1) << is) - slice_t'(1));

      // next group with anything, wrapping back to the start group
      gn = gs;
      for (int g = Groups - 1; g >= 0; g--) begin
        if (gany[p][g]) gn = group_t'(g);
      end
      for (int g = Groups - 1; g >= 0; g--) begin
        if (gany[p][g] && (group_t'(g) > gs)) gn = group_t'(g);
      end

      if (|(slice & ge_mask)) begin
        cand_group[p] = gs;
        cand_slice[p] = slice & ge_mask;
      end else begin
        cand_group[p] = gn;
        cand_slice[p] = lvk[p][gn*GroupW+:GroupW];
      end
    end
  end

  always_comb begin
    sel_found = |lany;
    sel_level = '0;
    for (int p = 0; p < Levels; p++) begin
      if (lany[p]) sel_level = level_t'(p);
    end
  end

  // Pick stage
  slice_t p_slice;
  slice_t p_fresh;
  slice_t p_onehot;
  ingroup_t p_index;
  flow_t p_flow;
  logic p_found;
  logic p_ok;
  logic p_commit;
  logic p_last;
  logic p_spent;
  logic p_back;
  slice_t p_backs;
  slice_t p_more;
  xp_t p_src;
  hopid_t p_queue;
  served_t p_served;
  flow_t p_start;

  // Weight turn of each candidate in the picked group, worked out beside the
  // find-first so that only the one-hot select follows it
  flow_t s_cur;
  served_t s_served;
  flow_t c_flow[GroupW];
  served_t c_served[GroupW];
  flow_t c_start[GroupW];
  logic slot_free;
  logic [SlotBits-1:0] slot_new;

  always_comb begin
    slot_free = 1'b0;
    slot_new  = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!sl_busy[s]) begin
        slot_free = 1'b1;
        slot_new  = SlotBits'(s);
      end
    end
  end

  // The pick is one-hot, so every field is selected by AND-OR
  always_comb begin
    p_slice = s_slice;
    p_fresh = '0;
    for (int g = 0; g < Groups; g++) begin
      p_fresh |= fresh[g*GroupW+:GroupW] & {GroupW{s_group == group_t'(g)}};
    end
    p_onehot = p_slice & (~p_slice + slice_t'(1));
    p_found = |p_slice;
    p_index = '0;
    p_src = '0;
    p_queue = '0;
    p_last = 1'b0;
    p_spent = 1'b0;
    for (int j = 0; j < GroupW; j++) begin
      p_index |= ingroup_t'(j) & {InGroupBits{p_onehot[j]}};
    end
    for (int g = 0; g < Groups; g++) begin
      for (int j = 0; j < GroupW; j++) begin
        logic hit;
        hit = (s_group == group_t'(g)) && p_onehot[j];
        p_src |= fsrc[g*GroupW+j] & {XpBits{hit}};
        p_queue |= fqueue[g*GroupW+j] & {$bits(hopid_t) {hit}};
        p_last |= cnt_one[g*GroupW+j] && hit;
        p_spent |= credit_spent[g*GroupW+j] && hit;
      end
    end
    p_flow = (Groups > 1) ? flow_t'({s_group, p_index}) : flow_t'(p_index);

    s_cur = '0;
    s_served = '0;
    for (int p = 0; p < Levels; p++) begin
      s_cur |= cur[p] & {FlowBits{s_level == level_t'(p)}};
      s_served |= served[p] & {ServedBits{s_level == level_t'(p)}};
    end
    p_backs = '0;
    p_more  = '0;
    for (int g = 0; g < Groups; g++) begin
      p_backs |= back_any[g*GroupW+:GroupW] & {GroupW{s_turn_group[g]}};
      p_more |= back_more[g*GroupW+:GroupW] & {GroupW{s_turn_group[g]}};
    end
    p_served = '0;
    p_start  = '0;
    for (int j = 0; j < GroupW; j++) begin
      logic [3:0] weight;
      served_t turn;
      weight = '0;
      for (int g = 0; g < Groups; g++) weight |= fweight[g*GroupW+j] & {4{s_group == group_t'(g)}};
      turn = weight_eff(weight);
      c_flow[j] = (Groups > 1) ? flow_t'({s_group, ingroup_t'(j)}) : flow_t'(j);

      // A packet paid by a turn given back leaves served as it is. A flow
      // picked again after its turn ran out starts a new turn.
      if ((c_flow[j] == s_cur) && ((s_served < turn) || p_backs[j])) begin
        c_served[j] = p_backs[j] ? s_served : s_served + served_t'(1);
      end else begin
        c_served[j] = p_backs[j] ? served_t'(0) : served_t'(1);
      end
      c_start[j] = ((c_served[j] < turn) || p_more[j]) ? c_flow[j] : flow_t'(c_flow[j] + flow_t'(1));
      p_served |= c_served[j] & {ServedBits{p_onehot[j]}};
      p_start |= c_start[j] & {FlowBits{p_onehot[j]}};
    end
    p_back = |(p_onehot & p_backs);
    p_ok = |(p_onehot & p_fresh) && slot_free &&
        (discard || (!hold && (room >= room_t'(MaxIntBeats))));
    p_commit = s_valid && p_found && p_ok;
  end

  // Idle egress. With nothing in the level vectors, no pick under way, no
  // flow eligible without an event and at most one enqueue event for this
  // egress, the select could only pick the flow that the event hit, a cycle
  // later. That flow goes to the pick stage at once instead, which keeps the
  // idle latency at what it was before the request was registered.
  logic [Levels-1:0] lv_any;
  logic [NumXp-1:0] ev_mine;
  logic fast;
  level_t fast_level;
  group_t fast_group;
  slice_t fast_slice;
  logic [Groups-1:0] fast_turn_group;

  always_comb begin
    for (int p = 0; p < Levels; p++) lv_any[p] = |lv[p];
    for (int unsigned i = 0; i < NumXp; i++) begin
      ev_mine[i] = ev_valid[i] && (ev_out_adp[i] == adp_t'(MyAdp));
    end
    fast_level = '0;
    for (int unsigned f = 0; f < Flows; f++) fast_level |= fprio[f] & {LevelBits{ev_hit[f]}};
    fast_group = '0;
    fast_slice = '0;
    for (int g = 0; g < Groups; g++) begin
      fast_group |= group_t'(g) & {GroupBits{|ev_hit[g*GroupW+:GroupW]}};
      fast_slice |= ev_hit[g*GroupW+:GroupW];
      fast_turn_group[g] = |ev_hit[g*GroupW+:GroupW];
    end
    fast = !s_valid && (lv_any == '0) && ((ev_mine & (ev_mine - NumXp'(1))) == '0) &&
        (fresh == '0) && ((ev_hit & elig & ~k_onehot) != '0);
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      s_valid  <= 1'b0;
      s_level  <= '0;
      s_group  <= '0;
      s_slice  <= '0;
      k_valid  <= 1'b0;
      k_onehot <= '0;
    end else begin
      s_valid <= !s_valid && (sel_found || fast);
      if (fast) begin
        s_level <= fast_level;
        s_group <= fast_group;
        s_slice <= fast_slice;
      end else begin
        s_level <= sel_level;
        s_group <= cand_group[sel_level];
        s_slice <= cand_slice[sel_level];
      end
      k_valid  <= p_commit && (p_last || (p_spent && !discard));
      k_onehot <= '0;
      if (p_commit && (p_last || (p_spent && !discard))) k_onehot[p_flow] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      s_turn_group <= '0;
    end else if (fast) begin
      s_turn_group <= fast_turn_group;
    end else begin
      for (int g = 0; g < Groups; g++) s_turn_group[g] <= (cand_group[sel_level] == group_t'(g));
    end
  end

  // Requests, and the outcome that comes back for them. The ingress grants
  // a request in the cycle it is presented and shows the grant a cycle
  // later, so we keep each request one more cycle to judge it.
  xp_t sent_src;
  logic [SlotBits-1:0] sent_slot;
  logic ask_valid;
  xp_t ask_src;
  logic [SlotBits-1:0] ask_slot;
  logic lose_valid;
  logic [NumSlots-1:0] res_valid;
  logic [NumSlots-1:0] res_grant;
  len_t res_len[NumSlots];
  logic [NumSlots-1:0] res_head;

  // Requests per ingress. The target is decoded before the register, so an
  // ingress reads its own valid bit without a compare.
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      if (rst || clear_q) req_valid[i] <= 1'b0;
      else req_valid[i] <= p_commit && (p_src == xp_t'(i));
    end
  end

  // Qualified by req_valid. Every ingress reads its own copy, because one
  // set would drive the grant logic of all of them. The copies carry keep,
  // which stops synthesis from joining them as equal registers.
  (* keep *)
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      req_queue[i] <= p_queue;
      req_slot[i] <= slot_new;
      req_discard[i] <= discard;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) ask_valid <= 1'b0;
    else ask_valid <= (req_valid != '0);
  end

  // qualified by req_valid and ask_valid
  always_ff @(posedge clk) begin
    sent_src <= p_src;
    sent_slot <= slot_new;
    ask_src <= sent_src;
    ask_slot <= sent_slot;
  end

  // An ask turned into a stray discard counts as lost
  always_comb begin
    lose_valid = ask_valid;
    for (int unsigned i = 0; i < NumXp; i++) begin
      if ((ask_src == xp_t'(i)) && win[i][Xp] && !win_stray[i]) lose_valid = 1'b0;
    end
  end

  always_comb begin
    res_valid = '0;
    res_grant = '0;
    res_head  = '0;
    for (int s = 0; s < NumSlots; s++) res_len[s] = '0;
    for (int unsigned i = 0; i < NumXp; i++) begin
      if (res_in_valid[i] && (res_in_egress[i] == xp_t'(Xp))) begin
        res_valid[res_in_slot[i]] = 1'b1;
        res_grant[res_in_slot[i]] = res_in_grant[i];
        res_len[res_in_slot[i]]   = res_in_len[i];
        res_head[res_in_slot[i]]  = res_in_head[i];
      end
    end
  end

  // Drain one resolved slot per cycle
  logic drain;
  logic [SlotBits-1:0] drain_slot;
  flow_t drain_flow;
  level_t drain_level;
  logic drain_restore;
  logic drain_refund;
  logic drain_rollback;

  always_comb begin
    drain = 1'b0;
    drain_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (sl_busy[s] && sl_done[s]) begin
        drain = 1'b1;
        drain_slot = SlotBits'(s);
      end
    end
    drain_flow = sl_flow[drain_slot];
    drain_level = sl_level[drain_slot];
    drain_restore = drain && sl_lost[drain_slot];
    drain_refund = drain && !sl_grant[drain_slot] && sl_debit[drain_slot];
    drain_rollback = drain && !sl_grant[drain_slot];
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      sl_busy  <= '0;
      sl_done  <= '0;
      sl_grant <= '0;
      sl_lost  <= '0;
      sl_debit <= '0;
      sl_resv  <= '0;
      for (int s = 0; s < NumSlots; s++) begin
        sl_beats[s] <= '0;
        sl_flow[s]  <= '0;
        sl_level[s] <= '0;
      end
    end else begin
      if (drain) sl_busy[drain_slot] <= 1'b0;

      for (int s = 0; s < NumSlots; s++) begin
        if (sl_busy[s] && !sl_done[s] && res_valid[s]) begin
          sl_done[s]  <= 1'b1;
          sl_grant[s] <= res_grant[s];
          sl_beats[s] <= pkt_beats(res_len[s], res_head[s]);
        end
      end

      if (lose_valid && sl_busy[ask_slot] && !sl_done[ask_slot]) begin
        sl_done[ask_slot] <= 1'b1;
        sl_lost[ask_slot] <= 1'b1;
      end

      if (p_commit) begin
        sl_busy[slot_new]  <= 1'b1;
        sl_done[slot_new]  <= 1'b0;
        sl_grant[slot_new] <= 1'b0;
        sl_lost[slot_new]  <= 1'b0;
        sl_debit[slot_new] <= HasCredits && (p_flow != '0) && !discard;
        sl_resv[slot_new]  <= !discard;
        sl_flow[slot_new]  <= p_flow;
        sl_level[slot_new] <= s_level;
      end
    end
  end

  // Room in the egress output buffer
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      room <= room_t'(RoomInit);
    end else begin
      room_t back;
      back = '0;
      if (drain && sl_resv[drain_slot]) begin
        back = sl_grant[drain_slot] ? room_t'(MaxIntBeats) - room_t'(sl_beats[drain_slot]) :
            room_t'(MaxIntBeats);
      end
      room <= room + room_t'(room_ret) + back - ((p_commit && !discard) ? room_t'(MaxIntBeats) : '0);
    end
  end

  // Flow table writes and packet counts
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      for (int unsigned f = 0; f < Flows; f++) begin
        fvalid[f] <= static_valid(f);
        fsrc[f] <= static_flow(f) ? static_src(f) : '0;
        fqueue[f] <= static_flow(f) ? static_queue() : '0;
        fprio[f] <= static_flow(f) ? StaticPrio : '0;
        fweight[f] <= static_flow(f) ? 4'd1 : '0;
        fese[f] <= 1'b0;
        count[f] <= '0;
        turn_back[f] <= '0;
      end
    end else begin
      for (int unsigned f = 0; f < Flows; f++) begin
        logic reset_count;
        reset_count = 1'b0;

        if (!static_flow(f)) begin
          for (int unsigned i = 0; i < NumXp; i++) begin
            logic old_hit;
            logic new_hit;
            logic same;
            logic own;
            old_hit = pv_q_valid[i] && pv_q_old_mine[i] && (pv_q_old_hop[i] == hopid_t'(f));
            new_hit = pv_q_valid[i] && pv_q_new_mine[i] && (pv_q_new_hop[i] == hopid_t'(f));
            same = old_hit && new_hit && pv_q_same_credits[i];
            own = fvalid[f] && (fsrc[f] == xp_t'(i)) && (fqueue[f] == pv_q_hopid[i]);
            // a second path on a valid flow neither takes it over nor removes it
            if (old_hit && !new_hit && own) begin
              fvalid[f] <= 1'b0;
              reset_count = 1'b1;
            end
            if (new_hit && (own || !fvalid[f])) begin
              fvalid[f] <= 1'b1;
              fsrc[f] <= xp_t'(i);
              fqueue[f] <= pv_q_hopid[i];
              fprio[f] <= pv_q_prio[i];
              fweight[f] <= pv_q_weight[i];
              fese[f] <= pv_q_ese[i];
              if (!(same && own)) reset_count = 1'b1;
            end
          end
        end

        if (reset_count) begin
          count[f] <= '0;
        end else begin
          count_t up;
          logic   down;
          up   = count_t'(ev_hit[f]) + count_t'(drain_restore && (drain_flow == flow_t'(f)));
          down = p_commit && (p_flow == flow_t'(f)) && cnt_nz[f];
          count[f] <= count[f] + up - count_t'(down);
        end

        if (reset_count) turn_back[f] <= '0;
        else turn_back[f] <= back_left[f] + back_t'(drain_rollback && (drain_flow == flow_t'(f)));
      end
    end
  end

  // A pick that used a turn given back takes it off in the next cycle,
  // which is never a pick cycle, so the commit's fan-out stays as it was.
  always_ff @(posedge clk) begin
    if (rst || clear_q) used_valid <= 1'b0;
    else used_valid <= p_commit && p_back;
  end

  // qualified by used_valid
  always_ff @(posedge clk) used_flow <= p_flow;

  always_comb begin
    for (int unsigned f = 0; f < Flows; f++) begin
      logic used;
      used = used_valid && (used_flow == flow_t'(f)) && (turn_back[f] != '0);
      back_left[f] = turn_back[f] - back_t'(used);
      back_any[f] = (back_left[f] != '0);
      back_more[f] = (back_left[f] > back_t'(1));
    end
  end

  // Weighted round robin per level. Only granted packets count toward the
  // Weight, so a drained loss or refusal gives its flow a turn back, which
  // the flow's next pick uses. When the flow is still the current one, the
  // search starts from it again so that it finishes its turn.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      for (int p = 0; p < Levels; p++) begin
        cur[p] <= '0;
        served[p] <= '0;
        start[p] <= '0;
      end
    end else begin
      for (int p = 0; p < Levels; p++) begin
        if (p_commit && (s_level == level_t'(p))) begin
          cur[p] <= p_flow;
          served[p] <= p_served;
          start[p] <= p_start;
        end else if (drain_rollback && (drain_level == level_t'(p)) && (drain_flow == cur[p])) begin
          start[p] <= cur[p];
        end
      end
    end
  end

  // Credit events to the egress unit
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      debit_valid  <= 1'b0;
      debit_hopid  <= '0;
      refund_valid <= 1'b0;
      refund_hopid <= '0;
    end else begin
      debit_valid  <= p_commit && HasCredits && (p_flow != '0) && !discard;
      debit_hopid  <= hopid_t'(p_flow);
      refund_valid <= drain_refund;
      refund_hopid <= hopid_t'(drain_flow);
    end
  end

endmodule
