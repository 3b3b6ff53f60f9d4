// Path table of one adapter: 128 entries of two DWs in two RAM copies, one
// read only by the ingress lookup and one for configuration reads and the
// read half of one-DW writes. Every write commits a whole entry in one cycle,
// to the configuration copy at once and to the lookup copy a cycle later, so
// a lookup sees an entry whole and only once every consumer has applied its
// event. Valid and written live in flop vectors, so clear empties the table
// in one cycle, and an unplug walks the entries clearing Valid one per cycle
// while ready_next holds off configuration accesses.
module hu_path_tab #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               clear,
           hu_lookup_if.table_ lookup,
           hu_ptcfg_if.table_  cfg,
           hu_pathev_if.src    ev,
    input  logic               remove_all,
    output logic               none_valid
);

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned EntryBits = $bits(path_entry_t);
  localparam hopid_t LastHopId = hopid_t'(NumHopIds - 1);

  typedef logic [NumHopIds-1:0] hop_vec_t;

  // Priority from the adapters at both ends of the path
  function automatic logic [2:0] path_priority(input adp_field_t out_adapter);
    adp_role_e in_role;
    adp_role_e out_role;
    in_role  = adp_role(Build, Adp);
    out_role = RoleNone;
    if (out_adapter <= adp_field_t'(MaxAdapter)) out_role = adp_role(Build, int'(out_adapter));
    if (in_role == RoleHia || out_role == RoleHia) return PrioHia;
    if (in_role inside {RoleUsb3Down, RoleUsb3Up} || out_role inside {RoleUsb3Down, RoleUsb3Up})
      return PrioUsb3;
    return PrioTransit;
  endfunction

  // Stored form of an entry: reserved bits zero, Priority assigned
  function automatic path_entry_t entry_clean(input path_entry_t raw);
    path_entry_t clean;
    clean = '0;
    clean.dw0.pmps = raw.dw0.pmps;
    clean.dw0.credits = raw.dw0.credits;
    clean.dw0.out_adapter = raw.dw0.out_adapter;
    clean.dw0.out_hopid = raw.dw0.out_hopid;
    clean.dw1.valid = raw.dw1.valid;
    clean.dw1.ese = raw.dw1.ese;
    clean.dw1.ise = raw.dw1.ise;
    clean.dw1.ce = raw.dw1.ce;
    clean.dw1.counter_id = raw.dw1.counter_id;
    clean.dw1.weight = raw.dw1.weight;
    clean.dw1.priority_ = path_priority(raw.dw0.out_adapter);
    return clean;
  endfunction

  // Entry 0 carries control packets to the control unit
  function automatic path_entry_t control_entry();
    path_entry_t entry;
    entry = '0;
    entry.dw1.valid = 1'b1;
    entry.dw1.priority_ = PrioControl;
    return entry;
  endfunction

  localparam path_entry_t ControlEntry = control_entry();
  localparam path_entry_t DefaultEntry = entry_clean('0);

  logic        [NumHopIds-1:0] valid_q;
  logic        [NumHopIds-1:0] written_q;
  logic                        clear_q;

  logic                        commit;
  hopid_t                      commit_hopid;
  path_entry_t                 commit_entry;

  // Unplug walk
  logic                        walk_wait_q;
  logic                        walk_active_q;
  hopid_t                      walk_hopid_q;
  hop_vec_t                    walk_select_q;
  logic                        walk_s2_q;
  hopid_t                      walk_s2_hopid_q;
  logic                        walk_s2_valid_q;
  logic                        cfg_ready_q;

  // Entry as it stood before the commit
  logic                        s2_written_q;
  logic                        s2_valid_q;
  path_entry_t                 current;

  // Lookup copy
  logic                        late_commit_q;
  hopid_t                      late_hopid_q;
  logic                        late_valid_q;
  logic                        late_written_q;
  path_entry_t                 last_entry_q;
  logic                        look_req_q;
  logic                        look_hop0_q;
  logic                        look_valid_q;
  logic                        look_written_q;
  path_entry_t                 look_rdata;
  path_entry_t                 look_entry;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // The lookup copy takes each commit a cycle after the configuration copy,
  // because every consumer registers the path change event once more before
  // it applies it. Until then a lookup of that entry gets the Valid and
  // written bits from before the commit, kept in the late registers.
  always_ff @(posedge clk) begin
    if (rst || clear_q) late_commit_q <= 1'b0;
    else late_commit_q <= commit;
  end

  always_ff @(posedge clk) begin
    late_hopid_q   <= commit_hopid;
    late_valid_q   <= current.dw1.valid;
    late_written_q <= s2_written_q;
    last_entry_q   <= commit_entry;
  end

  hu_ram_1r1w #(
      .Depth(NumHopIds),
      .Width(EntryBits)
  ) u_lookup_ram (
      .clk  (clk),
      .we   (late_commit_q),
      .waddr(late_hopid_q),
      .wdata(last_entry_q),
      .re   (lookup.req),
      .raddr(lookup.hopid),
      .rdata(look_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      look_req_q <= 1'b0;
    end else begin
      look_req_q <= lookup.req;
    end
  end

  // The vector bits are sampled at the edge that reads the RAM, so the entry
  // and its Valid come from one table state. A walk clear of the cycle
  // before is held back for the same reason as a commit, and a commit to the
  // same entry in that cycle holds the older state.
  logic late_hit;
  logic walk_hit;

  assign late_hit = late_commit_q && (late_hopid_q == lookup.hopid);
  assign walk_hit = walk_s2_q && (walk_s2_hopid_q == lookup.hopid);

  always_ff @(posedge clk) begin
    look_hop0_q <= (lookup.hopid == '0);
    if (late_hit) begin
      look_valid_q   <= late_valid_q;
      look_written_q <= late_written_q;
    end else if (walk_hit) begin
      look_valid_q   <= walk_s2_valid_q;
      look_written_q <= written_q[lookup.hopid];
    end else begin
      look_valid_q   <= valid_q[lookup.hopid];
      look_written_q <= written_q[lookup.hopid];
    end
  end

  always_comb begin
    look_entry = look_written_q ? look_rdata : DefaultEntry;
    look_entry.dw1.valid = look_valid_q;
    if (look_hop0_q) look_entry = ControlEntry;
  end

  assign lookup.valid = look_req_q;
  assign lookup.entry = look_entry;

  // Configuration stage 1: read the configuration copy
  typedef enum logic [1:0] {
    OpNone,
    OpRead,
    OpWrite
  } op_e;

  op_e               s1_op;
  hopid_t            s1_hopid;
  op_e               s2_op_q;
  hopid_t            s2_hopid_q;
  logic        [1:0] s2_mask_q;
  path_entry_t       s2_wdata_q;
  logic              s2_bypass_q;
  logic              s2_hop0_q;
  hop_vec_t          s2_select_q;
  path_entry_t       cfg_rdata;

  always_comb begin
    s1_op = OpNone;
    s1_hopid = walk_hopid_q;
    if (cfg.wr_valid) begin
      s1_op = OpWrite;
      s1_hopid = cfg.wr_hopid;
    end else if (cfg.rd_valid) begin
      s1_op = OpRead;
      s1_hopid = cfg.rd_hopid;
    end
  end

  hu_ram_1r1w #(
      .Depth(NumHopIds),
      .Width(EntryBits)
  ) u_config_ram (
      .clk  (clk),
      .we   (commit),
      .waddr(commit_hopid),
      .wdata(commit_entry),
      .re   ((s1_op != OpNone) || walk_active_q),
      .raddr(s1_hopid),
      .rdata(cfg_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      s2_op_q <= OpNone;
    end else begin
      s2_op_q <= s1_op;
    end
  end

  // The write decode of the HopID and its test for zero are registered
  // with the stage, because they drive every bit of both flop vectors.
  always_ff @(posedge clk) begin
    s2_hopid_q  <= s1_hopid;
    s2_hop0_q   <= (s1_hopid == '0);
    s2_select_q <= hop_vec_t'(1) << s1_hopid;
    s2_mask_q   <= cfg.wr_mask;
    s2_wdata_q  <= cfg.wr_entry;
  end

  // The RAM read misses a commit made in the same cycle, so that commit is
  // bypassed to the next stage. The HopID match is made in stage 1.
  logic same_hopid;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      s2_bypass_q <= 1'b0;
    end else begin
      s2_bypass_q <= same_hopid;
    end
  end

  // Configuration stage 2: merge and commit
  path_entry_t merged;
  logic        changed;

  // Walk stage 2
  logic        walk_s2_written_q;
  logic        walk_s2_bypass_q;
  path_entry_t walk_entry;
  logic        walk_event;

  // Written and Valid of the entry are picked from the vectors with the RAM
  // read, to keep the 128-way selects apart from the merge. The commit of the
  // entry ahead lands at that same edge, so it is bypassed.
  // Each request's HopID looks up its own bits, because the request valids
  // arrive late and should only choose among the results.
  localparam int unsigned Sources = 3;

  hopid_t               source_hopid   [Sources];
  logic   [Sources-1:0] source_written;
  logic   [Sources-1:0] source_valid;
  logic   [Sources-1:0] source_same;
  logic   [        1:0] source_pick;

  assign source_hopid[0] = cfg.wr_hopid;
  assign source_hopid[1] = cfg.rd_hopid;
  assign source_hopid[2] = walk_hopid_q;
  assign source_pick = {s1_op == OpRead, s1_op == OpWrite};

  always_comb begin
    for (int i = 0; i < Sources; i++) begin
      source_written[i] = written_q[source_hopid[i]];
      source_valid[i]   = valid_q[source_hopid[i]];
      source_same[i]    = commit && (commit_hopid == source_hopid[i]);
    end
  end

  assign same_hopid = |(source_same[1:0] & source_pick);

  always_ff @(posedge clk) begin
    s2_written_q <= |((source_written[1:0] | source_same[1:0]) & source_pick);
    if (same_hopid) s2_valid_q <= merged.dw1.valid;
    else s2_valid_q <= |(source_valid[1:0] & source_pick);
  end

  // The walk clears Valid in the cycle it reads the entry, and the second
  // stage only builds the event. A commit to the entry it reads is bypassed,
  // as for configuration.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      walk_s2_q <= 1'b0;
    end else begin
      walk_s2_q <= walk_active_q;
    end
  end

  always_ff @(posedge clk) begin
    walk_s2_hopid_q   <= walk_hopid_q;
    walk_s2_written_q <= source_written[2] || source_same[2];
    walk_s2_bypass_q  <= source_same[2];
    walk_s2_valid_q   <= source_same[2] ? merged.dw1.valid : source_valid[2];
  end

  always_comb begin
    walk_entry = DefaultEntry;
    if (walk_s2_written_q) begin
      if (walk_s2_bypass_q) walk_entry = last_entry_q;
      else walk_entry = cfg_rdata;
    end
    walk_entry.dw1.valid = walk_s2_valid_q;
  end

  always_comb begin
    current = DefaultEntry;
    if (s2_written_q) begin
      current = s2_bypass_q ? last_entry_q : cfg_rdata;
    end
    current.dw1.valid = s2_valid_q;
  end

  always_comb begin
    merged = current;
    if (s2_mask_q[0]) merged.dw0 = s2_wdata_q.dw0;
    if (s2_mask_q[1]) merged.dw1 = s2_wdata_q.dw1;
    merged = entry_clean(merged);
  end

  assign commit = (s2_op_q == OpWrite) && !s2_hop0_q;
  assign commit_hopid = s2_hopid_q;
  assign commit_entry = merged;
  assign walk_event = walk_s2_q && walk_s2_valid_q;

  // A stored entry is already clean, and Priority follows the Output
  // Adapter, so a change shows in the written DWs alone. Comparing them
  // with the cleaned write data keeps the mask and the merge off this path.
  always_comb begin
    path_entry_t written_clean;
    path_entry_t stored;
    written_clean = entry_clean(s2_wdata_q);
    stored = current;
    written_clean.dw1.priority_ = '0;
    stored.dw1.priority_ = '0;
    changed = ((s2_mask_q[0] && (written_clean.dw0 != stored.dw0))
        || (s2_mask_q[1] && (written_clean.dw1 != stored.dw1)))
        && (current.dw1.valid || merged.dw1.valid);
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      valid_q   <= '0;
      written_q <= '0;
    end else begin
      for (int h = 0; h < NumHopIds; h++) begin
        if (commit && s2_select_q[h]) begin
          valid_q[h]   <= merged.dw1.valid;
          written_q[h] <= 1'b1;
        end
        if (walk_active_q && walk_select_q[h]) valid_q[h] <= 1'b0;
      end
    end
  end

  // The walk starts two cycles after remove_all, because the configuration
  // unit registers ready_next and may still make an access in the cycle
  // after it. Valid of HopID h is then clear at the end of cycle h + 1.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      walk_wait_q   <= 1'b0;
      walk_active_q <= 1'b0;
      walk_hopid_q  <= 7'd1;
      walk_select_q <= hop_vec_t'(2);
    end else begin
      walk_wait_q <= remove_all;
      if (remove_all) begin
        walk_active_q <= 1'b0;
      end else if (walk_wait_q) begin
        walk_active_q <= 1'b1;
        walk_hopid_q  <= 7'd1;
        walk_select_q <= hop_vec_t'(2);
      end else if (walk_active_q) begin
        walk_active_q <= (walk_hopid_q != LastHopId);
        walk_hopid_q  <= walk_hopid_q + 7'd1;
        walk_select_q <= walk_select_q << 1;
      end
    end
  end

  // Low from the cycle after remove_all until the walk reads its last entry
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      cfg_ready_q <= 1'b1;
    end else begin
      cfg_ready_q <= !(remove_all || walk_wait_q || (walk_active_q && (walk_hopid_q != LastHopId)));
    end
  end

  assign cfg.ready_next = cfg_ready_q;

  // Only a commit can set Valid, so a table with no valid path and no
  // commit under way stays that way for the next cycle.
  always_ff @(posedge clk) begin
    if (rst || clear_q) none_valid <= 1'b1;
    else none_valid <= (valid_q[NumHopIds-1:1] == '0) && !commit;
  end

  // Events and read responses
  logic        ev_valid_q;
  hopid_t      ev_hopid_q;
  path_entry_t ev_old_q;
  path_entry_t ev_new_q;
  logic        rd_resp_q;
  path_entry_t rd_entry_q;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      ev_valid_q <= 1'b0;
      rd_resp_q  <= 1'b0;
    end else begin
      ev_valid_q <= (commit && changed) || walk_event;
      rd_resp_q  <= (s2_op_q == OpRead);
    end
  end

  // A commit and a walk event never share a cycle, since no access is made
  // in a cycle in which the walk reads.
  always_ff @(posedge clk) begin
    if (walk_event) begin
      ev_hopid_q <= walk_s2_hopid_q;
      ev_old_q <= walk_entry;
      ev_new_q <= walk_entry;
      ev_new_q.dw1.valid <= 1'b0;
    end else begin
      ev_hopid_q <= s2_hopid_q;
      ev_old_q   <= current;
      ev_new_q   <= merged;
    end
    rd_entry_q <= s2_hop0_q ? ControlEntry : current;
  end

  assign ev.valid = ev_valid_q;
  assign ev.hopid = ev_hopid_q;
  assign ev.old_entry = ev_old_q;
  assign ev.new_entry = ev_new_q;
  assign cfg.rd_resp_valid = rd_resp_q;
  assign cfg.rd_entry = rd_entry_q;

endmodule
