// Proof wrapper of the path table against a reference table of whole
// entries. Run with a reduced HopID count, host build, adapter 1.
module hu_path_tab_prop
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic              clk,
    input logic              rst,
    input logic              clear,
    input logic              look_req,
    input hopid_t            look_hopid,
    input logic              wr_valid,
    input hopid_t            wr_hopid,
    input logic        [1:0] wr_mask,
    input path_entry_t       wr_entry,
    input logic              rd_valid,
    input hopid_t            rd_hopid
);

  localparam int unsigned Entries = NumHopIds;

  hu_lookup_if lookup ();
  hu_ptcfg_if cfg ();
  hu_pathev_if ev ();

  assign lookup.req   = look_req;
  assign lookup.hopid = look_hopid;
  assign cfg.wr_valid = wr_valid;
  assign cfg.wr_hopid = wr_hopid;
  assign cfg.wr_mask  = wr_mask;
  assign cfg.wr_entry = wr_entry;
  assign cfg.rd_valid = rd_valid;
  assign cfg.rd_hopid = rd_hopid;

  hu_path_tab #(
      .Build(hu_build_pkg::BuildHost),
      .Adp  (1)
  ) u_dut (
      .clk       (clk),
      .rst       (rst),
      .clear     (clear),
      .lookup    (lookup),
      .cfg       (cfg),
      .ev        (ev),
      .remove_all(1'b0)
  );

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (rst);
  end

  // one configuration access per cycle, every HopID in the reduced table
  always_comb begin
    assume (!(wr_valid && rd_valid));
    assume (look_hopid < hopid_t'(Entries));
    assume (wr_hopid < hopid_t'(Entries));
    assume (rd_hopid < hopid_t'(Entries));
  end

  // Priority for the host build at a Lane 0 adapter: 5 toward the HIA
  // (adapter 5), 4 toward a USB3 adapter (6 or 7), 2 otherwise
  function automatic path_entry_t reference_clean(input path_entry_t raw);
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
    if (raw.dw0.out_adapter == 6'd5) clean.dw1.priority_ = 3'd5;
    else if (raw.dw0.out_adapter == 6'd6 || raw.dw0.out_adapter == 6'd7) clean.dw1.priority_ = 3'd4;
    else clean.dw1.priority_ = 3'd2;
    return clean;
  endfunction

  path_entry_t control;

  always_comb begin
    control = '0;
    control.dw1.valid = 1'b1;
    control.dw1.priority_ = 3'd7;
  end

  // The table registers clear before it acts on it
  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // Reference table. A write commits at the end of the cycle after it is
  // issued, and a registered clear in either cycle loses it. Lookups see
  // the table a cycle behind configuration reads.
  path_entry_t [Entries-1:0] table_ref;
  path_entry_t [Entries-1:0] table_lag;
  logic w_valid;
  hopid_t w_hopid;
  logic [1:0] w_mask;
  path_entry_t w_entry;
  path_entry_t merged;
  logic changed;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      w_valid <= 1'b0;
    end else begin
      w_valid <= wr_valid && wr_hopid != '0;
    end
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

  always_ff @(posedge clk) begin
    for (int h = 0; h < Entries; h++) begin
      if (rst || clear_q) table_ref[h] <= reference_clean('0);
      else if (w_valid && w_hopid == hopid_t'(h)) table_ref[h] <= merged;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < Entries; h++) begin
      if (rst || clear_q) table_lag[h] <= reference_clean('0);
      else table_lag[h] <= table_ref[h];
    end
  end

  // Expected answers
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

  always_ff @(posedge clk) begin
    look_q <= !rst && look_req;
    look_expect <= (look_hopid == '0) ? control : table_lag[look_hopid];

    read_q1 <= !rst && !clear_q && rd_valid;
    read_hopid_q1 <= rd_hopid;
    read_q2 <= !rst && !clear_q && read_q1;
    read_expect <= (read_hopid_q1 == '0) ? control : table_ref[read_hopid_q1];

    event_q <= !rst && !clear_q && w_valid && changed;
    event_hopid <= w_hopid;
    event_old <= table_ref[w_hopid];
    event_new <= merged;
  end

  // A lookup answers the next cycle with the whole entry as it stood when
  // the request was made, never a mix of two commits
  a_lookup :
  assert property (@(posedge clk) rst || lookup.valid == look_q);

  a_lookup_entry :
  assert property (@(posedge clk) rst || !look_q || lookup.entry == look_expect);

  a_read :
  assert property (@(posedge clk) rst || cfg.rd_resp_valid == read_q2);

  a_read_entry :
  assert property (@(posedge clk) rst || !read_q2 || cfg.rd_entry == read_expect);

  // one event per real change of a valid entry, none otherwise
  a_event :
  assert property (@(posedge clk) rst || ev.valid == event_q);

  a_event_fields :
  assert property (@(posedge clk) rst || !event_q ||
      (ev.hopid == event_hopid && ev.old_entry == event_old && ev.new_entry == event_new));

endmodule
