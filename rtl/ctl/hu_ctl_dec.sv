// Request decoder of the control unit. From the head of the packet under
// work it decides whether the packet is dropped, forwarded, answered with an
// error Notification or executed here, and which error and port go with it.
// It also keeps the duplicate filter, the last local Read or Write Request
// answered with a response, which a repeated Write Request is matched
// against. A packet that would need a cell of a destination whose share of
// the store is used up is dropped and counted.
module hu_ctl_dec
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
  import hu_ctl_pkg::*;
#(
    parameter build_e              Build     = BuildHost,
    parameter logic   [NumAdp-1:0] DownPorts = '0
) (
    input logic clk,
    input logic rst,
    input logic forget,

    input logic decide,
    input logic req_failed,

    input tag_t                  tag,
    input logic                  ok,
    input logic     [      31:0] crc,
    input route_t                route,
    input req_dw3_t              dw3,
    input route_t                topo_id,
    input logic                  topo_valid,
    input logic     [       2:0] depth,
    input logic     [NumAdp-1:0] adp_up,
    input logic     [NumAdp-1:0] room,

    output act_e        act,
    output adp_t        dest,
    output event_code_e err_code,
    output adp_field_t  err_adp,
    output logic        count_drop
);

  localparam int unsigned UpAdp = upstream_adapter(Build);
  localparam len_t MinCtlLen = len_t'(16);
  localparam len_t MinPktLen = len_t'(12);

  // Size of a configuration space in DWs, zero where it does not exist
  function automatic cfg_addr_t space_limit(input cfg_space_e space, input adp_field_t adp);
    cfg_addr_t limit;
    limit = '0;
    if (space == CsRouter) begin
      limit = RouterSpaceDws;
    end else if (adp <= adp_field_t'(max_adapter(Build))) begin
      for (int a = 0; a <= MaxAdapter; a++) begin
        if (adp == adp_field_t'(a)) begin
          unique case (space)
            CsCounter: limit = CntSpaceDws;
            CsPath: limit = has_path_table(Build, a) ? PathSpaceDws : cfg_addr_t'(0);
            default: begin
              unique case (adp_role(
                  Build, a
              ))
                RoleLane0, RoleLane1: limit = LaneSpaceDws;
                RoleUsb3Down, RoleUsb3Up: limit = Usb3SpaceDws;
                RolePcieDown, RolePcieUp: limit = PcieSpaceDws;
                default: limit = AdpBasicDws;
              endcase
            end
          endcase
        end
      end
    end
    return limit;
  endfunction

  notif_dw3_t dw3_notif;
  logic route_match;
  logic route_local;
  logic [7:0] target;
  logic has_target;
  logic malformed;
  logic size_bad;
  logic addr_bad;
  logic dup;
  logic [13:0] req_end;
  logic local_request;
  logic full;
  logic last_valid_q;
  seq_t last_seq_q;
  logic [31:0] last_crc_q;

  // Reserved fields
  logic unused_bits;
  assign unused_bits = ^{dw3_notif.seq, dw3_notif.rsvd29, dw3_notif.adapter};

  assign dw3_notif   = notif_dw3_t'(dw3);

  // Route string against this router's own

  always_comb begin
    route_match = 1'b1;
    target = 8'h00;
    for (int k = 1; k <= RouteLevels; k++) begin
      if (k <= int'(depth)) route_match &= (route[8*k-1-:8] == topo_id[8*k-1-:8]);
      else route_match &= (route[8*k-1-:8] == 8'h00);
      if (k == int'(depth) + 1) target = route[8*k-1-:8];
    end
  end

  assign route_local = !topo_valid || route_match;
  assign has_target = (depth < 3'(RouteLevels));

  // Length, size and address checks

  assign malformed = (tag.len[1:0] != 2'b00) || (tag.len < MinPktLen);
  assign size_bad = (dw3.size == '0) || (dw3.size > cfg_size_t'(MaxCtlDataDws));
  assign req_end = 14'(dw3.addr) + 14'(dw3.size);
  assign addr_bad = (req_end > 14'(space_limit(dw3.cs, dw3.adapter)));
  assign dup = last_valid_q && (last_seq_q == dw3.seq) && (last_crc_q == crc);

  // Decision

  always_comb begin
    act = ActDrop;
    dest = adp_t'(UpAdp);
    err_code = EvErrAdp;
    err_adp = dw3.adapter;
    count_drop = 1'b0;

    if (!ok || malformed) begin
      count_drop = 1'b1;
    end else if (tag.in_adp != adp_t'(UpAdp)) begin
      act = ActFwd;
    end else if (!route_local) begin
      err_adp = adp_field_t'(target);
      if (!has_target || (target >= 8'(NumAdp)) || !DownPorts[adp_t'(target)]) begin
        act = ActErr;
        err_code = EvErrAdp;
      end else if (!adp_up[adp_t'(target)]) begin
        act = ActErr;
        err_code = EvErrConn;
      end else begin
        act  = ActFwd;
        dest = adp_t'(target);
      end
    end else begin
      unique case (tag.pdf)
        CtlRead: begin
          if (size_bad || (tag.len != MinCtlLen)) begin
            act = ActErr;
            err_code = EvErrLen;
          end else if (addr_bad) begin
            act = ActErr;
            err_code = EvErrAddr;
          end else begin
            act = ActRead;
          end
        end
        CtlWrite: begin
          if (size_bad || (tag.len != MinCtlLen + len_t'({dw3.size, 2'b00}))) begin
            act = ActErr;
            err_code = EvErrLen;
          end else if (addr_bad) begin
            act = ActErr;
            err_code = EvErrAddr;
          end else if (dup) begin
            act = ActReplay;
          end else begin
            act = ActWrite;
          end
        end
        CtlNotifAck: act = ActAck;
        CtlNotif: begin
          if (dw3_notif.code == EvHotPlugAck) act = ActAck;
          else count_drop = 1'b1;
        end
        default: count_drop = 1'b1;
      endcase
    end
    if (act == ActErr) count_drop = 1'b1;

    // No cell left in the destination's share
    full = ((act == ActFwd) || (act == ActRead) || (act == ActWrite) || (act == ActReplay)) &&
        !room[dest];
    if (full) begin
      act = ActDrop;
      count_drop = 1'b1;
    end
  end

  // Duplicate filter

  // A request answered with an error Notification clears the filter, so its
  // repeat is executed again.
  assign local_request = ok && !malformed && (tag.in_adp == adp_t'(UpAdp)) && route_local &&
      ((tag.pdf == CtlRead) || (tag.pdf == CtlWrite));

  always_ff @(posedge clk) begin
    if (rst || forget) begin
      last_valid_q <= 1'b0;
    end else if (decide && local_request && !full) begin
      last_valid_q <= (act != ActErr);
      last_seq_q   <= dw3.seq;
      last_crc_q   <= crc;
    end else if (req_failed) begin
      last_valid_q <= 1'b0;
    end
  end

endmodule
