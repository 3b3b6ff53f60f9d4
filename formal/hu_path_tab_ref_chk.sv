// Path table answers against a reference table of whole entries
module hu_path_tab_ref_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Adp = 1
) (
    input logic              clk,
    input logic              rst,
    input logic              clear,
    input logic              look_req,
    input hopid_t            look_hopid,
    input logic              look_valid,
    input path_entry_t       look_entry,
    input logic              wr_valid,
    input hopid_t            wr_hopid,
    input logic        [1:0] wr_mask,
    input path_entry_t       wr_entry,
    input logic              rd_valid,
    input hopid_t            rd_hopid,
    input logic              rd_resp_valid,
    input path_entry_t       rd_entry,
    input logic              ev_valid,
    input hopid_t            ev_hopid,
    input path_entry_t       ev_old,
    input path_entry_t       ev_new,
    input logic              walk_clear,
    input hopid_t            walk_hopid
);

  function automatic int unsigned role_priority(input int unsigned adapter);
    adp_role_e role;
    role = adp_role(Build, adapter);
    if (role == RoleHia) return 5;
    if (role == RoleUsb3Down || role == RoleUsb3Up) return 4;
    return 2;
  endfunction

  function automatic path_entry_t reference_clean(input path_entry_t raw);
    path_entry_t clean;
    int unsigned level;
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
    level = role_priority(Adp);
    if (raw.dw0.out_adapter <= 6'd7 && role_priority(int'(raw.dw0.out_adapter)) > level)
      level = role_priority(int'(raw.dw0.out_adapter));
    clean.dw1.priority_ = 3'(level);
    return clean;
  endfunction

  path_entry_t control;
  path_entry_t table_ref[NumHopIds];
  path_entry_t table_lag[NumHopIds];
  logic w_valid;
  hopid_t w_hopid;
  logic [1:0] w_mask;
  path_entry_t w_entry;
  path_entry_t merged;
  logic changed;

  always_comb begin
    control = '0;
    control.dw1.valid = 1'b1;
    control.dw1.priority_ = 3'd7;
  end

  // reference table, a write committing the cycle after it is issued
  always_ff @(posedge clk) begin
    if (rst || clear) w_valid <= 1'b0;
    else w_valid <= wr_valid && wr_hopid != '0;
    w_hopid <= wr_hopid;
    w_mask  <= wr_mask;
    w_entry <= wr_entry;
  end

  always_comb begin
    merged = table_ref[w_hopid];
    if (w_mask[0]) merged.dw0 = w_entry.dw0;
    if (w_mask[1]) merged.dw1 = w_entry.dw1;
    merged  = reference_clean(merged);
    changed = (merged != table_ref[w_hopid]) && (merged.dw1.valid || table_ref[w_hopid].dw1.valid);
  end

  // The unplug walk clears Valid in cycles the unit chooses, so its timing
  // is taken from the unit. The entries it clears are the reference's own,
  // and a clear wins over a write that commits to the same entry in the
  // same cycle.
  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHopIds; h++) begin
      if (rst || clear) begin
        table_ref[h] <= reference_clean('0);
      end else begin
        if (w_valid && w_hopid == hopid_t'(h)) table_ref[h] <= merged;
        if (walk_clear && walk_hopid == hopid_t'(h)) table_ref[h].dw1.valid <= 1'b0;
      end
    end
  end

  // Lookups see the table a cycle behind configuration reads
  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHopIds; h++) begin
      if (rst || clear) table_lag[h] <= reference_clean('0);
      else table_lag[h] <= table_ref[h];
    end
  end

  // expected answers
  logic look_q;
  path_entry_t look_expect;
  logic read_q1;
  hopid_t read_hopid_q1;
  logic read_q2;
  path_entry_t read_expect;
  logic event_q;
  hopid_t event_hopid;
  path_entry_t event_old;
  path_entry_t event_new;
  path_entry_t walk_old;
  logic walk_q;
  hopid_t walk_hopid_q;
  path_entry_t walk_old_q;

  // The event of a walked entry leaves one cycle after its clear
  assign walk_old = (w_valid && w_hopid == walk_hopid) ? merged : table_ref[walk_hopid];

  always_ff @(posedge clk) begin
    walk_q <= !rst && !clear && walk_clear && walk_old.dw1.valid;
    walk_hopid_q <= walk_hopid;
    walk_old_q <= walk_old;
  end

  always_ff @(posedge clk) begin
    look_q <= !rst && look_req;
    look_expect <= (look_hopid == '0) ? control : table_lag[look_hopid];

    read_q1 <= !rst && !clear && rd_valid;
    read_hopid_q1 <= rd_hopid;
    read_q2 <= !rst && !clear && read_q1;
    read_expect <= (read_hopid_q1 == '0) ? control : table_ref[read_hopid_q1];

    event_q <= !rst && !clear && ((w_valid && changed) || walk_q);
    if (walk_q) begin
      event_hopid <= walk_hopid_q;
      event_old <= walk_old_q;
      event_new <= walk_old_q;
      event_new.dw1.valid <= 1'b0;
    end else begin
      event_hopid <= w_hopid;
      event_old   <= table_ref[w_hopid];
      event_new   <= merged;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_lookup_entry :
  assert property (look_q |-> look_valid && look_entry == look_expect)
  else $error("path table: lookup %h, reference %h", look_entry, look_expect);

  a_read_entry :
  assert property (read_q2 |-> rd_resp_valid && rd_entry == read_expect)
  else $error("path table: read %h, reference %h", rd_entry, read_expect);

  a_event :
  assert property (ev_valid == event_q)
  else $error("path table: event %0b, reference %0b", ev_valid, event_q);

  a_event_fields :
  assert property (event_q |-> ev_hopid == event_hopid && ev_old == event_old && ev_new == event_new)
  else $error("path table: event of HopID %0d differs from the reference", ev_hopid);

endmodule
