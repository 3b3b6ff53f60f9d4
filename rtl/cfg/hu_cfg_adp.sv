// Adapter configuration space of one adapter: basic registers and the Lane,
// USB4 Port, USB3 or PCIe capability that its role carries
module hu_cfg_adp
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e             Build     = BuildHost,
    parameter int unsigned        Adp       = 0,
    parameter logic        [15:0] VendorId  = 16'h0000,
    parameter logic        [15:0] ProductId = 16'h0000
) (
    input logic clk,
    input logic rst,
    input logic upstream_loss,

    input  logic        wr_valid,
    input  logic [ 3:0] wr_addr,
    input  logic [31:0] wr_data,
    input  logic [ 3:0] rd_addr,
    output logic [31:0] rd_data,

    input  lane_state_e lane_state,
    input  logic        link_up,
    input  logic        remote_term,
    output adp_ctl_t    ctl,
    input  pcie_sts_t   pcie_sts,
    output pcie_ctl_t   pcie_ctl
);

  localparam adp_role_e Role = adp_role(Build, Adp);
  localparam bit IsLane = (Role == RoleLane0) || (Role == RoleLane1);
  localparam bit IsUsb3 = (Role == RoleUsb3Down) || (Role == RoleUsb3Up);
  localparam bit IsPcie = (Role == RolePcieDown) || (Role == RolePcieUp);
  localparam bit IsPcieDown = (Role == RolePcieDown);
  localparam bit Writable = (Role != RoleLane1);
  localparam bit HasTable = has_path_table(Build, Adp);
  localparam adp_type_t Type = adp_type(Build, Adp);
  localparam logic [7:0] NextCap = (IsLane || IsUsb3 || IsPcie) ? 8'(AdpCapFirst) : 8'h00;
  localparam hopid_t MaxHopId = HasTable ? hopid_t'(NumHopIds - 1) : hopid_t'(0);
  localparam int unsigned Cells = buf_cells(Build, Adp);
  localparam int unsigned NfcCells = nfc_cells(Build, Adp);
  localparam logic [9:0] LinkCredits = 10'(shared_cells(Build, Adp));

  localparam logic [3:0] AddrCs0 = 4'h0;
  localparam logic [3:0] AddrCs1 = 4'h1;
  localparam logic [3:0] AddrCs2 = 4'h2;
  localparam logic [3:0] AddrCs3 = 4'h3;
  localparam logic [3:0] AddrCs4 = 4'h4;
  localparam logic [3:0] AddrCap0 = 4'h8;
  localparam logic [3:0] AddrCap1 = 4'h9;
  localparam logic [3:0] AddrPort0 = 4'hA;
  localparam logic [3:0] AddrPort1 = 4'hB;

  logic defaults;
  logic wr_ok;
  logic lane_disable_q;
  logic lock_q;
  logic dhp_q;
  logic path_enable_q;
  logic u3_valid_q;
  logic pcie_pe_q;
  logic pcie_rst_q;
  // Written words keep only their writable fields
  /* verilator lint_off UNUSEDSIGNAL */
  lane_cs1_t lane_view;
  port_cs1_t port_view;
  usb3_cs1_t usb3_view;
  pcie_cs1_t pcie_view;
  /* verilator lint_on UNUSEDSIGNAL */

  assign defaults = rst || upstream_loss;
  assign lane_view = lane_cs1_t'(wr_data);
  assign port_view = port_cs1_t'(wr_data);
  assign usb3_view = usb3_cs1_t'(wr_data);
  assign pcie_view = pcie_cs1_t'(wr_data);

  // The Lane 1 adapter ignores every write to its space
  assign wr_ok = wr_valid && Writable;

  // Lane and USB4 Port capabilities. Lock and DHP are read before the write,
  // so DHP written together with a Lock that was clear still takes effect.
  always_ff @(posedge clk) begin
    if (defaults) begin
      lane_disable_q <= 1'b0;
      lock_q <= 1'b0;
      dhp_q <= 1'b0;
    end else if (IsLane) begin
      if (wr_ok && (wr_addr == AddrCap1)) lane_disable_q <= lane_view.lane_disable;
      if (wr_ok && (wr_addr == AddrPort1)) begin
        lock_q <= port_view.lock;
        if (!lock_q) dhp_q <= port_view.dhp;
      end
    end
  end

  // USB3 capability
  always_ff @(posedge clk) begin
    if (defaults) begin
      path_enable_q <= 1'b0;
      u3_valid_q <= 1'b0;
    end else if (IsUsb3 && wr_ok && (wr_addr == AddrCap1)) begin
      path_enable_q <= usb3_view.path_enable;
      u3_valid_q <= usb3_view.valid;
    end
  end

  // PCIe capability. RST is the CM's own PERST request only in a Downstream
  // adapter; an Upstream adapter reads back the PERST# it drives.
  always_ff @(posedge clk) begin
    if (defaults) begin
      pcie_pe_q  <= 1'b0;
      pcie_rst_q <= 1'b0;
    end else if (IsPcie && wr_ok && (wr_addr == AddrCap1)) begin
      pcie_pe_q <= pcie_view.pe;
      if (IsPcieDown) pcie_rst_q <= pcie_view.rst;
    end
  end

  // Read mux
  always_ff @(posedge clk) begin
    rd_data <= '0;
    unique case (rd_addr)
      AddrCs0: rd_data <= {ProductId, VendorId};
      AddrCs1: rd_data <= {24'h000000, NextCap};
      AddrCs2: rd_data <= adp_cs2_t'{AdpCs2Fixed, Type.protocol, Type.version, Type.subtype};
      AddrCs3:
      rd_data <= adp_cs3_t'{
          rsvd26: '0,
          adapter: adp_field_t'(Adp),
          rsvd17: '0,
          max_out_hopid: MaxHopId,
          rsvd7: '0,
          max_in_hopid: MaxHopId
      };
      AddrCs4:
      rd_data <= adp_cs4_t'{
          rsvd30: '0,
          link_credits: LinkCredits,
          total_buffers: 10'(Cells),
          nfc_buffers: 10'(NfcCells)
      };
      AddrCap0: begin
        if (IsLane) rd_data <= cap_hdr_t'{rsvd16: '0, cap_id: CapIdLane, next: 8'(LaneCapPort)};
        else if (IsUsb3) rd_data <= cap_hdr_t'{rsvd16: '0, cap_id: CapIdUsb3, next: 8'h00};
        else if (IsPcie) rd_data <= cap_hdr_t'{rsvd16: '0, cap_id: CapIdPcie, next: 8'h00};
      end
      AddrCap1: begin
        if (IsLane)
          rd_data <= lane_cs1_t'{
              rsvd31: 1'b0,
              state: lane_state,
              rsvd15: '0,
              lane_disable: lane_disable_q,
              rsvd0: '0
          };
        else if (IsUsb3)
          rd_data <= usb3_cs1_t'{
              path_enable: path_enable_q,
              valid: u3_valid_q,
              rsvd1: '0,
              remote_term: remote_term
          };
        else if (IsPcie)
          rd_data <= pcie_cs1_t'{
              pe: pcie_pe_q,
              rst: IsPcieDown ? pcie_rst_q : pcie_sts.perst,
              rsvd19: '0,
              rx_ei: pcie_sts.rx_ei,
              tx_ei: pcie_sts.tx_ei,
              link_up: pcie_sts.link_up,
              rsvd5: '0,
              ltssm: pcie_sts.ltssm
          };
      end
      AddrPort0: begin
        if (IsLane) rd_data <= cap_hdr_t'{rsvd16: '0, cap_id: CapIdPort, next: 8'h00};
      end
      AddrPort1: begin
        if (IsLane)
          rd_data <= port_cs1_t'{link_up: link_up, rsvd2: '0, dhp: dhp_q, lock: lock_q};
      end
      default: rd_data <= '0;
    endcase
  end

  assign ctl = '{
          lane_disable: lane_disable_q,
          lock: lock_q,
          dhp: dhp_q,
          u3_path_enable: path_enable_q,
          u3_valid: u3_valid_q
      };

  assign pcie_ctl = '{pe: pcie_pe_q, rst: pcie_rst_q};

endmodule
