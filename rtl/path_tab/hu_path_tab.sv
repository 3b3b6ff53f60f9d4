// Path table of one adapter: 128 entries of two DWs in two RAM copies, one
// read only by the ingress lookup and one for configuration reads and the
// read half of one-DW writes. Every write commits a whole entry to both
// copies at once, so a lookup sees either the old or the new entry. Valid and
// written live in flop vectors, which lets clear and remove_all act in one
// cycle; a background walker then reports each removed path as an event.
module hu_path_tab #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input logic               clk,
    input logic               rst,
    input logic               clear,
          hu_lookup_if.table_ lookup,
          hu_ptcfg_if.table_  cfg,
          hu_pathev_if.src    ev,
    input logic               remove_all
);

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned EntryBits = $bits(path_entry_t);

  // Entry 0 carries control packets to the control unit
  localparam path_entry_t ControlEntry = '{
      dw1: '{valid: 1'b1, priority_: PrioControl, default: '0},
      dw0: '{default: '0}
  };

  // Priority from the adapters at both ends of the path
  function automatic logic [2:0] path_priority(input adp_field_t out_adapter);
    adp_role_e in_role;
    adp_role_e out_role;
    in_role  = adp_role(Build, Adp);
    out_role = (out_adapter <= adp_field_t'(MaxAdapter)) ? adp_role(Build, int'(out_adapter)) : RoleNone;
    if (in_role == RoleHia || out_role == RoleHia) return PrioHia;
    if (in_role inside {RoleUsb3Down, RoleUsb3Up} || out_role inside {RoleUsb3Down, RoleUsb3Up})
      return PrioUsb3;
    return PrioTransit;
  endfunction

  // Stored form of a written entry: reserved bits zero, priority assigned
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

  logic [NumHopIds-1:0] valid_q;
  logic [NumHopIds-1:0] written_q;
  logic [NumHopIds-1:0] removed_q;

  // Lookup copy
  logic        look_hop0_q;
  logic        look_valid_q;
  logic        look_written_q;
  logic        look_req_q;
  path_entry_t look_rdata;
  path_entry_t look_entry;

  // Commit stage
  logic        commit;
  hopid_t      commit_hopid;
  path_entry_t commit_entry;

  hu_ram_1r1w #(
      .Depth(NumHopIds),
      .Width(EntryBits)
  ) u_lookup_ram (
      .clk  (clk),
      .we   (commit),
      .waddr(commit_hopid),
      .wdata(commit_entry),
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

  // Vector bits are sampled at the same edge as the RAM read, so the entry
  // and its Valid always come from the same table state.
  always_ff @(posedge clk) begin
    look_hop0_q    <= (lookup.hopid == '0);
    look_valid_q   <= valid_q[lookup.hopid];
    look_written_q <= written_q[lookup.hopid];
  end

  always_comb begin
    look_entry = '0;
    if (look_hop0_q) begin
      look_entry = ControlEntry;
    end else if (look_written_q) begin
      look_entry = look_rdata;
      look_entry.dw1.valid = look_valid_q;
    end
  end

  assign lookup.valid = look_req_q;
  assign lookup.entry = look_entry;

  // Configuration stage 1: read the configuration copy
  typedef enum logic [1:0] {
    OpNone,
    OpRead,
    OpWrite,
    OpWalk
  } op_e;

  logic        walk_active_q;
  hopid_t      walk_hopid_q;
  logic        walk_issue;

  op_e         s1_op;
  hopid_t      s1_hopid;
  logic        s1_read_ram;
  op_e         s2_op_q;
  hopid_t      s2_hopid_q;
  logic [1:0]  s2_mask_q;
  path_entry_t s2_wdata_q;
  path_entry_t cfg_rdata;

  assign walk_issue = walk_active_q && !cfg.wr_valid && !cfg.rd_valid;

  always_comb begin
    s1_op = OpNone;
    s1_hopid = '0;
    s1_read_ram = 1'b0;
    if (cfg.wr_valid) begin
      s1_op = OpWrite;
      s1_hopid = cfg.wr_hopid;
      s1_read_ram = 1'b1;
    end else if (cfg.rd_valid) begin
      s1_op = OpRead;
      s1_hopid = cfg.rd_hopid;
      s1_read_ram = 1'b1;
    end else if (walk_issue) begin
      s1_op = OpWalk;
      s1_hopid = walk_hopid_q;
      s1_read_ram = 1'b1;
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
      .re   (s1_read_ram),
      .raddr(s1_hopid),
      .rdata(cfg_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_op_q <= OpNone;
    end else begin
      s2_op_q <= s1_op;
    end
  end

  always_ff @(posedge clk) begin
    s2_hopid_q <= s1_hopid;
    s2_mask_q  <= cfg.wr_mask;
    s2_wdata_q <= cfg.wr_entry;
  end

  // Last commit, bypassed to a read issued in the same cycle as the commit
  logic        last_valid_q;
  hopid_t      last_hopid_q;
  path_entry_t last_entry_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= commit;
    end
  end

  always_ff @(posedge clk) begin
    last_hopid_q <= commit_hopid;
    last_entry_q <= commit_entry;
  end

  // Configuration stage 2: current entry as the receivers know it
  path_entry_t current;
  logic        current_valid;
  path_entry_t merged;
  logic        changed;

  always_comb begin
    current = '0;
    if (written_q[s2_hopid_q]) begin
      current = (last_valid_q && last_hopid_q == s2_hopid_q) ? last_entry_q : cfg_rdata;
    end
    current.dw1.valid = valid_q[s2_hopid_q];
    current_valid = valid_q[s2_hopid_q] || removed_q[s2_hopid_q];
  end

  always_comb begin
    merged = current;
    if (s2_mask_q[0]) merged.dw0 = s2_wdata_q.dw0;
    if (s2_mask_q[1]) merged.dw1 = s2_wdata_q.dw1;
    merged = entry_clean(merged);
  end

  assign commit = (s2_op_q == OpWrite) && (s2_hopid_q != '0);
  assign commit_hopid = s2_hopid_q;
  assign commit_entry = merged;

  // A pending removal still counts as valid for the event, so a rewrite
  // before the walker gets there reports the old path to the receivers.
  always_comb begin
    path_entry_t known;
    known = current;
    known.dw1.valid = current_valid;
    changed = (known != merged) && (current_valid || merged.dw1.valid);
  end

  // Flop vectors and the removal walker. A removal clears Valid at once and
  // leaves the events to the walker.
  logic [NumHopIds-1:0] valid_next;
  logic [NumHopIds-1:0] removed_next;

  always_comb begin
    valid_next   = valid_q;
    removed_next = removed_q;
    if (commit) begin
      valid_next[commit_hopid]   = merged.dw1.valid;
      removed_next[commit_hopid] = 1'b0;
    end
    if (s2_op_q == OpWalk) begin
      removed_next[s2_hopid_q] = 1'b0;
    end
    if (remove_all) begin
      removed_next = removed_next | valid_next;
      valid_next   = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      valid_q <= '0;
      written_q <= '0;
      removed_q <= '0;
      walk_active_q <= 1'b0;
      walk_hopid_q <= 7'd1;
    end else begin
      valid_q   <= valid_next;
      removed_q <= removed_next;
      if (commit) begin
        written_q[commit_hopid] <= 1'b1;
      end
      if (remove_all) begin
        walk_active_q <= 1'b1;
        walk_hopid_q  <= 7'd1;
      end else if (walk_issue) begin
        walk_active_q <= (walk_hopid_q != hopid_t'(NumHopIds - 1));
        walk_hopid_q  <= walk_hopid_q + 7'd1;
      end
    end
  end

  // Events and read responses
  logic        ev_valid_q;
  hopid_t      ev_hopid_q;
  path_entry_t ev_old_q;
  path_entry_t ev_new_q;
  logic        rd_resp_q;
  path_entry_t rd_entry_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      ev_valid_q <= 1'b0;
      rd_resp_q  <= 1'b0;
    end else begin
      ev_valid_q <= (commit && changed) || (s2_op_q == OpWalk && removed_q[s2_hopid_q]);
      rd_resp_q  <= (s2_op_q == OpRead);
    end
  end

  always_ff @(posedge clk) begin
    ev_hopid_q <= s2_hopid_q;
    ev_old_q <= current;
    ev_old_q.dw1.valid <= current_valid;
    ev_new_q <= (s2_op_q == OpWalk) ? current : merged;
    rd_entry_q <= (s2_hopid_q == '0) ? ControlEntry : current;
  end

  assign ev.valid = ev_valid_q;
  assign ev.hopid = ev_hopid_q;
  assign ev.old_entry = ev_old_q;
  assign ev.new_entry = ev_new_q;
  assign cfg.rd_resp_valid = rd_resp_q;
  assign cfg.rd_entry = rd_entry_q;

endmodule
