// Unit testbench of the control unit
`timescale 1ns / 1ps

module hu_ctl_tb
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost
);

  localparam bit IsDevice = (Build == BuildDevice);
  localparam int UpAdp = IsDevice ? 1 : 5;
  localparam int RoomBeats = 16;
  localparam int CfgLatency = 3;
  localparam int WatchdogCycles = 2000000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic upstream_loss = 1'b0;
  rtr_ctl_t rtr;
  logic [NumAdp-1:0] adp_up;
  logic idle;

  hu_egr_if egr ();
  hu_enq_if enq ();
  hu_cret_if cret ();
  hu_cfg_if cfg ();
  hu_notify_if notify[NumPorts] ();
  hu_cnt_if cnt ();

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  hu_ctl #(
      .Build(Build)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .egr          (egr),
      .enq          (enq),
      .cret         (cret),
      .cfg          (cfg),
      .notify       (notify),
      .rtr          (rtr),
      .adp_up       (adp_up),
      .upstream_loss(upstream_loss),
      .cnt          (cnt),
      .idle         (idle)
  );

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic expect_true(input bit cond, input string text);
    checks++;
    if (!cond) fail(text);
  endtask

  //--------------------------------------------------------------------------
  // CRC-32C, bitwise from its parameters: reflected in and out, so each byte
  // enters least significant bit first and the register shifts right

  function automatic bit [31:0] reverse32(input bit [31:0] value);
    bit [31:0] r;
    for (int i = 0; i < 32; i++) r[i] = value[31-i];
    return r;
  endfunction

  function automatic bit [31:0] crc_bytes(input byte unsigned data[$]);
    bit [31:0] poly = reverse32(32'h1EDC_6F41);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[n]) begin
      crc ^= 32'(data[n]);
      for (int i = 0; i < 8; i++) crc = crc[0] ? ((crc >> 1) ^ poly) : (crc >> 1);
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  function automatic bit [31:0] crc_dws(input bit [31:0] dws[$]);
    byte unsigned data[$];
    foreach (dws[i]) begin
      data.push_back(dws[i][31:24]);
      data.push_back(dws[i][23:16]);
      data.push_back(dws[i][15:8]);
      data.push_back(dws[i][7:0]);
    end
    return crc_bytes(data);
  endfunction

  //--------------------------------------------------------------------------
  // Packets

  typedef struct {
    int pdf;
    int in_adp;
    int out_adp;
    bit [31:0] dws[$];
  } pkt_t;

  function automatic void seal(ref bit [31:0] dws[$]);
    dws.push_back(crc_dws(dws));
  endfunction

  function automatic bit [31:0] make_dw3(input int space, input int adp, input int addr,
                                         input int size, input int seq);
    return (32'(seq & 3) << 27) | (32'(space & 3) << 25) | (32'(adp & 63) << 19) |
        (32'(size & 63) << 13) | 32'(addr & 13'h1FFF);
  endfunction

  function automatic pkt_t make_req(input int pdf, input bit [55:0] route, input bit [31:0] dw3,
                                    input bit [31:0] data[$]);
    pkt_t p;
    p.pdf = pdf;
    p.in_adp = UpAdp;
    p.out_adp = 0;
    p.dws.push_back({8'h00, route[55:32]});
    p.dws.push_back(route[31:0]);
    p.dws.push_back(dw3);
    foreach (data[i]) p.dws.push_back(data[i]);
    seal(p.dws);
    return p;
  endfunction

  function automatic bit [55:0] own_route();
    return rtr.topo_id;
  endfunction

  //--------------------------------------------------------------------------
  // Crossbar side: beats into egr within counted room, packets out of enq

  int room = RoomBeats;
  int unsigned ready_percent = 100;
  pkt_t out_q[$];
  int unsigned out_cycle[$];
  bit mix_mode = 0;
  pkt_t notif_q[$];
  int unsigned ctl_count = 0;

  // As at the crossbar, a room return in the clear cycle is not counted,
  // because the room is counted afresh then. The crossbar acts on its own
  // registered copy of the clear, in the same cycle as the unit.
  logic xbar_clear = 1'b0;

  always @(posedge clk) xbar_clear <= clear;

  always @(posedge clk) begin
    if (!rst && !xbar_clear && egr.room_ret) begin
      room++;
      if (room > RoomBeats) fail("room returned beyond the buffer size");
    end
    if (!rst && cnt.err_inc[ErrCtl]) ctl_count++;
    if (!rst && (cnt.err_inc & ~(8'h1 << ErrCtl)) != 0) fail("control unit counts other errors");
    if (!rst && cnt.set_valid) fail("control unit drives a counter set");
    if (!rst && enq.valid && idle) fail("idle with a packet on the output");
  end

  // One process drives the crossbar side, one beat per cycle within room
  typedef struct {
    beat_t data;
    bit sop;
    bit eop;
    pkt_desc_t desc;
  } beat_item_t;

  beat_item_t beat_q[$];
  bit release_pending = 0;

  always @(posedge clk) begin
    if ((!rst || release_pending) && beat_q.size() > 0 && room > 0) begin
      beat_item_t item;
      item = beat_q.pop_front();
      egr.valid <= 1'b1;
      egr.sop   <= item.sop;
      egr.eop   <= item.eop;
      egr.data  <= item.data;
      egr.desc  <= item.desc;
      room--;
    end else begin
      egr.valid <= 1'b0;
      egr.sop   <= 1'b0;
      egr.eop   <= 1'b0;
    end
  end

  // Queue a packet; returns while at most one packet waits, so packets can
  // follow each other without a gap. head_pct percent of the packets go in
  // head form, with DW 0 in the descriptor and the beats from DW 1 on.
  int unsigned head_pct = 0;
  int unsigned head_sent = 0;

  task automatic send(input pkt_t p, input bit flip = 0, input int flip_bit = 0);
    int len = 4 * p.dws.size();
    int beats;
    int first;
    bit head_form;
    pkt_desc_t desc;
    head_form = (p.dws.size() > 0) && ($urandom_range(99) < head_pct);
    first = head_form ? 1 : 0;
    beats = head_form ? int'(pkt_beats(len_t'(len), 1'b1)) : (len + 31) / 32;
    if (flip) p.dws[flip_bit/32][flip_bit%32] ^= 1'b1;
    desc = '0;
    desc.pdf = 4'(p.pdf);
    desc.len = len_t'(len);
    desc.in_adp = adp_t'(p.in_adp);
    desc.head_valid = head_form;
    desc.head = head_form ? p.dws[0] : '0;
    if (head_form) head_sent++;
    for (int b = 0; b < beats; b++) begin
      beat_item_t item;
      item.data = '0;
      for (int j = 0; j < 8; j++) begin
        if (first + 8 * b + j < p.dws.size()) item.data[32*j+:32] = p.dws[first+8*b+j];
      end
      item.sop  = (b == 0);
      item.eop  = (b == beats - 1);
      item.desc = (b == 0) ? desc : pkt_desc_t'('0);
      beat_q.push_back(item);
    end
    while (beat_q.size() > 8) @(posedge clk);
  endtask

  // Store stand-in: a packet's cell is freed a few cycles after its last
  // beat, unless its destination is held. Cells are counted per destination
  // against the shares of the interface specification (six for the upstream
  // adapter, five for each down port).
  localparam int FreeDelay = 4;

  bit [7:0] free_hold = '0;
  int cells_used[8];
  int free_adp[$];
  int unsigned free_cycle[$];

  function automatic int store_share(input int adp);
    if (adp == UpAdp) return 6;
    if (IsDevice ? (adp inside {3, 5}) : (adp inside {1, 3})) return 5;
    return 0;
  endfunction

  always @(posedge clk) begin
    cret.deq_valid <= 1'b0;
    cret.deq_hopid <= '0;
    if (rst || xbar_clear) begin
      foreach (cells_used[a]) cells_used[a] = 0;
      free_adp.delete();
      free_cycle.delete();
    end else begin
      for (int i = 0; i < free_adp.size(); i++) begin
        if (!free_hold[free_adp[i]] && free_cycle[i] <= cycle) begin
          cret.deq_valid <= 1'b1;
          cret.deq_hopid <= hopid_t'(free_adp[i]);
          cells_used[free_adp[i]]--;
          free_adp.delete(i);
          free_cycle.delete(i);
          break;
        end
      end
      if (enq.valid && enq.ready && enq.sop) begin
        cells_used[enq.desc.out_adp]++;
        if (cells_used[enq.desc.out_adp] > store_share(int'(enq.desc.out_adp)))
          fail($sformatf("adapter %0d holds more cells than its share", enq.desc.out_adp));
      end
      if (enq.valid && enq.ready && enq.eop) begin
        free_adp.push_back(int'(enq.desc.out_adp));
        free_cycle.push_back(cycle + FreeDelay);
      end
    end
  end

  // Output sink with random backpressure
  pkt_t cur_out;
  int   cur_beats;
  int   cur_len;

  always @(posedge clk) begin
    enq.ready <= !rst && ($urandom_range(1, 100) <= ready_percent);
  end

  always @(posedge clk) begin
    if (!rst && enq.valid && enq.ready) begin
      if (enq.sop) begin
        cur_out.pdf = enq.desc.pdf;
        cur_out.in_adp = enq.desc.in_adp;
        cur_out.out_adp = enq.desc.out_adp;
        cur_out.dws.delete();
        cur_beats = 0;
        cur_len   = int'(enq.desc.len);
        if (enq.desc.out_hopid != 0 || enq.desc.suppid != 0)
          fail("output descriptor not on HopID 0");
      end
      for (int j = 0; j < 8; j++) begin
        if (cur_beats * 8 + j < cur_len / 4) cur_out.dws.push_back(enq.data[32*j+:32]);
      end
      cur_beats++;
      if (enq.poison) fail("control unit poisons a packet");
      if (enq.eop) begin
        if (cur_beats != (cur_len + 31) / 32) fail("output beats do not match Length");
        if (mix_mode && cur_out.in_adp == 0 && cur_out.pdf inside {3, 5}) begin
          notif_q.push_back(cur_out);
        end else begin
          out_q.push_back(cur_out);
          out_cycle.push_back(cycle);
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Configuration unit stand-in: in-order answers three cycles later, an
  // occasional stall, a word store, and an error past each space's end

  bit [31:0] cfg_mem[int];
  int unsigned cfg_writes = 0;
  int unsigned cfg_stall_percent = 10;
  bit cfg_fault = 0;
  int cfg_fault_addr = 0;
  logic resp_pipe_valid[CfgLatency];
  logic resp_pipe_err[CfgLatency];
  logic [31:0] resp_pipe_data[CfgLatency];

  function automatic int space_size(input int space, input int a);
    if (space == 2) return 16;
    if (a > (IsDevice ? 9 : 8)) return 0;
    if (space == 3) return 40;
    if (space == 0) begin
      if (a == 0 || a == 2 || a == 4) return 0;
      if (IsDevice && a == 6) return 0;
      return 256;
    end
    if (a inside {1, 2, 3, 4}) return 12;
    if (IsDevice && a inside {5, 6}) return 12;
    if (a >= 7 || (!IsDevice && a == 6)) return 10;
    return 8;
  endfunction

  function automatic int cfg_key(input int space, input int adp, input int addr);
    return (space << 20) | (adp << 14) | addr;
  endfunction

  function automatic bit [31:0] cfg_word(input int space, input int adp, input int addr);
    int key = cfg_key(space, adp, addr);
    if (cfg_mem.exists(key)) return cfg_mem[key];
    return {8'(space), 8'(adp), 16'(addr)} ^ 32'hA5A5_0000;
  endfunction

  always @(posedge clk) begin
    cfg.req_ready <= !rst && ($urandom_range(1, 100) > cfg_stall_percent);
  end

  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < CfgLatency; i++) resp_pipe_valid[i] <= 1'b0;
      cfg.resp_valid <= 1'b0;
    end else begin
      logic v;
      logic e;
      logic [31:0] d;
      int sp;
      int ad;
      int addr;
      v = cfg.req_valid && cfg.req_ready;
      sp = int'(cfg.req_space);
      ad = int'(cfg.req_adp);
      addr = int'(cfg.req_addr);
      e = (addr >= space_size(sp, ad)) || (cfg_fault && addr == cfg_fault_addr);
      d = 32'h0;
      if (v && !e) begin
        if (cfg.req_write) begin
          cfg_mem[cfg_key(sp, ad, addr)] = cfg.req_wdata;
          cfg_writes++;
        end else begin
          d = cfg_word(sp, ad, addr);
        end
      end
      resp_pipe_valid[0] <= v;
      resp_pipe_err[0]   <= e;
      resp_pipe_data[0]  <= d;
      for (int i = 1; i < CfgLatency; i++) begin
        resp_pipe_valid[i] <= resp_pipe_valid[i-1];
        resp_pipe_err[i]   <= resp_pipe_err[i-1];
        resp_pipe_data[i]  <= resp_pipe_data[i-1];
      end
      cfg.resp_valid <= resp_pipe_valid[CfgLatency-1];
      cfg.resp_err   <= resp_pipe_err[CfgLatency-1];
      cfg.resp_rdata <= resp_pipe_data[CfgLatency-1];
    end
  end

  //--------------------------------------------------------------------------
  // Link units

  logic nt_valid[NumPorts];
  logic nt_hotplug[NumPorts];
  logic nt_unplug[NumPorts];
  adp_field_t nt_adapter[NumPorts];
  int unsigned nt_taken[NumPorts];
  logic nt_ready[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_nt
    assign notify[p].valid = nt_valid[p];
    assign notify[p].hotplug = nt_hotplug[p];
    assign notify[p].unplug = nt_unplug[p];
    assign notify[p].adapter = nt_adapter[p];
    assign notify[p].code = EvErrConn;
    assign nt_ready[p] = notify[p].ready;
    always @(posedge clk) begin
      if (!rst && notify[p].valid && notify[p].ready) nt_taken[p]++;
    end
  end

  task automatic hot_plug(input int port, input bit unplug);
    nt_valid[port]   <= 1'b1;
    nt_hotplug[port] <= 1'b1;
    nt_unplug[port]  <= unplug;
    nt_adapter[port] <= adp_field_t'(2 * port + 1);
    do @(posedge clk); while (!nt_ready[port]);
    nt_valid[port] <= 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Expected outcomes

  function automatic pkt_t response(input pkt_t req, input int n_data);
    pkt_t r;
    req_dw3_t dw3 = req_dw3_t'(req.dws[2]);
    r.pdf = req.pdf;
    r.in_adp = 0;
    r.out_adp = UpAdp;
    r.dws.push_back({8'h00, own_route() [55:32]});
    r.dws.push_back(own_route() [31:0]);
    r.dws.push_back(req.dws[2]);
    for (int i = 0; i < n_data; i++)
    r.dws.push_back(cfg_word(int'(dw3.cs), int'(dw3.adapter), int'(dw3.addr) + i));
    seal(r.dws);
    return r;
  endfunction

  function automatic pkt_t notification(input int code, input int adp, input int seq);
    pkt_t r;
    r.pdf = 3;
    r.in_adp = 0;
    r.out_adp = UpAdp;
    r.dws.push_back({8'h00, own_route() [55:32]});
    r.dws.push_back(own_route() [31:0]);
    r.dws.push_back((32'(seq & 3) << 30) | (32'(adp & 63) << 8) | 32'(code & 255));
    seal(r.dws);
    return r;
  endfunction

  function automatic pkt_t hot_plug_event(input int adp, input bit unplug, input int seq);
    pkt_t r;
    r.pdf = 5;
    r.in_adp = 0;
    r.out_adp = UpAdp;
    r.dws.push_back({8'h00, own_route() [55:32]});
    r.dws.push_back(own_route() [31:0]);
    r.dws.push_back((32'(unplug) << 31) | (32'(seq & 3) << 29) | 32'(adp & 63));
    seal(r.dws);
    return r;
  endfunction

  function automatic string show(input pkt_t p);
    string s;
    s = $sformatf("pdf %0d in %0d out %0d [", p.pdf, p.in_adp, p.out_adp);
    foreach (p.dws[i]) s = {s, $sformatf(" %08h", p.dws[i])};
    return {s, " ]"};
  endfunction

  function automatic bit same(input pkt_t a, input pkt_t b);
    if (a.pdf != b.pdf || a.in_adp != b.in_adp || a.out_adp != b.out_adp) return 0;
    if (a.dws.size() != b.dws.size()) return 0;
    foreach (a.dws[i]) if (a.dws[i] != b.dws[i]) return 0;
    return 1;
  endfunction

  task automatic settle(input int cycles = 200);
    repeat (cycles) @(posedge clk);
  endtask

  // Compare everything that came out since the last call
  task automatic expect_out(input pkt_t exp[$], input string what);
    checks++;
    if (out_q.size() != exp.size()) begin
      fail($sformatf("%s: %0d packets out, expected %0d", what, out_q.size(), exp.size()));
      foreach (out_q[i]) $display("  got      %s", show(out_q[i]));
      foreach (exp[i]) $display("  expected %s", show(exp[i]));
    end else begin
      foreach (exp[i]) begin
        checks++;
        if (!same(out_q[i], exp[i])) begin
          fail($sformatf("%s: packet %0d differs", what, i));
          $display("  got      %s", show(out_q[i]));
          $display("  expected %s", show(exp[i]));
        end
      end
    end
    out_q.delete();
    out_cycle.delete();
  endtask

  task automatic expect_count(input int unsigned count0, input int unsigned added,
                              input string what);
    expect_true(ctl_count == count0 + added, $sformatf(
                "%s: Ctl count rose by %0d, expected %0d", what, ctl_count - count0, added));
  endtask

  //--------------------------------------------------------------------------
  // Setup

  task automatic do_reset();
    rst <= 1'b1;
    beat_q.delete();
    for (int p = 0; p < NumPorts; p++) nt_valid[p] <= 1'b0;
    repeat (2) @(posedge clk);
    #1 expect_true(idle, "not idle in reset");
    @(posedge clk);
    rst <= 1'b0;
    room = RoomBeats;
    @(posedge clk);
  endtask

  task automatic enumerate(input bit [55:0] topo, input int depth);
    rtr.topo_id = topo;
    rtr.depth = 3'(depth);
    rtr.topo_valid = 1'b1;
  endtask

  //--------------------------------------------------------------------------
  // Tests

  task automatic test_crc();
    pkt_t p;
    pkt_t exp[$];
    bit [31:0] data[$];
    byte unsigned text[$];
    bit [31:0] example[$];
    bit [31:0] none[$];
    int unsigned count0;

    // The model against the published check values
    string digits = "123456789";
    for (int i = 0; i < digits.len(); i++) text.push_back(byte'(digits[i]));
    expect_true(crc_bytes(text) == 32'hE306_9283, "CRC-32C check value");
    example = '{32'h0, 32'h0, 32'h0400_2000};
    expect_true(crc_dws(example) == 32'h2FC9_67AC, "Read Request example CRC");
    example = '{32'h0, 32'h1, 32'h0C00_4001};
    expect_true(crc_dws(example) == 32'h936B_CDE3, "second Read Request example CRC");

    // Good requests of every length are answered
    for (int size = 1; size <= 60; size++) begin
      data.delete();
      for (int i = 0; i < size; i++) data.push_back($urandom());
      p = make_req(CtlWrite, 56'h0, make_dw3(CsPath, 1, 2 * size, size, size), data);
      send(p);
      settle(120);
      exp.delete();
      exp.push_back(response(p, 0));
      expect_out(exp, $sformatf("write of %0d DWs", size));
      p = make_req(CtlRead, 56'h0, make_dw3(CsPath, 1, 2 * size, size, size + 1), none);
      send(p);
      settle(120);
      exp.delete();
      exp.push_back(response(p, size));
      expect_out(exp, $sformatf("read of %0d DWs", size));
    end

    // Any single-bit fault is dropped silently and counted
    for (int n = 0; n < 300; n++) begin
      int size = $urandom_range(1, 60);
      int unsigned writes = cfg_writes;
      data.delete();
      for (int i = 0; i < size; i++) data.push_back($urandom());
      p = make_req(CtlWrite, 56'h0, make_dw3(CsPath, 3, 0, size, n), data);
      count0 = ctl_count;
      send(p, 1, $urandom_range(0, 32 * p.dws.size() - 1));
      settle(100);
      exp.delete();
      expect_out(exp, "single-bit fault");
      expect_count(count0, 1, "single-bit fault");
      expect_true(cfg_writes == writes, "a corrupted write was executed");
    end

    // Back-to-back traffic with faults mixed in, under backpressure
    ready_percent = 40;
    exp.delete();
    count0 = ctl_count;
    for (int n = 0; n < 200; n++) begin
      int size = $urandom_range(1, 60);
      bit bad = ($urandom_range(0, 3) == 0);
      if ($urandom_range(0, 1) == 0) begin
        p = make_req(CtlRead, 56'h0, make_dw3(CsPath, 1, $urandom_range(0, 256 - size), size, n),
                     none);
        if (!bad) exp.push_back(response(p, size));
      end else begin
        p.pdf = CtlRead;
        p.in_adp = (UpAdp == 1) ? 3 : 1;
        p.out_adp = UpAdp;
        p.dws.delete();
        for (int i = 0; i < size + 3; i++) p.dws.push_back($urandom());
        seal(p.dws);
        if (!bad) exp.push_back(p);
      end
      send(p, bad, $urandom_range(0, 32 * p.dws.size() - 1));
      if (bad) count0++;
    end
    settle(3000);
    ready_percent = 100;
    expect_out(exp, "back-to-back traffic");
    expect_count(count0, 0, "back-to-back traffic");
    expect_true(room == RoomBeats, "room not all returned");
    expect_true(idle, "not idle after back-to-back traffic");
  endtask

  task automatic test_route();
    pkt_t p;
    pkt_t f;
    pkt_t exp[$];
    bit [31:0] none[$];
    int unsigned count0;
    int downs[$];
    int other_types[$] = '{6, 7, 8, 5, 9, 15};
    bit [55:0] topo = 56'h00_0000_0000_0301;  // this router at depth 2: level 1 adapter 1, level 2 adapter 3
    for (int a = 1; a < 8; a++) begin
      if (a inside {1, 3} || (IsDevice && a == 5)) if (a != UpAdp) downs.push_back(a);
    end

    // TopologyID Valid clear: every downward packet is local
    rtr.topo_valid = 1'b0;
    p = make_req(CtlRead, 56'h12_3456_789A_BCDE, make_dw3(CsRouter, 0, 0, 2, 1), none);
    send(p);
    settle();
    exp.push_back(response(p, 2));
    expect_out(exp, "TopologyID Valid clear");

    enumerate(topo, 2);

    // Local: levels 1..Depth match, higher levels zero
    exp.delete();
    p = make_req(CtlRead, topo, make_dw3(CsRouter, 0, 1, 1, 2), none);
    send(p);
    settle();
    exp.push_back(response(p, 1));
    expect_out(exp, "local request");

    // Down to each downstream Lane 0 adapter whose link is up
    foreach (downs[i]) begin
      bit [55:0] r = topo | (56'(downs[i]) << 16);
      adp_up = '1;
      exp.delete();
      p = make_req(CtlWrite, r, make_dw3(CsRouter, 0, 2, 1, 3), '{32'h1234_5678});
      send(p);
      settle();
      f = p;
      f.out_adp = downs[i];
      exp.push_back(f);
      expect_out(exp, $sformatf("down to adapter %0d", downs[i]));

      // The same port down: EvErrConn
      count0 = ctl_count;
      adp_up = ~(NumAdp'(1) << downs[i]);
      exp.delete();
      send(p);
      settle();
      exp.push_back(notification(EvErrConn, downs[i], 0));
      expect_out(exp, "port down");
      expect_count(count0, 1, "port down");
      acknowledge(0, 0);
      settle(50);
      exp.delete();
      expect_out(exp, "acknowledged");
      seq_reset();
    end
    adp_up = '1;

    // Bytes that name no downstream Lane 0 adapter: EvErrAdp
    for (int t = 0; t < 256; t += ((t < 12) ? 1 : 37)) begin
      bit [55:0] r = topo | (56'(t) << 16);
      if (t inside {downs}) continue;
      if (t == 0) continue;  // byte 3 zero is this router itself
      count0 = ctl_count;
      exp.delete();
      p = make_req(CtlRead, r, make_dw3(CsRouter, 0, 0, 1, 0), none);
      send(p);
      settle();
      exp.push_back(notification(EvErrAdp, t, 0));
      expect_out(exp, $sformatf("route byte %0d", t));
      expect_count(count0, 1, "bad route byte");
      acknowledge(0, 0);
      settle(50);
      seq_reset();
      out_q.delete();
    end

    // Levels 1..Depth are not compared when forwarding down
    exp.delete();
    p = make_req(
        CtlRead,
        56'h00_0000_00FF_FFFF & {32'h0, 8'(downs[0]), 16'hEEEE},
        make_dw3(
            CsRouter, 0, 0, 1, 0
        ),
        none
    );
    send(p);
    settle();
    f = p;
    f.out_adp = downs[0];
    exp.push_back(f);
    expect_out(exp, "down with other upper levels");

    // A nonzero byte above Depth+1 with a matching prefix still goes down
    exp.delete();
    p = make_req(CtlRead, topo | (56'(downs[0]) << 16) | (56'h7 << 24),
                 make_dw3(CsRouter, 0, 0, 1, 0), none);
    send(p);
    settle();
    f = p;
    f.out_adp = downs[0];
    exp.push_back(f);
    expect_out(exp, "deeper route");

    // Depth 7: nothing below
    enumerate(56'h01_0101_0101_0101, 7);
    count0 = ctl_count;
    exp.delete();
    p = make_req(CtlRead, 56'h01_0101_0101_0102, make_dw3(CsRouter, 0, 0, 1, 0), none);
    send(p);
    settle();
    exp.push_back(notification(EvErrAdp, 0, 0));
    expect_out(exp, "depth 7");
    acknowledge(0, 0);
    settle(50);
    seq_reset();
    out_q.delete();
    exp.delete();
    p = make_req(CtlRead, 56'h01_0101_0101_0101, make_dw3(CsRouter, 0, 0, 1, 0), none);
    send(p);
    settle();
    exp.push_back(response(p, 1));
    expect_out(exp, "depth 7 local");

    // From any other adapter: up, unchanged, whatever the route
    enumerate(topo, 2);
    for (int a = 1; a < 8; a++) begin
      if (a == UpAdp) continue;
      for (int pdf = 1; pdf <= 8; pdf++) begin
        exp.delete();
        p = make_req(pdf, topo, make_dw3(CsRouter, 0, 0, 1, 0), '{32'hDEAD_BEEF});
        p.in_adp = a;
        send(p);
        settle(60);
        f = p;
        f.out_adp = UpAdp;
        exp.push_back(f);
        expect_out(exp, $sformatf("up from adapter %0d", a));
      end
    end

    // Local packets of other types are dropped and counted
    foreach (other_types[i]) begin
      int pdf = other_types[i];
      count0 = ctl_count;
      exp.delete();
      p = make_req(pdf, topo, 32'h0, none);
      send(p);
      settle(60);
      expect_out(exp, $sformatf("local type %0d", pdf));
      expect_count(count0, 1, "local packet of another type");
      // Not local: forwarded down
      p = make_req(pdf, topo | (56'(downs[0]) << 16), 32'h0, none);
      send(p);
      settle(60);
      f = p;
      f.out_adp = downs[0];
      exp.push_back(f);
      expect_out(exp, $sformatf("type %0d down", pdf));
    end

    // A local Notification with another code
    count0 = ctl_count;
    exp.delete();
    p = make_req(CtlNotif, topo, 32'h0000_0002, none);
    send(p);
    settle(60);
    expect_out(exp, "local notification");
    expect_count(count0, 1, "local notification");

    // Too short, or not whole DWs
    count0 = ctl_count;
    p.pdf = CtlRead;
    p.in_adp = UpAdp;
    p.dws = '{topo[31:0]};
    seal(p.dws);
    send(p);
    settle(60);
    expect_out(exp, "8-byte packet");
    expect_count(count0, 1, "8-byte packet");

    // A payload that fits the head DW alone
    count0 = ctl_count;
    p.dws  = '{topo[31:0]};
    send(p);
    settle(60);
    expect_out(exp, "4-byte packet");
    expect_count(count0, 1, "4-byte packet");
  endtask

  // Acknowledgements from the CM
  int ack_seq_hint = 0;

  task automatic acknowledge(input bit hotplug, input int seq);
    pkt_t a;
    bit [31:0] none[$];
    if (hotplug) a = make_req(CtlNotif, own_route(), (32'(seq) << 30) | 32'(EvHotPlugAck), none);
    else a = make_req(CtlNotifAck, own_route(), 32'(seq) << 30, none);
    send(a);
  endtask

  // Return the notification sequence number to 0 through upstream loss
  task automatic seq_reset();
    upstream_loss <= 1'b1;
    @(posedge clk);
    upstream_loss <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_request();
    pkt_t p;
    pkt_t exp[$];
    bit [31:0] data[$];
    bit [31:0] none[$];
    int unsigned count0;
    int unsigned writes;
    int bad_sizes[$] = '{0, 61, 63};
    rtr.topo_valid = 1'b0;
    rtr.topo_id = 56'h00_0000_0000_0000;

    // Every space of every adapter, first and last DW
    for (int space = 0; space < 4; space++) begin
      for (int a = 0; a < 10; a++) begin
        int size = space_size(space, a);
        for (int n = 1; n <= 60; n += 59) begin
          exp.delete();
          count0 = ctl_count;
          p = make_req(CtlRead, 56'h0, make_dw3(space, a, (size > n) ? size - n : 0, n, 0), none);
          send(p);
          settle(150);
          if (n <= size) exp.push_back(response(p, n));
          else exp.push_back(notification(EvErrAddr, a, 0));
          expect_out(exp, $sformatf("read space %0d adapter %0d size %0d", space, a, n));
          if (n > size) begin
            expect_count(count0, 1, "read past the end");
            seq_reset();
          end
        end
      end
    end

    // A 60-DW read that crosses the end of the TMU capability and the space
    exp.delete();
    p = make_req(CtlRead, 56'h0, make_dw3(CsRouter, 0, 8, 60, 1), none);
    send(p);
    settle(150);
    exp.push_back(notification(EvErrAddr, 0, 0));
    expect_out(exp, "60-DW read from the TMU capability");
    seq_reset();

    // A 60-DW path read crossing capabilities inside the space
    exp.delete();
    p = make_req(CtlRead, 56'h0, make_dw3(CsPath, 1, 196, 60, 1), none);
    send(p);
    settle(150);
    exp.push_back(response(p, 60));
    expect_out(exp, "60-DW read to the end of the path space");

    // Size and Length faults
    foreach (bad_sizes[i]) begin
      int size = bad_sizes[i];
      exp.delete();
      writes = cfg_writes;
      p = make_req(CtlRead, 56'h0, make_dw3(CsPath, 1, 0, size, 1), none);
      send(p);
      settle(100);
      exp.push_back(notification(EvErrLen, 1, 0));
      expect_out(exp, $sformatf("read size %0d", size));
      seq_reset();
    end
    exp.delete();
    data = '{1, 2, 3};
    writes = cfg_writes;
    p = make_req(CtlWrite, 56'h0, make_dw3(CsPath, 1, 0, 4, 1), data);
    send(p);
    settle(100);
    exp.push_back(notification(EvErrLen, 1, 0));
    expect_out(exp, "write shorter than its Size");
    expect_true(cfg_writes == writes, "a write with a wrong Length was executed");
    seq_reset();
    exp.delete();
    p = make_req(CtlRead, 56'h0, make_dw3(CsPath, 1, 0, 2, 1), '{32'h0});
    send(p);
    settle(100);
    exp.push_back(notification(EvErrLen, 1, 0));
    expect_out(exp, "read request with a data DW");
    seq_reset();

    // A write past the end is refused whole
    exp.delete();
    writes = cfg_writes;
    data = '{1, 2, 3, 4};
    p = make_req(CtlWrite, 56'h0, make_dw3(CsRouter, 0, 14, 4, 1), data);
    send(p);
    settle(100);
    exp.push_back(notification(EvErrAddr, 0, 0));
    expect_out(exp, "write past the end");
    expect_true(cfg_writes == writes, "a write past the end was executed");
    seq_reset();

    // The configuration unit refuses a word the control unit thought valid:
    // the request is answered with EvErrAddr instead of a response
    cfg_fault = 1;
    cfg_fault_addr = 7;
    foreach (bad_sizes[i]) begin
      exp.delete();
      data = '{1, 2, 3, 4, 5, 6};
      if (i == 0) p = make_req(CtlRead, 56'h0, make_dw3(CsPath, 1, 4, 6, 2), none);
      else p = make_req(CtlWrite, 56'h0, make_dw3(CsPath, 1, 4, 6, 2), data);
      send(p);
      settle(100);
      exp.push_back(notification(EvErrAddr, 1, 0));
      expect_out(exp, "refused word");
      seq_reset();
    end
    cfg_fault = 0;

    // Writes change exactly the named words
    for (int n = 0; n < 40; n++) begin
      int space = $urandom_range(0, 3);
      int a = $urandom_range(0, 7);
      int size = space_size(space, a);
      int count;
      int addr;
      if (size == 0) continue;
      count = $urandom_range(1, (size < 60) ? size : 60);
      addr  = $urandom_range(0, size - count);
      data.delete();
      for (int i = 0; i < count; i++) data.push_back($urandom());
      exp.delete();
      p = make_req(CtlWrite, 56'h0, make_dw3(space, a, addr, count, n), data);
      send(p);
      settle(150);
      exp.push_back(response(p, 0));
      expect_out(exp, "write");
      for (int i = 0; i < count; i++)
      expect_true(cfg_word(space, a, addr + i) == data[i], "written word");
      p = make_req(CtlRead, 56'h0, make_dw3(space, a, addr, count, n + 1), none);
      send(p);
      settle(150);
      exp.delete();
      exp.push_back(response(p, count));
      expect_out(exp, "read back");
    end
  endtask

  task automatic test_dup();
    pkt_t p;
    pkt_t w;
    pkt_t exp[$];
    bit [31:0] none[$];
    int unsigned writes;
    rtr.topo_valid = 1'b0;

    // A write, then the identical retry: answered again, not written
    w = make_req(CtlWrite, 56'h0, make_dw3(CsRouter, 0, 14, 1, 2), '{32'h1111_1111});
    send(w);
    settle(100);
    writes = cfg_writes;
    cfg_mem[cfg_key(2, 0, 14)] = 32'h7777_7777;
    send(w);
    settle(100);
    exp = '{response(w, 0), response(w, 0)};
    expect_out(exp, "retried write");
    expect_true(cfg_writes == writes, "retried write was executed");
    expect_true(cfg_word(2, 0, 14) == 32'h7777_7777, "retried write changed the register");

    // Same sequence number, other data: a new request
    w = make_req(CtlWrite, 56'h0, make_dw3(CsRouter, 0, 14, 1, 2), '{32'h2222_2222});
    writes = cfg_writes;
    send(w);
    settle(100);
    expect_true(cfg_writes == writes + 1, "new write with a repeated sequence number skipped");
    expect_true(cfg_word(2, 0, 14) == 32'h2222_2222,
                "new write with a repeated sequence number lost");
    out_q.delete();

    // Write, three reads, then the same register with the same sequence
    // number and new data: a new request, executed
    w = make_req(CtlWrite, 56'h0, make_dw3(CsRouter, 0, 14, 1, 0), '{32'hAAAA_0000});
    send(w);
    for (int s = 1; s <= 3; s++) begin
      p = make_req(CtlRead, 56'h0, make_dw3(CsRouter, 0, 14, 1, s), none);
      send(p);
    end
    w = make_req(CtlWrite, 56'h0, make_dw3(CsRouter, 0, 14, 1, 0), '{32'hBBBB_0000});
    settle(100);
    writes = cfg_writes;
    send(w);
    settle(200);
    expect_true(cfg_writes == writes + 1, "write after wrap not executed");
    expect_true(cfg_word(2, 0, 14) == 32'hBBBB_0000, "write after wrap lost");
    out_q.delete();

    // After a read the retry of the write count0 it is executed again
    w = make_req(CtlWrite, 56'h0, make_dw3(CsRouter, 0, 14, 1, 1), '{32'hCCCC_0000});
    send(w);
    p = make_req(CtlRead, 56'h0, make_dw3(CsRouter, 0, 14, 1, 2), none);
    send(p);
    settle(100);
    writes = cfg_writes;
    send(w);
    settle(100);
    expect_true(cfg_writes == writes + 1, "write after a read not executed");

    // An error answer clears the record
    send(w);
    settle(100);
    expect_true(cfg_writes == writes + 1, "retry executed");
    p = make_req(CtlRead, 56'h0, make_dw3(CsRouter, 0, 15, 2, 3), none);
    send(p);
    settle(100);
    send(w);
    settle(100);
    expect_true(cfg_writes == writes + 2, "write after an error answer not executed");
    out_q.delete();
    seq_reset();

    // Upstream loss clears the record
    send(w);
    settle(100);
    writes = cfg_writes;
    seq_reset();
    send(w);
    settle(100);
    expect_true(cfg_writes == writes + 1, "write after upstream loss not executed");
    out_q.delete();
  endtask

  // Measure the gap between copies of one event
  task automatic expect_copy(input pkt_t exp, input int unsigned gap, input string what);
    pkt_t e[$];
    int unsigned start = cycle;
    while (out_q.size() == 0 && cycle < start + gap + 40) @(posedge clk);
    e.push_back(exp);
    checks++;
    if (out_q.size() == 0) begin
      fail($sformatf("%s: no copy within %0d cycles", what, gap + 40));
    end else begin
      int unsigned at = out_cycle[0];
      if (gap != 0 && (at < start + gap - 8 || at > start + gap + 8))
        fail($sformatf("%s: copy after %0d cycles, expected about %0d", what, at - start, gap));
      expect_out(e, what);
    end
  endtask

  // A Hot Plug Event offered in the first cycle after reset is taken at once
  // and sent
  task automatic test_first();
    pkt_t exp[$];
    rtr.topo_valid = 1'b1;
    rtr.topo_id = 56'h00_0000_0000_0003;
    rtr.depth = 3'd1;
    rtr.notif_timeout = 8'd2;
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    room = RoomBeats;
    nt_valid[0]   <= 1'b1;
    nt_hotplug[0] <= 1'b1;
    nt_unplug[0]  <= 1'b0;
    nt_adapter[0] <= adp_field_t'(1);
    @(posedge clk);
    expect_true(nt_ready[0], "Hot Plug Event not taken in the first cycle after reset");
    nt_valid[0] <= 1'b0;
    expect_copy(hot_plug_event(1, 0, 0), 0, "event taken in the first cycle after reset");
    acknowledge(1, 0);
    settle(2 * 256 + 100);
    expect_out(exp, "event taken in the first cycle after reset, acknowledged");
  endtask

  // A reset of one cycle while a Hot Plug Event waits for its acknowledgement
  // drops the event and restarts the sequence numbers
  task automatic test_reset_one();
    pkt_t exp[$];
    rtr.topo_valid = 1'b1;
    rtr.topo_id = 56'h00_0000_0000_0003;
    rtr.depth = 3'd1;
    rtr.notif_timeout = 8'd2;

    hot_plug(0, 0);
    expect_copy(hot_plug_event(1, 0, 0), 0, "first event");
    acknowledge(1, 0);
    settle(30);
    hot_plug(1, 0);
    expect_copy(hot_plug_event(3, 0, 1), 0, "second event");

    rst <= 1'b1;
    beat_q.delete();
    @(posedge clk);
    rst <= 1'b0;
    room = RoomBeats;
    settle(2 * 256 + 100);
    expect_out(exp, "outstanding event dropped by a reset of one cycle");

    hot_plug(0, 1);
    expect_copy(hot_plug_event(1, 1, 0), 0, "sequence restarts after a reset of one cycle");
    acknowledge(1, 0);
    settle(2 * 256 + 100);
    expect_out(exp, "event after the reset acknowledged");
  endtask

  task automatic test_notif();
    pkt_t exp[$];
    int timeout = 2;
    int gap = timeout * 256;
    int unsigned last;
    rtr.topo_valid = 1'b1;
    rtr.topo_id = 56'h00_0000_0000_0003;
    rtr.depth = 3'd1;
    rtr.notif_timeout = 8'(timeout);

    // A Hot Plug Event is sent and retransmitted until acknowledged
    hot_plug(0, 0);
    expect_copy(hot_plug_event(1, 0, 0), 0, "hot plug event");
    expect_copy(hot_plug_event(1, 0, 0), gap, "first retransmission");
    expect_copy(hot_plug_event(1, 0, 0), gap, "second retransmission");

    // Wrong kind and wrong sequence number are ignored
    acknowledge(0, 0);
    acknowledge(1, 1);
    expect_copy(hot_plug_event(1, 0, 0), gap, "after wrong acknowledgements");

    // The right one retires it
    acknowledge(1, 0);
    settle(gap + 100);
    exp.delete();
    expect_out(exp, "acknowledged hot plug event");

    // Next event: sequence 1; the first copy's acknowledgement is lost
    hot_plug(1, 1);
    expect_copy(hot_plug_event(3, 1, 1), 0, "unplug event");
    expect_copy(hot_plug_event(3, 1, 1), gap, "retransmitted after a lost acknowledgement");
    acknowledge(1, 1);
    // A duplicated acknowledgement must not retire the next event
    hot_plug(0, 1);
    acknowledge(1, 1);
    expect_copy(hot_plug_event(1, 1, 2), 0, "third event");
    expect_copy(hot_plug_event(1, 1, 2), gap, "third event survives a duplicated acknowledgement");
    acknowledge(1, 2);
    settle(gap + 50);
    expect_out(exp, "third event acknowledged");

    // Error Notification, acknowledged by 4h
    begin
      pkt_t p;
      bit [31:0] none[$];
      p = make_req(CtlRead, own_route(), make_dw3(CsRouter, 0, 0, 0, 0), none);
      send(p);
      expect_copy(notification(EvErrLen, 0, 3), 0, "error notification");
      acknowledge(1, 3);
      expect_copy(notification(EvErrLen, 0, 3), gap, "hot plug acknowledgement does not retire it");
      acknowledge(0, 3);
      settle(gap + 50);
      expect_out(exp, "notification acknowledged");
    end

    // Events of several ports queue up and go out in turn, sequence wrapping
    fork
      hot_plug(0, 0);
      hot_plug(1, 0);
      if (IsDevice) hot_plug(2, 0);
    join
    for (int k = 0; k < num_ports(Build); k++) begin
      pkt_t got;
      int unsigned start = cycle;
      while (out_q.size() == 0 && cycle < start + 100) @(posedge clk);
      expect_true(out_q.size() == 1, "queued event not sent");
      if (out_q.size() == 1) begin
        got = out_q.pop_front();
        out_cycle.delete();
        expect_true(got.pdf == 5 && got.dws[2][30:29] == 2'(k), "queued event sequence number");
        acknowledge(1, k);
        settle(30);
      end
    end
    settle(gap + 50);
    expect_out(exp, "queued events retired");

    // Timeout 0: sent once
    rtr.notif_timeout = 8'h00;
    hot_plug(0, 1);
    expect_copy(hot_plug_event(1, 1, num_ports(Build) % 4), 0, "event with timeout 0");
    settle(2000);
    expect_out(exp, "no retransmission with timeout 0");

    // Upstream loss drops it and restarts the sequence numbers
    seq_reset();
    rtr.notif_timeout = 8'(timeout);
    hot_plug(1, 0);
    expect_copy(hot_plug_event(3, 0, 0), 0, "sequence restarts after upstream loss");
    seq_reset();
    settle(gap + 50);
    expect_out(exp, "upstream loss drops the outstanding event");

    // A full queue makes the link units wait, and an error is dropped
    begin
      pkt_t p;
      bit [31:0] none[$];
      int unsigned count0;
      for (int n = 0; n < 9; n++) hot_plug(0, 0);
      nt_valid[0] <= 1'b1;
      settle(20);
      expect_true(!nt_ready[0], "link unit not held off by a full queue");
      count0 = ctl_count;
      p = make_req(CtlRead, own_route(), make_dw3(CsRouter, 0, 0, 0, 0), none);
      send(p);
      settle(50);
      expect_count(count0, 2, "error Notification into a full queue");
      nt_valid[0] <= 1'b0;
      seq_reset();
      out_q.delete();
    end
  endtask

  // Hot Plug Events wait in the link units while the router is in Sleep, and
  // go out after the wake. Error Notifications still go out in Sleep.
  task automatic test_hold();
    pkt_t exp[$];
    pkt_t p;
    bit [31:0] none[$];
    int unsigned taken0;
    rtr.topo_valid = 1'b1;
    rtr.topo_id = 56'h00_0000_0000_0005;
    rtr.depth = 3'd1;
    rtr.notif_timeout = 8'h00;

    // An ordinary event before Sleep
    hot_plug(0, 0);
    expect_copy(hot_plug_event(1, 0, 0), 0, "event before Sleep");
    acknowledge(1, 0);
    settle(20);

    // In Sleep the link unit is held off
    rtr.asleep = 1'b1;
    repeat (2) @(posedge clk);
    taken0 = nt_taken[1];
    nt_valid[1]   <= 1'b1;
    nt_hotplug[1] <= 1'b1;
    nt_unplug[1]  <= 1'b1;
    nt_adapter[1] <= adp_field_t'(3);
    for (int n = 0; n < 300; n++) begin
      @(negedge clk);
      checks++;
      if (nt_ready[1]) fail($sformatf("Hot Plug Event taken %0d cycles into Sleep", n));
    end
    expect_true(nt_taken[1] == taken0, "Hot Plug Event taken in Sleep");
    expect_out(exp, "nothing sent for a plug in Sleep");

    // An error Notification is not held, and takes the next sequence number
    p = make_req(CtlRead, own_route(), make_dw3(CsRouter, 0, 0, 0, 0), none);
    send(p);
    expect_copy(notification(EvErrLen, 0, 1), 0, "error Notification in Sleep");
    acknowledge(0, 1);
    settle(50);
    expect_true(nt_taken[1] == taken0, "Hot Plug Event taken in Sleep after a Notification");
    expect_out(exp, "only the error Notification in Sleep");

    // The wake releases the event
    @(posedge clk);
    rtr.asleep = 1'b0;
    while (!nt_ready[1]) @(posedge clk);
    nt_valid[1] <= 1'b0;
    expect_copy(hot_plug_event(3, 1, 2), 0, "held event after the wake");
    acknowledge(1, 2);
    settle(50);
    expect_out(exp, "held event acknowledged");
    expect_true(idle, "not idle after the held event was acknowledged");

    // An event taken in the cycle Sleep begins waits in the control unit
    // until the wake, and the unit is not idle meanwhile
    taken0 = nt_taken[0];
    @(negedge clk);
    nt_valid[0]   <= 1'b1;
    nt_hotplug[0] <= 1'b1;
    nt_unplug[0]  <= 1'b0;
    nt_adapter[0] <= adp_field_t'(1);
    rtr.asleep = 1'b1;
    @(negedge clk);
    nt_valid[0] <= 1'b0;
    expect_true(nt_taken[0] == taken0 + 1, "event in the cycle Sleep begins not taken");
    for (int n = 0; n < 300; n++) begin
      @(negedge clk);
      checks++;
      if (idle) fail($sformatf("idle %0d cycles into Sleep with an event taken", n));
    end
    expect_out(exp, "nothing sent in Sleep for an event taken as it began");
    rtr.asleep = 1'b0;
    expect_copy(hot_plug_event(1, 0, 3), 0, "event taken as Sleep began, after the wake");
    acknowledge(1, 3);
    settle(50);
    expect_out(exp, "event taken as Sleep began acknowledged");
    expect_true(idle, "not idle after the event taken as Sleep began");
  endtask

  // Clear and reset in the middle of traffic, then a request at once
  task automatic test_clear();
    pkt_t p;
    pkt_t exp[$];
    bit [31:0] data[$];
    bit [31:0] none[$];
    rtr.topo_valid = 1'b0;
    for (int i = 0; i < 60; i++) data.push_back($urandom());
    for (int round = 0; round < 20; round++) begin
      fork
        begin
          for (int n = 0; n < 6; n++) begin
            p = make_req(CtlWrite, 56'h0, make_dw3(CsPath, 1, 0, 60, n), data);
            send(p);
          end
        end
        begin
          repeat ($urandom_range(5, 60)) @(posedge clk);
        end
      join_any
      disable fork;
      // Step off the clock edge so the driver sees the request only at the next one
      #1;
      beat_q.delete();

      // The request is driven in the cycle that samples the end of the
      // reset, so the unit sees it in its first cycle after. The clear acts
      // a cycle after it is sampled, through its registered copy, so the
      // request follows it one cycle later.
      p = make_req(CtlRead, 56'h0, make_dw3(CsRouter, 0, 0, 3, round), none);
      if (round % 2 == 0) begin
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        #1;
      end else begin
        rst <= 1'b1;
        release_pending = 1;
      end
      room = RoomBeats;
      send(p);
      @(posedge clk);
      clear <= 1'b0;
      rst <= 1'b0;
      release_pending <= 0;
      #1;
      expect_true(egr.valid && egr.sop && !rst && !clear, $sformatf(
                  "request not in the first cycle after: %0b %0b %0b %0b q%0d room %0d",
                  egr.valid,
                  egr.sop,
                  rst,
                  clear,
                  beat_q.size(),
                  room
                  ));
      @(posedge clk);
      out_q.delete();
      settle(150);
      exp.delete();
      exp.push_back(response(p, 3));
      expect_out(exp, (round % 2 == 0) ? "request after clear" : "request after reset");
      expect_true(room == RoomBeats, "room after clear");
    end
  endtask

  // Clears that fall while upward packets stream through the input buffer.
  // A beat popped just before the crossbar counts its room afresh on the
  // registered clear must not leave that count one beat high.
  task automatic test_clear_pop();
    pkt_t p;
    pkt_t exp[$];
    bit [31:0] none[$];
    int down;
    int popped_before;
    int popped_in_clear;
    down = (UpAdp == 1) ? 3 : 1;
    popped_before = 0;
    popped_in_clear = 0;
    for (int round = 0; round < 60; round++) begin
      fork
        forever begin
          pkt_t up;
          up.pdf = CtlRead;
          up.in_adp = down;
          up.out_adp = UpAdp;
          up.dws.delete();
          for (int i = $urandom_range(3, 20); i > 0; i--) up.dws.push_back($urandom());
          seal(up.dws);
          send(up);
        end
        repeat ($urandom_range(20, 80)) @(posedge clk);
      join_any
      disable fork;
      #1;
      beat_q.delete();
      clear <= 1'b1;
      if (dut.in_pop) popped_before++;
      @(posedge clk);
      clear <= 1'b0;
      #1;
      room = RoomBeats;
      if (dut.in_pop) popped_in_clear++;
      settle(100);
      out_q.delete();
      expect_true(room == RoomBeats, $sformatf(
                  "round %0d: room %0d after the clear, expected %0d", round, room, RoomBeats));
    end
    expect_true(popped_before > 0, "no clear came right after a pop from the input buffer");
    $display("clear_pop: of 60 clears, %0d came right after a pop and %0d fell on one",
             popped_before, popped_in_clear);

    // The unit still answers with the room it has
    p = make_req(CtlRead, 56'h0, make_dw3(CsRouter, 0, 0, 3, 1), none);
    send(p);
    settle(150);
    exp.push_back(response(p, 3));
    expect_out(exp, "request after the clears");
    expect_true(room == RoomBeats, "room not all returned");
  endtask

  // Random mix: local requests, forwards both ways, CRC faults and Hot Plug
  // Events, with a CM that loses and repeats acknowledgements
  pkt_t tx_q  [$];
  bit   tx_bad[$];
  typedef struct {
    bit unplug;
    int adapter;
  } event_t;
  event_t events[$];

  always @(posedge clk) begin
    if (mix_mode && !rst) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (nt_valid[p] && nt_ready[p]) begin
          event_t e;
          e.unplug  = nt_unplug[p];
          e.adapter = int'(nt_adapter[p]);
          events.push_back(e);
        end
      end
    end
  end

  task automatic sender();
    forever begin
      while (tx_q.size() == 0) @(posedge clk);
      begin
        pkt_t p = tx_q.pop_front();
        bit   bad = tx_bad.pop_front();
        send(p, bad, $urandom_range(0, 32 * p.dws.size() - 1));
      end
    end
  endtask

  task automatic test_mix();
    pkt_t p;
    pkt_t f;
    pkt_t exp[$];
    bit [31:0] none[$];
    bit [31:0] data[$];
    bit [55:0] topo = 56'h00_0000_0000_0003;
    int down = IsDevice ? 3 : 1;
    int delivered = 0;
    int last_seq = -1;
    int copies = 0;
    int lost = 0;
    int repeated = 0;
    int answered = 0;
    int unsigned count0 = ctl_count;
    int unsigned bad_sent = 0;
    bit done = 0;

    enumerate(topo, 1);
    rtr.notif_timeout = 8'd1;
    adp_up = '1;
    ready_percent = 70;
    mix_mode = 1;

    fork
      sender();

      // Traffic
      begin
        for (int n = 0; n < 400; n++) begin
          int kind = $urandom_range(0, 4);
          bit bad = ($urandom_range(0, 9) == 0);
          int size = $urandom_range(1, 60);
          case (kind)
            0: begin
              p = make_req(CtlRead, topo,
                           make_dw3(CsPath, 1, $urandom_range(0, 256 - size), size, n), none);
              f = response(p, size);
            end
            1: begin
              data.delete();
              for (int i = 0; i < size; i++) data.push_back($urandom());
              p = make_req(CtlWrite, topo,
                           make_dw3(CsPath, 3, $urandom_range(0, 256 - size), size, n), data);
              f = response(p, 0);
            end
            2: begin
              data.delete();
              for (int i = 0; i < size; i++) data.push_back($urandom());
              p = make_req(CtlWrite, topo | (56'(down) << 8), $urandom(), data);
              f = p;
              f.out_adp = down;
            end
            default: begin
              p.pdf = $urandom_range(1, 8);
              p.in_adp = down;
              p.out_adp = 0;
              p.dws.delete();
              for (int i = 0; i < size + 2; i++) p.dws.push_back($urandom());
              seal(p.dws);
              f = p;
              f.out_adp = UpAdp;
            end
          endcase
          if (bad) bad_sent++;
          else exp.push_back(f);
          tx_q.push_back(p);
          tx_bad.push_back(bad);
          while (tx_q.size() > 4) @(posedge clk);
        end
      end

      // Link units
      begin
        for (int n = 0; n < 14; n++) begin
          repeat ($urandom_range(50, 1500)) @(posedge clk);
          hot_plug($urandom_range(0, num_ports(Build) - 1), $urandom_range(0, 1));
        end
      end

      // CM: checks each event and acknowledges it, losing or repeating some
      begin
        while (!done) begin
          @(posedge clk);
          while (notif_q.size() > 0) begin
            pkt_t got = notif_q.pop_front();
            int   seq = int'(got.dws[2][30:29]);
            checks++;
            if (got.pdf != 5) begin
              fail($sformatf("unexpected notification %s", show(got)));
              continue;
            end
            if (seq == last_seq) begin
              copies++;
            end else begin
              event_t e;
              if (delivered >= events.size()) begin
                fail("event out of nothing");
                continue;
              end
              e = events[delivered];
              if (seq != delivered % 4 || !same(
                      got, hot_plug_event(e.adapter, e.unplug, delivered % 4)
                  )) begin
                fail($sformatf("event %0d: got %s", delivered, show(got)));
              end
              delivered++;
              last_seq = seq;
            end
            // The second notification always loses its acknowledgement and the
            // third always has its acknowledgement repeated, so both cases are
            // reached whatever the random stream draws.
            answered++;
            if (answered == 2 || (answered != 3 && $urandom_range(0, 4) == 0)) begin
              lost++;
            end else begin
              pkt_t a;
              a = make_req(CtlNotif, topo, (32'(seq) << 30) | 32'(EvHotPlugAck), none);
              tx_q.push_front(a);
              tx_bad.push_front(1'b0);
              if (answered == 3 || $urandom_range(0, 4) == 0) begin
                repeated++;
                tx_q.push_front(a);
                tx_bad.push_front(1'b0);
              end
            end
          end
        end
      end

      begin
        wait (events.size() == 14);
        while (delivered < 14 || tx_q.size() != 0) @(posedge clk);
        settle(3000);
        done = 1;
      end
    join_any
    wait (done);
    @(posedge clk);
    disable fork;
    mix_mode = 0;
    ready_percent = 100;
    expect_out(exp, "mixed traffic");
    expect_count(count0, bad_sent, "mixed traffic");
    expect_true(delivered == 14, $sformatf("%0d of 14 events delivered", delivered));
    expect_true(notif_q.size() == 0, "copies after the last acknowledgement");
    expect_true(answered >= 3, "too few notifications to lose and repeat an acknowledgement");
    expect_true(copies > 0, "no copy sent after a lost acknowledgement");
    expect_true(room == RoomBeats, "room not all returned");
    expect_true(idle, "not idle once every event is acknowledged");
    $display("mix: %0d copies, %0d acknowledgements lost, %0d repeated", copies, lost, repeated);
  endtask

  // A destination whose cells are not freed takes exactly its share of the
  // store. Its further packets are dropped and counted as Ctl while every
  // other destination and the local requests carry on.
  task automatic test_share();
    pkt_t p;
    pkt_t f;
    pkt_t exp[$];
    bit [31:0] none[$];
    int unsigned count0;
    int unsigned writes;
    int extra = 3;
    int down = IsDevice ? 3 : 1;
    int below = IsDevice ? 5 : 3;
    bit [55:0] topo = 56'h00_0000_0000_0301;
    bit [55:0] down_route = topo | (56'(down) << 16);
    enumerate(topo, 2);

    // Stalled down port
    free_hold[down] = 1'b1;
    count0 = ctl_count;
    for (int i = 0; i < store_share(down) + extra; i++) begin
      p = make_req(CtlWrite, down_route, make_dw3(CsRouter, 0, 2, 1, i), '{32'(i)});
      send(p);
      if (i < store_share(down)) begin
        f = p;
        f.out_adp = down;
        exp.push_back(f);
      end
    end
    settle();
    expect_out(exp, "toward a stalled port");
    expect_count(count0, extra, "toward a stalled port");

    exp.delete();
    p = make_req(6, topo, make_dw3(CsRouter, 0, 0, 1, 0), '{32'hDEAD_BEEF});
    p.in_adp = below;
    send(p);
    f = p;
    f.out_adp = UpAdp;
    exp.push_back(f);
    p = make_req(CtlRead, topo, make_dw3(CsRouter, 0, 1, 1, 2), none);
    send(p);
    exp.push_back(response(p, 1));
    settle();
    expect_out(exp, "up and local past a stalled port");
    expect_count(count0, extra, "up and local past a stalled port");

    // Freed cells open the port again
    free_hold[down] = 1'b0;
    settle(50);
    exp.delete();
    p = make_req(CtlWrite, down_route, make_dw3(CsRouter, 0, 2, 1, 0), '{32'h55});
    send(p);
    f = p;
    f.out_adp = down;
    exp.push_back(f);
    settle();
    expect_out(exp, "toward a freed port");
    expect_count(count0, extra, "toward a freed port");

    // Stalled upstream adapter: responses beyond the share are dropped
    free_hold[UpAdp] = 1'b1;
    count0 = ctl_count;
    exp.delete();
    for (int i = 0; i < store_share(UpAdp) + extra; i++) begin
      p = make_req(CtlRead, topo, make_dw3(CsRouter, 0, 1, 1, i), none);
      send(p);
      if (i < store_share(UpAdp)) exp.push_back(response(p, 1));
    end
    settle();
    expect_out(exp, "responses to a stalled upstream adapter");
    expect_count(count0, extra, "responses to a stalled upstream adapter");

    // A write without room for its response is not executed
    exp.delete();
    writes = cfg_writes;
    p = make_req(CtlWrite, topo, make_dw3(CsRouter, 0, 2, 1, 1), '{32'h0000_00A5});
    send(p);
    settle();
    expect_out(exp, "write toward a stalled upstream adapter");
    expect_count(count0, extra + 1, "write toward a stalled upstream adapter");
    expect_true(cfg_writes == writes, "a write without room for its response was executed");

    p = make_req(CtlWrite, down_route, make_dw3(CsRouter, 0, 2, 1, 0), '{32'h66});
    send(p);
    f = p;
    f.out_adp = down;
    exp.push_back(f);
    settle();
    expect_out(exp, "down past a stalled upstream adapter");

    // The retried write is executed and answered, not taken as a repeat
    free_hold[UpAdp] = 1'b0;
    settle(50);
    exp.delete();
    p = make_req(CtlWrite, topo, make_dw3(CsRouter, 0, 2, 1, 1), '{32'h0000_00A5});
    send(p);
    exp.push_back(response(p, 0));
    settle();
    expect_out(exp, "retried write");
    expect_true(cfg_writes == writes + 1, "the retried write was not executed once");
    expect_count(count0, extra + 1, "retried write");
    expect_true(idle, "not idle after the share test");
  endtask

  initial begin
    string test;
    rtr = '0;
    adp_up = '1;
    for (int p = 0; p < NumPorts; p++) begin
      nt_valid[p]   = 1'b0;
      nt_hotplug[p] = 1'b0;
      nt_unplug[p]  = 1'b0;
      nt_adapter[p] = '0;
      nt_taken[p]   = 0;
    end
    egr.valid = 1'b0;
    egr.debit_valid = 1'b0;
    egr.refund_valid = 1'b0;
    egr.poison = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "crc";
    void'($value$plusargs("head_pct=%d", head_pct));
    do_reset();
    case (test)
      "crc": test_crc();
      "route": test_route();
      "request": test_request();
      "dup": test_dup();
      "notif": test_notif();
      "clear": test_clear();
      "mix": test_mix();
      "hold": test_hold();
      "first": test_first();
      "reset_one": test_reset_one();
      "share": test_share();
      "clear_pop": test_clear_pop();
      default: $fatal(1, "unknown test %s", test);
    endcase
    settle(50);
    if (head_pct > 0) expect_true(head_sent > 0, "no packet sent in head form");
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule

module hu_ctl_tb_host;
  hu_ctl_tb #(.Build(hu_build_pkg::BuildHost)) tb ();
endmodule

module hu_ctl_tb_device;
  hu_ctl_tb #(.Build(hu_build_pkg::BuildDevice)) tb ();
endmodule
