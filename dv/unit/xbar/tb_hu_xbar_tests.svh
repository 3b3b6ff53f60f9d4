// Directed and random tests of the crossbar testbench

bit stop_feed;
int accepts[N][$];  // cycles of accepted dequeue requests, per ingress

always @(posedge clk) begin
  for (int i = 0; i < N; i++) begin
    if (!rst && dq_req_valid[i] && dq_ready[i]) accepts[i].push_back(cycle);
  end
end

// Keeps a queue at least depth packets deep until stop_feed
task automatic feeder(input int ing, input int qid, input int depth, input bit fixed64);
  fork
    begin
      while (!stop_feed) begin
        @(posedge clk);
        if (!is_ctl(ing) && !attached[ing][qid]) continue;
        if (bq[ing][qid].size() + want[ing].size() < depth) begin
          offer(ing, qid, fixed64 ? 64 : $urandom_range(256, 1));
        end
      end
    end
  join_none
endtask

task automatic set_pool(input int e, input int cells);
  pool[e] = cells;
  shared_free[e] = cells;
endtask

// In-flight debits of every lane path stay within what can be outstanding
task automatic flight_monitor();
  fork
    begin
      while (!stop_feed) begin
        wait_cycles(50);
        for (int e = 0; e < N; e++) begin
          if (!is_lane(e)) continue;
          for (int h = 1; h < NumHopIds; h++) begin
            int flight;
            flight = debits[e][h] - refunds[e][h] - delivered_flow[e][h];
            if (debits[e][h] == 0) continue;
            check(
                flight >= 0 && flight <= 16 && credit[e][h] + flight + delivered_flow[e][h] -
                      returns[e][h] == alloc[e][h],
                $sformatf(
                "egress %0d HopID %0d: %0d in flight, credit %0d, allocation %0d",
                e,
                h,
                flight,
                credit[e][h],
                alloc[e][h]
                ));
          end
        end
      end
    end
  join_none
endtask

task automatic finish_traffic(input int limit);
  stop_feed  = 1'b1;
  returns_on = 1'b1;
  quiesce(limit);
  final_checks();
endtask

// Weights 4 and 1 on one egress, measured over granted packets
task automatic test_weights();
  int  base20;
  int  base21;
  int  got20;
  int  got21;
  real ratio;
  set_path(3, 10, 1, 20, 2, 4, 1'b0, 60);
  set_path(4, 11, 1, 21, 2, 1, 1'b0, 60);
  drain_pct[1] = 50;
  feeder(3, 10, 12, 1'b1);
  feeder(4, 11, 12, 1'b1);
  wait_cycles(500);
  base20 = delivered_flow[1][20];
  base21 = delivered_flow[1][21];
  wait_cycles(8000);
  got20 = delivered_flow[1][20] - base20;
  got21 = delivered_flow[1][21] - base21;
  ratio = (got21 == 0) ? 0.0 : real'(got20) / real'(got21);
  $display("weights 4:1 measured %0d:%0d = %.3f", got20, got21, ratio);
  check(got21 > 100 && ratio > 3.6 && ratio < 4.4, $sformatf("weight ratio %.3f", ratio));

  // Weight 0 counts as 1
  change_path(3, 10, 0, 1'b0);
  wait_cycles(300);
  base20 = delivered_flow[1][20];
  base21 = delivered_flow[1][21];
  wait_cycles(4000);
  got20 = delivered_flow[1][20] - base20;
  got21 = delivered_flow[1][21] - base21;
  ratio = (got21 == 0) ? 0.0 : real'(got20) / real'(got21);
  $display("weights 0:1 measured %0d:%0d = %.3f", got20, got21, ratio);
  check(got21 > 100 && ratio > 0.9 && ratio < 1.1, $sformatf("weight ratio %.3f", ratio));
  finish_traffic(5000);
endtask

// Weight 4 against Weight 1 at egress 1 while egress 2 keeps asking the
// ingress of the Weight 4 flow, so some of that flow's asks lose. Only
// granted packets count toward Weight, so the ratio stays 4:1.
task automatic test_weights_lost();
  int  base20;
  int  base21;
  int  lost20;
  int  got20;
  int  got21;
  real ratio;
  set_path(3, 10, 1, 20, 2, 4, 1'b0, 60);
  set_path(4, 11, 1, 21, 2, 1, 1'b0, 60);
  set_path(3, 12, 2, 30, 2, 1, 1'b0, 60);
  drain_pct[1] = 50;
  drain_pct[2] = 100;
  feeder(3, 10, 12, 1'b1);
  feeder(4, 11, 12, 1'b1);
  feeder(3, 12, 12, 1'b1);
  wait_cycles(500);
  base20 = delivered_flow[1][20];
  base21 = delivered_flow[1][21];
  lost20 = refunds[1][20];
  wait_cycles(8000);
  got20 = delivered_flow[1][20] - base20;
  got21 = delivered_flow[1][21] - base21;
  lost20 = refunds[1][20] - lost20;
  ratio = (got21 == 0) ? 0.0 : real'(got20) / real'(got21);
  $display("weights 4:1 with %0d lost asks of the Weight 4 flow measured %0d:%0d = %.3f", lost20,
           got20, got21, ratio);
  check(lost20 > 100, $sformatf("only %0d asks of the Weight 4 flow lost", lost20));
  check(got21 > 100 && ratio > 3.6 && ratio < 4.4, $sformatf("weight ratio %.3f", ratio));
  finish_traffic(5000);
endtask

// Weights 1, 2 and 4 on flows in three search groups give 1:2:4 within 10%
task automatic test_weight_groups();
  int base[3];
  int got [3];
  int hops[3] = '{7, 40, 127};
  set_path(3, 10, 2, hops[0], 3, 1, 1'b0, 60);
  set_path(4, 11, 2, hops[1], 3, 2, 1'b0, 60);
  set_path(5, 12, 2, hops[2], 3, 4, 1'b0, 60);
  drain_pct[2] = 60;
  feeder(3, 10, 12, 1'b0);
  feeder(4, 11, 12, 1'b0);
  feeder(5, 12, 12, 1'b0);
  wait_cycles(500);
  for (int k = 0; k < 3; k++) base[k] = delivered_flow[2][hops[k]];
  wait_cycles(12000);
  for (int k = 0; k < 3; k++) got[k] = delivered_flow[2][hops[k]] - base[k];
  $display("weights 1:2:4 measured %0d:%0d:%0d", got[0], got[1], got[2]);
  check(
      got[0] > 100 && real'(got[1]) / real'(got[0]) > 1.8 && real'(got[1]) / real'(got[0]) < 2.2
        && real'(got[2]) / real'(got[0]) > 3.6 && real'(got[2]) / real'(got[0]) < 4.4,
      $sformatf("weights 1:2:4 gave %0d:%0d:%0d", got[0], got[1], got[2]));
  finish_traffic(5000);
endtask

// Strict Priority: the lower level waits while the higher one has packets
task automatic test_priority();
  int base_hi;
  int base_lo;
  int got_hi;
  int got_lo;
  set_path(3, 10, 1, 20, 6, 1, 1'b0, 100);
  set_path(4, 11, 1, 21, 2, 15, 1'b0, 100);
  set_path(5, 12, 1, 22, 2, 1, 1'b0, 100);
  drain_pct[1] = 40;
  feeder(3, 10, 12, 1'b1);
  feeder(4, 11, 12, 1'b1);
  feeder(5, 12, 12, 1'b1);
  wait_cycles(500);
  base_hi = delivered_flow[1][20];
  base_lo = delivered_flow[1][21] + delivered_flow[1][22];
  wait_cycles(5000);
  got_hi = delivered_flow[1][20] - base_hi;
  got_lo = delivered_flow[1][21] + delivered_flow[1][22] - base_lo;
  $display("priority 6 got %0d, priority 2 got %0d", got_hi, got_lo);
  check(got_hi > 500 && got_lo == 0, $sformatf("priority 6 %0d, priority 2 %0d", got_hi, got_lo));

  // High level stops: the two low flows share by Weight 15:1
  stop_feed = 1'b1;
  wait_cycles(20);
  stop_feed = 1'b0;
  feeder(4, 11, 12, 1'b1);
  feeder(5, 12, 12, 1'b1);
  wait_cycles(500);
  base_hi = delivered_flow[1][21];
  base_lo = delivered_flow[1][22];
  wait_cycles(8000);
  got_hi = delivered_flow[1][21] - base_hi;
  got_lo = delivered_flow[1][22] - base_lo;
  $display("weights 15:1 measured %0d:%0d", got_hi, got_lo);
  check(got_lo > 40 && real'(got_hi) / real'(got_lo) > 13.5 && real'(got_hi) / real'(got_lo) < 16.5,
        $sformatf("weights 15:1 gave %0d:%0d", got_hi, got_lo));
  finish_traffic(5000);
endtask

// Two ESE paths with no dedicated credit share a single shared credit
task automatic test_ese_shared();
  int sent;
  set_path(3, 10, 1, 20, 2, 1, 1'b1, 0);
  set_path(4, 11, 1, 21, 2, 1, 1'b1, 0);
  set_pool(1, 1);
  returns_on = 1'b0;
  for (int k = 0; k < 3; k++) begin
    offer(3, 10, 64);
    offer(4, 11, 64);
  end
  wait_cycles(300);
  sent = delivered_flow[1][20] + delivered_flow[1][21];
  check(sent == 1 && debits[1][20] + debits[1][21] == 1, $sformatf(
        "one shared credit sent %0d packets", sent));
  returns_on = 1'b1;
  wait_cycles(600);
  sent = delivered_flow[1][20] + delivered_flow[1][21];
  check(sent == 6, $sformatf("after returns %0d of 6 sent", sent));
  finish_traffic(2000);
endtask

// A flow of Weight 4 with one dedicated credit shares an egress with a
// flow that always has credit. Each time the first flow spends its only
// credit, the next decision must go to the other flow, so the egress
// decides every second cycle.
task automatic test_last_credit();
  int base_a;
  int base_b;
  int got_a;
  int got_b;
  set_path(3, 10, 1, 20, 2, 4, 1'b0, 1);
  set_path(4, 11, 1, 21, 2, 1, 1'b0, 127);
  ret_min = 2;
  ret_max = 6;
  feeder(3, 10, 12, 1'b1);
  feeder(4, 11, 12, 1'b1);
  wait_cycles(500);
  base_a = debits[1][20];
  base_b = debits[1][21];
  wait_cycles(4000);
  got_a = debits[1][20] - base_a;
  got_b = debits[1][21] - base_b;
  $display("last_credit: %0d and %0d decisions in 4000 cycles", got_a, got_b);
  check(got_a >= 100, $sformatf("flow on its last credit decided %0d times", got_a));
  check(got_a + got_b >= 1996, $sformatf("%0d decisions in 4000 cycles", got_a + got_b));
  finish_traffic(5000);
endtask

// Two egresses contend for one ingress with credit-limited paths
task automatic test_contention();
  set_path(3, 10, 1, 20, 2, 2, 1'b0, 3);
  set_path(3, 11, 1, 21, 2, 1, 1'b1, 2);
  set_path(3, 12, 2, 30, 2, 1, 1'b0, 3);
  set_path(3, 13, 2, 31, 4, 3, 1'b1, 1);
  set_path(4, 14, 1, 22, 2, 1, 1'b0, 4);
  set_path(5, 15, 2, 32, 2, 1, 1'b1, 2);
  set_pool(1, 2);
  set_pool(2, 2);
  ready_pct[3] = 60;
  ready_pct[4] = 80;
  ready_pct[5] = 80;
  bubble_pct = 20;
  resp_lat_max = 3;
  drain_pct[1] = 70;
  drain_pct[2] = 50;
  ret_min = 2;
  ret_max = 40;
  for (int q = 10; q <= 13; q++) feeder(3, q, 6, 1'b0);
  feeder(4, 14, 6, 1'b0);
  feeder(5, 15, 6, 1'b0);
  flight_monitor();
  wait_cycles(20000);
  $display("contention delivered %0d at egress 1, %0d at egress 2", delivered[1], delivered[2]);
  check(delivered[1] > 1000 && delivered[2] > 1000, "contention made too little progress");
  finish_traffic(5000);
endtask

// A path removed between the decision and the request is refused, and the
// credit comes back
task automatic test_removal();
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 4);
  ready_pct[3] = 0;
  wait_cycles(5);
  offer(3, 10, 100);
  wait_cycles(30);
  check(debits[1][20] == 1, $sformatf("%0d debits before the removal", debits[1][20]));
  remove_path(3, 10);
  ready_pct[3] = 100;
  wait_cycles(50);
  check(refunds[1][20] == 1 && credit[1][20] == 4 && delivered[1] == 0, $sformatf(
        "refunds %0d credit %0d delivered %0d", refunds[1][20], credit[1][20], delivered[1]));
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 4);
  for (int k = 0; k < 10; k++) offer(3, 10, 40);
  wait_cycles(300);
  check(delivered_flow[1][20] == 10, $sformatf("%0d of 10 after setup", delivered_flow[1][20]));
  finish_traffic(2000);
endtask

// 64-byte packets back to back take one decision every two cycles
task automatic test_b2b64();
  int first;
  int last;
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 127);
  ret_min = 2;
  ret_max = 6;
  // a lane queue holds at most 128 packets, so keep it below that
  fork
    for (int k = 0; k < 1000; k++) begin
      while (bq[3][10].size() + want[3].size() >= 100) @(posedge clk);
      offer(3, 10, 64);
      @(posedge clk);
    end
  join_none
  wait_cycles(2600);
  check(accepts[3].size() == 1000, $sformatf("%0d of 1000 requested", accepts[3].size()));
  if (accepts[3].size() == 1000) begin
    first = accepts[3][100];
    last  = accepts[3][900];
    $display("b2b64: 800 decisions in %0d cycles", last - first);
    check(last - first <= 1600 + 16, $sformatf("800 decisions took %0d cycles", last - first));
  end
  check(delivered_flow[1][20] == 1000, $sformatf("%0d of 1000 delivered", delivered_flow[1][20]));
  finish_traffic(2000);
endtask

// Two USB4 ports forward to each other on four paths each. Every port must
// carry at least 80 Gb/s at 450 MHz, 22.2 bytes of header and payload per cycle.
task automatic test_permutation(input bit fixed64);
  longint base[2];
  real rate[2];
  for (int k = 0; k < 4; k++) begin
    set_path(1, 10 + k, 2, 20 + k, 2, 1 + k, 1'b0, 32);
    set_path(2, 10 + k, 1, 40 + k, 2, 1, 1'b0, 32);
    feeder(1, 10 + k, 16, fixed64);
    feeder(2, 10 + k, 16, fixed64);
  end
  ret_min = 2;
  ret_max = 20;
  wait_cycles(500);
  base[0] = lane_bytes[1];
  base[1] = lane_bytes[2];
  wait_cycles(20000);
  rate[0] = real'(lane_bytes[1] - base[0]) / 20000.0;
  rate[1] = real'(lane_bytes[2] - base[1]) / 20000.0;
  $display("permutation %s: %.1f and %.1f lane bytes per cycle", fixed64 ? "64 B" : "1-256 B",
           rate[0], rate[1]);
  check(rate[0] >= 22.2 && rate[1] >= 22.2, $sformatf(
        "permutation rates %.1f and %.1f", rate[0], rate[1]));
  finish_traffic(5000);
endtask

// Link down: the egress takes and discards what is granted, no credit used
task automatic test_discard();
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 4);
  set_path(4, 11, 1, 0 + 21, 2, 1, 1'b1, 2);
  set_pool(1, 2);
  discard_m[1]   = 1'b1;
  credit[1][20]  = 0;
  credit[1][21]  = 0;
  shared_free[1] = 0;
  for (int k = 0; k < 20; k++) begin
    offer(3, 10, $urandom_range(256, 1));
    offer(4, 11, $urandom_range(256, 1));
  end
  offer(0, xbar_adapter(Build, 1), 32);
  wait_cycles(400);
  check(discarded[1] == 41 && delivered[1] == 0 && debits[1][20] + debits[1][21] == 0, $sformatf(
        "link down: discarded %0d delivered %0d", discarded[1], delivered[1]));

  // link back up, credits resynchronized
  discard_m[1]   = 1'b0;
  credit[1][20]  = 4;
  credit[1][21]  = 2;
  shared_free[1] = 2;
  for (int k = 0; k < 20; k++) begin
    offer(3, 10, $urandom_range(256, 1));
    offer(4, 11, $urandom_range(256, 1));
  end
  wait_cycles(1500);
  check(delivered[1] == 40, $sformatf("link up: %0d of 40", delivered[1]));
  finish_traffic(2000);
endtask

// Recovery holds the egress's flows and leaves the others running
task automatic test_hold();
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 8);
  set_path(4, 11, 2, 30, 2, 1, 1'b0, 8);
  hold_m[1] = 1'b1;
  for (int k = 0; k < 10; k++) begin
    offer(3, 10, 100);
    offer(4, 11, 100);
    offer(0, xbar_adapter(Build, 1), 16);
  end
  wait_cycles(300);
  check(delivered[1] == 0 && debits[1][20] == 0 && delivered_flow[2][30] == 10, $sformatf(
        "hold: egress 1 got %0d, egress 2 got %0d", delivered[1], delivered_flow[2][30]));
  hold_m[1] = 1'b0;
  wait_cycles(500);
  check(delivered[1] == 20, $sformatf("released: %0d of 20", delivered[1]));
  finish_traffic(2000);
endtask

int paths_ing[$];
int paths_hop[$];

// Random paths and feeders on every ingress
task automatic setup_random();
  int used[N][NumHopIds];
  paths_ing.delete();
  paths_hop.delete();
  for (int e = 0; e < N; e++) if (is_lane(e)) set_pool(e, 8);
  for (int i = 1; i < N; i++) begin
    for (int k = 0; k < 4; k++) begin
      int e;
      int oh;
      int hop;
      hop = 10 + k;
      e   = $urandom_range(N - 1, 1);
      do oh = $urandom_range(NumHopIds - 1, 1); while (used[e][oh]);
      used[e][oh] = 1;
      set_path(i, hop, e, oh, $urandom_range(7), $urandom_range(15), 1'($urandom_range(1)),
               $urandom_range(8, 1));
      paths_ing.push_back(i);
      paths_hop.push_back(hop);
      feeder(i, hop, $urandom_range(8, 1), 1'b0);
    end
    feeder(i, 0, 2, 1'b0);
  end
  for (int e = 1; e < N; e++) feeder(0, xbar_adapter(Build, e), 2, 1'b0);
  for (int x = 0; x < N; x++) begin
    ready_pct[x] = $urandom_range(100, 50);
    drain_pct[x] = $urandom_range(100, 30);
  end
  bubble_pct = 15;
  resp_lat_max = 3;
  bad_pct = 3;
  ret_min = 2;
  ret_max = 30;
  flight_monitor();
endtask

// Random paths, lengths, stalls, live changes, removals and bad heads
task automatic test_random(input int cycles);
  setup_random();
  for (int t = 0; t < cycles; t += 200) begin
    int pick;
    wait_cycles(200);
    pick = $urandom_range(paths_ing.size() - 1);
    unique case ($urandom_range(
        3
    ))
      0: change_path(paths_ing[pick], paths_hop[pick], $urandom_range(15), 1'($urandom_range(1)));
      1: begin
        path_entry_t e;
        e = ptab[paths_ing[pick]][paths_hop[pick]];
        remove_path(paths_ing[pick], paths_hop[pick]);
        // the CM waits for the flush before it sets the path up again
        wait_cycles(100);
        set_path(paths_ing[pick], paths_hop[pick], port_of(int'(e.dw0.out_adapter)),
                 int'(e.dw0.out_hopid), int'(e.dw1.priority_), int'(e.dw1.weight), e.dw1.ese,
                 $urandom_range(8, 1));
      end
      2: begin
        int e;
        e = $urandom_range(N - 1, 1);
        hold_m[e] = 1'b1;
        wait_cycles($urandom_range(60, 1));
        hold_m[e] = 1'b0;
      end
      default: ;
    endcase
  end
  $display("random: delivered %0p, discarded %0p", delivered, discarded);
  finish_traffic(10000);
endtask

// Clear or reset in mid-traffic, then a packet in the first cycle after it
// and new paths on the emptied crossbar
task automatic test_flush(input bit use_reset);
  setup_random();
  wait_cycles(3000);
  stop_feed = 1'b1;
  for (int i = 0; i < N; i++) begin
    want[i].delete();
    want_len[i].delete();
    want_head[i].delete();
  end
  @(posedge clk);
  if (use_reset) begin
    rst <= 1'b1;
    wait_cycles(3);
  end else begin
    // the units clear in the cycle after the input, on their own copy
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
  end
  // the two packets must not be drawn as poisoned heads, which are refused
  bad_pct = 0;
  @(negedge clk);
  offer(0, xbar_adapter(Build, 1), 64);
  offer(1, 0, 32);
  @(posedge clk);
  rst   <= 1'b0;
  clear <= 1'b0;
  wait_cycles(50);
  check(delivered[1] == 1 && delivered[0] == 1, $sformatf(
        "first cycle after %s: delivered %0d and %0d",
        use_reset ? "reset" : "clear",
        delivered[1],
        delivered[0]
        ));
  wait_cycles(50);
  stop_feed = 1'b0;
  setup_random();
  wait_cycles(3000);
  $display("after %s: delivered %0p", use_reset ? "reset" : "clear", delivered);
  finish_traffic(10000);
endtask

// Idle latency against the architecture's budget: the enqueue event in
// cycle 4, the dequeue request by cycle 7, and the crossbar register one
// cycle after the buffer's beat
int lat_clock;
int lat_ev;
int lat_req;
int lat_rd;
int lat_out;

always @(posedge clk) begin
  lat_clock++;
  if (lat_ev < 0 && ev_valid[3]) lat_ev = lat_clock;
  if (lat_req < 0 && dq_req_valid[3]) lat_req = lat_clock;
  if (lat_rd < 0 && rd_valid_m[3] && rd_ready_s[3]) lat_rd = lat_clock;
  if (lat_out < 0 && eg_valid[1]) lat_out = lat_clock;
end

task automatic test_latency();
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 8);
  for (int k = 0; k < 3; k++) begin
    wait_cycles(40);
    lat_ev  = -1;
    lat_req = -1;
    lat_rd  = -1;
    lat_out = -1;
    offer(3, 10, 256);
    wait_cycles(40);
    $display("latency: request %0d cycles after the event, output %0d after the beat",
             lat_req - lat_ev, lat_out - lat_rd);
    check(lat_ev >= 0 && lat_req - lat_ev <= 3, $sformatf(
          "request %0d cycles after the event", lat_req - lat_ev));
    check(lat_rd >= 0 && lat_out - lat_rd == 1, $sformatf(
          "output %0d cycles after the beat", lat_out - lat_rd));
  end
  finish_traffic(2000);
endtask

// The egress units empty their output buffers on a clear without returning
// room, so every egress must take exactly its whole buffer again after one.
// Sinks that never drain show the room count: 256-byte packets fill it to
// the beat, and any beat beyond it fails the sink's room check.
task automatic room_fill(input int round);
  for (int e = 0; e < N; e++) begin
    int ing;
    drain_pct[e] = 0;
    ing = (e == N - 1) ? 1 : e + 1;
    if (e != 0) set_path(ing, 40 + e, e, 50 + e, 2, 1, 1'b0, 100);
    for (int k = 0; k < cap[e] / 8 + 2; k++) offer(ing, (e == 0) ? 0 : 40 + e, 256);
  end
  wait_cycles(600);
  for (int e = 0; e < N; e++) begin
    check(occ[e] == cap[e], $sformatf(
          "round %0d: egress %0d took %0d beats into a %0d-beat buffer", round, e, occ[e], cap[e]));
  end
endtask

task automatic test_room_clear();
  for (int round = 0; round < 4; round++) begin
    room_fill(round);
    // more traffic in flight, then the clear at a random point of it
    for (int e = 1; e < N; e++) begin
      for (int k = 0; k < 3; k++) offer((e == N - 1) ? 1 : e + 1, 40 + e, $urandom_range(256, 1));
    end
    for (int e = 0; e < N; e++) drain_pct[e] = (round % 2 == 0) ? 100 : 30;
    wait_cycles($urandom_range(40));
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    wait_cycles(5);
  end
  room_fill(4);
  for (int e = 0; e < N; e++) drain_pct[e] = 100;
  finish_traffic(5000);
endtask

// ESE cleared and set again on a flow that runs on shared credits alone, at
// every phase of the decision cycle
task automatic test_ese_change();
  set_path(3, 10, 1, 20, 2, 1, 1'b1, 0);
  set_pool(1, 8);
  feeder(3, 10, 8, 1'b1);
  for (int k = 0; k < 24; k++) begin
    int settled;
    wait_cycles(20 + k % 4);
    change_path(3, 10, 1, 1'b0);
    wait_cycles(4);
    settled = debits[1][20];
    wait_cycles(20);
    check(debits[1][20] == settled, "shared debit after ESE was cleared");
    change_path(3, 10, 1, 1'b1);
  end
  $display("ese_change: %0d packets on shared credits", delivered_flow[1][20]);
  check(delivered_flow[1][20] > 100, $sformatf("%0d packets delivered", delivered_flow[1][20]));
  finish_traffic(3000);
endtask

// Every egress keeps asking ingress 3. The reference grants the first asking
// egress at or after the port one past the last winner, wrapping around, and
// every grant of the ingress is checked against it. The ingress shows a
// grant a cycle after it makes it, so the asks and the room of the cycle
// before are compared.
localparam int RrIngress = 3;
bit rr_on;
int rr_next_model;
logic [N-1:0] rr_asking_before;
bit rr_room_before;
int rr_grants;
int rr_contended;
int rr_wins[N];

always @(posedge clk) begin
  if (rst || clear_q) begin
    rr_next_model = 0;
    rr_asking_before = '0;
    rr_room_before = 1'b0;
  end else begin
    logic [N-1:0] asking;
    logic [N-1:0] want_win;
    int pick;
    asking = rr_asking_before;
    for (int e = 0; e < N; e++) begin
      rr_asking_before[e] = dut.req_valid[e][RrIngress];
    end
    pick = -1;
    for (int k = 0; k < N; k++) begin
      int e;
      e = (rr_next_model + k) % N;
      if (pick < 0 && asking[e]) pick = e;
    end
    want_win = '0;
    if (pick >= 0) want_win[pick] = 1'b1;
    if (dut.win[RrIngress] != '0) begin
      if (rr_on) begin
        rr_grants++;
        if ($countones(asking) > 1) rr_contended++;
        for (int e = 0; e < N; e++) if (dut.win[RrIngress][e]) rr_wins[e]++;
      end
      check(dut.win[RrIngress] == want_win, $sformatf(
            "ingress %0d granted %b of %b asking, pointer at %0d",
            RrIngress,
            dut.win[RrIngress],
            asking,
            rr_next_model
            ));
      if (pick >= 0) rr_next_model = (pick + 1) % N;
    end else if (asking != '0) begin
      // a stray due for its turn goes ahead of every egress
      check(!rr_room_before || dut.stray_take[RrIngress], $sformatf(
            "ingress %0d granted none of %b while it had room", RrIngress, asking));
    end
    rr_room_before = dut.g_in[RrIngress].u_ingress.q_in_ready;
  end
end

task automatic test_rr_grant();
  for (int e = 1; e < N; e++) begin
    set_path(RrIngress, 10 + e, e, 20 + e, 2, 1, 1'b0, 100);
    feeder(RrIngress, 10 + e, 8, 1'b0);
  end
  feeder(RrIngress, 0, 8, 1'b0);
  wait_cycles(20);
  rr_on = 1'b1;
  wait_cycles(6000);
  rr_on = 1'b0;
  $display("rr_grant: %0d grants, %0d contended, per egress %0p", rr_grants, rr_contended, rr_wins);
  check(rr_contended > 500, $sformatf("only %0d contended grants", rr_contended));
  for (int e = 0; e < N; e++) begin
    check(rr_wins[e] > 50, $sformatf("egress %0d won %0d of %0d grants", e, rr_wins[e], rr_grants));
  end
  finish_traffic(5000);
endtask

// Two more paths on the Output HopID of a valid path, one from another
// ingress and one from the owner's own ingress. Their packets are discarded
// at the egress while the owner and the other paths run, and removing either
// side afterwards leaves nothing behind.
int stray_sent;
int stray_streamed;
int stray_settled;  // streamed early enough for its discard to be counted

task automatic count_strays();
  stray_sent = 0;
  stray_streamed = 0;
  stray_settled = 0;
  foreach (pkts[uid]) begin
    if (pkts[uid].stray) begin
      stray_sent++;
      if (pkts[uid].streamed) stray_streamed++;
      if (pkts[uid].streamed && pkts[uid].done < cycle - 1) stray_settled++;
    end
  end
endtask

task automatic test_stray();
  int base[3];
  int rate[2][3];
  int dropped;
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 8);
  set_path(5, 13, 1, 21, 2, 1, 1'b0, 8);
  set_path(4, 14, 2, 30, 2, 1, 1'b0, 8);
  drain_pct[1] = 80;
  feeder(3, 10, 6, 1'b1);
  feeder(5, 13, 6, 1'b1);
  feeder(4, 14, 6, 1'b1);

  // the same paths without and with the strays beside them
  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 1) begin
      set_path(4, 11, 1, 20, 2, 1, 1'b0, 8);
      set_path(3, 12, 1, 20, 5, 1, 1'b0, 8);
      feeder(4, 11, 6, 1'b0);
      feeder(3, 12, 6, 1'b0);
    end
    wait_cycles(300);
    base = '{delivered_flow[1][20], delivered_flow[1][21], delivered_flow[2][30]};
    wait_cycles(3000);
    rate[phase] = '{
        delivered_flow[1][20] - base[0],
        delivered_flow[1][21] - base[1],
        delivered_flow[2][30] - base[2]
    };
  end
  count_strays();
  $display("stray: owner and others %0p alone, %0p beside the strays, %0d of %0d strays discarded",
           rate[0], rate[1], discarded[1], stray_sent);
  for (int k = 0; k < 3; k++) begin
    check(rate[0][k] > 300 && rate[1][k] * 5 >= rate[0][k] * 4, $sformatf(
          "path %0d sent %0d alone and %0d beside the strays", k, rate[0][k], rate[1][k]));
  end
  // traffic still runs, so the last stray streamed may still be on its way
  check(discarded[1] > 100 && discarded[1] >= stray_settled && discarded[1] <= stray_streamed,
        $sformatf("%0d strays discarded, %0d streamed", discarded[1], stray_streamed));

  // the other ingress removes its stray path, then sets it up again
  base[0] = delivered_flow[1][20];
  remove_path(4, 11);
  wait_cycles(1000);
  check((delivered_flow[1][20] - base[0]) * 4 * 3 >= rate[0][0] * 3,
        "owner slowed after the stray was removed");
  set_path(4, 11, 1, 20, 2, 1, 1'b0, 8);
  feeder(4, 11, 6, 1'b0);

  // the owner goes, and both strays are still drained
  remove_path(3, 10);
  wait_cycles(200);
  dropped = discarded[1];
  base[1] = delivered_flow[1][21];
  base[2] = delivered_flow[2][30];
  wait_cycles(1000);
  $display("stray: %0d discarded in 1000 cycles with no owner", discarded[1] - dropped);
  check(discarded[1] - dropped > 60, $sformatf(
        "%0d strays discarded with no owner", discarded[1] - dropped));
  check(
      (delivered_flow[1][21] - base[1]) * 4 * 3 >= rate[0][1] * 3 &&
            (delivered_flow[2][30] - base[2]) * 4 * 3 >= rate[0][2] * 3,
      "other paths slowed after the owner was removed");

  // a new path on the free flow owns it
  remove_path(4, 11);
  remove_path(3, 12);
  wait_cycles(100);
  base[0] = delivered_flow[1][20];
  set_path(3, 15, 1, 20, 2, 1, 1'b0, 8);
  for (int k = 0; k < 20; k++) offer(3, 15, 64);
  wait_cycles(600);
  check(delivered_flow[1][20] - base[0] == 20, $sformatf(
        "the new owner sent %0d of 20", delivered_flow[1][20] - base[0]));
  finish_traffic(5000);
  count_strays();
  check(discarded[1] == stray_streamed, $sformatf(
        "%0d strays discarded, %0d streamed", discarded[1], stray_streamed));
endtask

// Strays that the buffer refuses, poisoned or flushed under a request in
// flight, take no credit back from the owner's Output HopID
task automatic test_stray_refuse();
  int refused;
  int stray_bad;
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 8);
  set_path(4, 11, 1, 20, 2, 1, 1'b0, 8);
  set_path(3, 12, 1, 20, 2, 1, 1'b0, 8);
  feeder(3, 10, 6, 1'b1);

  // poisoned packets on every path, with slow buffer answers
  bad_pct = 40;
  resp_lat_max = 4;
  ready_pct[3] = 60;
  for (int k = 0; k < 200; k++) begin
    offer(4, 11, $urandom_range(256, 1));
    if (k % 2 == 0) offer(3, 12, $urandom_range(256, 1));
    wait_cycles(4);
  end
  ready_pct[3] = 100;
  wait_cycles(300);
  bad_pct = 0;

  // the stray path goes while its discard requests wait for the buffer
  for (int round = 0; round < 10; round++) begin
    set_path(4, 11, 1, 20, 2, 1, 1'b0, 8);
    ready_pct[4] = 0;
    for (int k = 0; k < 4; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles(40);
    remove_path(4, 11);
    ready_pct[4] = 100;
    wait_cycles(40);
  end

  finish_traffic(5000);
  count_strays();
  refused   = 0;
  stray_bad = 0;
  foreach (pkts[uid]) begin
    if (pkts[uid].stray && !pkts[uid].streamed) refused++;
    if (pkts[uid].stray && pkts[uid].bad) stray_bad++;
  end
  $display("stray_refuse: %0d strays, %0d discarded, %0d refused or flushed (%0d poisoned)",
           stray_sent, discarded[1], refused, stray_bad);
  check(stray_bad > 20 && refused >= stray_bad, $sformatf(
        "%0d poisoned strays, %0d refused", stray_bad, refused));
  check(discarded[1] == stray_streamed && stray_streamed + refused == stray_sent, $sformatf(
        "%0d strays, %0d discarded, %0d refused", stray_sent, discarded[1], refused));
  check(refunds[1][20] <= debits[1][20] && debits[1][20] - refunds[1][20] == delivered_flow[1][20],
        $sformatf(
        "HopID 20 debited %0d refunded %0d delivered %0d",
        debits[1][20],
        refunds[1][20],
        delivered_flow[1][20]
        ));
endtask

// Live changes of a stray path's Weight, ISE, ESE, CE and Counter ID leave
// its queued packets to be drained and counted
task automatic test_stray_event();
  path_entry_t e;
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 8);
  set_path(4, 11, 1, 20, 2, 1, 1'b0, 8);
  feeder(3, 10, 6, 1'b1);
  wait_cycles(50);

  for (int round = 0; round < 20; round++) begin
    // packets queue up behind a stalled buffer, then the entry is rewritten
    ready_pct[4] = 0;
    for (int k = 0; k < 6; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles(20);
    e = ptab[4][11];
    case (round % 5)
      0: e.dw1.weight = 4'(round);
      1: e.dw1.ise = !e.dw1.ise;
      2: e.dw1.ese = !e.dw1.ese;
      3: e.dw1.ce = !e.dw1.ce;
      default: e.dw1.counter_id = 11'(round);
    endcase
    @(posedge clk);
    pe_valid[4] <= 1'b1;
    pe_hopid[4] <= hopid_t'(11);
    pe_old[4]   <= ptab[4][11];
    pe_new[4]   <= e;
    ptab[4][11] = e;
    @(posedge clk);
    pe_valid[4] <= 1'b0;
    wait_cycles($urandom_range(3, 0));
    ready_pct[4] = 100;
    wait_cycles(100);
  end

  finish_traffic(5000);
  count_strays();
  $display("stray_event: %0d strays, %0d discarded", stray_sent, discarded[1]);
  check(stray_sent == 120 && discarded[1] == stray_sent && stray_streamed == stray_sent, $sformatf(
        "%0d strays, %0d streamed, %0d discarded", stray_sent, stray_streamed, discarded[1]));
endtask

// Two stray paths on an ingress that three other paths keep at line rate,
// one fed without a pause and one in bursts. Each burst must be asked for
// within the specified bound, counted in cycles when the ingress request
// queue has room, the two stray queues must take turns, and the strays get
// no more of the stream than one maximum packet per gap.
localparam int StrayGap = 33;
localparam int StrayQueues = 2;
int open_cycles;
int turn_wait[2];
int turn_worst[2];

always @(posedge clk) begin
  if (!rst && !clear_q && dut.g_in[3].u_ingress.q_in_ready) open_cycles++;
end

// Takes of the other stray queue while one holds strays
always @(posedge clk) begin
  if (rst || clear_q) begin
    turn_wait = '{0, 0};
  end else begin
    for (int k = 0; k < 2; k++) begin
      int q;
      q = (k == 0) ? 12 : 15;
      if (!dut.stray_waiting[3][q] || (dut.stray_take[3] && dut.stray_take_queue[3] == hopid_t'(q)))
        turn_wait[k] = 0;
      else if (dut.stray_take[3]) turn_wait[k]++;
      if (turn_wait[k] > turn_worst[k]) turn_worst[k] = turn_wait[k];
    end
  end
end

// Open cycles from the first stray enqueued in a burst to the last one taken
int drain_open = -1;
int drain_first_open;
int drain_left;

always @(posedge clk) begin
  if (rst || clear_q) begin
    drain_left = 0;
  end else begin
    if (ev_valid[3] && ev_in_hopid[3] == hopid_t'(12)) begin
      if (drain_left == 0) drain_first_open = open_cycles;
      drain_left++;
    end
    if (dut.stray_take[3] && dut.stray_take_queue[3] == hopid_t'(12) && drain_left > 0) begin
      drain_left--;
      if (drain_left == 0) drain_open = open_cycles - drain_first_open;
    end
  end
end

task automatic test_stray_load();
  int busy_cycles;
  int idle_cycles;
  int flow_beats;
  int stray_beats;
  int worst;
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 16);
  set_path(3, 11, 4, 40, 2, 1, 1'b0, 16);
  set_path(3, 14, 2, 31, 2, 1, 1'b0, 16);
  set_path(5, 13, 2, 30, 2, 1, 1'b0, 16);
  set_path(3, 12, 2, 30, 2, 1, 1'b0, 16);
  set_path(5, 16, 4, 41, 2, 1, 1'b0, 16);
  set_path(3, 15, 4, 41, 2, 1, 1'b0, 16);
  feeder(3, 10, 8, 1'b1);
  feeder(3, 11, 8, 1'b1);
  feeder(3, 14, 8, 1'b1);
  feeder(5, 13, 4, 1'b0);
  feeder(5, 16, 4, 1'b0);
  feeder(3, 15, 3, 1'b0);
  wait_cycles(300);

  worst = 0;
  busy_cycles = 0;
  idle_cycles = 0;
  flow_beats = 0;
  stray_beats = 0;
  for (int burst = 0; burst < 12; burst++) begin
    int first;
    int open_start;
    int uids[$];
    int k;
    k = 4 + burst % 5;
    first = next_uid;
    for (int j = 0; j < k; j++) offer(3, 12, (burst % 2) ? 256 : $urandom_range(256, 1));
    wait_cycles(1);
    open_start = open_cycles;
    for (int t = 0; t < StrayGap * StrayQueues * k + 200; t++) begin
      @(posedge clk);
      if (stream_q[3].size() != 0 && rd_valid_m[3]) begin
        busy_cycles++;
        if (rd_ready_s[3]) begin
          if (pkts[stream_q[3][0]].stray) stray_beats++;
          else flow_beats++;
        end
      end else begin
        idle_cycles++;
      end
    end
    // every stray of the burst was asked for within 33Qk open cycles
    foreach (pkts[uid]) begin
      if (uid >= first && pkts[uid].ing == 3 && pkts[uid].qid == 12) uids.push_back(uid);
    end
    check(uids.size() == k, $sformatf("burst %0d: %0d strays enqueued of %0d", burst, uids.size(), k
          ));
    foreach (uids[j]) begin
      check(pkts[uids[j]].stray && pkts[uids[j]].done >= 0, $sformatf(
            "burst %0d: stray %0d still queued", burst, uids[j]));
    end
    check(bq[3][12].size() == 0, $sformatf("burst %0d: %0d strays left", burst, bq[3][12].size()));
    worst = (drain_open > worst) ? drain_open : worst;
    check(drain_open >= 0 && drain_open <= StrayGap * StrayQueues * k, $sformatf(
          "burst %0d: %0d strays asked for in %0d open cycles, bound %0d",
          burst,
          k,
          drain_open,
          StrayGap * StrayQueues * k
          ));
    drain_open = -1;
  end
  $display(
      "stray_load: stream busy %0d of %0d cycles, %0d flow and %0d stray beats, worst burst %0d open cycles, worst turn waits %0p",
      busy_cycles, busy_cycles + idle_cycles, flow_beats, stray_beats, worst, turn_worst);
  for (int q = 0; q < 2; q++) begin
    check(turn_worst[q] <= StrayQueues - 1, $sformatf(
          "stray queue %0d waited %0d takes of the other", q, turn_worst[q]));
  end
  check(idle_cycles * 50 <= busy_cycles, $sformatf(
        "ingress 3 idle in %0d cycles of %0d", idle_cycles, busy_cycles + idle_cycles));
  // no more than one maximum packet of strays per gap
  check(stray_beats * StrayGap <= (busy_cycles + idle_cycles + StrayGap) * MaxIntBeats, $sformatf(
        "strays took %0d beats of %0d cycles", stray_beats, busy_cycles + idle_cycles));
  finish_traffic(5000);
  count_strays();
  check(discarded[2] + discarded[4] == stray_streamed && stray_streamed == stray_sent, $sformatf(
        "%0d strays, %0d streamed, %0d discarded",
        stray_sent,
        stray_streamed,
        discarded[2] + discarded[4]
        ));
endtask

// The owner of a flow goes, and a live rewrite of one field of a stray path
// on the same Output HopID takes the flow over while earlier strays still
// wait behind a stalled buffer. Every packet queued before the rewrite is
// discarded and every one after it is sent, in order.
task automatic test_takeover();
  path_entry_t e;
  set_path(4, 14, 2, 30, 2, 1, 1'b0, 8);
  feeder(4, 14, 6, 1'b1);
  for (int round = 0; round < 10; round++) begin
    int first;
    int queued_early;
    int queued_late;
    first = next_uid;
    set_path(3, 10, 1, 20, 2, 1, 1'b0, 8);
    set_path(4, 11, 1, 20, 2, 1, 1'b0, 8);
    for (int k = 0; k < 4; k++) offer(3, 10, $urandom_range(256, 1));
    wait_cycles(20);

    // strays queue up behind a stalled buffer, and the owner goes
    ready_pct[4] = 0;
    queued_early = 3 + round % 4;
    for (int k = 0; k < queued_early; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles(20);
    remove_path(3, 10);
    wait_cycles(round % 3);

    // one field of the stray path is rewritten, then more packets follow
    e = ptab[4][11];
    case (round % 5)
      0: e.dw1.weight = 4'(round + 2);
      1: e.dw1.ise = !e.dw1.ise;
      2: e.dw1.ese = !e.dw1.ese;
      3: e.dw1.ce = !e.dw1.ce;
      default: e.dw1.counter_id = 11'(round + 1);
    endcase
    rewrite_path(4, 11, e);
    queued_late = 2 + round % 5;
    for (int k = 0; k < queued_late; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles($urandom_range(10, 1));
    ready_pct[4] = (round < 5) ? 100 : 50;
    wait_cycles(400);
    ready_pct[4] = 100;
    check_takeover(first, queued_early, queued_late, round);
    remove_path(4, 11);
    wait_cycles(50);
  end
  finish_traffic(5000);
  count_strays();
  check(discarded[1] == stray_streamed && stray_streamed == stray_sent, $sformatf(
        "%0d strays, %0d streamed, %0d discarded", stray_sent, stray_streamed, discarded[1]));
endtask

// The packets of the taken-over path: the ones before the rewrite were
// discarded, the ones after it sent, and no packet was sent after a later
// one was discarded.
task automatic check_takeover(input int first, input int queued_early, input int queued_late,
                              input int round);
  int path[$];
  foreach (pkts[uid]) begin
    if (uid >= first && pkts[uid].ing == 4 && pkts[uid].qid == 11) path.push_back(uid);
  end
  check(path.size() == queued_early + queued_late, $sformatf(
        "round %0d: %0d packets of %0d", round, path.size(), queued_early + queued_late));
  foreach (path[j]) begin
    pkt_t p;
    p = pkts[path[j]];
    check(p.streamed, $sformatf("round %0d: packet %0d never left its queue", round, path[j]));
    check(p.sent == (j >= queued_early), $sformatf(
          "round %0d: packet %0d of the path %s", round, j, p.sent ? "sent" : "discarded"));
    foreach (path[k]) begin
      pkt_t q;
      q = pkts[path[k]];
      if (k > j && p.sent && q.streamed && !q.sent) begin
        check(q.done > p.done, $sformatf(
              "round %0d: packet %0d sent after packet %0d was discarded", round, j, k));
      end
    end
  end
endtask

// Three stray queues on a busy ingress, the highest of them left by a path
// that took its flow over. Each time a drain takes the lowest queue, the
// taken-over flow's egress is let out of Recovery long enough to ask once,
// which discards one of its strays. The stray in the middle queue must still
// be taken within Q drains and within 33Qk open cycles of its enqueue event.
localparam int TurnQueueLow = 12;
localparam int TurnQueueMid = 15;
localparam int TurnQueueHigh = 17;
localparam int TurnQueues = 3;
localparam int TurnWindow = 6;
bit turn_gate;
int turn_open_start;
int turn_open_taken;
int turn_drains;
int turn_worst_drains;

always @(posedge clk) begin
  if (!rst && !clear_q && turn_gate) begin
    if (dut.stray_take[3] && !dut.win_stray[3]) begin
      if (dut.stray_take_queue[3] == hopid_t'(TurnQueueLow)) begin
        fork
          begin
            hold_m[1] = 1'b0;
            repeat (TurnWindow) @(posedge clk);
            hold_m[1] = 1'b1;
          end
        join_none
      end
      if (dut.stray_waiting[3][TurnQueueMid]) begin
        if (dut.stray_take_queue[3] == hopid_t'(TurnQueueMid)) turn_drains = 0;
        else turn_drains++;
        if (turn_drains > turn_worst_drains) turn_worst_drains = turn_drains;
      end
    end
    if (ev_valid[3] && ev_in_hopid[3] == hopid_t'(TurnQueueMid)) turn_open_start = open_cycles;
    if (dut.stray_take[3] && dut.stray_take_queue[3] == hopid_t'(TurnQueueMid))
      turn_open_taken = open_cycles - turn_open_start;
  end
end

task automatic test_stray_turns();
  path_entry_t e;

  // ingress 3 kept busy by paths of its own
  set_path(3, 10, 2, 31, 2, 1, 1'b0, 16);
  set_path(3, 11, 4, 40, 2, 1, 1'b0, 16);
  set_path(3, 14, 4, 42, 2, 1, 1'b0, 16);
  feeder(3, 10, 8, 1'b1);
  feeder(3, 11, 8, 1'b1);
  feeder(3, 14, 8, 1'b1);

  // strays of the low and middle queues, owners on ingress 5
  set_path(5, 13, 4, 41, 2, 1, 1'b0, 16);
  set_path(3, TurnQueueLow, 4, 41, 2, 1, 1'b0, 16);
  set_path(5, 16, 2, 30, 2, 1, 1'b0, 16);
  set_path(3, TurnQueueMid, 2, 30, 2, 1, 1'b0, 16);
  feeder(5, 13, 4, 1'b0);
  feeder(5, 16, 4, 1'b0);

  // the high queue's path queues strays behind a held egress and then
  // takes over the flow
  set_path(5, 18, 1, 50, 2, 1, 1'b0, 16);
  set_path(3, TurnQueueHigh, 1, 50, 2, 1, 1'b0, 16);
  wait_cycles(300);
  hold_m[1] = 1'b1;
  for (int k = 0; k < 8; k++) offer(3, TurnQueueHigh, 64);
  wait_cycles(12);
  remove_path(5, 18);
  e = ptab[3][TurnQueueHigh];
  e.dw1.weight = 4'd3;
  rewrite_path(3, TurnQueueHigh, e);
  for (int k = 0; k < 4; k++) offer(3, TurnQueueHigh, 64);
  wait_cycles(20);

  // a long run on the low queue, then one stray on the middle one
  turn_drains = 0;
  turn_worst_drains = 0;
  turn_open_taken = -1;
  for (int k = 0; k < 12; k++) offer(3, TurnQueueLow, 256);
  wait_cycles(20);
  turn_gate = 1'b1;
  offer(3, TurnQueueMid, 256);
  wait_cycles(1500);
  turn_gate = 1'b0;
  hold_m[1] = 1'b0;

  $display("stray_turns: middle stray waited %0d drains and %0d open cycles", turn_worst_drains,
           turn_open_taken);
  check(turn_open_taken >= 0, "the middle stray was never taken");
  check(turn_worst_drains <= TurnQueues - 1, $sformatf(
        "the middle stray waited %0d drains of the other queues, %0d queues hold strays",
        turn_worst_drains,
        TurnQueues
        ));
  check(turn_open_taken <= StrayGap * TurnQueues, $sformatf(
        "the middle stray was taken after %0d open cycles, bound %0d",
        turn_open_taken,
        StrayGap * TurnQueues
        ));
  finish_traffic(5000);
  count_strays();
  check(
      discarded[1] + discarded[2] + discarded[4] == stray_streamed && stray_streamed == stray_sent,
      $sformatf(
      "%0d strays, %0d streamed, %0d discarded",
      stray_sent,
      stray_streamed,
      discarded[1] + discarded[2] + discarded[4]
      ));
endtask

// Shortest and longest payload of each internal beat count with a head DW:
// one beat up to 36 bytes, then beat count b from 32b - 27 to 32b + 4 bytes
function automatic int head_len(input int beats, input bit longest);
  if (beats == 1) return longest ? 36 : 1;
  if (longest) return (32 * beats + 4 > 256) ? 256 : 32 * beats + 4;
  return 32 * beats - 27;
endfunction

// Packets with a head DW at both ends of every beat count from 1 to 8, each
// beside a packet of the same length without one, to a lane, a protocol and
// the control egress through stalls and gaps
task automatic test_head_beats();
  int seen[3][9];
  int egresses[3];
  egresses = '{1, N - 1, 0};
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 100);
  set_path(4, 11, N - 1, 21, 2, 1, 1'b0, 100);
  bubble_pct = 20;
  resp_lat_max = 3;
  ready_pct[3] = 70;
  drain_pct[1] = 60;
  drain_pct[N-1] = 40;
  drain_pct[0] = 80;
  for (int round = 0; round < 3; round++) begin
    for (int b = 1; b <= 8; b++) begin
      for (int k = 0; k < 2; k++) begin
        offer_form(3, 10, head_len(b, k), 1'b1);
        offer_form(3, 10, head_len(b, k), 1'b0);
        offer_form(4, 11, head_len(b, k), 1'b1);
        offer_form(4, 11, head_len(b, k), 1'b0);
        offer_form(2, 0, head_len(b, k), 1'b1);
        offer_form(2, 0, head_len(b, k), 1'b0);
      end
    end
    wait_cycles(400);
  end
  finish_traffic(5000);

  // every sent head-form packet had its beats checked at the sink
  foreach (pkts[uid]) begin
    if (pkts[uid].sent && pkts[uid].head) begin
      for (int k = 0; k < 3; k++) begin
        if (pkts[uid].egress == egresses[k]) seen[k][beats_of(pkts[uid].len, 1'b1)]++;
      end
    end
  end
  for (int k = 0; k < 3; k++) begin
    for (int b = 1; b <= 8; b++) begin
      check(
          seen[k][b] == 6, $sformatf(
          "egress %0d sent %0d head-form packets of %0d beats, wanted 6", egresses[k], seen[k][b], b
          ));
    end
  end
endtask

// The room reserved for a maximum packet is trimmed to the packet's beats
// from the grant's length and form. With a sink that never drains, an
// egress decides while it has room for 8 beats, so packets of b beats fill
// its buffer of C beats with floor((C - 8) / b) + 1 packets.
task automatic room_case(input int e, input int ing, input int qid, input int len, input bit head);
  int beats;
  int expected;
  int base;
  beats = beats_of(len, head);
  expected = (cap[e] - MaxIntBeats) / beats + 1;
  base = delivered[e];
  drain_pct[e] = 0;
  for (int k = 0; k < expected + 3; k++) offer_form(ing, qid, len, head);
  wait_cycles(400);
  check(delivered[e] - base == expected && occ[e] == expected * beats, $sformatf(
        "egress %0d, %0d bytes %s a head DW: %0d packets and %0d beats in a %0d-beat buffer, wanted %0d",
        e,
        len,
        head ? "with" : "without",
        delivered[e] - base,
        occ[e],
        cap[e],
        expected
        ));
  drain_pct[e] = 100;
  quiesce(3000);
endtask

task automatic test_room_head();
  int lens[6] = '{36, 37, 68, 69, 132, 256};
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 120);
  set_path(4, 11, N - 1, 21, 2, 1, 1'b0, 120);
  for (int k = 0; k < 6; k++) begin
    for (int f = 0; f < 2; f++) begin
      room_case(1, 3, 10, lens[k], f[0]);
      room_case(N - 1, 4, 11, lens[k], f[0]);
    end
  end
  finish_traffic(5000);
endtask

// A stray admitted in the cycle in which its path's change event is shown
// is flushed with the queue, but its enqueue event reaches the crossbar a
// cycle after the event, one cycle after the removal clears the stray
// count. Each round rewrites the stray path to a free flow in one event
// (a removal and a setup) with the stray's event lag cycles after it, and
// every packet the path queues afterwards must be sent.
task automatic test_stray_flush();
  set_path(3, 10, 1, 20, 2, 1, 1'b0, 8);
  for (int round = 0; round < 8; round++) begin
    path_entry_t old_entry;
    path_entry_t new_entry;
    int lag;
    int out_hop;
    int race_uid;
    int first;
    int sent;
    lag = round % 2;
    out_hop = 21 + round;
    set_path(4, 11, 1, 20, 2, 1, 1'b0, 8);
    wait_cycles(20);
    old_entry = ptab[4][11];
    new_entry = old_entry;
    new_entry.dw0.out_hopid = hopid_t'(out_hop);

    // The model enqueues an offer at the next edge, so an offer made just
    // after an edge shows its event in the cycle after that edge
    @(posedge clk);
    #1;
    if (lag == 0) offer_form(4, 11, 64, 1'b1);
    @(posedge clk);
    pe_valid[4] <= 1'b1;
    pe_hopid[4] <= hopid_t'(11);
    pe_old[4]   <= old_entry;
    pe_new[4]   <= new_entry;
    #1;
    if (lag == 1) offer_form(4, 11, 64, 1'b1);
    @(posedge clk);
    pe_valid[4] <= 1'b0;
    #1;

    // The buffer flushes the stray with the queue, and the path owns its
    // new flow from here on
    race_uid = next_uid - 1;
    check(bq[4][11].size() == 1 && bq[4][11][0] == race_uid && pkts[race_uid].stray, $sformatf(
          "round %0d: the stray before the rewrite was not queued", round));
    foreach (bq[4][11][k]) pkts[bq[4][11][k]].gone = 1'b1;
    bq[4][11].delete();
    ptab[4][11] = new_entry;
    owner_ing[1][out_hop] = 4;
    owner_hop[1][out_hop] = 11;
    credit[1][out_hop] += 8 - alloc[1][out_hop];
    alloc[1][out_hop] = 8;

    // Lookups see the new entry from the cycle after the event, and what
    // they pass is enqueued two cycles later
    wait_cycles(2);
    first = next_uid;
    for (int k = 0; k < 6; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles(300);
    sent = 0;
    for (int uid = first; uid < first + 6; uid++) begin
      if (pkts.exists(uid) && pkts[uid].sent) sent++;
    end
    check(sent == 6, $sformatf(
          "round %0d: stray event %0d cycles after the rewrite, %0d of 6 later packets sent", round,
          lag, sent));
    check(!pkts[race_uid].streamed, $sformatf("round %0d: the flushed stray was streamed", round));
    remove_path(4, 11);
    wait_cycles(20);
  end
  finish_traffic(5000);
endtask

// A request that the scheduler made before its path was moved to another
// egress waits at an ingress whose buffer is not ready. The move is one
// event (a removal and a setup), the buffer flushes the queue, and the
// moved path queues new packets before the buffer takes the old request.
// Every new packet must leave at the new egress, and every old request is
// refused and refunded. From round 4 on, three old requests wait, so the
// ingress's request queue holds two of them.
task automatic test_stale_request();
  for (int round = 0; round < 8; round++) begin
    path_entry_t e;
    int first;
    int sent;
    int waiting;
    waiting = (round < 4) ? 1 : 3;
    set_path(3, 10, 1, 20 + round, 2, 1, 1'b0, 4);
    ready_pct[3] = 0;
    wait_cycles(5);
    for (int k = 0; k < waiting; k++) offer(3, 10, 100);
    wait_cycles(30);
    check(debits[1][20+round] == waiting, $sformatf("round %0d: %0d debits before the move", round,
                                                    debits[1][20+round]));

    e = ptab[3][10];
    e.dw0.out_adapter = adp_field_t'(xbar_adapter(Build, 2));
    e.dw0.out_hopid = hopid_t'(40 + round);
    move_path(3, 10, e);
    wait_cycles(2);
    first = next_uid;
    for (int k = 0; k < 3; k++) offer(3, 10, 40);
    wait_cycles(4 + round);
    ready_pct[3] = 100;
    wait_cycles(300);
    sent = 0;
    for (int uid = first; uid < first + 3; uid++) begin
      if (pkts.exists(uid) && pkts[uid].sent) sent++;
    end
    check(sent == 3 && delivered_flow[2][40+round] == 3 && delivered_flow[1][40+round] == 0,
          $sformatf("round %0d: %0d of 3 packets of the moved path sent, %0d at the new egress, %0d at the old",
                    round, sent, delivered_flow[2][40+round], delivered_flow[1][40+round]));
    check(refunds[1][20+round] == waiting && delivered_flow[1][20+round] == 0, $sformatf(
          "round %0d: %0d of %0d old requests refunded", round, refunds[1][20+round], waiting));
    remove_path(3, 10);
    wait_cycles(20);
  end
  finish_traffic(2000);
endtask

// A stray take that waits at the ingress while the buffer is not ready,
// and whose path then moves to a free flow of another egress. The take was
// made before the move, so it must not discard a packet of the moved path.
task automatic test_stale_drain();
  for (int round = 0; round < 4; round++) begin
    path_entry_t e;
    int first;
    int sent;
    set_path(3, 10, 1, 20 + round, 2, 1, 1'b0, 4);
    set_path(4, 11, 1, 20 + round, 2, 1, 1'b0, 4);
    ready_pct[4] = 0;
    wait_cycles(5);
    offer(4, 11, 100);
    wait_cycles(30);

    e = ptab[4][11];
    e.dw0.out_adapter = adp_field_t'(xbar_adapter(Build, 2));
    e.dw0.out_hopid = hopid_t'(40 + round);
    move_path(4, 11, e);
    wait_cycles(2);
    first = next_uid;
    for (int k = 0; k < 3; k++) offer(4, 11, 40);
    wait_cycles(4 + round);
    ready_pct[4] = 100;
    wait_cycles(300);
    sent = 0;
    for (int uid = first; uid < first + 3; uid++) begin
      if (pkts.exists(uid) && pkts[uid].sent) sent++;
    end
    check(sent == 3 && delivered_flow[2][40+round] == 3, $sformatf(
          "round %0d: %0d of 3 packets of the moved path sent, %0d at the new egress", round, sent,
          delivered_flow[2][40+round]));
    remove_path(4, 11);
    remove_path(3, 10);
    wait_cycles(20);
  end
  finish_traffic(2000);
endtask

// A packet looked up on a path's old entry just before the event that moves
// it to a new Output HopID is admitted after the flush, so it is a stray of
// the old flow. A request the old flow made just before the move must not
// take it, because its stray count would then outlive it and discard a
// packet of the moved path. Each round puts the old flow's last enqueue
// event lag cycles before the move, so its request meets the move at every
// stage between the scheduler and the buffer.
task automatic test_stale_late();
  for (int round = 0; round < 10; round++) begin
    path_entry_t old_entry;
    path_entry_t new_entry;
    int lag;
    int old_hop;
    int new_hop;
    int early_uid;
    int late_uid;
    int first;
    int sent;
    lag = round % 5;
    old_hop = 20 + round;
    new_hop = 60 + round;
    set_path(4, 11, 1, old_hop, 2, 1, 1'b0, 8);
    wait_cycles(20);
    old_entry = ptab[4][11];
    new_entry = old_entry;
    new_entry.dw0.out_hopid = hopid_t'(new_hop);

    // An offer made just after an edge shows its event in the cycle after
    // the next edge
    @(posedge clk);
    #1;
    early_uid = next_uid;
    offer_form(4, 11, 64, 1'b1);
    repeat (lag) @(posedge clk);
    @(posedge clk);
    pe_valid[4] <= 1'b1;
    pe_hopid[4] <= hopid_t'(11);
    pe_old[4]   <= old_entry;
    pe_new[4]   <= new_entry;
    @(posedge clk);
    pe_valid[4] <= 1'b0;
    #1;

    // Everything admitted up to the event's cycle is flushed. The late
    // packet is still classified on the old entry, as a stray.
    foreach (bq[4][11][k]) pkts[bq[4][11][k]].gone = 1'b1;
    bq[4][11].delete();
    owner_ing[1][old_hop] = -1;
    late_uid = next_uid;
    offer_form(4, 11, 64, 1'b1);
    @(posedge clk);
    #1;
    check(bq[4][11].size() == 1 && bq[4][11][0] == late_uid && pkts[late_uid].stray,
          $sformatf("round %0d: the late packet was not queued as a stray", round));
    ptab[4][11] = new_entry;
    owner_ing[1][new_hop] = 4;
    owner_hop[1][new_hop] = 11;
    credit[1][new_hop] += 8 - alloc[1][new_hop];
    alloc[1][new_hop] = 8;

    wait_cycles(2);
    first = next_uid;
    for (int k = 0; k < 6; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles(300);
    sent = 0;
    for (int uid = first; uid < first + 6; uid++) begin
      if (pkts.exists(uid) && pkts[uid].sent) sent++;
    end
    check(sent == 6, $sformatf(
          "round %0d: old flow's event %0d cycles before the move, %0d of 6 later packets sent",
          round, lag, sent));
    check(!pkts[late_uid].sent, $sformatf("round %0d: the late stray was sent", round));
    check(pkts[early_uid].gone, $sformatf("round %0d: the early packet is still queued", round));
    remove_path(4, 11);
    wait_cycles(20);
  end
  finish_traffic(2000);
endtask

// One event that removes a path and sets it up again with a new output,
// which flushes its queue
task automatic move_path(input int ing, input int hop, input path_entry_t e);
  int old_egress;
  int old_hop;
  int egress;
  int out_hop;
  old_egress = port_of(int'(ptab[ing][hop].dw0.out_adapter));
  old_hop = int'(ptab[ing][hop].dw0.out_hopid);
  egress = port_of(int'(e.dw0.out_adapter));
  out_hop = int'(e.dw0.out_hopid);
  @(posedge clk);
  if (owns(ing, hop, old_egress, old_hop)) owner_ing[old_egress][old_hop] = -1;
  pe_valid[ing] <= 1'b1;
  pe_hopid[ing] <= hopid_t'(hop);
  pe_old[ing]   <= ptab[ing][hop];
  pe_new[ing]   <= e;
  ptab[ing][hop] = e;
  for (int k = 0; k < bq[ing][hop].size(); k++) pkts[bq[ing][hop][k]].gone = 1'b1;
  bq[ing][hop].delete();
  if (owner_ing[egress][out_hop] < 0) begin
    owner_ing[egress][out_hop] = ing;
    owner_hop[egress][out_hop] = hop;
  end
  if (is_lane(egress) && out_hop != 0) begin
    credit[egress][out_hop] += int'(e.dw0.credits) - alloc[egress][out_hop];
    alloc[egress][out_hop] = int'(e.dw0.credits);
  end
  @(posedge clk);
  pe_valid[ing] <= 1'b0;
endtask

// Stray drains seen at the dequeue ports. The request is logged in the
// cycle the buffer takes it, beside the egress of the path that its oldest
// stray was looked up on. Requests the buffer refuses for a removal are left
// out, and the model itself fails a request for an empty queue.
typedef struct {
  int cycle;
  int ing;
  int qid;
  int named;
} drain_t;

typedef struct {
  int cycle;
  int ing;
  int qid;
} arrival_t;

drain_t drain_log[$];
arrival_t arrival_log[$];
bit drain_watch;

// Sampled at the falling edge, so it sees what the model takes at the next
// rising edge, as the model's cycle count will then read
always @(negedge clk) begin
  if (drain_watch && !rst && !clear_q) begin
    for (int i = 0; i < N; i++) begin
      int qid;
      int uid;
      int named;
      bit detached;
      if (is_ctl(i)) continue;
      if (ev_valid[i]) arrival_log.push_back('{cycle + 1, i, int'(ev_in_hopid[i])});
      if (!(dq_req_valid[i] && dq_ready[i])) continue;
      qid = int'(dq_req_queue[i]);
      detached = (pe_valid[i] && path_removed(pe_old[i], pe_new[i]) && qid == int'(pe_hopid[i])) ||
          (detach_seen[i] && qid == detach_queue[i]);
      if (detached || !attached[i][qid] || bq[i][qid].size() == 0) continue;
      uid = bq[i][qid][0];
      if (!pkts[uid].stray) continue;
      named = port_of(int'(dq_req_egress[i]));
      drain_log.push_back('{cycle + 1, i, qid, named});
      check(named == pkts[uid].egress, $sformatf(
            "ingress %0d drain of queue %0d (stray %0d) names egress %0d, its path leads to %0d",
            i,
            qid,
            uid,
            named,
            pkts[uid].egress
            ));
    end
  end
end

// Stray queues of ingress 3 and the flows they name, owned by ingress 5
localparam int EgressQueues = 4;
localparam int EgressQueue[EgressQueues] = '{12, 15, 17, 19};
localparam int EgressPort[EgressQueues] = '{1, 2, 4, 5};
localparam int EgressHop[EgressQueues] = '{20, 30, 40, 50};
localparam int EgressOwner[EgressQueues] = '{10, 13, 16, 18};

function automatic bit is_egress_queue(input int ing, input int qid);
  if (ing == 4) return qid == 11;
  if (ing != 3) return 1'b0;
  foreach (EgressQueue[k]) if (EgressQueue[k] == qid) return 1'b1;
  return 1'b0;
endfunction

function automatic int drains_of(input int ing, input int qid, input int named, input int from);
  int count;
  count = 0;
  foreach (drain_log[k]) begin
    if (drain_log[k].cycle >= from && drain_log[k].ing == ing && drain_log[k].qid == qid &&
        (named < 0 || drain_log[k].named == named))
      count++;
  end
  return count;
endfunction

// Drains from the given cycle on whose queue changed since the drain before
function automatic int drain_turns(input int ing, input int from);
  int count;
  int last;
  count = 0;
  last  = -1;
  foreach (drain_log[k]) begin
    if (drain_log[k].cycle < from || drain_log[k].ing != ing) continue;
    if (last >= 0 && drain_log[k].qid != last) count++;
    last = drain_log[k].qid;
  end
  return count;
endfunction

// Drains from the given cycle on that were taken within a cycle of a stray
// of another queue of the same ingress arriving. The take is a cycle ahead
// of the request.
function automatic int drains_met(input int from);
  int count;
  count = 0;
  foreach (drain_log[k]) begin
    bit met;
    if (drain_log[k].cycle < from) continue;
    met = 1'b0;
    foreach (arrival_log[j]) begin
      arrival_t a;
      a = arrival_log[j];
      if (a.ing != drain_log[k].ing || a.qid == drain_log[k].qid) continue;
      if (!is_egress_queue(a.ing, a.qid)) continue;
      if (a.cycle >= drain_log[k].cycle - 2 && a.cycle <= drain_log[k].cycle) met = 1'b1;
    end
    count += met;
  end
  return count;
endfunction

// Waits until every stray from the given packet on has been streamed or
// flushed, then for its discard
task automatic wait_strays(input string phase, input int first, input int limit);
  int waited;
  bit left;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    left = 1'b0;
    foreach (pkts[uid]) begin
      if (uid >= first && pkts[uid].stray && !pkts[uid].streamed && !pkts[uid].gone) left = 1'b1;
    end
  end while (left && waited < limit);
  check(!left, $sformatf("%s: strays still queued after %0d cycles", phase, limit));
  wait_cycles(20);
endtask

// Every egress discarded exactly the strays of its own flows that were
// streamed since the given packet
task automatic check_discards(input string phase, input int base[N], input int first);
  int expected[N];
  expected = '{default: 0};
  foreach (pkts[uid]) begin
    if (uid >= first && pkts[uid].stray && pkts[uid].streamed) expected[pkts[uid].egress]++;
  end
  for (int e = 0; e < N; e++) begin
    check(discarded[e] - base[e] == expected[e], $sformatf(
          "%s: egress %0d discarded %0d strays, %0d of its flows were streamed",
          phase,
          e,
          discarded[e] - base[e],
          expected[e]
          ));
  end
endtask

// Stray queues of one ingress that lead to different egresses, drained in
// turn, and a stray queue whose path is removed and set up again on another
// egress. Every drain must name the egress of its own queue's path, and
// every egress discards exactly the strays of its own flows.
task automatic test_stray_egress();
  int base[N];
  int first;
  int start;
  int turns;
  int met;
  int offered[EgressQueues];
  int before_removal;
  int flushed;

  foreach (EgressQueue[k]) begin
    set_path(5, EgressOwner[k], EgressPort[k], EgressHop[k], 2, 1, 1'b0, 8);
    set_path(3, EgressQueue[k], EgressPort[k], EgressHop[k], 2, 1, 1'b0, 8);
  end
  drain_watch = 1'b1;
  wait_cycles(20);

  // Idle ingress: bursts over all four queues, one arrival a cycle, so the
  // drains rotate while earlier strays still stream
  base = discarded;
  first = next_uid;
  start = cycle;
  offered = '{default: 0};
  for (int round = 0; round < 8; round++) begin
    for (int j = 0; j < 3 + round % 3; j++) begin
      for (int k = 0; k < EgressQueues; k++) begin
        int pick;
        pick = (k + round + j) % EgressQueues;
        if (round % 2) pick = EgressQueues - 1 - pick;
        offer(3, EgressQueue[pick], (round % 4 == 3) ? 256 : $urandom_range(256, 1));
        offered[pick]++;
      end
    end
    wait_strays("turns", first, 2000);
  end
  turns = drain_turns(3, start);
  foreach (EgressQueue[k]) begin
    int drained;
    drained = drains_of(3, EgressQueue[k], EgressPort[k], start);
    check(drained == offered[k], $sformatf(
          "turns: queue %0d drained %0d times to egress %0d, %0d strays offered",
          EgressQueue[k],
          drained,
          EgressPort[k],
          offered[k]
          ));
  end
  check(turns >= 40, $sformatf("turns: only %0d drains changed queue", turns));
  check_discards("turns", base, first);
  $display("stray_egress: %0d drains over four queues, %0d changed queue", drain_log.size(), turns);

  // Idle ingress: a stray of one queue, then one of another queue a sweep
  // of cycles later, so the second arrives at every stage of the first
  // drain's take
  base  = discarded;
  first = next_uid;
  start = cycle;
  for (int gap = 0; gap < 12; gap++) begin
    for (int pair = 0; pair < EgressQueues; pair++) begin
      int lead;
      int follow;
      lead   = pair;
      follow = (pair + 1 + gap % 3) % EgressQueues;
      @(posedge clk);
      #1;
      offer(3, EgressQueue[lead], $urandom_range(256, 1));
      wait_cycles(gap);
      offer(3, EgressQueue[follow], $urandom_range(256, 1));
      if (gap % 2) offer(3, EgressQueue[lead], $urandom_range(64, 1));
      wait_strays("back to back", first, 500);
    end
  end
  met = drains_met(start);
  check(met >= 8, $sformatf("back to back: only %0d drains met a stray of another queue", met));
  check_discards("back to back", base, first);
  $display("stray_egress: %0d drains met an arrival on another queue", met);

  // A stray queue of ingress 4 is removed with strays in it and set up again
  // on another stray flow. The strays queued before the removal may only
  // have been drained to the old egress before it, and every later drain
  // names the new egress.
  set_path(4, 14, 6, 60, 2, 1, 1'b0, 8);
  before_removal = 0;
  flushed = 0;
  for (int round = 0; round < 9; round++) begin
    int old_k;
    int new_k;
    int mode;
    int moved;
    int old_first;
    int new_first;
    int old_drained;
    int old_left;
    int round_start;
    int after;
    int after_new;
    int before_old;
    path_entry_t e;
    old_k = round % EgressQueues;
    new_k = (round + 1 + round / EgressQueues) % EgressQueues;
    mode  = round % 3;
    base  = discarded;
    set_path(4, 11, EgressPort[old_k], EgressHop[old_k], 2, 1, 1'b0, 8);
    round_start = cycle;

    // Strays wait behind a stalled buffer, or behind a busy stream
    if (mode == 2) begin
      for (int k = 0; k < 24; k++) offer(4, 14, 256);
      wait_cycles(30);
    end else begin
      ready_pct[4] = 0;
    end
    old_first = next_uid;
    for (int k = 0; k < 4; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles(mode == 2 ? 40 : 20);

    // Removal and setup as two events, or as one. The model takes the event
    // two edges after the cycle noted here.
    @(posedge clk);
    #1;
    moved = cycle;
    if (mode == 1) begin
      e = ptab[4][11];
      e.dw0.out_adapter = adp_field_t'(xbar_adapter(Build, EgressPort[new_k]));
      e.dw0.out_hopid = hopid_t'(EgressHop[new_k]);
      move_path(4, 11, e);
    end else begin
      remove_path(4, 11);
      wait_cycles(3);
      ready_pct[4] = 100;
      wait_cycles(10);
      set_path(4, 11, EgressPort[new_k], EgressHop[new_k], 2, 1, 1'b0, 8);
    end

    // New strays, still behind the stall in the one-event case
    wait_cycles(2);
    new_first = next_uid;
    for (int k = 0; k < 3; k++) offer(4, 11, $urandom_range(256, 1));
    wait_cycles(6);
    ready_pct[4] = 100;
    wait_strays("removal", new_first, 1500);

    old_drained = 0;
    old_left = 0;
    foreach (pkts[uid]) begin
      if (uid < old_first || uid >= new_first || pkts[uid].ing != 4 || pkts[uid].qid != 11)
        continue;
      old_drained += pkts[uid].streamed;
      old_left += !pkts[uid].streamed && !pkts[uid].gone;
    end
    check(old_left == 0, $sformatf(
          "removal round %0d: %0d old strays left in the queue", round, old_left));
    if (mode == 2) before_removal += old_drained;
    flushed += 4 - old_drained;
    after = drains_of(4, 11, -1, moved + 2);
    after_new = drains_of(4, 11, EgressPort[new_k], moved + 2);
    before_old = drains_of(4, 11, EgressPort[old_k], round_start);
    check(after == 3 && after_new == 3, $sformatf(
          "removal round %0d: %0d drains after the removal, %0d to the new egress %0d, 3 strays",
          round,
          after,
          after_new,
          EgressPort[new_k]
          ));
    check(drains_of(4, 11, EgressPort[old_k], moved + 2) == 0, $sformatf(
          "removal round %0d: a drain to the old egress %0d after the removal",
          round,
          EgressPort[old_k]
          ));
    check(before_old == old_drained, $sformatf(
          "removal round %0d: %0d drains to the old egress, %0d old strays streamed",
          round,
          before_old,
          old_drained
          ));
    check(mode == 2 || old_drained == 0, $sformatf(
          "removal round %0d: %0d strays streamed behind a stalled buffer", round, old_drained));
    check_discards($sformatf("removal round %0d", round), base, old_first);
    remove_path(4, 11);
    wait_cycles(20);
  end
  $display("stray_egress: removals flushed %0d strays, %0d drained behind a busy stream first",
           flushed, before_removal);
  check(before_removal > 0 && flushed > 24, $sformatf(
        "removal: %0d strays drained before a removal, %0d flushed", before_removal, flushed));

  // Busy ingress: paths of its own keep ingress 3 at line rate, so strays
  // go ahead of the asks one in 33 cycles, in turn over the four queues,
  // some arriving as another queue's drain is taken
  set_path(3, 10, 1, 21, 2, 1, 1'b0, 16);
  set_path(3, 11, 6, 61, 2, 1, 1'b0, 16);
  set_path(3, 14, 2, 31, 2, 1, 1'b0, 16);
  feeder(3, 10, 8, 1'b1);
  feeder(3, 11, 8, 1'b1);
  feeder(3, 14, 8, 1'b1);
  wait_cycles(200);
  base = discarded;
  first = next_uid;
  start = cycle;
  offered = '{default: 0};
  for (int round = 0; round < 6; round++) begin
    int seen;
    for (int k = 0; k < 2 * EgressQueues; k++) begin
      offer(3, EgressQueue[(k+round)%EgressQueues], $urandom_range(256, 1));
      offered[(k+round)%EgressQueues]++;
      wait_cycles(round % 3);
    end

    // one more stray on the next queue as each drain is due
    seen = drain_log.size();
    for (int late = 0; late < 4; late++) begin
      int last_drain;
      int pick;
      int waited;
      waited = 0;
      while (drain_log.size() == seen && waited < 500) begin
        @(posedge clk);
        waited++;
      end
      check(drain_log.size() != seen, $sformatf("busy round %0d: no drain in 500 cycles", round));
      seen = drain_log.size();
      last_drain = drain_log[$].cycle;
      pick = (late + round) % EgressQueues;
      if (EgressQueue[pick] == drain_log[$].qid) pick = (pick + 1) % EgressQueues;
      while (cycle < last_drain + StrayGap - 5 + (late + round) % 6) @(posedge clk);
      #1;
      offer(3, EgressQueue[pick], $urandom_range(256, 1));
      offered[pick]++;
    end
    wait_strays("busy", first, 3000);
  end
  turns = drain_turns(3, start);
  met   = drains_met(start);
  foreach (EgressQueue[k]) begin
    int drained;
    drained = drains_of(3, EgressQueue[k], EgressPort[k], start);
    check(drained == offered[k], $sformatf(
          "busy: queue %0d drained %0d times to egress %0d, %0d strays offered",
          EgressQueue[k],
          drained,
          EgressPort[k],
          offered[k]
          ));
  end
  check(turns >= 30, $sformatf("busy: only %0d drains changed queue", turns));
  check_discards("busy", base, first);
  $display("stray_egress: busy ingress, %0d drains changed queue, %0d met an arrival", turns, met);

  finish_traffic(5000);
  count_strays();
  check(stray_streamed == drain_log.size(), $sformatf(
        "%0d strays streamed, %0d drains logged", stray_streamed, drain_log.size()));
endtask

task automatic run_test(input string name);
  stop_feed = 1'b0;
  case (name)
    "weights": test_weights();
    "weights_lost": test_weights_lost();
    "weight_groups": test_weight_groups();
    "priority": test_priority();
    "ese_shared": test_ese_shared();
    "last_credit": test_last_credit();
    "contention": test_contention();
    "removal": test_removal();
    "b2b64": test_b2b64();
    "perm64": test_permutation(1'b1);
    "perm_mix": test_permutation(1'b0);
    "discard": test_discard();
    "hold": test_hold();
    "ese_change": test_ese_change();
    "rr_grant": test_rr_grant();
    "stray": test_stray();
    "stray_refuse": test_stray_refuse();
    "stray_event": test_stray_event();
    "stray_load": test_stray_load();
    "takeover": test_takeover();
    "stray_turns": test_stray_turns();
    "stray_flush": test_stray_flush();
    "stale_request": test_stale_request();
    "stale_drain": test_stale_drain();
    "stale_late": test_stale_late();
    "stray_egress": test_stray_egress();
    "random": test_random(10000);
    "latency": test_latency();
    "clear": test_flush(1'b0);
    "reset": test_flush(1'b1);
    "room_clear": test_room_clear();
    "head_beats": test_head_beats();
    "room_head": test_room_head();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
