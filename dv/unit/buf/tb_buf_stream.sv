// Lane buffer read stream against bank conflicts, with cycle counts
module tb_buf_stream;

  import hu_pkg::*;
  import hu_build_pkg::*;

  localparam build_e Build = BuildHost;
  localparam int unsigned Adp = 1;
  localparam int NumHops = 4;
  localparam int FirstHop = 1;
  localparam int Credits = 28;
  localparam int ReadLatency = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;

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
      .clear (clear),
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
    int        hop;
    pkt_desc_t desc;
    int        beats;
    beat_t     data   [];
    bit        stream;
  endclass

  // Internal beats, written here from the beat layout of the internal stream
  function automatic int beats_for(int len, bit head);
    int dws;
    dws = (len + 3) / 4;
    if (!head) return (len + 31) / 32;
    if (dws <= 9) return 1;
    return (dws + 6) / 8;
  endfunction

  int next_id = 0;

  function automatic Pkt make_packet(int len, bit head, bit stream);
    Pkt p = new();
    int dws;
    int first;
    p.id = next_id++;
    p.stream = stream;
    p.hop = FirstHop + $urandom_range(NumHops - 1);
    p.desc = '0;
    p.desc.pdf = 4'($urandom);
    p.desc.len = len_t'(len);
    p.desc.in_adp = adp_t'(Adp);
    p.desc.in_hopid = hopid_t'(p.hop);
    p.desc.out_adp = adp_t'($urandom);
    p.desc.out_hopid = hopid_t'($urandom);
    p.desc.head_valid = head;
    p.beats = beats_for(len, head);
    p.data = new[p.beats];
    dws = (len + 3) / 4;
    first = head ? 1 : 0;
    if (head) p.desc.head = $urandom;
    // payload DWs past the last one are zero, and bytes past Length too
    foreach (p.data[i]) begin
      p.data[i] = '0;
      for (int k = 0; k < BeatDws; k++) begin
        int dw;
        dw = first + 8 * i + k;
        if (dw < dws) p.data[i][32*k+:32] = $urandom;
        if (dw == dws - 1 && (len % 4) != 0)
          p.data[i][32*k+:32] &= ~(32'hffff_ffff >> (8 * (len % 4)));
      end
    end
    if (head && len < 4) p.desc.head &= ~(32'hffff_ffff >> (8 * len));
    return p;
  endfunction

  //--------------------------------------------------------------------------
  // Knobs and state

  int len = 69;
  int stream_packets = 240;
  int backlog = 6;
  int scramble_packets = 300;
  int need_lost = 20;
  int gap_pct = 0;

  int cyc = 0;
  int checks = 0;
  int errors = 0;

  task automatic check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] %s", cyc, msg);
    end
  endtask

  // Writer
  Pkt send_q[$];
  Pkt tx_pkt;
  int tx_beat;
  int gap_max = 0;
  int tx_gap = 0;

  // Packets admitted and not yet requested, per HopID and in arrival order
  Pkt wait_hop[NumHops][$];
  Pkt wait_all[$];
  int admitted_stream = 0;

  // Requests answered in order, then packets streamed in order
  Pkt asked[$];
  Pkt granted[$];
  int ask_cycle[$];
  bit random_order = 1'b1;
  bit asking = 1'b0;
  int max_ahead = 4;

  // Reader
  Pkt rx_pkt;
  int rx_beat;
  int rx_count = 0;
  int rx_stream = 0;
  bit ready_on = 1'b1;

  // Counts
  int lost_reads = 0;
  int stream_lost = 0;
  int bubbles = 0;
  int watched = 0;
  bit watching = 1'b0;
  int parity_changes = 0;
  int last_parity = -1;
  int latency_seen = -1;

  //--------------------------------------------------------------------------
  // Drive at the falling edge, take transfers at the next rising edge

  task automatic drive_enq();
    enq.valid = 1'b0;
    enq.sop = 1'b0;
    enq.eop = 1'b0;
    enq.poison = 1'b0;
    enq.desc = '0;
    enq.data = '0;
    if (tx_pkt == null) begin
      if (tx_gap > 0) begin
        tx_gap--;
        return;
      end
      if (send_q.size() == 0 || wait_all.size() >= 60) return;
      tx_pkt  = send_q.pop_front();
      tx_beat = 0;
    end
    enq.valid = 1'b1;
    enq.sop   = (tx_beat == 0);
    enq.eop   = (tx_beat == tx_pkt.beats - 1);
    enq.desc  = tx_pkt.desc;
    enq.data  = tx_pkt.data[tx_beat];
  endtask

  task automatic drive_deq();
    int hop;
    deq.req_valid  = 1'b0;
    deq.req_queue  = '0;
    deq.req_egress = '0;
    if (!asking || asked.size() + granted.size() >= max_ahead) return;
    hop = -1;
    if (random_order) begin
      int cand[$];
      for (int h = 0; h < NumHops; h++) if (wait_hop[h].size() != 0) cand.push_back(h);
      if (cand.size() != 0) hop = cand[$urandom_range(cand.size()-1)];
    end else if (wait_all.size() != 0) begin
      hop = wait_all[0].hop - FirstHop;
    end
    if (hop < 0) return;
    deq.req_valid = 1'b1;
    deq.req_queue = hopid_t'(FirstHop + hop);
  endtask

  function automatic void request_taken();
    int hop;
    Pkt p;
    hop = int'(deq.req_queue) - FirstHop;
    p   = wait_hop[hop].pop_front();
    foreach (wait_all[i]) begin
      if (wait_all[i] == p) begin
        wait_all.delete(i);
        break;
      end
    end
    asked.push_back(p);
    ask_cycle.push_back(cyc);
  endfunction

  task automatic take_response();
    Pkt p;
    if (!deq.resp_valid) return;
    check(asked.size() != 0, "response without a request");
    if (asked.size() == 0) return;
    p = asked.pop_front();
    check(deq.resp_grant, $sformatf("packet %0d refused", p.id));
    check(int'(deq.resp_len) == int'(p.desc.len), $sformatf(
          "packet %0d grant length %0d", p.id, deq.resp_len));
    check(deq.resp_head == p.desc.head_valid, $sformatf("packet %0d grant form", p.id));
    granted.push_back(p);
  endtask

  task automatic take_beat();
    if (rd.sop) begin
      check(rx_pkt == null, "sop inside a packet");
      check(granted.size() != 0, "packet without a grant");
      if (granted.size() == 0) return;
      rx_pkt  = granted.pop_front();
      rx_beat = 0;
      check(rd.desc == rx_pkt.desc, $sformatf("packet %0d descriptor", rx_pkt.id));
    end
    if (rx_pkt == null) begin
      check(1'b0, "beat outside a packet");
      return;
    end
    check(rd.data == rx_pkt.data[rx_beat], $sformatf("packet %0d beat %0d data", rx_pkt.id, rx_beat
          ));
    check(rd.eop == (rx_beat == rx_pkt.beats - 1), $sformatf(
          "packet %0d eop on beat %0d", rx_pkt.id, rx_beat));
    check(!rd.poison, $sformatf("packet %0d poisoned", rx_pkt.id));
    rx_beat++;
    if (rd.eop) begin
      rx_count++;
      if (rx_pkt.stream) rx_stream++;
      rx_pkt = null;
    end
  endtask

  always @(negedge clk) begin
    cyc++;
    if (!rst) begin
      take_response();
      check(!cret.drop_valid, "packet dropped");
    end

    drive_enq();
    drive_deq();
    rd.ready = ready_on;

    #1;
    if (rst) begin
      // nothing moves in reset
    end else begin
      // a read that finds its bank taken by a write
      if (dut.u_rd.room && (dut.u_rd.pkt_active ?
          (dut.u_rd.pkt_readable && dut.wr_bank_busy[dut.u_rd.pkt_word[0]^dut.u_rd.pkt_cell[0]]) :
          (dut.u_rd.load && dut.u_rd.new_readable && dut.wr_bank_busy[dut.u_rd.new_cell[0]])))
      begin
        lost_reads++;
        if (watching) stream_lost++;
      end
      if (dut.admit && tx_pkt != null && tx_pkt.stream) begin
        if (last_parity >= 0 && int'(dut.free_head[0]) != last_parity) parity_changes++;
        last_parity = int'(dut.free_head[0]);
      end
      if (watching) begin
        watched++;
        if (!rd.valid) begin
          bubbles++;
          check(1'b0, "no beat at the read port");
        end
      end
      if (rd.valid && rd.ready) begin
        if (rd.sop && latency_seen < 0 && ask_cycle.size() != 0) begin
          latency_seen = cyc - ask_cycle[0];
        end
        if (rd.sop && ask_cycle.size() != 0) void'(ask_cycle.pop_front());
        take_beat();
      end
      if (enq.valid && enq.ready) begin
        // a packet can be asked for from the cycle after its first beat
        if (enq.sop) begin
          wait_hop[tx_pkt.hop-FirstHop].push_back(tx_pkt);
          wait_all.push_back(tx_pkt);
          if (tx_pkt.stream) admitted_stream++;
        end
        if (enq.eop) begin
          tx_gap = $urandom_range(gap_max);
          // an idle cycle now and then moves the writes against the reads
          if (tx_pkt.stream && $urandom_range(99) < gap_pct) tx_gap = 1;
          tx_pkt = null;
        end else begin
          tx_beat++;
        end
      end
      if (deq.req_valid && deq.req_ready) request_taken();
    end
  end

  //--------------------------------------------------------------------------
  // Sequence

  task automatic set_path(int hop);
    path_entry_t n;
    n = '0;
    n.dw1.valid = 1'b1;
    n.dw0.credits = 7'(Credits);
    n.dw0.out_adapter = adp_field_t'(3);
    n.dw0.out_hopid = hopid_t'(hop + 20);
    @(negedge clk);
    pathev.valid = 1'b1;
    pathev.hopid = hopid_t'(hop);
    pathev.old_entry = '0;
    pathev.new_entry = n;
    @(negedge clk);
    pathev.valid = 1'b0;
  endtask

  task automatic wait_drained();
    while (send_q.size() != 0 || tx_pkt != null || wait_all.size() != 0 || asked.size() != 0 ||
           granted.size() != 0 || rx_pkt != null)
      @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("len=%d", len));
    void'($value$plusargs("packets=%d", stream_packets));
    void'($value$plusargs("backlog=%d", backlog));
    void'($value$plusargs("scramble=%d", scramble_packets));
    void'($value$plusargs("need_lost=%d", need_lost));
    void'($value$plusargs("gap_pct=%d", gap_pct));

    enq.valid = 1'b0;
    deq.req_valid = 1'b0;
    rd.ready = 1'b0;
    pathev.valid = 1'b0;
    pathev.hopid = '0;
    pathev.old_entry = '0;
    pathev.new_entry = '0;
    cret.occ_req = 1'b0;
    cret.occ_hopid = '0;
    cret.rec_valid = 1'b0;
    cret.rec = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    for (int h = 0; h < NumHops; h++) set_path(FirstHop + h);
    repeat (4) @(posedge clk);

    // Cells of random parity: rounds of packets of random size on random
    // HopIDs, stored whole and read back in a random queue order, leave the
    // free list shuffled
    gap_max = 3;
    random_order = 1'b1;
    for (int round = 0; round < scramble_packets / 40; round++) begin
      asking = 1'b0;
      for (int i = 0; i < 40; i++) begin
        send_q.push_back(make_packet($urandom_range(256, 1), 1'($urandom), 1'b0));
      end
      wait (send_q.size() == 0 && tx_pkt == null);
      asking = 1'b1;
      wait_drained();
    end

    // Idle read: the request is taken in the descriptor read cycle and the
    // first beat leaves the output register three cycles later
    send_q.push_back(make_packet(len, 1'b1, 1'b0));
    wait (wait_all.size() != 0);
    asking = 1'b0;
    repeat (12) @(posedge clk);
    latency_seen = -1;
    asking = 1'b1;
    wait_drained();
    check(latency_seen == ReadLatency, $sformatf(
          "idle read took %0d cycles, expected %0d", latency_seen, ReadLatency));

    // Stream: the writer sends back to back, the reader follows in arrival
    // order a few packets behind, and the read port must never go idle
    gap_max = 0;
    random_order = 1'b0;
    asking = 1'b0;
    ready_on = 1'b0;
    for (int i = 0; i < stream_packets; i++) send_q.push_back(make_packet(len, 1'b1, 1'b1));
    wait (admitted_stream >= backlog);
    asking = 1'b1;
    wait (granted.size() >= 3);
    @(negedge clk);
    ready_on = 1'b1;
    @(posedge clk);
    watching = 1'b1;
    wait (rx_stream == stream_packets);
    watching = 1'b0;
    wait_drained();

    $display("tb_buf_stream: %0d-byte payloads, %0d stream packets, %0d cycles watched", len,
             stream_packets, watched);
    $display("tb_buf_stream: lost reads %0d (%0d while watched), bubbles %0d, parity changes %0d",
             lost_reads, stream_lost, bubbles, parity_changes);
    $display("tb_buf_stream: idle read latency %0d cycles, %0d packets read", latency_seen,
             rx_count);
    check(rx_count == next_id, $sformatf("%0d packets read of %0d sent", rx_count, next_id));
    check(stream_lost >= need_lost, $sformatf(
          "only %0d lost reads while watched, needed %0d", stream_lost, need_lost));
    check(parity_changes >= stream_packets / 5, $sformatf(
          "only %0d parity changes in %0d stream packets", parity_changes, stream_packets));
    check(buf_empty, "store not empty at the end");
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_buf_stream: watchdog expired");
  end

endmodule
