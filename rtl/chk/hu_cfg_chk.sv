// Assertions on the configuration unit
module hu_cfg_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost
) (
    input logic clk,
    input logic rst,
    input logic upstream_loss,

    input logic req_valid,
    input logic req_ready,
    input logic skid_full,
    input logic cur_valid,
    input logic taken,
    input logic hold_ready,
    input logic resp_valid,
    input logic path_missing,
    input logic hold_valid,
    input logic partner,
    input logic pt_wr_valid,
    input logic [1:0] pt_wr_mask,
    input logic pt_rd_valid,

    input logic         topo_valid,
    input logic   [2:0] depth,
    input route_t       topo_id,
    input logic         sleep_ready,
    input logic         asleep,
    input logic         stores_idle,
    input logic         wake,
    input logic         hotplug,
    input logic         usb3_activity,
    input logic         wake_kept,
    input logic         sleep_clear_write
);

  localparam int unsigned Latency = 4;

  // The control unit shares the reset, so it offers nothing while it lasts.
  // The first reset cycle is left out because its registers are not yet set.
  a_no_req_in_reset :
  assert property (@(posedge clk) rst && $past(rst) |-> !req_valid);

  // A DW still held at upstream loss is dropped with the control unit's state
  a_skid_cleared_by_loss :
  assert property (@(posedge clk) disable iff (rst) upstream_loss |=> !skid_full);

  a_skid_loaded :
  assert property (@(posedge clk) disable iff (rst)
      !rst && req_valid && req_ready && !taken && !upstream_loss |=> skid_full);

  // Every DW taken is answered exactly four cycles later
  a_resp_follows_req :
  assert property (@(posedge clk) disable iff (rst) !rst && taken |-> ##Latency resp_valid);

  a_resp_has_req :
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> $past(taken, Latency));

  // The path table answers every read two cycles later
  a_path_answered :
  assert property (@(posedge clk) disable iff (rst) !path_missing);

  // A held even DW is committed with its partner or alone in the next cycle
  a_hold_resolved :
  assert property (@(posedge clk) disable iff (rst || upstream_loss)
      !upstream_loss && hold_valid && cur_valid && !partner && hold_ready |=> !hold_valid);

  // A write that takes the held DW releases it, so it is never written twice
  a_hold_written_once :
  assert property (@(posedge clk) disable iff (rst || upstream_loss)
      pt_wr_valid && hold_valid && (pt_wr_mask != 2'b10) |=> !hold_valid);

  // A cycle carries one path table access at most
  a_one_path_op :
  assert property (@(posedge clk) disable iff (rst) !(pt_wr_valid && pt_rd_valid));

  // Upstream loss clears the router registers
  a_loss_defaults :
  assert property (@(posedge clk) disable iff (rst)
      upstream_loss |=> !topo_valid && (depth == '0) && (topo_id == '0));

  // Sleep is entered only on idle stores with no port change in the two
  // cycles before, and left only on a wake source, a kept wake, a write that
  // clears Sleep or a loss. A reset also leaves Sleep, and after a reset of
  // one cycle $fell still sees the state from before it.
  a_sleep_needs_idle :
  assert property (@(posedge clk) disable iff (rst) $rose(sleep_ready) |-> $past(stores_idle));

  a_sleep_after_port_change :
  assert property (@(posedge clk) disable iff (rst) $rose(
      sleep_ready
  ) |-> !$past(
      hotplug
  ) && !$past(
      hotplug, 2
  ));

  a_wake_has_source :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $fell(
      sleep_ready
  ) |-> $past(
      wake || hotplug || usb3_activity || upstream_loss || sleep_clear_write || wake_kept
  ));

  // The Sleep Ready output has a register of its own beside the state
  a_sleep_ready_is_state :
  assert property (@(posedge clk) disable iff (rst) sleep_ready == asleep);

  // A kept wake lasts at most one cycle in Sleep
  a_kept_wake_leaves :
  assert property (@(posedge clk) disable iff (rst) sleep_ready && wake_kept |=> !sleep_ready);

endmodule
