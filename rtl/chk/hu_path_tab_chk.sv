// Path table checker
module hu_path_tab_chk (
    input logic                                        clk,
    input logic                                        rst,
    input logic                                        clear,
    input logic                                        look_req,
    input hu_pkg::hopid_t                              look_hopid,
    input logic                                        look_valid,
    input hu_pkg::path_entry_t                         look_entry,
    input logic                                        wr_valid,
    input logic                                        rd_valid,
    input logic                                        rd_resp_valid,
    input logic                                        ev_valid,
    input hu_pkg::hopid_t                              ev_hopid,
    input hu_pkg::path_entry_t                         ev_old,
    input hu_pkg::path_entry_t                         ev_new,
    input logic                                        none_valid,
    input logic                [hu_pkg::NumHopIds-1:1] valid_bits,
    input logic                                        commit,
    input logic                                        ready_next,
    input logic                                        remove_all,
    input logic                                        commit_event,
    input logic                                        walk_event
);

  import hu_pkg::*;
  import hu_own_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Lookup answers in the next cycle, except a request made in reset
  a_lookup_latency :
  assert property (look_valid == ($past(look_req) && !$past(rst)))
  else $error("path table: lookup result not one cycle after its request");

  a_lookup_control :
  assert property (!rst && look_req && look_hopid == '0 |=> look_entry.dw1.valid &&
                   look_entry.dw1.priority_ == PrioControl && look_entry.dw0 == '0)
  else $error("path table: entry 0 is not the control entry");

  // Configuration reads answer two cycles later
  a_read_latency :
  assert property (rd_valid && !rst && !clear ##1 !clear |=> rd_resp_valid)
  else $error("path table: read without a response two cycles later");

  a_read_spurious :
  assert property (rd_resp_valid |-> $past(rd_valid, 2))
  else $error("path table: read response without a read");

  // The configuration unit issues one access per cycle
  a_one_access :
  assert property (!(wr_valid && rd_valid))
  else $error("path table: read and write in one cycle");

  // Events report a real change of a path that is or was valid
  a_event_change :
  assert property (ev_valid |-> ev_old != ev_new && (ev_old.dw1.valid || ev_new.dw1.valid))
  else $error("path table: event without a change");

  a_event_hopid :
  assert property (ev_valid |-> ev_hopid != '0)
  else $error("path table: event on HopID 0");

  // None-valid status
  a_none_valid :
  assert property (none_valid |-> valid_bits == '0)
  else $error("path table: none_valid with a valid path");

  a_none_valid_rises :
  assert property (valid_bits == '0 && !commit |=> none_valid)
  else $error("path table: none_valid low after a cycle with no valid path and no commit");

  a_none_valid_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |=> none_valid)
  else $error("path table: none_valid low after reset");

  // The configuration unit waits while the table is not ready
  a_access_held :
  assert property (!ready_next |=> !wr_valid && !rd_valid)
  else $error("path table: access in a cycle after ready_next was low");

  a_event_slot :
  assert property (!(commit_event && walk_event))
  else $error("path table: a commit event and a walk event in one cycle");

  // The unplug walk clears Valid of HopID h by the end of cycle h + 1 after
  // remove_all, so entry 127 by cycle 128, whatever the configuration unit
  // asks for meanwhile. walk_age counts the cycles since remove_all.
  localparam int unsigned WalkBound = 128;

  int unsigned walk_age;
  logic [NumHopIds-1:1] walked;

  always_ff @(posedge clk) begin
    if (rst || clear) walk_age <= 0;
    else if (remove_all) walk_age <= 1;
    else if (walk_age != 0 && walk_age <= WalkBound) walk_age <= walk_age + 1;
    else walk_age <= 0;
  end

  always_comb begin
    for (int h = 1; h < NumHopIds; h++) walked[h] = (walk_age >= 2) && (h <= int'(walk_age) - 2);
  end

  a_walk_bound :
  assert property ((valid_bits & walked) == '0)
  else
    $error(
        "path table: Valid still set on a HopID the walk should have cleared, %0d cycles after remove_all",
        walk_age
    );

  a_event_clear :
  assert property (clear |=> !ev_valid)
  else $error("path table: event after clear");

  // Every consumer registers an event before it applies it, so a lookup
  // sees a committed entry only from the cycle after its event. The walk
  // and clear are left out, since they change entries without a commit.
  logic        [2:0] busy_tail;
  logic              busy_near;
  logic              commit_ev_q;
  logic              event_prev_q;
  hopid_t            event_hopid_q;
  path_entry_t       event_new_q;
  logic              expect_old_q;
  logic              expect_new_q;
  path_entry_t       old_entry_q;
  path_entry_t       new_entry_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy_tail    <= '0;
      commit_ev_q  <= 1'b0;
      event_prev_q <= 1'b0;
      expect_old_q <= 1'b0;
      expect_new_q <= 1'b0;
    end else begin
      busy_tail    <= {busy_tail[1:0], (walk_age != 0) || clear};
      commit_ev_q  <= commit_event;
      event_prev_q <= ev_valid && commit_ev_q;
      expect_old_q <= ev_valid && commit_ev_q && look_req && (look_hopid == ev_hopid);
      expect_new_q <= event_prev_q && look_req && (look_hopid == event_hopid_q);
    end
  end

  always_ff @(posedge clk) begin
    event_hopid_q <= ev_hopid;
    event_new_q   <= ev_new;
    old_entry_q   <= ev_old;
    new_entry_q   <= event_new_q;
  end

  assign busy_near = (walk_age != 0) || clear || (busy_tail != '0);

  a_lookup_before_event :
  assert property (disable iff (rst || busy_near) expect_old_q |-> look_entry == old_entry_q)
  else $error("path table: lookup in the cycle of its event did not see the old entry");

  a_lookup_after_event :
  assert property (disable iff (rst || busy_near) expect_new_q |-> look_entry == new_entry_q)
  else $error("path table: lookup in the cycle after its event did not see the new entry");

endmodule
