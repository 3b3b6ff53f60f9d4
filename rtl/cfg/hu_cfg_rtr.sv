// Router configuration space, its capabilities and the router state machine.
// A read registers its word a cycle after any write before it has landed,
// and upstream loss puts every field back to its reset value at once. Sleep
// is entered once the core reports every store idle, and a wake that comes
// while entry is being decided is kept for the first cycle in Sleep.
module hu_cfg_rtr
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e        Build     = BuildHost,
    parameter logic   [15:0] VendorId  = 16'h0000,
    parameter logic   [15:0] ProductId = 16'h0000
) (
    input logic clk,
    input logic rst,
    input logic upstream_loss,

    input  logic        wr_valid,
    input  logic [ 3:0] wr_addr,
    input  logic [31:0] wr_data,
    input  logic [ 3:0] rd_addr,
    output logic [31:0] rd_data,

    input  logic     upstream_up,
    input  logic     stores_idle,
    input  logic     wake,
    input  logic     hotplug,
    input  logic     usb3_activity,
    output rtr_ctl_t rtr,
    output logic     sleep_ready,
    output logic     unplugged
);

  localparam int unsigned UpAdp = upstream_adapter(Build);
  localparam router_state_e StateAtReset = (Build == BuildHost) ? RsPlugged : RsUnplugged;
  localparam logic [7:0] Revision = 8'h01;
  localparam logic [31:0] BuildCode = (Build == BuildHost) ? BuildCodeHost : BuildCodeDevice;

  // Register addresses
  localparam logic [3:0] AddrCs0 = 4'h0;
  localparam logic [3:0] AddrCs1 = 4'h1;
  localparam logic [3:0] AddrCs2 = 4'h2;
  localparam logic [3:0] AddrCs3 = 4'h3;
  localparam logic [3:0] AddrCs4 = 4'h4;
  localparam logic [3:0] AddrCs5 = 4'h5;
  localparam logic [3:0] AddrCs6 = 4'h6;
  localparam logic [3:0] AddrTmuHdr = 4'h8;
  localparam logic [3:0] AddrTmu1 = 4'h9;
  localparam logic [3:0] AddrTmu2 = 4'hA;
  localparam logic [3:0] AddrVsecHdr = 4'hC;
  localparam logic [3:0] AddrVsecBuild = 4'hD;
  localparam logic [3:0] AddrVsecScratch = 4'hE;
  localparam logic [3:0] AddrVsecVersion = 4'hF;

  // Design version 2.0
  localparam logic [7:0] VersionMajor = 8'h02;
  localparam logic [7:0] VersionMinor = 8'h00;

  router_cs1_t cs1_q;
  logic [31:0] topo_low_q;
  router_cs3_t cs3_q;
  router_cs4_t cs4_q;
  router_cs5_t cs5_q;
  logic config_ready_q;
  router_state_e state_q;
  tmu_cs1_t tmu1_q;
  tmu_cs2_t tmu2_q;
  logic [31:0] scratch_q;

  logic defaults;
  logic wr_cs1;
  logic wr_cs2;
  logic wr_cs3;
  logic wr_cs4;
  logic wr_cs5;
  logic wr_tmu1;
  logic wr_tmu2;
  logic wr_scratch;
  // Written words keep only their writable fields
  /* verilator lint_off UNUSEDSIGNAL */
  router_cs1_t wr_cs1_view;
  router_cs3_t wr_cs3_view;
  router_cs4_t wr_cs4_view;
  router_cs5_t wr_cs5_view;
  tmu_cs2_t wr_tmu2_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic deciding;
  logic enter_sleep;
  logic wake_event;
  logic wake_event_q;
  logic hotplug_q;
  logic wake_kept_q;
  logic sleep_cleared;
  logic leave_sleep;

  assign defaults = rst || upstream_loss;

  assign wr_cs1 = wr_valid && (wr_addr == AddrCs1);
  assign wr_cs2 = wr_valid && (wr_addr == AddrCs2);
  assign wr_cs3 = wr_valid && (wr_addr == AddrCs3);
  assign wr_cs4 = wr_valid && (wr_addr == AddrCs4);
  assign wr_cs5 = wr_valid && (wr_addr == AddrCs5);
  assign wr_tmu1 = wr_valid && (wr_addr == AddrTmu1);
  assign wr_tmu2 = wr_valid && (wr_addr == AddrTmu2);
  assign wr_scratch = wr_valid && (wr_addr == AddrVsecScratch);

  assign wr_cs1_view = router_cs1_t'(wr_data);
  assign wr_cs3_view = router_cs3_t'(wr_data);
  assign wr_cs4_view = router_cs4_t'(wr_data);
  assign wr_cs5_view = router_cs5_t'(wr_data);
  assign wr_tmu2_view = tmu_cs2_t'(wr_data);

  // Sleep is taken from Enumerated only, in the cycle after the core reported
  // idle. A write to ROUTER_CS_5 holds entry off for its cycle, so a Sleep
  // cleared by it is never entered. A port change in this or the previous
  // cycle holds it off too, because its Hot Plug Event may not yet show in
  // the idle input and must not go out in Sleep.
  assign deciding = (state_q == RsEnumerated) && cs5_q.sleep && stores_idle;
  assign enter_sleep = deciding && !wr_cs5 && !hotplug && !hotplug_q;
  assign wake_event = wake || (cs5_q.wake_on_plug && hotplug) ||
      (cs5_q.wake_on_usb3 && usb3_activity);

  // A wake in a deciding cycle or the one before it is kept while the router
  // stays Enumerated with Sleep set, and takes the router out again in its
  // first Sleep cycle. Clearing Sleep drops it.
  always_ff @(posedge clk) begin
    if (defaults || leave_sleep || !cs5_q.sleep) wake_kept_q <= 1'b0;
    else if (deciding && (wake_event || wake_event_q)) wake_kept_q <= 1'b1;
    else if (state_q != RsEnumerated && state_q != RsSleep) wake_kept_q <= 1'b0;
  end

  // A write that clears Sleep after entry counts as a wake, so Sleep never
  // reads 0 in state 3
  assign sleep_cleared = (state_q == RsSleep) && wr_cs5 && !wr_cs5_view.sleep;

  assign leave_sleep   = (state_q == RsSleep) && (wake_event || wake_kept_q || sleep_cleared);

  always_ff @(posedge clk) begin
    if (defaults) begin
      wake_event_q <= 1'b0;
      hotplug_q <= 1'b0;
    end else begin
      wake_event_q <= wake_event;
      hotplug_q <= hotplug;
    end
  end

  // Basic registers
  always_ff @(posedge clk) begin
    if (defaults) begin
      cs1_q <= '{
          revision: Revision,
          rsvd23: 1'b0,
          depth: 3'd0,
          max_adapter: 6'(max_adapter(Build)),
          upstream_adapter: 6'(UpAdp),
          next_cap: 8'(RouterCapTmu)
      };
      topo_low_q <= '0;
      cs3_q <= '0;
      cs4_q <= '{usb4_version: Usb4Version, rsvd16: 8'h00, cmuv: 8'h00, notif_timeout: 8'h00};
      cs5_q <= '0;
      config_ready_q <= 1'b0;
    end else begin
      if (wr_cs1) cs1_q.depth <= wr_cs1_view.depth;
      if (wr_cs2) topo_low_q <= wr_data;
      if (wr_cs3) cs3_q.topo_high <= wr_cs3_view.topo_high;

      if (leave_sleep) cs3_q.topo_valid <= 1'b0;
      else if (wr_cs3) cs3_q.topo_valid <= wr_cs3_view.topo_valid;

      if (wr_cs4) begin
        cs4_q.notif_timeout <= wr_cs4_view.notif_timeout;
        cs4_q.cmuv <= wr_cs4_view.cmuv;
      end

      if (leave_sleep) begin
        cs5_q.config_valid <= 1'b0;
        cs5_q.sleep <= 1'b0;
      end else if (wr_cs5) begin
        cs5_q.config_valid <= wr_cs5_view.config_valid;
        cs5_q.sleep <= wr_cs5_view.sleep;
      end
      if (wr_cs5) begin
        cs5_q.wake_on_usb3 <= wr_cs5_view.wake_on_usb3;
        cs5_q.wake_on_plug <= wr_cs5_view.wake_on_plug;
      end

      config_ready_q <= cs5_q.config_valid && !leave_sleep;
    end
  end

  // TMU capability and VSEC scratch
  always_ff @(posedge clk) begin
    if (defaults) begin
      tmu1_q <= '0;
      tmu2_q <= '0;
      scratch_q <= '0;
    end else begin
      if (wr_tmu1) tmu1_q <= tmu_cs1_t'(wr_data);
      if (wr_tmu2) begin
        tmu2_q.adp_ts_interval <= wr_tmu2_view.adp_ts_interval;
        tmu2_q.dir_switch_n <= wr_tmu2_view.dir_switch_n;
      end
      if (wr_scratch) scratch_q <= wr_data;
    end
  end

  // Router state
  always_ff @(posedge clk) begin
    if (defaults) begin
      state_q <= StateAtReset;
    end else begin
      unique case (state_q)
        RsUnplugged: if (upstream_up) state_q <= RsPlugged;
        RsPlugged: if (cs3_q.topo_valid) state_q <= RsEnumerated;
        RsEnumerated: begin
          if (enter_sleep) state_q <= RsSleep;
          else if (!cs3_q.topo_valid) state_q <= RsPlugged;
        end
        RsSleep: if (leave_sleep) state_q <= RsPlugged;
        default: state_q <= StateAtReset;
      endcase
    end
  end

  // Sleep Ready leaves on a register of its own, loaded with the state, since
  // the router port and the PCIe adapters' sleep input have no time left for
  // the state decode and its other loads
  logic sleep_ready_q;

  always_ff @(posedge clk) begin
    if (defaults) sleep_ready_q <= 1'b0;
    else if (enter_sleep) sleep_ready_q <= 1'b1;
    else if (leave_sleep) sleep_ready_q <= 1'b0;
  end

  // Read mux
  always_ff @(posedge clk) begin
    unique case (rd_addr)
      AddrCs0: rd_data <= {ProductId, VendorId};
      AddrCs1: rd_data <= cs1_q;
      AddrCs2: rd_data <= topo_low_q;
      AddrCs3: rd_data <= cs3_q;
      AddrCs4: rd_data <= cs4_q;
      AddrCs5: rd_data <= cs5_q;
      AddrCs6:
      rd_data <= router_cs6_t'{
          rsvd9: '0,
          config_ready: config_ready_q,
          rsvd6: '0,
          state: state_q,
          rsvd1: '0,
          sleep_ready: (state_q == RsSleep)
      };
      AddrTmuHdr: rd_data <= cap_hdr_t'{rsvd16: '0, cap_id: CapIdTmu, next: 8'(RouterCapVsec)};
      AddrTmu1: rd_data <= tmu1_q;
      AddrTmu2: rd_data <= tmu2_q;
      AddrVsecHdr: rd_data <= {8'h00, VsecId, CapIdVsec, 8'h00};
      AddrVsecBuild: rd_data <= BuildCode;
      AddrVsecScratch: rd_data <= scratch_q;
      AddrVsecVersion: rd_data <= {16'h0000, VersionMajor, VersionMinor};
      default: rd_data <= '0;
    endcase
  end

  assign rtr = '{
          topo_id: {cs3_q.topo_high, topo_low_q},
          topo_valid: cs3_q.topo_valid,
          depth: cs1_q.depth,
          notif_timeout: cs4_q.notif_timeout,
          config_valid: cs5_q.config_valid,
          sleep_req: cs5_q.sleep,
          asleep: (state_q == RsSleep)
      };

  assign sleep_ready = sleep_ready_q;
  assign unplugged = (state_q == RsUnplugged);

endmodule
