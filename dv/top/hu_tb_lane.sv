// Logical layer of one USB4 port, playing the link partner
module hu_tb_lane #(
    parameter string Name = "port"
) (
    input  logic         clk,
    input  logic         rst,
    output logic         rx_valid,
    output logic         rx_sop,
    output logic [  2:0] rx_sop_dw,
    output logic         rx_eop,
    output logic [  2:0] rx_eop_dw,
    output logic [255:0] rx_data,
    input  logic         tx_valid,
    output logic         tx_ready,
    input  logic         tx_sop,
    input  logic [  2:0] tx_sop_dw,
    input  logic         tx_eop,
    input  logic [  2:0] tx_eop_dw,
    input  logic [255:0] tx_data,
    input  logic         tx_poison,
    output logic         crec_in_valid,
    output logic [ 25:0] crec_in,
    input  logic         crec_out_valid,
    input  logic [ 25:0] crec_out,
    output logic         link_up,
    output logic         link_recovery,
    input  logic         lr_req,
    input  logic         lane_disable
);
  import hu_ref_pkg::*;

  // Knobs the test sets. The receive stream is packed at DW granularity and
  // keeps the spacing rule. beat_aligned starts every packet in DW 0 of a
  // new beat. gap_percent of the starts wait 1 to gap_dws_max idle DWs,
  // which gives random start DWs and idle beats. break_spacing ignores the
  // spacing rule for every packet (lane_item.overrun does it for one).
  // full_rate lifts the 80 Gb/s limit. pool takes effect at the next resync.
  // per_path_queues lets a packet pass those of other HopIDs that wait for
  // credit, as a sender with one queue per path does.
  int pool = 32;
  bit full_rate = 0;
  bit per_path_queues = 0;
  bit beat_aligned = 0;
  int gap_percent = 10;
  int gap_dws_max = 12;
  bit break_spacing = 0;
  int ready_percent = 100;
  int free_delay_min = 4;
  int free_delay_max = 12;
  bit auto_recovery = 1;
  int recovery_cycles = 20;
  bit send_shared[128];
  bit ignore_credit[128];

  // The router never grants credit for more cells than its store has,
  // whatever the CM writes. A test whose partner sends past its credit on
  // purpose may turn this off.
  bit commit_check = 1;
  int commit_failures = 0;

  // A test's own count of the committed cells, fed with the same records
  ref_commit_watch commit_watch;

  // Reset tests: beats and credit records also while rst is high
  bit drive_in_reset = 0;
  bit record_at_release = 0;

  // What went out and came back. Items sent with report set land in
  // started once their start beat is built, or in lost if the link dropped
  // before it. A started item that the link dropped before its end also
  // lands in cut.
  lane_item started[$];
  lane_item lost[$];
  lane_item cut[$];
  ref_pkt received[$];
  longint received_cycle[$];
  longint received_sop_cycle[$];
  longint sop_cycle;
  int sent_count;
  int overrun_count;
  int received_count;
  int poisoned_count;
  int partial_count;
  int drop_with_start;
  int shared_end_start;
  int errors;
  int lr_req_count;
  int recoveries;
  longint recovery_log[$];
  longint payload_bytes;
  int start_dw_seen[8];
  int end_dw_seen[8];

  // Partner's sender view of the router's receiver
  ref_credit_tx tx_credit;
  ref_spacing spacing;

  // Partner's receiver, which grants the router's sender
  int rx_alloc[128];
  bit rx_ise[128];
  int rx_occ[128];
  int rx_ret[128];
  int rx_shared_used;
  int rx_synced;
  longint free_at[$];
  int free_hop[$];
  bit [25:0] record_q[$];
  int resync_step;
  int add_next;

  longint cycle;

  lane_item send_q[$];

  // Packet open on the receive stream, link and Recovery state
  bit open = 0;
  bit [31:0] open_words[$];
  lane_item open_item;
  longint next_start = 0;
  longint down_at = 0;
  bit stopping = 0;

  initial begin
    tx_credit = new({Name, " sender"});
    spacing   = new();
    for (int h = 0; h < 128; h++) begin
      send_shared[h] = 0;
      ignore_credit[h] = 0;
      rx_alloc[h] = 0;
      rx_ise[h] = 0;
      rx_occ[h] = 0;
      rx_ret[h] = 0;
    end
    for (int d = 0; d < 8; d++) begin
      start_dw_seen[d] = 0;
      end_dw_seen[d]   = 0;
    end
    rx_valid = 0;
    rx_sop = 0;
    rx_sop_dw = '0;
    rx_eop = 0;
    rx_eop_dw = '0;
    rx_data = '0;
    crec_in_valid = 0;
    crec_in = '0;
    link_up = 0;
    link_recovery = 0;
    rx_shared_used = 0;
    rx_synced = 0;
    resync_step = -1;
    add_next = 1;
    cycle = 0;
    payload_bytes = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Queue a packet; fault flips header bits, dw_delta ends it early or late
  task automatic send(ref_pkt packet, bit [31:0] fault = 0, int dw_delta = 0);
    lane_item item;
    item = new(packet, fault, dw_delta);
    send_q.push_back(item);
  endtask

  task automatic send_item(lane_item item);
    send_q.push_back(item);
  endtask

  function automatic bit idle();
    return send_q.size() == 0 && !open;
  endfunction

  // Link control
  task automatic bring_up();
    @(posedge clk);
    link_up <= 1;
    link_recovery <= 0;
    start_resync();
  endtask

  // Link up with the partner's SHARED_SET offset cycles after the first
  // cycle that samples link_up high (bring_up gives 1). The pins change at
  // the falling edge, so offset 0 puts the record in that first cycle.
  task automatic bring_up_at(int offset);
    @(negedge clk);
    link_up <= 1;
    link_recovery <= 0;
    if (offset == 0) begin
      rx_synced = 0;
      crec_in_valid <= 1;
      crec_in <= {RecSharedSet, 7'd0, 8'(pool), 8'h00};
      resync_step = 1;
      return;
    end
    repeat (offset - 1) @(negedge clk);
    start_resync();
  endtask

  task automatic take_down();
    @(posedge clk);
    link_down_now(cycle + 1);
  endtask

  // first_low is the value cycle reads at the first edge that samples the
  // link down
  function automatic void link_down_now(longint first_low);
    down_at = first_low;
    link_up <= 0;
    link_recovery <= 0;
    tx_credit.clear();
    clear_receiver();
  endfunction

  // New packets stop at once; one already started ends before Recovery
  task automatic recover();
    recoveries++;
    stopping = 1;
    while (open) @(posedge clk);
    @(posedge clk);
    tx_credit.synced = 0;
    link_recovery <= 1;
    recovery_log.push_back(cycle);
    repeat (recovery_cycles) @(posedge clk);
    link_recovery <= 0;
    stopping = 0;
    start_resync();
  endtask

  // The same, called at a falling edge, with link_recovery high from the
  // next sampling edge whatever the receive side has open
  task automatic recover_now();
    recoveries++;
    stopping = 1;
    tx_credit.synced = 0;
    link_recovery <= 1;
    recovery_log.push_back(cycle);
    repeat (recovery_cycles) @(posedge clk);
    link_recovery <= 0;
    stopping = 0;
    start_resync();
  endtask

  function automatic void clear_receiver();
    for (int h = 0; h < 128; h++) begin
      rx_occ[h] = 0;
      rx_ret[h] = 0;
    end
    rx_shared_used = 0;
    rx_synced = 0;
    free_at.delete();
    free_hop.delete();
    record_q.delete();
    resync_step = -1;
  endfunction

  function automatic void start_resync();
    rx_synced   = 0;
    resync_step = 0;
  endfunction

  // Allocation of a HopID at the partner's receiver; sent as SET
  function automatic void grant(int hopid, int alloc, bit ise);
    rx_alloc[hopid] = alloc;
    rx_ise[hopid]   = ise;
    if (rx_synced) record_q.push_back({RecSet, 7'(hopid), 8'(alloc), 8'h00});
  endfunction

  // Drive at once, ahead of the queue and past the credit gate and the
  // rate limit, and return once its last DW is on the wire
  task automatic drive_packet_now(ref_pkt packet);
    lane_item item;
    item = new(packet);
    item.now = 1;
    send_q.push_front(item);
    while (!item.done) @(posedge clk);
  endtask

  // Receive packer. Beats are built at the falling edge so that whatever a
  // test queues at a rising edge is seen by the next beat.
  always @(negedge clk) build_beat();

  function automatic void abort_open();
    open = 0;
    open_words.delete();
    open_item.done = 1;
  endfunction

  function automatic void build_beat();
    bit [31:0] beat[8];
    bit valid;
    bit sop;
    bit eop;
    int sop_dw;
    int eop_dw;
    int pos;
    lane_item ended;
    lane_item begun;
    valid = 0;
    sop = 0;
    eop = 0;
    sop_dw = 0;
    eop_dw = 0;
    pos = 0;
    ended = null;
    begun = null;
    for (int d = 0; d < 8; d++) beat[d] = '0;

    // No beat counts in reset, while the link is down or in Recovery
    if ((rst && !drive_in_reset) || !link_up || link_recovery) begin
      if (open && !rst && open_item.report) cut.push_back(open_item);
      if (open) abort_open();
      drive(0, 0, 0, 0, 0, beat);
      return;
    end

    // Rest of the open packet, from DW 0
    if (open) begin
      valid = 1;
      while (pos < 8 && open_words.size() != 0) begin
        beat[pos] = open_words.pop_front();
        pos++;
      end
      if (open_words.size() == 0) begin
        eop = 1;
        eop_dw = pos - 1;
        open = 0;
        ended = open_item;
      end
    end

    // At most one start, behind any end
    if (pos < 8 && (!valid || eop)) begin
      int at;
      int index;
      if (place_start(pos, eop, at, index)) begin
        begun = send_q[index];
        send_q.delete(index);
        start_packet(begun, at);
        valid = 1;
        sop = 1;
        sop_dw = at;
        pos = at;
        while (pos < 8 && open_words.size() != 0) begin
          beat[pos] = open_words.pop_front();
          pos++;
        end
        if (open_words.size() == 0) begin
          eop = 1;
          eop_dw = pos - 1;
          open = 0;
          ended = begun;
        end
      end
    end

    // A link drop in place of this packet's end beat, which takes the start
    // sharing that beat with it
    if (ended != null && ended.drop_at_end) begin
      if (begun != null) begin
        if (begun != ended) drop_with_start++;
        begun.on_wire = 0;
        sent_count--;
      end
      if (open) abort_open();
      ended.done = 1;
      if (begun != null) begun.done = 1;
      link_down_now(cycle);
      drive(0, 0, 0, 0, 0, beat);
      if (begun != null && begun.report) begin
        if (begun.on_wire) started.push_back(begun);
        else lost.push_back(begun);
      end
      if (ended.on_wire && ended.report) cut.push_back(ended);
      return;
    end

    if (ended != null) ended.done = 1;
    if (begun != null && begun.report) started.push_back(begun);
    if (sop) start_dw_seen[sop_dw]++;
    if (eop) end_dw_seen[eop_dw]++;
    if (sop && eop && eop_dw < sop_dw) shared_end_start++;
    drive(valid, sop, sop_dw, eop, eop_dw, beat);
  endfunction

  function automatic void drive(bit valid, bit sop, int sop_dw, bit eop, int eop_dw,
                                bit [31:0] beat[8]);
    rx_valid  <= valid;
    rx_sop    <= sop;
    rx_sop_dw <= 3'(sop_dw);
    rx_eop    <= eop;
    rx_eop_dw <= 3'(eop_dw);
    for (int d = 0; d < 8; d++) rx_data[32*d+:32] <= beat[d];
  endfunction

  // Whether the head of the queue starts in this beat, and at which DW.
  // With per_path_queues the first packet that has credit stands in for the
  // head, and index gives its place. pos is the first free DW and has_end
  // says the beat already holds an end.
  function automatic bit place_start(int pos, bit has_end, output int at, output int index);
    lane_item item;
    int hopid;
    at = pos;
    index = 0;
    if (send_q.size() == 0 || stopping) return 0;
    if (per_path_queues)
      while (index < send_q.size() - 1 && !send_q[index].now &&
             !ignore_credit[send_q[index].packet.hopid] &&
             !tx_credit.can_send(send_q[index].packet.hopid, send_shared[send_q[index].packet.hopid]))
        index++;
    item  = send_q[index];
    hopid = item.packet.hopid;
    if (item.words.size() == 0) item.words = wire_words(item);
    if (!item.now) begin
      if (!ignore_credit[hopid] && !tx_credit.can_send(hopid, send_shared[hopid])) return 0;
      if (!full_rate && cycle < next_start) return 0;
    end
    if (!break_spacing && !item.overrun && !spacing.allows(cycle)) return 0;

    // Idle DWs ahead of the start, drawn once per packet
    if (item.gap < 0)
      item.gap = (!item.now && gap_percent > 0 && $urandom_range(
          99
      ) < gap_percent) ? $urandom_range(
          gap_dws_max, 1
      ) : 0;
    if (item.start_dw >= 0) begin
      if (pos > item.start_dw) return 0;
      at = item.start_dw;
    end else if (beat_aligned) begin
      if (pos != 0) return 0;
      if (item.gap > 0) begin
        item.gap = (item.gap > 8) ? item.gap - 8 : 0;
        return 0;
      end
    end else begin
      if (pos + item.gap > 7) begin
        item.gap -= 8 - pos;
        return 0;
      end
      at = pos + item.gap;
    end

    // A beat holds one end, so a packet that would end beside another
    // waits for the next beat
    if (has_end && at + item.words.size() <= 8) begin
      item.gap = 0;
      return 0;
    end
    return 1;
  endfunction

  // The DWs of a packet on the wire, early or late ends included
  function automatic dws_t wire_words(lane_item item);
    dws_t words;
    int   total;
    words = lane_dws(item.packet.header() ^ item.fault, item.packet.data, item.packet.len);
    total = words.size() + item.dw_delta;
    if (total < 1) total = 1;
    while (words.size() > total) void'(words.pop_back());
    while (words.size() < total) words.push_back(32'h0);
    return words;
  endfunction

  function automatic void start_packet(lane_item item, int at);
    tx_credit.debit(item.packet.hopid);
    check_commit($sformatf("a start on HopID %0d", item.packet.hopid));
    item.was_overrun = spacing.start(cycle, item.packet.header() ^ item.fault);
    if (item.was_overrun) overrun_count++;
    item.on_wire = 1;
    item.start_cycle = cycle;
    item.placed_dw = at;
    item.packet.sent_cycle = cycle;
    next_start = cycle + (9 * 4 * item.words.size() + 199) / 200;
    sent_count++;
    open = 1;
    open_item = item;
    open_words = item.words;
  endfunction

  // Credit records from the router
  int held_sum = 0;
  int held_at_sync = -1;
  always @(posedge clk) begin
    // The router registers link_up, then its record, so a record in the first
    // two cycles of link down was decided before it could see the loss. Only
    // later ones count.
    if (!rst && crec_out_valid && !link_up && cycle > down_at + 1) begin
      $error("%s: credit record %07h sent at cycle %0d, %0d cycles after the link went down", Name,
             crec_out, cycle, cycle - down_at);
      errors++;
    end

    // Working cycles for a test's count of committed cells
    if (commit_watch != null) commit_watch.tick(cycle, !rst && link_up && !link_recovery);

    // The logical layer takes no record in a cycle without a working link
    if (!rst && crec_out_valid && link_up && !link_recovery) begin
      tx_credit.apply(crec_out);
      check_commit($sformatf("record %07h", crec_out));
      if (commit_watch != null) commit_watch.take(crec_out, cycle);
      case (crec_out[25:23])
        RecSharedSet: held_sum = 0;
        RecSync: held_sum += crec_out[7:0];
        RecSyncDone: held_at_sync = held_sum;
        default: ;
      endcase
    end
  end

  // Checked after every record and every debit while synced. During a
  // resync the HopIDs not yet synced keep stale counts, so it waits for
  // SYNC_DONE.
  function automatic void check_commit(string cause);
    int cells;
    if (!commit_check || !tx_credit.synced) return;
    cells = tx_credit.committed();
    if (cells <= LaneDedicated) return;
    if (commit_failures < 10)
      $error("%s: after %s at cycle %0d the partner's credit covers %0d cells outside the pool, the store has %0d",
             Name, cause, cycle, cells, LaneDedicated);
    commit_failures++;
  endfunction

  // A router reset clears its credit state; a link that is up when reset
  // ends counts as just come up, so both ends resynchronize
  bit in_reset = 0;
  always @(posedge clk) begin
    if (rst) begin
      if (!in_reset) begin
        tx_credit.clear();
        spacing.clear();
        record_q.delete();
        resync_step = -1;
        rx_synced   = 0;
      end
      in_reset = 1;
    end else if (in_reset) begin
      in_reset = 0;
      if (link_up && !record_at_release) start_resync();
      record_at_release = 0;
    end
  end

  // Link Recovery on request
  always @(posedge clk) begin
    if (!rst && lr_req) begin
      lr_req_count++;
      if (auto_recovery && link_up && !link_recovery)
        fork
          recover();
        join_none
    end
  end

  // Transmit stream. Ready is held low in reset, unless ready_in_reset asks
  // for a logical layer that ignores the reset, and while the link takes
  // nothing.
  bit ready_draw = 0;
  bit ready_in_reset = 0;
  always @(posedge clk) ready_draw <= ($urandom_range(99) < ready_percent);
  assign tx_ready = ready_draw && (!rst || ready_in_reset) && link_up && !link_recovery;

  bit tx_open = 0;
  bit [31:0] tx_words[$];
  int tx_len;
  bit held = 0;
  logic [266:0] held_beat;

  function automatic logic [266:0] beat_now();
    return {tx_sop, tx_sop_dw, tx_eop, tx_eop_dw, tx_poison, tx_data};
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      tx_open = 0;
      held = 0;
    end else if (!link_up || link_recovery) begin
      if (tx_valid) begin
        $error("%s: transmit beat presented while the link is %s", Name,
               link_up ? "in Recovery" : "down");
        errors++;
      end
      if (tx_open) partial_count++;
      tx_open = 0;
      held = 0;
    end else begin
      if (held && !(tx_valid && beat_now() === held_beat)) begin
        $error("%s: transmit beat changed or withdrawn before it was taken", Name);
        errors++;
      end
      if (tx_valid && tx_ready) take_beat();
      held = tx_valid && !tx_ready;
      held_beat = beat_now();
    end
  end

  function automatic void tx_error(string text);
    $error("%s: transmit %s", Name, text);
    errors++;
  endfunction

  function automatic void take_beat();
    bit used[8];
    bit one_beat;
    bit ends_open;
    one_beat  = tx_sop && tx_eop && tx_eop_dw >= tx_sop_dw;
    ends_open = tx_eop && !one_beat;
    for (int d = 0; d < 8; d++) used[d] = 0;

    // The open packet continues from DW 0
    if (tx_open) begin
      if (tx_sop && !ends_open) begin
        tx_error(
            $sformatf(
            "start in DW %0d while a packet is open and this beat holds no end for it", tx_sop_dw));
        partial_count++;
        tx_open = 0;
      end else begin
        for (int d = 0; d <= (ends_open ? int'(tx_eop_dw) : 7); d++) begin
          add_dw(tx_data[32*d+:32]);
          used[d] = 1;
        end
        if (ends_open) finish_packet();
      end
    end else if (ends_open) tx_error($sformatf("end in DW %0d with no packet open", tx_eop_dw));
    else if (!tx_sop) tx_error("beat outside a packet");

    if (tx_sop) begin
      tx_open   = 1;
      sop_cycle = cycle;
      tx_words.delete();
      tx_len = 0;
      for (int d = tx_sop_dw; d <= (one_beat ? int'(tx_eop_dw) : 7); d++) begin
        add_dw(tx_data[32*d+:32]);
        used[d] = 1;
      end
      if (one_beat) finish_packet();
    end

    // Idle DWs are zero
    for (int d = 0; d < 8; d++) begin
      if (!used[d] && tx_data[32*d+:32] != 0)
        tx_error($sformatf("idle DW %0d is %08h", d, tx_data[32*d+:32]));
    end
  endfunction

  function automatic void add_dw(bit [31:0] word);
    if (tx_words.size() == 0) tx_len = length_of(word);
    tx_words.push_back(word);
    payload_bytes += payload_bytes_in_dw(tx_len, tx_words.size() - 1);
  endfunction

  function automatic void finish_packet();
    ref_pkt packet;
    bit [31:0] header;
    bytes_t body;
    int len;
    tx_open = 0;
    header  = tx_words[0];
    if (syndrome(header) != 0) tx_error($sformatf("header %08h has a bad HEC", header));
    len = length_of(header);
    if (tx_words.size() != 1 + (len + 3) / 4)
      tx_error($sformatf(
               "header %08h with %0d DWs from start to end, expected %0d",
               header,
               tx_words.size(),
               1 + (len + 3) / 4
               ));
    if (tx_poison) begin
      poisoned_count++;
      return;
    end
    packet = new(header[31:28], header[22:16], len);
    packet.suppid = header[27];
    for (int i = 1; i < tx_words.size(); i++) begin
      for (int j = 0; j < 4; j++) body.push_back(tx_words[i][31-8*j-:8]);
    end
    for (int i = 0; i < body.size(); i++) begin
      if (i < len) packet.data.push_back(body[i]);
      else if (body[i] != 0)
        tx_error($sformatf("padding byte %0d of header %08h is %02h", i, header, body[i]));
    end
    received.push_back(packet);
    received_cycle.push_back(cycle);
    received_sop_cycle.push_back(sop_cycle);
    received_count++;
    occupy(packet.hopid);
  endfunction

  // A cell at the partner's receiver; the router may use the shared pool only
  // where the partner allows it
  function automatic void occupy(int hopid);
    if (hopid == 0) return;
    if (rx_occ[hopid] >= rx_alloc[hopid]) begin
      if (rx_ise[hopid] && rx_shared_used < pool) rx_shared_used++;
      else begin
        $error("%s: HopID %0d received with %0d cells held of %0d allocated and no shared cell",
               Name, hopid, rx_occ[hopid], rx_alloc[hopid]);
        errors++;
      end
    end
    rx_occ[hopid]++;
    free_at.push_back(cycle + $urandom_range(free_delay_max, free_delay_min));
    free_hop.push_back(hopid);
  endfunction

  // Free cells after their delay, and return them as ADD records
  always @(posedge clk) begin
    for (int i = 0; i < free_at.size(); i++) begin
      if (free_at[i] <= cycle) begin
        int hopid;
        hopid = free_hop[i];
        if (rx_occ[hopid] > rx_alloc[hopid]) rx_shared_used--;
        rx_occ[hopid]--;
        rx_ret[hopid]++;
        free_at.delete(i);
        free_hop.delete(i);
        i--;
      end
    end
  end

  // With record_at_release set, records also go out while rst is high, so a
  // resync started in the last reset cycle presents SHARED_SET in the first
  // cycle after it
  always @(posedge clk) begin
    crec_in_valid <= 0;
    if ((!rst || record_at_release) && link_up && !link_recovery) begin
      if (resync_step >= 0) begin
        crec_in_valid <= 1;
        if (resync_step == 0) crec_in <= {RecSharedSet, 7'd0, 8'(pool), 8'h00};
        else if (resync_step < 128) begin
          crec_in <= {RecSync, 7'(resync_step), 8'(rx_alloc[resync_step]), 8'(rx_occ[resync_step])};
          rx_ret[resync_step] = 0;
        end else crec_in <= {RecSyncDone, 7'd0, 8'h00, 8'h00};
        if (resync_step == 128) begin
          resync_step = -1;
          rx_synced   = 1;
        end else resync_step++;
      end else if (record_q.size() != 0) begin
        crec_in_valid <= 1;
        crec_in <= record_q.pop_front();
      end else if (rx_synced) begin
        for (int k = 0; k < 127; k++) begin
          int hopid;
          hopid = 1 + (add_next - 1 + k) % 127;
          if (rx_ret[hopid] != 0) begin
            int count;
            count = (rx_ret[hopid] > 255) ? 255 : rx_ret[hopid];
            crec_in_valid <= 1;
            crec_in <= {RecAdd, 7'(hopid), 8'(count), 8'h00};
            rx_ret[hopid] -= count;
            add_next = 1 + hopid % 127;
            break;
          end
        end
      end
    end
  end

  // Free every held cell now
  function automatic void free_all_now();
    foreach (free_at[i]) free_at[i] = cycle;
  endfunction

  // Every cell back and every credit home
  function automatic int end_check();
    int found;
    found = errors + commit_failures + tx_credit.errors + tx_credit.balance_errors();
    for (int h = 1; h < 128; h++) begin
      if (rx_occ[h] != 0 || rx_ret[h] != 0) begin
        $error("%s: HopID %0d still holds %0d cells with %0d returns unsent", Name, h, rx_occ[h],
               rx_ret[h]);
        found++;
      end
    end
    return found;
  endfunction

endmodule
