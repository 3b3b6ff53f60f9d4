// Link state and hot plug of one USB4 port. We follow the logical layer's
// link_up and link_recovery through Down, Up and Recovery and pulse came_up,
// resync and went_down on the changes. A downstream port queues a Hot Plug
// Event for every plug and unplug unless DHP is set, and an unplug also
// pulses remove_paths; the device build's upstream port reports its loss.
// Upstream loss (clear) empties the queue, so no event from before the loss
// is sent after it, and nothing is queued until the upstream link is back.
module hu_link
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Port = 0
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic unplugged,
    input logic link_up,
    input logic link_recovery,
    // the USB3 fields and Lock of the control word are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input adp_ctl_t lane0_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic lane_disable,
    hu_link_if.link st,
    hu_notify_if.src notify,
    output logic remove_paths,
    output logic upstream_loss
);

  localparam bit IsUpstream = (Build == BuildDevice) && (Port == 0);
  localparam adp_field_t PortAdapter = adp_field_t'(port_adapter(Port));
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);
  localparam int unsigned PtrBits = $clog2(QueueDepth);

  lane_state_e state;
  lane_state_e state_next;
  logic up_q;
  logic recovery_q;
  logic loss_q;

  logic plug_event;
  logic unplug_event;
  logic queue_push;
  logic queue_pop;
  logic queue_cancel;
  logic queue_unplug[QueueDepth];
  logic [PtrBits-1:0] head;
  logic [PtrBits-1:0] tail;
  logic [CountBits-1:0] count;

  // Registered copy of the router clear, used alone
  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // The pins are sampled in reset too, so a link that is up when reset ends
  // counts as up, and as just come up, in the first cycle after it.
  always_ff @(posedge clk) begin
    up_q <= link_up;
    recovery_q <= link_recovery;
  end

  always_ff @(posedge clk) begin
    if (rst) lane_disable <= 1'b0;
    else lane_disable <= lane0_ctl.lane_disable;
  end

  // link state
  always_comb begin
    if (!up_q) state_next = LsDown;
    else if (recovery_q) state_next = LsRecovery;
    else state_next = LsUp;
  end

  always_ff @(posedge clk) begin
    if (rst) state <= LsDown;
    else state <= state_next;
  end

  assign plug_event = (state == LsDown) && (state_next != LsDown);
  assign unplug_event = (state != LsDown) && (state_next == LsDown);

  assign st.up = (state_next != LsDown);
  assign st.recovery = (state_next == LsRecovery);
  assign st.came_up = plug_event;
  assign st.went_down = unplug_event;
  assign st.resync = (state == LsRecovery) && (state_next == LsUp);
  assign remove_paths = unplug_event && !IsUpstream;

  // The loss is taken straight from the pin into a register of its own, in
  // the cycle up_q would see it, so the router clear leaves this unit from a
  // flop and not through the state logic. Every unit, this one included,
  // registers it once more and clears in the cycle after.
  always_ff @(posedge clk) begin
    if (rst) loss_q <= 1'b0;
    else loss_q <= IsUpstream && (state_next != LsDown) && !link_up;
  end

  assign upstream_loss = loss_q;

  // Hot plug event queue. Nothing is queued while the router is unplugged,
  // because the event would go to a down upstream adapter and wait there for
  // an acknowledgement that never comes. The CM enumerates the ports once the
  // upstream link is up anyway.
  assign queue_push = (plug_event || unplug_event) && !IsUpstream && !lane0_ctl.dhp && !unplugged &&
      !rst && !clear_q;
  assign queue_pop = notify.valid && notify.ready;

  // Plugs and unplugs alternate, so the newest queued event is always the
  // opposite of a new one. With the queue full we cancel the pair instead of
  // losing the last state, and the connection manager still sees the final one.
  assign queue_cancel = queue_push && (count == CountBits'(QueueDepth)) && !queue_pop;

  always_ff @(posedge clk) begin
    if (queue_push && !queue_cancel) queue_unplug[tail] <= unplug_event;
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else if (queue_cancel) begin
      tail  <= tail - 1'b1;
      count <= count - 1'b1;
    end else begin
      if (queue_push) tail <= tail + 1'b1;
      if (queue_pop) head <= head + 1'b1;
      count <= count + CountBits'(queue_push) - CountBits'(queue_pop);
    end
  end

  assign notify.valid = (count != '0);
  assign notify.hotplug = 1'b1;
  assign notify.unplug = queue_unplug[head];
  assign notify.adapter = PortAdapter;
  assign notify.code = EvErrConn;

endmodule
