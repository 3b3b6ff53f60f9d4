// Configuration unit. It takes one DW access per cycle from the control unit
// and answers every DW four cycles later, in order. Path words go to the
// adapter's path table from registers, and both DWs of an entry written by
// one request are committed together, so traffic never sees half an entry. A
// DW that cannot be taken at once waits in a skid register, which keeps
// req_ready independent of the request.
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
    output pcie_ctl_t                 pcie_ctl   [  NumAdp],
    input  pcie_sts_t                 pcie_sts   [  NumAdp],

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

  // The adapter index is the low bits of Adapter Num, so it can name a
  // missing adapter. Those slots read as empty and never hold a path access.
  localparam int unsigned AdpSlots = 1 << $bits(adp_t);

  // Upstream loss, registered at the input
  logic loss_q;

  always_ff @(posedge clk) begin
    if (rst) loss_q <= 1'b0;
    else loss_q <= upstream_loss;
  end

  // Space sizes per adapter
  function automatic cfg_addr_t adapter_dws(input int unsigned adp);
    unique case (adp_role(
        Build, adp
    ))
      RoleLane0, RoleLane1: return LaneSpaceDws;
      RoleUsb3Down, RoleUsb3Up: return Usb3SpaceDws;
      RolePcieDown, RolePcieUp: return PcieSpaceDws;
      default: return AdpBasicDws;
    endcase
  endfunction

  function automatic cfg_addr_t path_dws(input int unsigned adp);
    return has_path_table(Build, adp) ? PathSpaceDws : cfg_addr_t'(0);
  endfunction

  // Request skid
  logic skid_full_q;
  logic skid_write_q;
  logic skid_last_q;
  cfg_space_e skid_space_q;
  adp_field_t skid_adp_q;
  cfg_addr_t skid_addr_q;
  logic [31:0] skid_wdata_q;
  logic handshake;

  // Request under decode, from the skid register or the control unit
  logic cur_valid;
  logic cur_write;
  logic cur_last;
  cfg_space_e cur_space;
  adp_field_t cur_adp;
  cfg_addr_t cur_addr;
  logic [31:0] cur_wdata;

  cfg_addr_t limit;
  logic in_range;
  logic accept;
  logic local_write;
  logic rtr_write;
  adp_t adp_index;
  logic adp_exists;

  // Path write assembly
  logic hold_valid_q;
  hopid_t hold_hopid_q;
  adp_t hold_adp_q;
  logic [31:0] hold_data_q;
  logic path_write;
  logic partner;
  logic flush_hold;
  logic pt_wr_valid;
  adp_t pt_wr_adp;
  logic [1:0] pt_wr_mask;
  logic pt_rd_valid;
  logic [AdpSlots-1:0] pt_ready_next;
  logic path_wait;
  logic hold_go;

  // Path table port registers
  logic [NumAdp-1:0] pt_wr_valid_q;
  hopid_t pt_wr_hopid_q;
  logic [1:0] pt_wr_mask_q;
  path_entry_t pt_wr_entry_q;
  logic [NumAdp-1:0] pt_rd_valid_q;
  hopid_t pt_rd_hopid_q;

  // Read pipeline
  logic s1_valid_q;
  logic s1_err_q;
  cfg_space_e s1_space_q;
  adp_t s1_adp_q;
  logic s1_dw_q;
  logic s1_write_q;
  logic [5:0] s1_cnt_addr_q;
  logic [NumAdp-1:0] s1_cnt_wr_q;
  logic s2_cnt_q;
  logic s2_valid_q;
  logic s2_err_q;
  logic s2_path_q;
  adp_t s2_adp_q;
  logic s2_dw_q;
  logic [31:0] s2_local_q;
  logic s3_valid_q;
  logic s3_err_q;
  logic s3_path_q;
  adp_t s3_adp_q;
  logic s3_dw_q;
  logic [31:0] s3_word_q;
  logic [31:0] local_word;
  path_entry_t path_word;

  logic [31:0] rtr_rd;
  logic [31:0] adp_rd[AdpSlots];
  logic [31:0] cnt_rd[AdpSlots];
  path_entry_t pt_entry[AdpSlots];
  logic [AdpSlots-1:0] pt_answer;
  logic path_missing;

  // Skid register: it follows the control unit while empty and holds a DW
  // that was handed over but not taken.
  assign req.req_ready = !skid_full_q;
  assign handshake = req.req_valid && req.req_ready;

  // The control unit that handed over a held DW is flushed by upstream loss,
  // so the DW is dropped with it rather than written after the tables clear.
  always_ff @(posedge clk) begin
    if (rst || loss_q) begin
      skid_full_q <= 1'b0;
    end else if (skid_full_q) begin
      if (accept) skid_full_q <= 1'b0;
    end else if (handshake && !accept) begin
      skid_full_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_full_q) begin
      skid_write_q <= req.req_write;
      skid_last_q  <= req.req_last;
      skid_space_q <= req.req_space;
      skid_adp_q   <= req.req_adp;
      skid_addr_q  <= req.req_addr;
      skid_wdata_q <= req.req_wdata;
    end
  end

  assign cur_valid = skid_full_q || handshake;
  assign cur_write = skid_full_q ? skid_write_q : req.req_write;
  assign cur_last = skid_full_q ? skid_last_q : req.req_last;
  assign cur_space = skid_full_q ? skid_space_q : req.req_space;
  assign cur_adp = skid_full_q ? skid_adp_q : req.req_adp;
  assign cur_addr = skid_full_q ? skid_addr_q : req.req_addr;
  assign cur_wdata = skid_full_q ? skid_wdata_q : req.req_wdata;

  // Request decode
  assign adp_exists = (cur_adp <= adp_field_t'(max_adapter(Build)));
  assign adp_index = adp_t'(cur_adp);

  always_comb begin
    limit = '0;
    unique case (cur_space)
      CsRouter:  limit = RouterSpaceDws;
      CsCounter: limit = adp_exists ? CntSpaceDws : cfg_addr_t'(0);
      CsAdapter: begin
        for (int a = 0; a < NumAdp; a++) begin
          if (adp_exists && (adp_index == adp_t'(a))) limit = adapter_dws(a);
        end
      end
      default: begin
        for (int a = 0; a < NumAdp; a++) begin
          if (adp_exists && (adp_index == adp_t'(a))) limit = path_dws(a);
        end
      end
    endcase
  end

  assign in_range = (cur_addr < limit);

  // Path writes: the even DW of an entry waits for its odd partner from the
  // same request. Anything else arriving while a DW waits is held a cycle in
  // the skid register while the waiting DW is written alone.
  assign path_write = cur_valid && cur_write && in_range && (cur_space == CsPath);
  assign partner = hold_valid_q && path_write && cur_addr[0] &&
      (cur_addr[7:1] == hold_hopid_q) && (adp_index == hold_adp_q);
  assign flush_hold = hold_valid_q && cur_valid && !partner;

  // A path table lowers ready_next for the length of an unplug walk. An
  // access taken now reaches the table in the next cycle, so ready_next is
  // used as it comes: it holds every access to that adapter's path space,
  // and a waiting DW is not written alone meanwhile.
  assign path_wait = cur_valid && (cur_space == CsPath) && !pt_ready_next[adp_index];
  assign hold_go = flush_hold && pt_ready_next[hold_adp_q];

  assign accept = cur_valid && !flush_hold && !path_wait;

  // Register space writes. Only a waiting path DW holds them, so they are
  // decoded apart from accept to keep the walk and partner checks off the
  // register enables.
  assign local_write = cur_valid && !hold_valid_q && cur_write;
  assign rtr_write = local_write && (cur_space == CsRouter) && (cur_addr < RouterSpaceDws);

  always_comb begin
    pt_wr_valid = 1'b0;
    pt_wr_adp   = hold_adp_q;
    pt_wr_mask  = 2'b01;
    if (flush_hold) begin
      pt_wr_valid = hold_go;
    end else if (accept && path_write) begin
      pt_wr_adp = adp_index;
      if (cur_addr[0]) begin
        pt_wr_valid = 1'b1;
        pt_wr_mask  = partner ? 2'b11 : 2'b10;
      end else if (cur_last) begin
        pt_wr_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || loss_q) begin
      hold_valid_q <= 1'b0;
    end else if (hold_go || (pt_wr_valid && partner)) begin
      hold_valid_q <= 1'b0;
    end else if (accept && path_write && !cur_addr[0] && !cur_last) begin
      hold_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && path_write && !cur_addr[0]) begin
      hold_hopid_q <= cur_addr[7:1];
      hold_adp_q   <= adp_index;
      hold_data_q  <= cur_wdata;
    end
  end

  assign pt_rd_valid = accept && !cur_write && in_range && (cur_space == CsPath);

  // Path table accesses leave from registers a cycle after they are taken. A
  // write taken in the cycle of upstream loss is dropped, because the tables
  // clear in that cycle and it would otherwise land after the clear.
  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAdp; a++) begin
      if (rst || loss_q) pt_wr_valid_q[a] <= 1'b0;
      else pt_wr_valid_q[a] <= pt_wr_valid && (pt_wr_adp == adp_t'(a));
      if (rst) pt_rd_valid_q[a] <= 1'b0;
      else pt_rd_valid_q[a] <= pt_rd_valid && (adp_index == adp_t'(a));
    end
  end

  // The entry and HopID are picked without the decode, because the mask
  // decides which DW counts. A waiting DW is always PATH_CS_0 of what is
  // written next, alone or with its partner, and an odd DW is always PATH_CS_1.
  always_ff @(posedge clk) begin
    pt_wr_mask_q <= pt_wr_mask;
    if (cur_valid) begin
      pt_wr_hopid_q <= hold_valid_q ? hold_hopid_q : cur_addr[7:1];
      pt_wr_entry_q.dw0 <= path_cs0_t'((hold_valid_q || cur_addr[0]) ? hold_data_q : cur_wdata);
      pt_wr_entry_q.dw1 <= path_cs1_t'(cur_wdata);
      pt_rd_hopid_q <= cur_addr[7:1];
    end
  end

  for (genvar a = NumAdp; a < AdpSlots; a++) begin : g_no_adp
    assign adp_rd[a] = '0;
    assign cnt_rd[a] = '0;
    assign pt_entry[a] = '0;
    assign pt_answer[a] = 1'b0;
    assign pt_ready_next[a] = 1'b1;
  end

  for (genvar a = 0; a < NumAdp; a++) begin : g_pt
    assign pt[a].wr_valid = pt_wr_valid_q[a];
    assign pt[a].wr_hopid = pt_wr_hopid_q;
    assign pt[a].wr_mask = pt_wr_mask_q;
    assign pt[a].wr_entry = pt_wr_entry_q;
    assign pt[a].rd_valid = pt_rd_valid_q[a];
    assign pt[a].rd_hopid = pt_rd_hopid_q;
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
      .upstream_loss(loss_q),
      .wr_valid     (rtr_write),
      .wr_addr      (cur_addr[3:0]),
      .wr_data      (cur_wdata),
      .rd_addr      (cur_addr[3:0]),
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
        .upstream_loss(loss_q),
        .wr_valid     (local_write && in_range && (cur_space == CsAdapter) && (adp_index == a)),
        .wr_addr      (cur_addr[3:0]),
        .wr_data      (cur_wdata),
        .rd_addr      (cur_addr[3:0]),
        .rd_data      (adp_rd[a]),
        .lane_state   (lane_state[a]),
        .link_up      (link_up[a]),
        .remote_term  (remote_term[a]),
        .ctl          (adp_ctl[a]),
        .pcie_sts     (pcie_sts[a]),
        .pcie_ctl     (pcie_ctl[a])
    );

    hu_cfg_cnt #(
        .Present(!(adp_role(Build, a) inside {RoleLane1, RoleNone}))
    ) u_cnt (
        .clk          (clk),
        .rst          (rst),
        .upstream_loss(loss_q),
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
      if (rst || loss_q) s1_cnt_wr_q[a] <= 1'b0;
      else
        s1_cnt_wr_q[a] <= local_write && in_range && (cur_space == CsCounter) &&
            (adp_index == adp_t'(a));
    end
  end

  always_ff @(posedge clk) begin
    s1_err_q <= !in_range;
    s1_space_q <= cur_space;
    s1_adp_q <= adp_index;
    s1_dw_q <= cur_addr[0];
    s1_write_q <= cur_write;
    s1_cnt_addr_q <= cur_addr[5:0];
  end

  always_comb begin
    unique case (s1_space_q)
      CsRouter:  local_word = rtr_rd;
      CsAdapter: local_word = adp_rd[s1_adp_q];
      default:   local_word = '0;
    endcase
  end

  // Stage 2: counter words are out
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

  // Stage 3: the path table answers
  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_err_q  <= s2_err_q;
    s3_path_q <= s2_path_q;
    s3_adp_q  <= s2_adp_q;
    s3_dw_q   <= s2_dw_q;
    s3_word_q <= s2_cnt_q ? cnt_rd[s2_adp_q] : s2_local_q;
  end

  assign path_word = pt_entry[s3_adp_q];

  // A path read that the table did not answer is reported as an error
  assign path_missing = s3_valid_q && s3_path_q && !s3_err_q && !pt_answer[s3_adp_q];

  // Response
  always_ff @(posedge clk) begin
    if (rst) begin
      req.resp_valid <= 1'b0;
    end else begin
      req.resp_valid <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    req.resp_err <= s3_err_q || path_missing;
    if (s3_path_q && !s3_err_q) req.resp_rdata <= s3_dw_q ? path_word.dw1 : path_word.dw0;
    else req.resp_rdata <= s3_word_q;
  end

endmodule
