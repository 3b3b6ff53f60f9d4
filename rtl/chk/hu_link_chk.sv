// Assertions of the link unit
module hu_link_chk (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic up,
    input logic recovery,
    input logic went_down,
    input logic came_up,
    input logic resync,
    input logic remove_paths,
    input logic upstream_loss,
    input logic notify_valid,
    input logic notify_ready,
    input logic notify_unplug,
    input logic [2:0] count
);

  a_recovery_up :
  assert property (@(posedge clk) disable iff (rst) recovery |-> up);
  a_came_up :
  assert property (@(posedge clk) disable iff (rst) came_up |-> up && !went_down);
  a_came_up_once :
  assert property (@(posedge clk) disable iff (rst) came_up && !rst |=> !came_up);
  a_went_down :
  assert property (@(posedge clk) disable iff (rst) went_down |-> !up && !recovery);
  a_went_down_once :
  assert property (@(posedge clk) disable iff (rst) went_down && !rst |=> !went_down);
  a_resync :
  assert property (@(posedge clk) disable iff (rst) resync |-> up && !recovery && !came_up);
  a_up_steady :
  assert property (@(posedge clk) disable iff (rst) $rose(up) |-> came_up);
  // The pins are sampled in reset, so up can fall in the first cycle after
  // it while the state, already down, pulses nothing
  a_down_steady :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && $fell(up) |-> went_down);
  a_remove_paths :
  assert property (@(posedge clk) disable iff (rst) remove_paths |-> went_down);
  a_upstream_loss :
  assert property (@(posedge clk) disable iff (rst) upstream_loss |-> went_down);
  a_not_both :
  assert property (@(posedge clk) disable iff (rst) !(remove_paths && upstream_loss));
  a_notify_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && notify_valid && !notify_ready && !clear |=> notify_valid && $stable(
      notify_unplug
  ));
  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) count <= 3'd4);
  a_clear_empties :
  assert property (@(posedge clk) disable iff (rst) clear |=> count == '0);
  a_notify_count :
  assert property (@(posedge clk) disable iff (rst) notify_valid == (count != '0));

endmodule
