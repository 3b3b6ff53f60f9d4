// Path table testbench: three tables (lane, HIA and USB3 adapters of the host
// build) take the same configuration traffic and lookups, and a model in the
// testbench predicts every read, lookup and path change event.
module tb_path_tab;

  import hu_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned NumDut = 3;
  localparam int unsigned DutAdp[NumDut] = '{1, 5, 6};
  localparam int unsigned Watchdog = 200000;
  // A write issued in cycle t reaches lookups made from cycle t + 3, the
  // cycle after its event, and a walk clear of cycle t from cycle t + 2. A
  // clear driven in cycle t empties the table for lookups from cycle t + 2.
  localparam int unsigned WriteLookupLag = 3;
  localparam int unsigned WalkLookupLag = 2;
  localparam int unsigned ClearLag = 2;
  // Counting the cycle of remove_all as 0, the walk clears Valid of HopID h
  // at the end of cycle h + 1 and its event comes in cycle h + 3. ready_next
  // is low in cycles 1 to 128.
  localparam int unsigned WalkEventLag = 3;
  localparam int unsigned WalkBound = 128;

  logic none_valid_of[NumDut];
  logic ready_of[NumDut];
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic remove_all = 1'b0;

  always #5 clk = ~clk;

  hu_lookup_if lookup[NumDut] ();
  hu_ptcfg_if cfg[NumDut] ();
  hu_pathev_if ev[NumDut] ();

  for (genvar d = 0; d < NumDut; d++) begin : g_dut
    hu_path_tab #(
        .Build(BuildHost),
        .Adp  (DutAdp[d])
    ) u_dut (
        .clk       (clk),
        .rst       (rst),
        .clear     (clear),
        .lookup    (lookup[d]),
        .cfg       (cfg[d]),
        .ev        (ev[d]),
        .remove_all(remove_all),
        .none_valid(none_valid_of[d])
    );
  end

  // Shared stimulus
  logic              look_req = 1'b0;
  hopid_t            look_hopid = '0;
  logic              wr_valid = 1'b0;
  hopid_t            wr_hopid = '0;
  logic        [1:0] wr_mask = '0;
  path_entry_t       wr_entry = '0;
  logic              rd_valid = 1'b0;
  hopid_t            rd_hopid = '0;

  for (genvar d = 0; d < NumDut; d++) begin : g_drive
    assign lookup[d].req   = look_req;
    assign lookup[d].hopid = look_hopid;
    assign cfg[d].wr_valid = wr_valid;
    assign cfg[d].wr_hopid = wr_hopid;
    assign cfg[d].wr_mask  = wr_mask;
    assign cfg[d].wr_entry = wr_entry;
    assign cfg[d].rd_valid = rd_valid;
    assign cfg[d].rd_hopid = rd_hopid;
  end

  // Outputs gathered per table
  logic        out_look_valid[NumDut];
  path_entry_t out_look_entry[NumDut];
  logic        out_rd_valid  [NumDut];
  path_entry_t out_rd_entry  [NumDut];
  logic        out_ev_valid  [NumDut];
  hopid_t      out_ev_hopid  [NumDut];
  path_entry_t out_ev_old    [NumDut];
  path_entry_t out_ev_new    [NumDut];

  for (genvar d = 0; d < NumDut; d++) begin : g_out
    assign out_look_valid[d] = lookup[d].valid;
    assign out_look_entry[d] = lookup[d].entry;
    assign out_rd_valid[d] = cfg[d].rd_resp_valid;
    assign out_rd_entry[d] = cfg[d].rd_entry;
    assign out_ev_valid[d] = ev[d].valid;
    assign out_ev_hopid[d] = ev[d].hopid;
    assign out_ev_old[d] = ev[d].old_entry;
    assign out_ev_new[d] = ev[d].new_entry;
    assign ready_of[d] = cfg[d].ready_next;
  end

  // Model of the specification
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  // Versions of an entry, each with the first cycle a lookup sees it
  typedef struct {
    int unsigned time_;
    path_entry_t entry;
  } version_t;

  typedef struct {
    hopid_t      hopid;
    path_entry_t old_entry;
    path_entry_t new_entry;
    int unsigned due;
  } event_t;

  path_entry_t model    [NumDut][NumHopIds];
  version_t    history  [NumDut][NumHopIds] [$];
  event_t      expect_ev[NumDut][        $];

  typedef struct {
    int unsigned due;
    hopid_t      hopid;
    path_entry_t entry[NumDut];
  } read_t;

  read_t expect_rd[$];

  typedef struct {
    int unsigned due;
    hopid_t      hopid;
    int unsigned asked;
  } look_t;

  // Unplug walk of the model, from the cycle of remove_all
  bit          walking = 1'b0;
  int unsigned walk_start;
  int unsigned walk_events;

  // Configuration accesses wait for ready_next of the cycle before
  bit          ready_last = 1'b1;
  bit          access_ok = 1'b1;
  int unsigned held_cycles;

  typedef struct {
    bit          write;
    hopid_t      hopid;
    logic [1:0]  mask;
    path_entry_t entry;
  } access_t;

  access_t pending[$];

  look_t expect_look[$];

  // Adapter kinds of the host build, from the adapter table
  function automatic bit is_hia(int unsigned adp);
    return adp == 5;
  endfunction

  function automatic bit is_usb3(int unsigned adp);
    return adp == 6 || adp == 7;
  endfunction

  function automatic logic [2:0] model_priority(int unsigned in_adp, int unsigned out_adp);
    if (is_hia(in_adp) || is_hia(out_adp)) return 3'd5;
    if (is_usb3(in_adp) || is_usb3(out_adp)) return 3'd4;
    return 3'd2;
  endfunction

  // Only the fields of the section 5 table are kept
  function automatic path_entry_t model_clean(int unsigned d, path_entry_t raw);
    path_entry_t e;
    logic [63:0] bits;
    bits = raw;
    bits &= {32'h8CFF_F00F, 32'h01FF_F87F};
    e = bits;
    e.dw1.priority_ = model_priority(DutAdp[d], int'(e.dw0.out_adapter));
    return e;
  endfunction

  function automatic path_entry_t model_default(int unsigned d);
    return model_clean(d, '0);
  endfunction

  function automatic path_entry_t model_control();
    path_entry_t e;
    e = '0;
    e.dw1.valid = 1'b1;
    e.dw1.priority_ = 3'd7;
    return e;
  endfunction

  task automatic model_reset(int unsigned lag);
    for (int d = 0; d < NumDut; d++) begin
      for (int h = 0; h < NumHopIds; h++) begin
        model[d][h] = (h == 0) ? model_control() : model_default(d);
        history[d][h].push_back('{cycle + lag, model[d][h]});
      end
    end
  endtask

  task automatic model_write(hopid_t h, logic [1:0] mask, path_entry_t data);
    for (int d = 0; d < NumDut; d++) begin
      path_entry_t old_e;
      path_entry_t new_e;
      if (h == 0) continue;
      old_e = model[d][h];
      new_e = old_e;
      if (mask[0]) new_e.dw0 = data.dw0;
      if (mask[1]) new_e.dw1 = data.dw1;
      new_e = model_clean(d, new_e);
      if (new_e != old_e && (old_e.dw1.valid || new_e.dw1.valid)) begin
        expect_ev[d].push_back('{h, old_e, new_e, 0});
      end
      model[d][h] = new_e;
      history[d][h].push_back('{cycle + WriteLookupLag, new_e});
    end
  endtask

  // Drivers, one call per cycle at the falling edge
  task automatic idle_inputs();
    look_req = 1'b0;
    wr_valid = 1'b0;
    rd_valid = 1'b0;
    remove_all = 1'b0;
    clear = 1'b0;
  endtask

  task automatic do_write(hopid_t h, logic [1:0] mask, path_entry_t data);
    wr_valid = 1'b1;
    wr_hopid = h;
    wr_mask  = mask;
    wr_entry = data;
    model_write(h, mask, data);
  endtask

  task automatic do_read(hopid_t h);
    read_t r;
    rd_valid = 1'b1;
    rd_hopid = h;
    r.due = cycle + 2;
    r.hopid = h;
    for (int d = 0; d < NumDut; d++) r.entry[d] = model[d][h];
    expect_rd.push_back(r);
  endtask

  task automatic do_lookup(hopid_t h);
    look_req   = 1'b1;
    look_hopid = h;
    expect_look.push_back('{cycle + 1, h, cycle});
  endtask

  // The version a lookup made in cycle asked must see
  function automatic path_entry_t lookup_expect(int unsigned d, hopid_t h, int unsigned asked);
    for (int i = history[d][h].size() - 1; i >= 0; i--) begin
      if (history[d][h][i].time_ <= asked) return history[d][h][i].entry;
    end
    return model_default(d);
  endfunction

  // Output checks, at the falling edge before new inputs
  task automatic check_outputs();
    for (int d = 0; d < NumDut; d++) begin
      if (out_ev_valid[d]) begin
        checks++;
        if (expect_ev[d].size() == 0) begin
          $error("table %0d: unexpected event on HopID %0d", d, out_ev_hopid[d]);
          errors++;
        end else begin
          event_t e;
          e = expect_ev[d].pop_front();
          if (e.due != 0 && e.due != cycle) begin
            $error("table %0d: walk event of HopID %0d in cycle %0d after remove_all, expected %0d",
                   d, e.hopid, cycle - walk_start, e.due - walk_start);
            errors++;
          end
          if (e.hopid != out_ev_hopid[d] || e.old_entry != out_ev_old[d] ||
              e.new_entry != out_ev_new[d]) begin
            $error("table %0d: event HopID %0d old %h new %h, expected HopID %0d old %h new %h", d,
                   out_ev_hopid[d], out_ev_old[d], out_ev_new[d], e.hopid, e.old_entry,
                   e.new_entry);
            errors++;
          end
        end
      end
    end

    if (expect_rd.size() != 0 && expect_rd[0].due == cycle) begin
      read_t r;
      r = expect_rd.pop_front();
      for (int d = 0; d < NumDut; d++) begin
        checks++;
        if (!out_rd_valid[d] || out_rd_entry[d] != r.entry[d]) begin
          $error("table %0d: read of HopID %0d gave valid %0b entry %h, expected %h", d, r.hopid,
                 out_rd_valid[d], out_rd_entry[d], r.entry[d]);
          errors++;
        end
      end
    end else begin
      for (int d = 0; d < NumDut; d++) begin
        if (out_rd_valid[d]) begin
          $error("table %0d: read response with no read", d);
          errors++;
        end
      end
    end

    if (expect_look.size() != 0 && expect_look[0].due == cycle) begin
      look_t l;
      l = expect_look.pop_front();
      for (int d = 0; d < NumDut; d++) begin
        path_entry_t want;
        checks++;
        want = lookup_expect(d, l.hopid, l.asked);
        if (!out_look_valid[d] || out_look_entry[d] != want) begin
          $error("table %0d: lookup of HopID %0d in cycle %0d gave valid %0b entry %h, expected %h",
                 d, l.hopid, l.asked, out_look_valid[d], out_look_entry[d], want);
          errors++;
        end
      end
    end else begin
      for (int d = 0; d < NumDut; d++) begin
        if (out_look_valid[d]) begin
          $error("table %0d: lookup result with no request", d);
          errors++;
        end
      end
    end
  endtask

  // The walk of the model: HopID h loses Valid in cycle h + 1 after
  // remove_all, and ready_next is low in cycles 1 to 128
  task automatic walk_model();
    int unsigned age;
    if (!walking) return;
    age = cycle - walk_start;
    checks++;
    if (age >= 2 && age <= WalkBound + 1 && access_ok) begin
      $error("ready_next high in cycle %0d after remove_all", age - 1);
      errors++;
    end
    if (age >= 2 && age <= WalkBound) begin
      hopid_t h;
      h = hopid_t'(age - 1);
      for (int d = 0; d < NumDut; d++) begin
        if (model[d][h].dw1.valid) begin
          path_entry_t n;
          n = model[d][h];
          n.dw1.valid = 1'b0;
          expect_ev[d].push_back('{h, model[d][h], n, cycle + 2});
          model[d][h] = n;
          history[d][h].push_back('{cycle + WalkLookupLag, n});
          walk_events++;
        end
      end
    end
    if (age == WalkBound + 2) begin
      if (!access_ok) begin
        $error("ready_next still low in cycle %0d after remove_all", age - 1);
        errors++;
      end
      walking = 1'b0;
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    access_ok  = ready_last;
    ready_last = 1'b1;
    for (int d = 0; d < NumDut; d++) ready_last &= ready_of[d];
    check_outputs();
    idle_inputs();
    walk_model();
  endtask

  task automatic start_walk();
    remove_all  = 1'b1;
    walking     = 1'b1;
    walk_start  = cycle;
    walk_events = 0;
  endtask

  // Issue the oldest waiting access if the table lets it in this cycle
  task automatic issue_pending();
    access_t a;
    if (!access_ok) begin
      if (pending.size() != 0) held_cycles++;
      return;
    end
    if (pending.size() == 0) return;
    a = pending.pop_front();
    if (a.write) do_write(a.hopid, a.mask, a.entry);
    else do_read(a.hopid);
  endtask

  task automatic drain_pending();
    while (pending.size() != 0) begin
      step();
      issue_pending();
    end
  endtask

  task automatic settle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // none_valid against the model, once the table is quiet
  task automatic check_none_valid(string where);
    for (int d = 0; d < NumDut; d++) begin
      bit any_valid;
      any_valid = 1'b0;
      for (int h = 1; h < NumHopIds; h++) any_valid |= model[d][h].dw1.valid;
      checks++;
      if (none_valid_of[d] !== !any_valid) begin
        $error("table %0d: none_valid %0b %s, model has %s valid path", d, none_valid_of[d], where,
               any_valid ? "a" : "no");
        errors++;
      end
    end
  endtask

  function automatic path_entry_t random_entry();
    path_entry_t e;
    e = {$urandom, $urandom};
    e.dw0.out_adapter = adp_field_t'($urandom_range(0, 9));
    return e;
  endfunction

  function automatic hopid_t random_hopid(int unsigned spread);
    return hopid_t'($urandom_range(0, spread));
  endfunction

  // Directed cases
  task automatic directed();
    path_entry_t e;
    path_entry_t f;

    // Defaults and entry 0
    for (int h = 0; h < 4; h++) begin
      step();
      do_read(hopid_t'(h));
      do_lookup(hopid_t'(h));
    end
    step();
    do_write('0, 2'b11, random_entry());
    step();
    do_read('0);
    settle(3);

    // Two-DW write, then lookups every cycle while it lands
    e = random_entry();
    e.dw1.valid = 1'b1;
    e.dw0.out_adapter = 6'd3;
    step();
    do_write(7'd10, 2'b11, e);
    do_lookup(7'd10);
    for (int i = 0; i < 4; i++) begin
      step();
      do_lookup(7'd10);
    end
    step();
    do_read(7'd10);

    // One-DW writes back to back on one entry, with lookups and a read after
    f = random_entry();
    step();
    do_write(7'd10, 2'b01, f);
    do_lookup(7'd10);
    f = random_entry();
    f.dw1.valid = 1'b1;
    step();
    do_write(7'd10, 2'b10, f);
    do_lookup(7'd10);
    step();
    do_read(7'd10);
    do_lookup(7'd10);
    f = random_entry();
    step();
    do_write(7'd10, 2'b01, f);
    step();
    do_write(7'd10, 2'b01, f);
    step();
    do_write(7'd10, 2'b10, e);
    step();
    do_read(7'd10);
    settle(3);

    // Weight, ESE and ISE changes of a valid entry raise events
    e = model[0][10];
    e.dw1.weight = e.dw1.weight + 4'd1;
    step();
    do_write(7'd10, 2'b10, e);
    e.dw1.ese = ~e.dw1.ese;
    step();
    do_write(7'd10, 2'b10, e);
    e.dw1.ise = ~e.dw1.ise;
    step();
    do_write(7'd10, 2'b10, e);
    step();
    do_write(7'd10, 2'b10, e);

    // Priority follows the Output Adapter
    for (int a = 0; a < 9; a++) begin
      e = model[0][20];
      e.dw0.out_adapter = adp_field_t'(a);
      step();
      do_write(7'd20, 2'b01, e);
      step();
      do_read(7'd20);
    end

    // Invalid entries changing stay silent, and removal raises one event
    e = random_entry();
    e.dw1.valid = 1'b0;
    step();
    do_write(7'd30, 2'b11, e);
    e.dw1.weight = ~e.dw1.weight;
    step();
    do_write(7'd30, 2'b11, e);
    e = model[0][10];
    e.dw1.valid = 1'b0;
    step();
    do_write(7'd10, 2'b10, e);
    settle(4);
    check_none_valid("after the directed writes");
  endtask

  // Every third entry or so made valid, one write per cycle
  task automatic fill_table(int unsigned one_in);
    path_entry_t e;
    for (int h = 1; h < NumHopIds; h++) begin
      if ($urandom_range(0, one_in - 1) == 0) begin
        e = random_entry();
        e.dw1.valid = 1'b1;
        step();
        do_write(hopid_t'(h), 2'b11, e);
      end
    end
    settle(4);
  endtask

  task automatic check_walk_done(string where);
    checks++;
    if (walking) begin
      $error("walk model still running %s", where);
      errors++;
    end
    check_none_valid(where);
  endtask

  // Unplug walk: every valid entry loses Valid with one event, in order
  task automatic unplug();
    fill_table(3);
    check_none_valid("before the unplug");
    step();
    start_walk();
    settle(WalkBound + 4);
    check_walk_done("after the unplug walk");
    for (int h = 0; h < NumHopIds; h++) begin
      step();
      do_read(hopid_t'(h));
    end
    settle(4);
  endtask

  // Unplug walk under a stream of configuration accesses to the same table,
  // reads or writes, one offered every cycle, with lookups beside them. The
  // accesses wait while ready_next says so, and the walk keeps its bound.
  task automatic unplug_under_stream(bit writes, bit with_lookups, int unsigned lead,
                                     int unsigned total);
    fill_table(2);
    check_none_valid("before the unplug under a stream");
    held_cycles = 0;
    for (int i = 0; i < total; i++) begin
      access_t a;
      a.write = writes;
      a.hopid = hopid_t'($urandom_range(1, 127));
      a.mask = 2'($urandom_range(1, 3));
      a.entry = random_entry();
      a.entry.dw1.valid = ($urandom_range(0, 1) == 0);
      pending.push_back(a);
    end
    for (int i = 0; i < lead; i++) begin
      step();
      issue_pending();
      if (with_lookups && $urandom_range(0, 1) == 0) do_lookup(random_hopid(127));
    end
    step();
    issue_pending();
    start_walk();
    while (pending.size() != 0) begin
      step();
      issue_pending();
      if (with_lookups && $urandom_range(0, 1) == 0) do_lookup(random_hopid(127));
    end
    settle(WalkBound + 4);
    checks++;
    if (walking || held_cycles < WalkBound) begin
      $error("the stream was held for %0d cycles, expected at least %0d", held_cycles, WalkBound);
      errors++;
    end
    check_none_valid("after the unplug under a stream");
    for (int h = 0; h < NumHopIds; h++) begin
      step();
      do_read(hopid_t'(h));
    end
    settle(4);
  endtask

  // A second remove_all in the middle of a walk starts it again from HopID 1
  task automatic unplug_restart();
    fill_table(2);
    step();
    start_walk();
    settle(40);
    step();
    start_walk();
    settle(WalkBound + 4);
    check_walk_done("after a restarted walk");
  endtask

  // Upstream loss: everything returns to its default at once, silently
  task automatic flush_all();
    path_entry_t e;
    for (int i = 0; i < 20; i++) begin
      e = random_entry();
      step();
      do_write(random_hopid(40), 2'b11, e);
    end
    settle(3);
    step();
    clear = 1'b1;
    model_reset(ClearLag);
    settle(2);
    check_none_valid("after clear");
    for (int h = 0; h < 48; h++) begin
      step();
      do_read(hopid_t'(h));
      do_lookup(hopid_t'(h));
    end
    settle(4);
  endtask

  // Random traffic over a few HopIDs so writes collide
  task automatic random_traffic(int unsigned cycles, int unsigned spread);
    for (int i = 0; i < cycles; i++) begin
      int unsigned pick;
      step();
      pick = $urandom_range(0, 9);
      if (pick < 4) begin
        logic [1:0] mask;
        mask = 2'($urandom_range(1, 3));
        do_write(random_hopid(spread), mask, random_entry());
      end else if (pick < 7) begin
        do_read(random_hopid(spread));
      end
      if ($urandom_range(0, 3) != 0) do_lookup(random_hopid(spread));
    end
    settle(4);
    check_none_valid("after random traffic");
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    idle_inputs();
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst   = 1'b0;
    cycle = 0;
    model_reset(0);
    check_none_valid("after reset");

    if (mode == "directed") begin
      directed();
    end else if (mode == "unplug") begin
      unplug();
      random_traffic(500, 20);
      unplug();
    end else if (mode == "unplug_reads") begin
      unplug_under_stream(1'b0, 1'b0, 5, 200);
      random_traffic(300, 20);
      unplug_under_stream(1'b0, 1'b1, 5, 200);
    end else if (mode == "unplug_writes") begin
      unplug_under_stream(1'b1, 1'b0, 10, 300);
      random_traffic(300, 20);
      unplug_under_stream(1'b1, 1'b1, 0, 300);
      unplug_restart();
      random_traffic(300, 127);
    end else if (mode == "clear") begin
      flush_all();
      random_traffic(300, 10);
    end else begin
      random_traffic(5000, 6);
      random_traffic(5000, 127);
    end

    for (int d = 0; d < NumDut; d++) begin
      if (expect_ev[d].size() != 0) begin
        $error("table %0d: %0d expected events never came, first on HopID %0d", d,
               expect_ev[d].size(), expect_ev[d][0].hopid);
        errors++;
      end
    end
    if (checks > 0 && errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED checks=%0d errors=%0d", checks, errors);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $fatal(1, "watchdog: no end after %0d cycles", Watchdog);
  end

endmodule
