// Adapter tables of the two builds
package hu_build_pkg;

  import hu_pkg::*;

  typedef enum logic {
    BuildHost   = 1'b0,
    BuildDevice = 1'b1
  } build_e;

  typedef enum logic [3:0] {
    RoleNone,
    RoleControl,
    RoleLane0,
    RoleLane1,
    RoleHia,
    RoleUsb3Down,
    RoleUsb3Up,
    RolePcieDown,
    RolePcieUp
  } adp_role_e;

  localparam int unsigned NumPorts = 3;  // USB4 ports of the larger build

  // Highest adapter number of either build, for sizing. The build's own
  // value is what ROUTER_CS_1 reports.
  localparam int unsigned MaxAdapter = NumAdp - 1;

  function automatic int unsigned max_adapter(input build_e build);
    return (build == BuildHost) ? 8 : 9;
  endfunction

  // Cell counts and reserves
  localparam int unsigned LaneCells = 128;
  localparam int unsigned LaneNfcCells = 4;
  localparam int unsigned LaneSharedCells = 32;
  localparam int unsigned ProtoCells = 16;
  localparam int unsigned CtlCells = 16;

  // Egress output buffer, internal beats
  localparam int unsigned LaneTxBufBeats = 32;
  localparam int unsigned ProtoTxBufBeats = 16;

  // The crossbar reserves a whole packet per request and the PCIe adapter
  // keeps each segment until its last beat is in, so a 16-beat buffer let
  // only two segments toward the port at once and held the receive side to
  // about 15 bytes per cycle. Three are needed for the PCIe rate.
  localparam int unsigned PcieTxBufBeats = 24;

  function automatic adp_role_e adp_role(input build_e build, input int unsigned adp);
    unique case (adp)
      0: return RoleControl;
      1, 3: return RoleLane0;
      2, 4: return RoleLane1;
      5: return (build == BuildHost) ? RoleHia : RoleLane0;
      6: return (build == BuildHost) ? RoleUsb3Down : RoleLane1;
      7: return (build == BuildHost) ? RoleUsb3Down : RoleUsb3Up;
      8: return (build == BuildHost) ? RolePcieDown : RolePcieUp;
      9: return (build == BuildHost) ? RoleNone : RolePcieDown;
      default: return RoleNone;
    endcase
  endfunction

  function automatic int unsigned upstream_adapter(input build_e build);
    return (build == BuildHost) ? 5 : 1;
  endfunction

  function automatic int unsigned num_ports(input build_e build);
    return (build == BuildHost) ? 2 : 3;
  endfunction

  // Lane 0 adapter of USB4 port p
  function automatic int unsigned port_adapter(input int unsigned port);
    return 2 * port + 1;
  endfunction

  function automatic bit has_xbar_port(input build_e build, input int unsigned adp);
    adp_role_e role;
    role = adp_role(build, adp);
    return role inside {RoleControl, RoleLane0, RoleHia, RoleUsb3Down, RoleUsb3Up, RolePcieDown,
                        RolePcieUp};
  endfunction

  function automatic bit has_path_table(input build_e build, input int unsigned adp);
    adp_role_e role;
    role = adp_role(build, adp);
    return role inside {RoleLane0, RoleHia, RoleUsb3Down, RoleUsb3Up, RolePcieDown, RolePcieUp};
  endfunction

  function automatic bit is_pcie(input build_e build, input int unsigned adp);
    return adp_role(build, adp) inside {RolePcieDown, RolePcieUp};
  endfunction

  // Type triplets of every role (Protocol, Version, Subtype), as the
  // reference's adapter table gives them. That table says its values are
  // not settled, so they are kept here and nowhere else.
  function automatic adp_type_t role_type(input adp_role_e role);
    unique case (role)
      RoleLane0, RoleLane1: return '{8'h00, 8'h00, 8'h01};
      RoleHia: return '{8'h10, 8'h01, 8'h01};
      RoleUsb3Down: return '{8'h20, 8'h01, 8'h01};
      RoleUsb3Up: return '{8'h20, 8'h01, 8'h02};
      RolePcieDown: return '{8'h10, 8'h01, 8'h02};
      RolePcieUp: return '{8'h0E, 8'h01, 8'h01};
      default: return '{8'h00, 8'h00, 8'h00};
    endcase
  endfunction

  function automatic adp_type_t adp_type(input build_e build, input int unsigned adp);
    return role_type(adp_role(build, adp));
  endfunction

  function automatic int unsigned buf_cells(input build_e build, input int unsigned adp);
    unique case (adp_role(
        build, adp
    ))
      RoleLane0: return LaneCells;
      RoleControl: return CtlCells;
      RoleHia, RoleUsb3Down, RoleUsb3Up, RolePcieDown, RolePcieUp: return ProtoCells;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned nfc_cells(input build_e build, input int unsigned adp);
    return (adp_role(build, adp) == RoleLane0) ? LaneNfcCells : 0;
  endfunction

  function automatic int unsigned shared_cells(input build_e build, input int unsigned adp);
    return (adp_role(build, adp) == RoleLane0) ? LaneSharedCells : 0;
  endfunction

  function automatic int unsigned tx_buf_beats(input build_e build, input int unsigned adp);
    if (adp_role(build, adp) == RoleLane0) return LaneTxBufBeats;
    if (is_pcie(build, adp)) return PcieTxBufBeats;
    return ProtoTxBufBeats;
  endfunction

  // Crossbar ports in adapter order: host 0 1 3 5 6 7 8, device 0 1 3 5 7 8 9
  function automatic int unsigned num_xbar_ports(input build_e build);
    int unsigned count;
    count = 0;
    for (int unsigned adp = 0; adp <= MaxAdapter; adp++) count += has_xbar_port(build, adp);
    return count;
  endfunction

  localparam int unsigned MaxXbarPorts = 7;

  function automatic int unsigned xbar_adapter(input build_e build, input int unsigned port);
    int unsigned found;
    found = 0;
    for (int unsigned adp = 0; adp <= MaxAdapter; adp++) begin
      if (has_xbar_port(build, adp)) begin
        if (found == port) return adp;
        found++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned xbar_port(input build_e build, input int unsigned adp);
    int unsigned found;
    found = 0;
    for (int unsigned a = 0; a < adp; a++) begin
      if (has_xbar_port(build, a)) found++;
    end
    return found;
  endfunction

  // Protocol adapters, which the tops instantiate around the core
  function automatic bit is_proto(input build_e build, input int unsigned adp);
    return
        adp_role(build, adp) inside {RoleHia, RoleUsb3Down, RoleUsb3Up, RolePcieDown, RolePcieUp};
  endfunction

  function automatic int unsigned num_proto(input build_e build);
    int unsigned count;
    count = 0;
    for (int unsigned adp = 0; adp <= MaxAdapter; adp++) count += is_proto(build, adp);
    return count;
  endfunction

  localparam int unsigned MaxProto = 4;

  function automatic int unsigned proto_adapter(input build_e build, input int unsigned index);
    int unsigned found;
    found = 0;
    for (int unsigned adp = 0; adp <= MaxAdapter; adp++) begin
      if (is_proto(build, adp)) begin
        if (found == index) return adp;
        found++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned proto_index(input build_e build, input int unsigned adp);
    int unsigned found;
    found = 0;
    for (int unsigned a = 0; a < adp; a++) begin
      if (is_proto(build, a)) found++;
    end
    return found;
  endfunction

  // PCIe adapters, in adapter order: host 8, device 8 9
  function automatic int unsigned num_pcie(input build_e build);
    int unsigned count;
    count = 0;
    for (int unsigned adp = 0; adp <= MaxAdapter; adp++) count += is_pcie(build, adp);
    return count;
  endfunction

  function automatic int unsigned pcie_adapter(input build_e build, input int unsigned index);
    int unsigned found;
    found = 0;
    for (int unsigned adp = 0; adp <= MaxAdapter; adp++) begin
      if (is_pcie(build, adp)) begin
        if (found == index) return adp;
        found++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned pcie_index(input build_e build, input int unsigned adp);
    int unsigned found;
    found = 0;
    for (int unsigned a = 0; a < adp; a++) begin
      if (is_pcie(build, a)) found++;
    end
    return found;
  endfunction

  // USB4 port of a lane adapter
  function automatic int unsigned adapter_port(input int unsigned adp);
    return (adp - 1) / 2;
  endfunction

endpackage
