// Configuration unit. It takes one DW access per cycle from the control unit
// and answers every DW, read or write, exactly three cycles later, in order.
// Router, adapter and counter words come from local registers; path words go
// to the adapter's path table, which answers reads two cycles after the
// request. Two DWs of one path entry written by one request are committed
// together, so traffic never sees half an entry. Counter words are read and
// cleared one cycle after the request, from the stage 1 registers, so the
// request decode stays out of the counters' paths.
module hu_cfg
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost
) (
    input logic clk,
    input logic rst,

    hu_cfg_if.cfg   req,
    hu_ptcfg_if.cfg pt [NumAdp],

    output rtr_ctl_t                  rtr,
    output adp_ctl_t                  adp_ctl    [  NumAdp],
    input  lane_state_e               lane_state [  NumAdp],
    input  logic         [NumAdp-1:0] link_up,
    input  logic         [NumAdp-1:0] remote_term,
           hu_cnt_if.dst              cnt        [3*NumAdp],

    input  logic upstream_loss,
    input  logic stores_idle,
    input  logic wake,
    input  logic hotplug,
    input  logic usb3_activity,
    output logic sleep_ready,
    output logic unplugged
);

  localparam logic [15:0] VendorId = 16'h0000;
  localparam logic [15:0] ProductId = (Build == BuildHost) ? 16'h0001 : 16'h0002;
  localparam int unsigned UpAdp = upstream_adapter(Build);
  localparam int unsigned Sources = 3;

  // Space sizes per adapter
  function automatic cfg_addr_t adapter_dws(input int unsigned adp);
    unique case (adp_role(
        Build, adp
    ))
      RoleLane0, RoleLane1: return LaneSpaceDws;
      RoleUsb3Down, RoleUsb3Up: return Usb3SpaceDws;
      default: return AdpBasicDws;
    endcase
  endfunction

  function automatic cfg_addr_t path_dws(input int unsigned adp);
    return has_path_table(Build, adp) ? PathSpaceDws : cfg_addr_t'(0);
  endfunction

  cfg_addr_t limit;
  logic in_range;
  logic accept;
  logic write_ok;
  logic [$clog2(NumAdp)-1:0] adp_index;
  logic adp_exists;

  // Path write assembly
  logic hold_valid_q;
  hopid_t hold_hopid_q;
  logic [$clog2(NumAdp)-1:0] hold_adp_q;
  logic [31:0] hold_data_q;
  logic path_write;
  logic partner;
  logic flush_hold;
  logic pt_wr_valid;
  logic [$clog2(NumAdp)-1:0] pt_wr_adp;
  hopid_t pt_wr_hopid;
  logic [1:0] pt_wr_mask;
  path_entry_t pt_wr_entry;
  logic pt_rd_valid;
  logic [NumAdp-1:0] pt_ready_next;
  logic [NumAdp-1:0] pt_ready_q;
  logic path_wait;
  logic hold_go;

  // Read pipeline
  logic s1_valid_q;
  logic s1_err_q;
  cfg_space_e s1_space_q;
  logic [$clog2(NumAdp)-1:0] s1_adp_q;
  logic s1_dw_q;
  logic s1_write_q;
  logic [5:0] s1_cnt_addr_q;
  logic [NumAdp-1:0] s1_cnt_wr_q;
  logic s2_cnt_q;
  logic s2_valid_q;
  logic s2_err_q;
  logic s2_path_q;
  logic [$clog2(NumAdp)-1:0] s2_adp_q;
  logic s2_dw_q;
  logic [31:0] s2_local_q;
  logic [31:0] local_word;
  path_entry_t path_word;

  logic [31:0] rtr_rd;
  logic [31:0] adp_rd[NumAdp];
  logic [31:0] cnt_rd[NumAdp];
  path_entry_t pt_entry[NumAdp];
  logic [NumAdp-1:0] pt_answer;
  logic path_missing;

  // Request decode
  assign adp_exists = (req.req_adp <= adp_field_t'(MaxAdapter));
  assign adp_index  = req.req_adp[$clog2(NumAdp)-1:0];

  always_comb begin
    limit = '0;
    unique case (req.req_space)
      CsRouter:  limit = RouterSpaceDws;
      CsCounter: limit = adp_exists ? CntSpaceDws : cfg_addr_t'(0);
      CsAdapter: begin
        for (int a = 0; a < NumAdp; a++) begin
          if (adp_exists && (adp_index == 3'(a))) limit = adapter_dws(a);
        end
      end
      default: begin
        for (int a = 0; a < NumAdp; a++) begin
          if (adp_exists && (adp_index == 3'(a))) limit = path_dws(a);
        end
      end
    endcase
  end

  assign in_range = (req.req_addr < limit);

  // Path writes: the even DW of an entry waits for its odd partner from the
  // same request. Anything else arriving while a DW waits stalls one cycle
  // while the waiting DW is written alone.
  assign path_write = req.req_valid && req.req_write && in_range && (req.req_space == CsPath);
  assign partner = hold_valid_q && path_write && req.req_addr[0] &&
      (req.req_addr[7:1] == hold_hopid_q) && (adp_index == hold_adp_q);
  assign flush_hold = hold_valid_q && req.req_valid && !partner;

  // A path table lowers ready_next for the length of an unplug walk. Its
  // registered copy holds every access to that adapter's path space, and a
  // waiting DW is not written alone meanwhile.
  always_ff @(posedge clk) begin
    if (rst) pt_ready_q <= '1;
    else pt_ready_q <= pt_ready_next;
  end

  assign path_wait = req.req_valid && (req.req_space == CsPath) && !pt_ready_q[adp_index];
  assign hold_go = flush_hold && pt_ready_q[hold_adp_q];

  assign req.req_ready = !rst && !flush_hold && !path_wait;
  assign accept = req.req_valid && req.req_ready;
  assign write_ok = accept && req.req_write && in_range;

  always_comb begin
    pt_wr_valid = 1'b0;
    pt_wr_adp = hold_adp_q;
    pt_wr_hopid = hold_hopid_q;
    pt_wr_mask = 2'b01;
    pt_wr_entry = '0;
    pt_wr_entry.dw0 = path_cs0_t'(hold_data_q);
    if (flush_hold) begin
      pt_wr_valid = hold_go;
    end else if (accept && path_write) begin
      pt_wr_adp   = adp_index;
      pt_wr_hopid = req.req_addr[7:1];
      if (req.req_addr[0]) begin
        pt_wr_valid = 1'b1;
        pt_wr_mask = partner ? 2'b11 : 2'b10;
        pt_wr_entry.dw1 = path_cs1_t'(req.req_wdata);
      end else if (req.req_last) begin
        pt_wr_valid = 1'b1;
        pt_wr_mask = 2'b01;
        pt_wr_entry.dw0 = path_cs0_t'(req.req_wdata);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || upstream_loss) begin
      hold_valid_q <= 1'b0;
    end else if (hold_go || (pt_wr_valid && partner)) begin
      hold_valid_q <= 1'b0;
    end else if (accept && path_write && !req.req_addr[0] && !req.req_last) begin
      hold_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && path_write && !req.req_addr[0]) begin
      hold_hopid_q <= req.req_addr[7:1];
      hold_adp_q   <= adp_index;
      hold_data_q  <= req.req_wdata;
    end
  end

  assign pt_rd_valid = accept && !req.req_write && in_range && (req.req_space == CsPath);

  for (genvar a = 0; a < NumAdp; a++) begin : g_pt
    assign pt[a].wr_valid = pt_wr_valid && (pt_wr_adp == a);
    assign pt[a].wr_hopid = pt_wr_hopid;
    assign pt[a].wr_mask = pt_wr_mask;
    assign pt[a].wr_entry = pt_wr_entry;
    assign pt[a].rd_valid = pt_rd_valid && (adp_index == a);
    assign pt[a].rd_hopid = req.req_addr[7:1];
    assign pt_entry[a] = pt[a].rd_entry;
    assign pt_answer[a] = pt[a].rd_resp_valid;
    assign pt_ready_next[a] = pt[a].ready_next;
  end

  // Router space
  hu_cfg_rtr #(
      .Build    (Build),
      .VendorId (VendorId),
      .ProductId(ProductId)
  ) u_rtr (
      .clk          (clk),
      .rst          (rst),
      .upstream_loss(upstream_loss),
      .wr_valid     (write_ok && (req.req_space == CsRouter)),
      .wr_addr      (req.req_addr[3:0]),
      .wr_data      (req.req_wdata),
      .rd_addr      (req.req_addr[3:0]),
      .rd_data      (rtr_rd),
      .upstream_up  (lane_state[UpAdp] == LsUp),
      .stores_idle  (stores_idle),
      .wake         (wake),
      .hotplug      (hotplug),
      .usb3_activity(usb3_activity),
      .rtr          (rtr),
      .sleep_ready  (sleep_ready),
      .unplugged    (unplugged)
  );

  // Adapter and counters spaces
  for (genvar a = 0; a < NumAdp; a++) begin : g_adp
    logic [NumErrCnt-1:0] err_inc[Sources];
    logic set_valid[Sources];
    logic [10:0] set_id[Sources];
    cnt_set_e set_kind[Sources];

    for (genvar s = 0; s < Sources; s++) begin : g_src
      assign err_inc[s] = cnt[Sources*a+s].err_inc;
      assign set_valid[s] = cnt[Sources*a+s].set_valid;
      assign set_id[s] = cnt[Sources*a+s].set_id;
      assign set_kind[s] = cnt[Sources*a+s].set_kind;
    end

    hu_cfg_adp #(
        .Build    (Build),
        .Adp      (a),
        .VendorId (VendorId),
        .ProductId(ProductId)
    ) u_adp (
        .clk          (clk),
        .rst          (rst),
        .upstream_loss(upstream_loss),
        .wr_valid     (write_ok && (req.req_space == CsAdapter) && adp_exists && (adp_index == a)),
        .wr_addr      (req.req_addr[3:0]),
        .wr_data      (req.req_wdata),
        .rd_addr      (req.req_addr[3:0]),
        .rd_data      (adp_rd[a]),
        .lane_state   (lane_state[a]),
        .link_up      (link_up[a]),
        .remote_term  (remote_term[a]),
        .ctl          (adp_ctl[a])
    );

    hu_cfg_cnt #(
        .Present(!(adp_role(Build, a) inside {RoleLane1, RoleNone}))
    ) u_cnt (
        .clk          (clk),
        .rst          (rst),
        .upstream_loss(upstream_loss),
        .err_inc      (err_inc),
        .set_valid    (set_valid),
        .set_id       (set_id),
        .set_kind     (set_kind),
        .wr_valid     (s1_cnt_wr_q[a]),
        .wr_addr      (s1_cnt_addr_q),
        .rd_addr      (s1_cnt_addr_q),
        .rd_data      (cnt_rd[a])
    );
  end

  // Stage 1: register words are out, pick the adapter
  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAdp; a++) begin
      if (rst || upstream_loss) s1_cnt_wr_q[a] <= 1'b0;
      else
        s1_cnt_wr_q[a] <= write_ok && (req.req_space == CsCounter) && adp_exists &&
            (adp_index == 3'(a));
    end
  end

  always_ff @(posedge clk) begin
    s1_err_q <= !in_range;
    s1_space_q <= req.req_space;
    s1_adp_q <= adp_index;
    s1_dw_q <= req.req_addr[0];
    s1_write_q <= req.req_write;
    s1_cnt_addr_q <= req.req_addr[5:0];
  end

  always_comb begin
    unique case (s1_space_q)
      CsRouter:  local_word = rtr_rd;
      CsAdapter: local_word = adp_rd[s1_adp_q];
      default:   local_word = '0;
    endcase
  end

  // Stage 2: the path table answers
  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_err_q <= s1_err_q;
    s2_path_q <= (s1_space_q == CsPath) && !s1_write_q;
    s2_cnt_q <= (s1_space_q == CsCounter) && !s1_write_q && !s1_err_q;
    s2_adp_q <= s1_adp_q;
    s2_dw_q <= s1_dw_q;
    s2_local_q <= (s1_write_q || s1_err_q) ? 32'h0 : local_word;
  end

  assign path_word = pt_entry[s2_adp_q];

  // A path read that the table did not answer is reported as an error
  assign path_missing = s2_valid_q && s2_path_q && !s2_err_q && !pt_answer[s2_adp_q];

  // Response
  always_ff @(posedge clk) begin
    if (rst) begin
      req.resp_valid <= 1'b0;
    end else begin
      req.resp_valid <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    req.resp_err <= s2_err_q || path_missing;
    if (s2_path_q && !s2_err_q) req.resp_rdata <= s2_dw_q ? path_word.dw1 : path_word.dw0;
    else if (s2_cnt_q) req.resp_rdata <= cnt_rd[s2_adp_q];
    else req.resp_rdata <= s2_local_q;
  end

endmodule
