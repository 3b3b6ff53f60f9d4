// Unit testbench of the configuration unit
`timescale 1ns / 1ps

module hu_cfg_tb
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost
);

  // A DW is answered Latency cycles after the first cycle with req_ready high
  // that follows its handshake, so the wait of a DW held in the skid register
  // is added.
  localparam int unsigned Latency = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam bit IsDevice = (Build == BuildDevice);
  localparam int MaxAdp = IsDevice ? 9 : 8;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic upstream_loss = 1'b0;
  logic wake = 1'b0;
  logic stores_idle = 1'b1;
  logic hotplug = 1'b0;
  logic usb3_activity = 1'b0;
  logic sleep_ready;
  rtr_ctl_t rtr;
  adp_ctl_t adp_ctl[NumAdp];
  lane_state_e lane_state[NumAdp];
  logic [NumAdp-1:0] link_up;
  logic [NumAdp-1:0] link_force = '0;

  // The link pin follows the lane state, and a random test also raises it
  // under Lane Disable, where Link Up must still show the pin
  for (genvar a = 0; a < NumAdp; a++) begin : g_link
    assign link_up[a] = (lane_state[a] inside {LsUp, LsRecovery}) || link_force[a];
  end
  logic [NumAdp-1:0] remote_term = '0;
  pcie_ctl_t pcie_ctl[NumAdp];
  pcie_sts_t pcie_sts[NumAdp];

  initial foreach (pcie_sts[a]) pcie_sts[a] = '0;

  hu_cfg_if req ();
  hu_ptcfg_if pt[NumAdp] ();
  hu_cnt_if cnt[3*NumAdp] ();

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  bit debug = $test$plusargs("debug");

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  hu_cfg #(
      .Build(Build)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .req          (req),
      .pt           (pt),
      .rtr          (rtr),
      .adp_ctl      (adp_ctl),
      .lane_state   (lane_state),
      .link_up      (link_up),
      .remote_term  (remote_term),
      .cnt          (cnt),
      .pcie_ctl     (pcie_ctl),
      .pcie_sts     (pcie_sts),
      .upstream_loss(upstream_loss),
      .stores_idle  (stores_idle),
      .wake         (wake),
      .hotplug      (hotplug),
      .usb3_activity(usb3_activity),
      .sleep_ready  (sleep_ready)
  );

  //--------------------------------------------------------------------------
  // Adapter roles, written out from the build tables of the specification

  typedef enum int {
    KCtl,
    KLane0,
    KLane1,
    KHia,
    KU3Down,
    KU3Up,
    KPcieDown,
    KPcieUp,
    KNone
  } kind_e;

  function automatic kind_e kind_of(input int a);
    if (a > MaxAdp) return KNone;
    if (a == 8) return IsDevice ? KPcieUp : KPcieDown;
    if (a == 9) return KPcieDown;
    if (a == 0) return KCtl;
    if (a inside {1, 3}) return KLane0;
    if (a inside {2, 4}) return KLane1;
    if (!IsDevice) return (a == 5) ? KHia : KU3Down;
    if (a == 5) return KLane0;
    if (a == 6) return KLane1;
    return KU3Up;
  endfunction

  function automatic bit has_table(input int a);
    return kind_of(a) inside {KLane0, KHia, KU3Down, KU3Up, KPcieDown, KPcieUp};
  endfunction

  function automatic bit has_counters(input int a);
    return !(kind_of(a) inside {KLane1, KNone});
  endfunction

  function automatic int space_size(input int space, input int a);
    if (space == 2) return 16;
    if (a > MaxAdp) return 0;
    if (space == 3) return 40;
    if (space == 0) return has_table(a) ? 256 : 0;
    case (kind_of(
        a
    ))
      KLane0, KLane1: return 12;
      KU3Down, KU3Up, KPcieDown, KPcieUp: return 10;
      default: return 8;
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Register model

  bit [31:0] rtr_store[16];
  bit [31:0] adp_store[NumAdp][12];
  bit [31:0] cnt_model[NumAdp][40];
  int model_state;
  bit [15:0] product;

  // A negative model state follows TopologyID Valid (Plugged or Enumerated)
  function automatic int state_now();
    if (model_state < 0) return rtr_store[3][31] ? 2 : 1;
    return model_state;
  endfunction

  function automatic bit [31:0] rtr_mask(input int addr);
    case (addr)
      1: return 32'h0070_0000;
      2: return 32'hFFFF_FFFF;
      3: return 32'h80FF_FFFF;
      4: return 32'h0000_FFFF;
      5: return 32'h8000_0007;
      9: return 32'hFFFF_FFFF;
      10: return 32'h0000_FFFF;
      14: return 32'hFFFF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] rtr_fixed(input int addr);
    case (addr)
      0: return {product, 16'h0000};
      1: return {8'h01, 1'b0, 3'b000, 6'(MaxAdp), 6'(IsDevice ? 1 : 5), 8'h08};
      4: return 32'h2000_0000;
      6: return {23'h0, rtr_store[5][31], 2'b00, 2'(state_now()), 3'b000, 1'(state_now() == 3)};
      8: return 32'h0000_030C;
      12: return 32'h0001_0500;
      13: return IsDevice ? 32'h4855_0002 : 32'h4855_0001;
      15: return 32'h0000_0200;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] adp_mask(input int a, input int addr);
    case (kind_of(
        a
    ))
      KLane0: begin
        if (addr == 9) return 32'h0000_4000;
        if (addr == 11) return 32'h0000_0003;
      end
      KU3Down, KU3Up, KPcieDown: if (addr == 9) return 32'hC000_0000;
      KPcieUp: if (addr == 9) return 32'h8000_0000;
      default: ;
    endcase
    return 32'h0;
  endfunction

  function automatic bit [31:0] adp_fixed(input int a, input int addr);
    kind_e k = kind_of(a);
    bit lane = k inside {KLane0, KLane1};
    bit usb3 = k inside {KU3Down, KU3Up};
    bit pcie = k inside {KPcieDown, KPcieUp};
    bit [2:0] ls = 3'(lane_state[a]);
    bit [31:0] pcie_w9;
    pcie_w9 = {
      1'b0,
      (k == KPcieUp) && pcie_sts[a].perst,
      11'h0,
      pcie_sts[a].rx_ei,
      pcie_sts[a].tx_ei,
      pcie_sts[a].link_up,
      11'h0,
      pcie_sts[a].ltssm
    };
    case (addr)
      0: return {product, 16'h0000};
      1: return (lane || usb3 || pcie) ? 32'h08 : 32'h0;
      2: begin
        case (k)
          KLane0, KLane1: return 32'h0100_0001;
          KHia: return 32'h0110_0101;
          KU3Down: return 32'h0120_0101;
          KU3Up: return 32'h0120_0102;
          KPcieDown: return 32'h0110_0102;
          KPcieUp: return 32'h010E_0101;
          default: return 32'h0100_0000;
        endcase
      end
      3: return (32'(a) << 20) | (has_table(a) ? ((32'd127 << 10) | 32'd127) : 32'd0);
      4: begin
        case (k)
          KLane0:  return (32'd32 << 20) | (32'd128 << 10) | 32'd4;
          KLane1:  return 32'h0;
          default: return 32'd16 << 10;
        endcase
      end
      8: return lane ? 32'h0000_010A : ((usb3 || pcie) ? 32'h0000_0400 : 32'h0);
      9: return lane ? (32'(ls) << 27) : (usb3 ? 32'(remote_term[a]) : (pcie ? pcie_w9 : 32'h0));
      10: return lane ? 32'h0000_0600 : 32'h0;
      11: return lane ? (32'(link_up[a]) << 31) : 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  task automatic model_reset();
    foreach (rtr_store[i]) rtr_store[i] = '0;
    foreach (adp_store[a, i]) adp_store[a][i] = '0;
    foreach (cnt_model[a, i]) cnt_model[a][i] = '0;
    model_state = IsDevice ? 0 : -1;
  endtask

  function automatic bit [31:0] model_read(input int space, input int a, input int addr);
    case (space)
      2: return rtr_fixed(addr) | (rtr_store[addr] & rtr_mask(addr));
      1: return adp_fixed(a, addr) | (adp_store[a][addr] & adp_mask(a, addr));
      3: return has_counters(a) ? cnt_model[a][addr] : 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  task automatic model_write(input int space, input int a, input int addr, input bit [31:0] data);
    case (space)
      2: rtr_store[addr] = data;
      1: begin
        if (kind_of(a) == KLane0 && addr == 11) begin
          // DHP keeps its value while Lock was set before the write
          if (adp_store[a][11][0]) data[1] = adp_store[a][11][1];
        end
        adp_store[a][addr] = data;
      end
      3: cnt_model[a][addr] = 0;
      default: ;
    endcase
  endtask

  //--------------------------------------------------------------------------
  // Path table stubs: mask-merged writes, reads answered two cycles later

  typedef struct {
    int adp;
    int hopid;
    bit [1:0] mask;
    bit [63:0] entry;
  } ptwrite_t;

  ptwrite_t pt_writes[$];
  bit [63:0] pt_mem[NumAdp][128];

  for (genvar a = 0; a < NumAdp; a++) begin : g_pt
    logic rd_p1;
    logic [6:0] hop_p1;

    assign pt[a].ready_next = 1'b1;

    if (has_path_table(Build, a)) begin : g_table
      always @(posedge clk) begin
        rd_p1 <= pt[a].rd_valid;
        hop_p1 <= pt[a].rd_hopid;
        pt[a].rd_resp_valid <= rd_p1;
        pt[a].rd_entry <= pt_mem[a][hop_p1];
        if (pt[a].wr_valid) begin
          ptwrite_t w;
          w.adp   = a;
          w.hopid = pt[a].wr_hopid;
          w.mask  = pt[a].wr_mask;
          w.entry = pt[a].wr_entry;
          pt_writes.push_back(w);
          if (w.mask[0]) pt_mem[a][w.hopid][31:0] = w.entry[31:0];
          if (w.mask[1]) pt_mem[a][w.hopid][63:32] = w.entry[63:32];
        end
      end
    end else begin : g_none
      assign pt[a].rd_resp_valid = 1'b0;
      assign pt[a].rd_entry = '0;
      always @(posedge clk) begin
        if (pt[a].wr_valid || pt[a].rd_valid) begin
          errors++;
          $error("path access to adapter %0d, which has no table", a);
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Counter event drivers

  logic [NumErrCnt-1:0] drv_err[3*NumAdp];
  logic drv_set_valid[3*NumAdp];
  logic [10:0] drv_set_id[3*NumAdp];
  cnt_set_e drv_set_kind[3*NumAdp];

  for (genvar i = 0; i < 3 * NumAdp; i++) begin : g_cnt
    assign cnt[i].err_inc = drv_err[i];
    assign cnt[i].set_valid = drv_set_valid[i];
    assign cnt[i].set_id = drv_set_id[i];
    assign cnt[i].set_kind = drv_set_kind[i];
  end

  task automatic counters_idle();
    for (int i = 0; i < 3 * NumAdp; i++) begin
      drv_err[i] <= '0;
      drv_set_valid[i] <= 1'b0;
      drv_set_id[i] <= '0;
      drv_set_kind[i] <= SetPackets;
    end
  endtask

  //--------------------------------------------------------------------------
  // Request driver and response monitor

  typedef struct {
    bit write;
    int space;
    int adp;
    int addr;
    bit [31:0] wdata;
    bit last;
  } dw_t;

  typedef struct {
    bit err;
    bit [31:0] data;
  } resp_t;

  resp_t resp_q[$];
  int unsigned accept_cycles[$];
  bit ready_seen[int unsigned];

  // The first reset cycle still shows the state from before it
  logic rst_q = 1'b0;

  always @(posedge clk) rst_q <= rst;

  always @(posedge clk) begin
    if (rst) begin
      accept_cycles.delete();
      if (rst_q && req.resp_valid) begin
        errors++;
        $error("response during reset");
      end
    end else begin
      if (req.req_valid && req.req_ready) accept_cycles.push_back(cycle);
      ready_seen[cycle] = req.req_ready;
      if (debug)
        $display(
            "%0d: valid %0b ready %0b resp %0b addr %0h",
            cycle,
            req.req_valid,
            req.req_ready,
            req.resp_valid,
            req.req_addr
        );
      if (req.resp_valid) begin
        resp_t r;
        if (accept_cycles.size() == 0) begin
          errors++;
          $error("response without a request");
        end else begin
          int unsigned at;
          int unsigned ready_at;
          at = accept_cycles.pop_front();
          ready_at = at + 1;
          while (ready_at < cycle && !ready_seen[ready_at]) ready_at++;
          checks++;
          if (cycle - ready_at != Latency) begin
            errors++;
            $error("response %0d cycles after its request, ready again %0d cycles after it",
                   cycle - at, ready_at - at);
          end
        end
        r.err  = req.resp_err;
        r.data = req.resp_rdata;
        resp_q.push_back(r);
      end
    end
  end

  task automatic drive(input dw_t dws[$]);
    if (dws.size() == 0) return;
    foreach (dws[i]) begin
      req.req_valid <= 1'b1;
      req.req_write <= dws[i].write;
      req.req_last  <= dws[i].last;
      req.req_space <= cfg_space_e'(dws[i].space);
      req.req_adp   <= adp_field_t'(dws[i].adp);
      req.req_addr  <= cfg_addr_t'(dws[i].addr);
      req.req_wdata <= dws[i].wdata;
      @(posedge clk);
      while (!req.req_ready) @(posedge clk);
    end
    req.req_valid <= 1'b0;
  endtask

  task automatic collect(input int n, output resp_t got[$]);
    int unsigned waited = 0;
    got.delete();
    while (resp_q.size() < n) begin
      @(posedge clk);
      waited++;
      if (waited > 100) $fatal(1, "missing responses: %0d of %0d", resp_q.size(), n);
    end
    repeat (n) got.push_back(resp_q.pop_front());
  endtask

  task automatic access (input bit write, input int space, input int adp, input int addr,
                         input int n, input bit [31:0] wdata[$], output resp_t got[$]);
    dw_t dws[$];
    for (int i = 0; i < n; i++) begin
      dw_t d;
      d.write = write;
      d.space = space;
      d.adp   = adp;
      d.addr  = addr + i;
      d.wdata = write ? wdata[i] : 32'h0;
      d.last  = (i == n - 1);
      dws.push_back(d);
    end
    drive(dws);
    collect(n, got);
  endtask

  // Read a run and compare it with the model, DWs past the space end erring
  task automatic check_read(input int space, input int adp, input int addr, input int n,
                            input string what);
    resp_t got[$];
    bit [31:0] none[$];
    access (1'b0, space, adp, addr, n, none, got);
    for (int i = 0; i < n; i++) begin
      bit exp_err = (addr + i) >= space_size(space, adp);
      bit [31:0] exp = exp_err ? 32'h0 : model_read(space, adp, addr + i);
      if (space == 0 && !exp_err) begin
        exp = (((addr + i) % 2) == 0) ? pt_mem[adp][(addr+i)/2][31:0] : pt_mem[adp][(addr+i)/2][63:32];
      end
      checks++;
      if (got[i].err !== exp_err || (!exp_err && got[i].data !== exp)) begin
        errors++;
        $error(
            "%s: space %0d adapter %0d DW %0h: got err %0b data %08h, expected err %0b data %08h",
            what, space, adp, addr + i, got[i].err, got[i].data, exp_err, exp);
      end
    end
  endtask

  task automatic write_run(input int space, input int adp, input int addr,
                           input bit [31:0] data[$]);
    resp_t got[$];
    access (1'b1, space, adp, addr, data.size(), data, got);
    foreach (data[i]) begin
      bit exp_err = (addr + i) >= space_size(space, adp);
      checks++;
      if (got[i].err !== exp_err) begin
        errors++;
        $error("write space %0d adapter %0d DW %0h: err %0b, expected %0b", space, adp, addr + i,
               got[i].err, exp_err);
      end
      if (!exp_err) model_write(space, adp, addr + i, data[i]);
    end
  endtask

  task automatic read_all(input string what);
    check_read(2, 0, 0, 16, what);
    for (int a = 0; a <= MaxAdp; a++) begin
      check_read(1, a, 0, space_size(1, a), what);
      check_read(3, a, 0, 40, what);
    end
  endtask

  task automatic do_reset();
    rst <= 1'b1;
    counters_idle();
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    model_reset();
  endtask

  //--------------------------------------------------------------------------
  // Tests

  task automatic test_regs();
    bit [31:0] data[$];
    resp_t got[$];

    read_all("reset values");
    if (IsDevice) begin
      lane_state[1] = LsUp;
      repeat (2) @(posedge clk);
      model_state = -1;
    end

    // Random data into every DW, one run per space and adapter
    repeat (4) begin
      data.delete();
      for (int i = 0; i < 16; i++) data.push_back($urandom());
      data[5] = data[5] & ~32'h1;  // Sleep has its own test
      write_run(2, 0, 0, data);
      check_read(2, 0, 0, 16, "router after write");
      for (int a = 0; a <= MaxAdp; a++) begin
        data.delete();
        for (int i = 0; i < space_size(1, a); i++) data.push_back($urandom());
        write_run(1, a, 0, data);
        check_read(1, a, 0, space_size(1, a), "adapter after write");
      end
    end

    // Single DWs in random order
    repeat (300) begin
      int space = ($urandom_range(0, 1) == 0) ? 1 : 2;
      int a = (space == 2) ? $urandom_range(0, 63) : $urandom_range(0, MaxAdp);
      int addr = $urandom_range(0, space_size(space, a) - 1);
      data.delete();
      data.push_back($urandom());
      if (space == 2 && addr == 5) data[0][0] = 1'b0;
      write_run(space, a, addr, data);
      check_read(space, a, addr, 1, "single DW");
    end

    // TMU HiFi values
    data.delete();
    data.push_back({8'd30, 8'd0, 16'd3125});
    data.push_back({16'h0, 8'd16, 8'd255});
    write_run(2, 0, 9, data);
    check_read(2, 0, 8, 4, "TMU HiFi values");
    checks++;
    access (1'b0, 2, 0, 9, 2, data, got);
    if (got[0].data !== 32'h1E00_0C35 || got[1].data !== 32'h0000_10FF) begin
      errors++;
      $error("TMU HiFi values read back as %08h %08h", got[0].data, got[1].data);
    end

    // Lock and DHP
    for (int a = 1; a <= MaxAdp; a++) begin
      if (kind_of(a) inside {KLane0, KLane1}) begin
        data.delete();
        data.push_back(32'h0000_0003);  // Lock and DHP together from Lock clear
        write_run(1, a, 11, data);
        check_read(1, a, 11, 1, "Lock and DHP together");
        data[0] = 32'h0000_0001;  // DHP clear while locked: ignored
        write_run(1, a, 11, data);
        check_read(1, a, 11, 1, "DHP while locked");
        data[0] = 32'h0000_0000;  // unlock, DHP still held by the old Lock
        write_run(1, a, 11, data);
        check_read(1, a, 11, 1, "unlock");
        data[0] = 32'h0000_0000;
        write_run(1, a, 11, data);
        check_read(1, a, 11, 1, "DHP after unlock");
        checks++;
        if (kind_of(a) == KLane0 && adp_ctl[a].dhp !== 1'b0) begin
          errors++;
          $error("adapter %0d: dhp output stuck", a);
        end
      end
    end

    // Outputs follow the registers
    for (int a = 0; a <= MaxAdp; a++) begin
      bit [31:0] w9 = model_read(1, a, 9);
      bit [31:0] w11 = model_read(1, a, 11);
      checks++;
      if (kind_of(a) inside {KLane0, KLane1}) begin
        if (adp_ctl[a].lane_disable !== w9[14] || adp_ctl[a].lock !== w11[0] || adp_ctl[a].dhp !== w11[1]) begin
          errors++;
          $error("adapter %0d: lane outputs do not follow the registers", a);
        end
      end else if (kind_of(a) inside {KU3Down, KU3Up}) begin
        if (adp_ctl[a].u3_path_enable !== w9[31] || adp_ctl[a].u3_valid !== w9[30]) begin
          errors++;
          $error("adapter %0d: USB3 outputs do not follow the registers", a);
        end
      end else if (kind_of(a) inside {KPcieDown, KPcieUp}) begin
        if (pcie_ctl[a].pe !== w9[31] || pcie_ctl[a].rst !== ((kind_of(
                a
            ) == KPcieDown) && w9[30])) begin
          errors++;
          $error("adapter %0d: PCIe outputs do not follow the registers", a);
        end
      end
    end
    checks++;
    if (rtr.topo_id !== {rtr_store[3][23:0], rtr_store[2]} || rtr.depth !== rtr_store[1][22:20] ||
        rtr.notif_timeout !== rtr_store[4][7:0] || rtr.topo_valid !== rtr_store[3][31]) begin
      errors++;
      $error("router outputs do not follow the registers");
    end

    // Dynamic read-only fields
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = lane_state_e'($urandom_range(0, 3));
    for (int a = 0; a <= MaxAdp; a++)
      link_force[a] = (lane_state[a] == LsDisabled) && ($urandom_range(0, 1) == 1);
    if (IsDevice) lane_state[1] = LsUp;
    remote_term = NumAdp'($urandom());
    foreach (pcie_sts[a]) pcie_sts[a] = pcie_sts_t'($urandom());
    repeat (2) @(posedge clk);
    for (int a = 0; a <= MaxAdp; a++) check_read(1, a, 8, space_size(1, a) - 8, "dynamic fields");

    // Runs past the end and missing spaces
    check_read(2, 0, 8, 16, "router run past end");
    check_read(1, 1, 0, 60, "60-DW read past the lane adapter end");
    check_read(1, 7, 6, 9, "USB3 run past end");
    check_read(1, 0, 7, 3, "control adapter run past end");
    check_read(3, 3, 30, 20, "counters run past end");
    check_read(1, MaxAdp + 1, 0, 4, "missing adapter");
    check_read(0, 12, 0, 2, "path space of a missing adapter");
    check_read(0, 17, 0, 2, "path space of adapter 17, whose low bits name adapter 1");
    check_read(2, 40, 0, 16, "router space ignores the adapter");
    check_read(0, 0, 0, 2, "control adapter has no path space");
    check_read(0, 2, 0, 2, "Lane 1 adapter has no path space");
    check_read(0, 1, 250, 10, "path run past end");

    // Upstream loss puts every register back
    @(posedge clk);
    upstream_loss <= 1'b1;
    @(posedge clk);
    upstream_loss <= 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    if (IsDevice) model_state = -1;
    read_all("after upstream loss");
  endtask

  task automatic test_state();
    bit [31:0] data[$];
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = LsDown;
    repeat (2) @(posedge clk);
    check_read(2, 0, 6, 1, "state after reset");
    if (IsDevice) begin
      lane_state[1] = LsUp;
      repeat (2) @(posedge clk);
      model_state = 1;
      check_read(2, 0, 6, 1, "plugged");
    end

    data.push_back(32'h8000_0001);
    write_run(2, 0, 3, data);
    @(posedge clk);
    model_state = 2;
    check_read(2, 0, 6, 1, "enumerated");

    data[0] = 32'h8000_0001;  // Configuration Valid and Sleep
    write_run(2, 0, 5, data);
    repeat (2) @(posedge clk);
    model_state = 3;
    check_read(2, 0, 5, 2, "sleep");
    checks++;
    if (sleep_ready !== 1'b1) begin
      errors++;
      $error("sleep_ready %0b", sleep_ready);
    end

    wake <= 1'b1;
    @(posedge clk);
    wake <= 1'b0;
    @(posedge clk);
    model_state = 1;
    rtr_store[5][0] = 1'b0;
    rtr_store[5][31] = 1'b0;
    rtr_store[3][31] = 1'b0;
    repeat (2) @(posedge clk);
    check_read(2, 0, 0, 16, "after wake");

    if (IsDevice) begin
      // Enumerate again, then lose the upstream port
      data[0] = 32'h8000_0000;
      write_run(2, 0, 3, data);
      @(posedge clk);
      model_state = 2;
      check_read(2, 0, 6, 1, "enumerated again");
      lane_state[1] = LsDown;
      upstream_loss <= 1'b1;
      @(posedge clk);
      upstream_loss <= 1'b0;
      model_reset();
      repeat (2) @(posedge clk);
      read_all("unplugged after upstream loss");
    end

    // Clearing TopologyID Valid leaves Enumerated
    if (IsDevice) begin
      lane_state[1] = LsUp;
      repeat (2) @(posedge clk);
      model_state = 1;
    end
    data[0] = 32'h8000_0000;
    write_run(2, 0, 3, data);
    @(posedge clk);
    model_state = 2;
    check_read(2, 0, 6, 1, "enumerated");
    data[0] = 32'h0000_0000;
    write_run(2, 0, 3, data);
    @(posedge clk);
    model_state = 1;
    check_read(2, 0, 6, 1, "TopologyID Valid cleared");
  endtask

  task automatic test_counters();
    int unsigned round;
    for (round = 0; round < 400; round++) begin
      // Random events from every source for one cycle
      for (int i = 0; i < 3 * NumAdp; i++) begin
        drv_err[i] <= NumErrCnt'($urandom());
        drv_set_valid[i] <= $urandom_range(0, 1);
        drv_set_id[i] <= ($urandom_range(
            0, 3
        ) == 0) ? 11'($urandom_range(
            8, 2047
        )) : 11'($urandom_range(
            0, 7
        ));
        drv_set_kind[i] <= cnt_set_e'($urandom_range(0, 2));
      end
      @(posedge clk);
      for (int i = 0; i < 3 * NumAdp; i++) begin
        int a = i / 3;
        if (!has_counters(a)) continue;
        for (int e = 0; e < 8; e++) if (drv_err[i][e]) cnt_model[a][e]++;
        if (drv_set_valid[i] && drv_set_id[i] < 8)
          cnt_model[a][8+4*drv_set_id[i]+int'(drv_set_kind[i])]++;
      end
      counters_idle();
      if (round % 50 == 49) begin
        @(posedge clk);
        for (int a = 0; a <= MaxAdp; a++) check_read(3, a, 0, 40, "counters");
      end
    end

    // Saturation: preload through increments is too slow, so clear,
    // then check that a clear and an increment in one cycle leave the step
    for (int a = 0; a <= MaxAdp; a++) begin
      bit [31:0] data[$];
      data.push_back($urandom());
      write_run(3, a, 1, data);
      check_read(3, a, 1, 1, "cleared");
    end

    // Clear with a simultaneous increment from two sources
    fork
      begin
        bit [31:0] data[$];
        data.push_back(32'h0);
        write_run(3, 3, 8, data);
      end
      begin
        // The write is accepted on the first edge after it is driven, and
        // the clear lands one cycle later, with the increments
        @(posedge clk);
        drv_set_valid[9] <= 1'b1;
        drv_set_id[9] <= 11'd0;
        drv_set_kind[9] <= SetPackets;
        drv_set_valid[10] <= 1'b1;
        drv_set_id[10] <= 11'd0;
        drv_set_kind[10] <= SetPackets;
        @(posedge clk);
        counters_idle();
      end
    join
    cnt_model[3][8] = has_counters(3) ? 2 : 0;
    check_read(3, 3, 8, 1, "clear and increment together");
  endtask

  task automatic test_saturation();
    bit [31:0] data[$];

    // Three sources at once
    for (int i = 0; i < 20; i++) begin
      drv_err[0] <= '1;
      drv_err[1] <= '1;
      drv_err[2] <= '1;
      @(posedge clk);
      for (int e = 0; e < 8; e++) cnt_model[0][e] += 3;
    end
    counters_idle();
    @(posedge clk);
    check_read(3, 0, 0, 8, "three sources at once");

    // Saturation: the counter is preset near the top through the hierarchy,
    // since counting up to it would take 2^32 events. The preset keeps bits
    // 31:2 short of all ones, so the counter's own flag for them stays right.
    @(posedge clk);
    dut.g_adp[0].u_cnt.g_counters.err_q[7] = 32'hFFFF_FFF9;
    drv_err[0] <= 8'h80;
    drv_err[1] <= 8'h80;
    drv_err[2] <= 8'h80;
    @(posedge clk);
    drv_err[2] <= 8'h00;
    @(posedge clk);
    drv_err[2] <= 8'h80;
    @(posedge clk);
    counters_idle();
    @(posedge clk);
    cnt_model[0][7] = 32'hFFFF_FFFF;
    check_read(3, 0, 7, 1, "saturated");
    data.push_back(32'h1234_5678);
    write_run(3, 0, 7, data);
    check_read(3, 0, 0, 8, "cleared");
  endtask

  task automatic test_path();
    bit [31:0] data[$];
    ptwrite_t w;
    dw_t dws[$];
    resp_t got[$];
    int tables[$];
    for (int a = 0; a <= MaxAdp; a++) if (has_table(a)) tables.push_back(a);

    foreach (tables[t]) begin
      int a = tables[t];
      // Whole entry: one commit with both DWs
      pt_writes.delete();
      data.delete();
      data.push_back($urandom());
      data.push_back($urandom());
      write_run(0, a, 20, data);
      checks++;
      if (pt_writes.size() != 1 || pt_writes[0].mask != 2'b11 || pt_writes[0].hopid != 10 ||
          pt_writes[0].entry != {data[1], data[0]}) begin
        errors++;
        $error("adapter %0d: whole-entry write not committed at once (%0d commits)", a,
               pt_writes.size());
      end
      check_read(0, a, 20, 2, "path entry");

      // Odd start: DW1 alone, two whole entries, DW0 alone
      pt_writes.delete();
      data.delete();
      for (int i = 0; i < 6; i++) data.push_back($urandom());
      write_run(0, a, 41, data);
      checks++;
      if (pt_writes.size() != 4 || pt_writes[0].mask != 2'b10 || pt_writes[1].mask != 2'b11 ||
          pt_writes[2].mask != 2'b11 || pt_writes[3].mask != 2'b01 || pt_writes[0].hopid != 20 ||
          pt_writes[3].hopid != 23 || pt_writes[0].entry[63:32] != data[0] ||
          pt_writes[1].entry != {data[2], data[1]} || pt_writes[3].entry[31:0] != data[5]) begin
        errors++;
        $error("adapter %0d: run of six path DWs committed wrongly", a);
      end
      check_read(0, a, 40, 10, "path run");

      // An even DW not followed by its partner is written alone
      pt_writes.delete();
      dws.delete();
      begin
        dw_t d;
        d.write = 1;
        d.space = 0;
        d.adp   = a;
        d.addr  = 60;
        d.wdata = $urandom();
        d.last  = 0;
        dws.push_back(d);
        d.write = 0;
        d.addr  = 61;
        d.last  = 1;
        dws.push_back(d);
        drive(dws);
        collect(2, got);
        checks++;
        if (pt_writes.size() != 1 || pt_writes[0].mask != 2'b01 || pt_writes[0].entry[31:0] != dws[0].wdata) begin
          errors++;
          $error("adapter %0d: lone even DW not written", a);
        end
      end
      check_read(0, a, 60, 2, "lone even DW");

      // 60-DW read across many entries
      check_read(0, a, 10, 60, "60-DW path read");
    end
  endtask

  // Reset in the middle of a run, then an access in the first cycle after
  task automatic test_reset();
    dw_t   dws[$];
    resp_t got[$];
    for (int i = 0; i < 30; i++) begin
      dw_t d;
      d.write = 0;
      d.space = 2;
      d.adp   = 0;
      d.addr  = i % 16;
      d.wdata = 0;
      d.last  = (i == 29);
      dws.push_back(d);
    end
    fork
      drive(dws);
      begin
        repeat (10) @(posedge clk);
        rst <= 1'b1;
        @(posedge clk);
        rst <= 1'b0;
      end
    join_any
    disable fork;
    req.req_valid <= 1'b0;
    @(posedge clk);
    resp_q.delete();
    model_reset();
    // First cycle after reset: the driver is already presenting a request
    begin
      bit [31:0] none[$];
      resp_t r[$];
      rst <= 1'b1;
      repeat (2) @(posedge clk);
      rst <= 1'b0;
      req.req_valid <= 1'b1;
      req.req_write <= 1'b0;
      req.req_last <= 1'b1;
      req.req_space <= CsRouter;
      req.req_adp <= '0;
      req.req_addr <= 13'd1;
      @(posedge clk);
      checks++;
      if (!req.req_ready) begin
        errors++;
        $error("request not taken in the first cycle after reset");
      end
      while (!req.req_ready) @(posedge clk);
      req.req_valid <= 1'b0;
      collect(1, r);
      checks++;
      if (r[0].err || r[0].data !== model_read(2, 0, 1)) begin
        errors++;
        $error("first read after reset: %08h", r[0].data);
      end
    end
    repeat (5) @(posedge clk);
    checks++;
    if (resp_q.size() != 0) begin
      errors++;
      $error("stray responses after reset");
    end
    read_all("after reset in mid-traffic");
  endtask

  //--------------------------------------------------------------------------
  // Sleep entry and wake sources

  task automatic expect_pin(input bit value, input string what);
    @(negedge clk);
    checks++;
    if (sleep_ready !== value) begin
      errors++;
      $error("%s: sleep_ready %0b, expected %0b", what, sleep_ready, value);
    end
  endtask

  // Plugged, then Enumerated with Configuration Valid and the given Wake on bits
  task automatic enumerate_with(input bit [31:0] cs5);
    bit [31:0] data[$];
    if (IsDevice) begin
      lane_state[1] = LsUp;
      repeat (2) @(posedge clk);
      model_state = 1;
    end
    data.push_back(32'h8000_0000);
    write_run(2, 0, 3, data);
    model_state = IsDevice ? 2 : -1;
    data[0] = cs5;
    write_run(2, 0, 5, data);
    check_read(2, 0, 5, 2, "enumerated");
  endtask

  // Request Sleep while the stores are busy; enter exactly one cycle after
  // the idle input rises
  task automatic request_sleep(input bit [31:0] cs5);
    bit [31:0] data[$];
    stores_idle <= 1'b0;
    data.push_back(cs5 | 32'h1);
    write_run(2, 0, 5, data);
    repeat (20) @(posedge clk);
    check_read(2, 0, 5, 2, "waiting for idle stores");
    expect_pin(1'b0, "waiting for idle stores");
    @(posedge clk);
    stores_idle <= 1'b1;
    expect_pin(1'b0, "cycle in which the stores report idle");
    expect_pin(1'b1, "cycle after the stores report idle");
    model_state = 3;
    check_read(2, 0, 5, 2, "in Sleep");
  endtask

  // A wake source held for one cycle, then a read of ROUTER_CS_6 in the next
  task automatic pulse_and_read(input string source, input bit wakes);
    resp_t got[$];
    bit [31:0] none[$];
    bit [31:0] expected;
    @(posedge clk);
    case (source)
      "pin":   wake <= 1'b1;
      "plug":  hotplug <= 1'b1;
      default: usb3_activity <= 1'b1;
    endcase
    @(posedge clk);
    wake <= 1'b0;
    hotplug <= 1'b0;
    usb3_activity <= 1'b0;
    if (wakes) begin
      model_state = 1;
      rtr_store[5][0] = 1'b0;
      rtr_store[5][31] = 1'b0;
      rtr_store[3][31] = 1'b0;
    end
    expected = model_read(2, 0, 6);
    access (1'b0, 2, 0, 6, 1, none, got);
    checks++;
    if (got[0].err || got[0].data !== expected) begin
      errors++;
      $error("%s: ROUTER_CS_6 read in the first cycle after the wake source: %08h, expected %08h",
             source, got[0].data, expected);
    end
    expect_pin((state_now() == 3), {source, " after the wake source"});
    check_read(2, 0, 0, 16, {source, " router space"});
  endtask

  // A reset of one cycle in Sleep leaves Sleep, with no wake source
  task automatic test_sleep_reset();
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = LsDown;
    repeat (2) @(posedge clk);
    enumerate_with(32'h8000_0000);
    request_sleep(32'h8000_0000);
    @(posedge clk);
    rst <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    model_reset();
    expect_pin(1'b0, "first cycle after a reset of one cycle");
    repeat (4) @(posedge clk);
    expect_pin(1'b0, "after a reset of one cycle in Sleep");
    check_read(2, 0, 5, 1, "after a reset of one cycle in Sleep");
  endtask

  task automatic test_sleep();
    bit [31:0] data[$];
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = LsDown;
    repeat (2) @(posedge clk);

    // Entry waits for the stores, then the wake pin
    enumerate_with(32'h8000_0000);
    request_sleep(32'h8000_0000);
    pulse_and_read("pin", 1'b1);

    // Wake on Plug and Wake on USB3 clear: neither source wakes
    enumerate_with(32'h8000_0000);
    request_sleep(32'h8000_0000);
    pulse_and_read("plug", 1'b0);
    pulse_and_read("usb3", 1'b0);
    pulse_and_read("pin", 1'b1);

    // Wake on Plug
    enumerate_with(32'h8000_0002);
    request_sleep(32'h8000_0002);
    pulse_and_read("usb3", 1'b0);
    pulse_and_read("plug", 1'b1);

    // Wake on USB3
    enumerate_with(32'h8000_0004);
    request_sleep(32'h8000_0004);
    pulse_and_read("plug", 1'b0);
    pulse_and_read("usb3", 1'b1);

    // Sleep cleared before the stores are idle: the router stays Enumerated
    enumerate_with(32'h8000_0000);
    stores_idle <= 1'b0;
    data.push_back(32'h8000_0001);
    write_run(2, 0, 5, data);
    repeat (10) @(posedge clk);
    data[0] = 32'h8000_0000;
    write_run(2, 0, 5, data);
    stores_idle <= 1'b1;
    repeat (10) @(posedge clk);
    expect_pin(1'b0, "Sleep cleared before entry");
    check_read(2, 0, 5, 2, "Sleep cleared before entry");

    // Sleep cleared by a write in the cycle the stores become idle
    stores_idle <= 1'b0;
    data[0] = 32'h8000_0001;
    write_run(2, 0, 5, data);
    repeat (5) @(posedge clk);
    fork
      begin
        data[0] = 32'h8000_0000;
        write_run(2, 0, 5, data);
      end
      begin
        stores_idle <= 1'b1;
      end
    join
    repeat (5) @(posedge clk);
    expect_pin(1'b0, "Sleep cleared as the stores become idle");
    check_read(2, 0, 5, 2, "Sleep cleared as the stores become idle");

    // Upstream loss in Sleep: Uninitialized Unplugged with every register reset
    request_sleep(32'h8000_0006);
    lane_state[1] = LsDown;
    upstream_loss <= 1'b1;
    @(posedge clk);
    upstream_loss <= 1'b0;
    model_reset();
    // The unit acts on its registered copy of the loss, a cycle later
    @(posedge clk);
    expect_pin(1'b0, "upstream loss in Sleep");
    read_all("upstream loss in Sleep");

    // No wake source works outside Sleep
    enumerate_with(32'h8000_0006);
    pulse_and_read("pin", 1'b0);
    pulse_and_read("plug", 1'b0);
    pulse_and_read("usb3", 1'b0);
  endtask

  // Expected router space after a wake: state 1, with Sleep, Configuration
  // Valid and TopologyID Valid clear
  task automatic model_wake();
    model_state = 1;
    rtr_store[5][0] = 1'b0;
    rtr_store[5][31] = 1'b0;
    rtr_store[3][31] = 1'b0;
  endtask

  // One wake source pulsed in one cycle around Sleep entry. Cycle 2 stands
  // for the cycle c in which the core's idle is high, so the idle input here
  // is high from cycle 3 and entry without a wake or port change is in cycle
  // 4. Entry is decided in a cycle with the idle input high and no port change
  // in that cycle or the one before. A source counts in Sleep, and is kept
  // from cycle c on while the router is still Enumerated, in which case the
  // router spends exactly its first Sleep cycle there.
  task automatic sleep_race(input string source, input bit enabled, input int offset);
    localparam int Base = 2;
    localparam int Samples = 12;
    bit [31:0] data[$];
    bit [31:0] cs5;
    bit counts;
    int pulse_at;
    int decide;
    int entry;
    int woken_at;
    bit ready[Samples];
    string what;

    cs5 = 32'h8000_0000;
    if (enabled && source == "plug") cs5 |= 32'h2;
    if (enabled && source == "usb3") cs5 |= 32'h4;
    counts = (source == "pin") || enabled;
    what = $sformatf("%s (enabled %0b) at offset %0d from c", source, enabled, offset);

    pulse_at = Base + offset;
    decide = Base + 1;
    while (source == "plug" && (decide == pulse_at || decide == pulse_at + 1)) decide++;
    entry = decide + 1;
    if (!counts) woken_at = -1;
    else if (pulse_at >= entry) woken_at = pulse_at + 1;
    else if (pulse_at >= Base) woken_at = entry + 1;
    else woken_at = -1;

    enumerate_with(cs5);
    stores_idle <= 1'b0;
    data.push_back(cs5 | 32'h1);
    write_run(2, 0, 5, data);
    repeat (4) @(posedge clk);

    for (int n = 0; n < Samples; n++) begin
      bit pulse = (n == pulse_at);
      stores_idle <= (n > Base);
      wake <= pulse && (source == "pin");
      hotplug <= pulse && (source == "plug");
      usb3_activity <= pulse && (source == "usb3");
      @(negedge clk);
      ready[n] = sleep_ready;
      @(posedge clk);
    end
    wake <= 1'b0;
    hotplug <= 1'b0;
    usb3_activity <= 1'b0;

    for (int n = 0; n < Samples; n++) begin
      bit expected = (n >= entry) && (woken_at < 0 || n < woken_at);
      checks++;
      if (ready[n] !== expected) begin
        errors++;
        $error("%s: sleep_ready %0b at offset %0d, expected %0b", what, ready[n], n - Base,
               expected);
      end
    end

    if (woken_at >= 0) model_wake();
    else model_state = 3;
    check_read(2, 0, 0, 16, what);

    if (woken_at < 0) pulse_and_read("pin", 1'b1);
  endtask

  task automatic test_sleep_race();
    string sources[3] = '{"pin", "plug", "usb3"};
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = LsDown;
    repeat (2) @(posedge clk);
    foreach (sources[i]) begin
      for (int enabled = 0; enabled < 2; enabled++) begin
        if (sources[i] == "pin" && enabled == 1) continue;
        for (int offset = -1; offset <= 3; offset++) sleep_race(sources[i], 1'(enabled), offset);
      end
    end
  endtask

  // A wake pin pulse around entry while writes to ROUTER_CS_5 hold entry off.
  // Each write is taken in the cycle given by its bit of writes (bit k for
  // offset k from c). A wake from cycle c on is kept until the router enters
  // Sleep, which it then leaves in its first cycle there. A write that clears
  // Sleep before entry drops it and leaves the router Enumerated.
  task automatic sleep_hold(input int offset, input bit [3:0] writes, input bit clears);
    localparam int Base = 2;
    localparam int Samples = 12;
    bit [31:0] data[$];
    bit [31:0] written;
    int pulse_at;
    int decide;
    int entry;
    int woken_at;
    int taken;
    bit ready[Samples];
    resp_t got[$];
    string what;

    what = $sformatf("wake at offset %0d, ROUTER_CS_5 writes %04b, clearing %0b", offset, writes,
                     clears);
    pulse_at = Base + offset;
    decide = Base + 1;
    while (decide >= Base && decide - Base < 4 && writes[decide-Base]) decide++;
    entry = decide + 1;
    if (clears) entry = -1;
    if (clears) woken_at = -1;
    else if (pulse_at >= entry) woken_at = pulse_at + 1;
    else if (pulse_at >= Base) woken_at = entry + 1;
    else woken_at = -1;

    enumerate_with(32'h8000_0000);
    stores_idle <= 1'b0;
    data.push_back(32'h8000_0001);
    write_run(2, 0, 5, data);
    repeat (4) @(posedge clk);

    // Writes keep Sleep set and toggle Wake on USB3, or the last one clears Sleep
    taken   = 0;
    written = 32'h8000_0001;
    for (int n = 0; n < Samples; n++) begin
      bit write_now = (n >= Base) && (n - Base < 4) && writes[n-Base];
      stores_idle <= (n > Base);
      wake <= (n == pulse_at);
      req.req_valid <= write_now;
      req.req_write <= 1'b1;
      req.req_last <= 1'b1;
      req.req_space <= CsRouter;
      req.req_adp <= '0;
      req.req_addr <= 13'd5;
      if (write_now) begin
        written = (clears && taken == $countones(writes) - 1) ? 32'h8000_0000 : (written ^ 32'h4);
        req.req_wdata <= written;
        taken++;
      end
      @(negedge clk);
      ready[n] = sleep_ready;
      checks++;
      if (write_now && !req.req_ready) begin
        errors++;
        $error("%s: write not taken at offset %0d", what, n - Base);
      end
      @(posedge clk);
    end
    wake <= 1'b0;
    req.req_valid <= 1'b0;
    collect(taken, got);

    for (int n = 0; n < Samples; n++) begin
      bit expected = (entry >= 0) && (n >= entry) && (woken_at < 0 || n < woken_at);
      checks++;
      if (ready[n] !== expected) begin
        errors++;
        $error("%s: sleep_ready %0b at offset %0d, expected %0b", what, ready[n], n - Base,
               expected);
      end
    end

    rtr_store[5] = written;
    if (woken_at >= 0) model_wake();
    else if (clears) model_state = 2;
    else model_state = 3;
    check_read(2, 0, 0, 16, what);

    // A dropped wake stays dropped: the next entry is an ordinary one
    if (clears) begin
      request_sleep(32'h8000_0000);
      pulse_and_read("pin", 1'b1);
    end else if (woken_at < 0) begin
      pulse_and_read("pin", 1'b1);
    end
  endtask

  task automatic test_sleep_hold();
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = LsDown;
    repeat (2) @(posedge clk);
    for (int offset = -1; offset <= 2; offset++) begin
      sleep_hold(offset, 4'b0010, 1'b0);
      sleep_hold(offset, 4'b0110, 1'b0);
      sleep_hold(offset, 4'b1010, 1'b0);
      sleep_hold(offset, 4'b0010, 1'b1);
      sleep_hold(offset, 4'b0110, 1'b1);
    end
  endtask

  // A write that clears Sleep, accepted at a swept distance from the cycle
  // in which the idle input rises. Before or in that cycle it keeps the router
  // Enumerated, after it the router has entered Sleep and the write wakes it.
  task automatic test_sleep_clear();
    int accepted;
    int outcomes [int];
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = LsDown;
    repeat (2) @(posedge clk);

    for (int delay = 0; delay < 10; delay++) begin
      bit [31:0] data[$];
      int rise;
      string what;

      enumerate_with(32'h8000_0000);
      stores_idle <= 1'b0;
      data.push_back(32'h8000_0001);
      write_run(2, 0, 5, data);
      repeat (4) @(posedge clk);

      accepted = -1;
      rise = 4;
      fork
        begin
          repeat (delay) @(posedge clk);
          data[0] = 32'h8000_0000;
          write_run(2, 0, 5, data);
        end
        begin
          for (int n = 0; n < 24; n++) begin
            stores_idle <= (n >= rise);
            @(posedge clk);
            if (req.req_valid && req.req_ready && req.req_write && accepted < 0) accepted = n;
          end
        end
      join
      repeat (4) @(posedge clk);

      what = $sformatf("Sleep cleared with the write %0d cycles after the idle input rose",
                       accepted - rise);
      if (accepted < 0) begin
        errors++;
        $error("clearing write was never accepted");
        continue;
      end
      outcomes[accepted-rise]++;

      if (accepted <= rise) model_state = 2;
      else model_wake();
      expect_pin(1'b0, what);
      check_read(2, 0, 0, 16, what);
    end

    // The sweep must place the write from two cycles before the rise to two after
    for (int k = -2; k <= 2; k++) begin
      checks++;
      if (!outcomes.exists(k)) begin
        errors++;
        $error("no clearing write %0d cycles after the idle input rose", k);
      end
    end
  endtask

  initial begin
    string test;
    product = IsDevice ? 16'h0002 : 16'h0001;
    for (int a = 0; a <= MaxAdp; a++) lane_state[a] = LsDown;
    req.req_valid = 1'b0;
    counters_idle();
    model_reset();
    if (!$value$plusargs("test=%s", test)) test = "regs";
    do_reset();
    @(posedge clk);

    case (test)
      "regs": test_regs();
      "state": test_state();
      "counters": begin
        test_counters();
        test_saturation();
      end
      "path": test_path();
      "reset": test_reset();
      "sleep": test_sleep();
      "sleep_race": test_sleep_race();
      "sleep_clear": test_sleep_clear();
      "sleep_hold": test_sleep_hold();
      "sleep_reset": test_sleep_reset();
      default: $fatal(1, "unknown test %s", test);
    endcase

    repeat (5) @(posedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule

module hu_cfg_tb_host;
  hu_cfg_tb #(.Build(hu_build_pkg::BuildHost)) tb ();
endmodule

module hu_cfg_tb_device;
  hu_cfg_tb #(.Build(hu_build_pkg::BuildDevice)) tb ();
endmodule
