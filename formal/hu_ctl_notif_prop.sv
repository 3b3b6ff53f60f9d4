// Proof wrapper of hu_ctl_notif against a reference queue of accepted events
module hu_ctl_notif_prop
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned Ports = 2,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned TimeoutShift = 1
) (
    input logic clk,
    input logic rst,
    input logic flush,

    input logic [Ports-1:0] ev_valid,
    input logic [Ports-1:0] ev_hotplug,
    input logic [Ports-1:0] ev_unplug,
    input logic [Ports-1:0] ev_adapter_bit,
    input logic [Ports-1:0] ev_code_bit,

    input logic err_valid,
    input logic err_adapter_bit,
    input logic err_code_bit,

    input logic ack_valid,
    input logic ack_hotplug,
    input seq_t ack_seq,

    input route_t       topo_id,
    input logic   [7:0] notif_timeout,
    input logic         pkt_ready
);

  localparam int unsigned RefDepth = QueueDepth + 1;
  localparam int unsigned CountBits = $clog2(RefDepth + 1);
  localparam int unsigned TimerBits = 8 + TimeoutShift;
  localparam int unsigned WaitBits = 5;
  localparam logic [WaitBits-1:0] WaitMax = '1;
  // cycles from a new head of the queue to its first offer: pop, build
  localparam int unsigned FirstOffer = 2;

  typedef struct packed {
    logic        hotplug;
    logic        unplug;
    adp_field_t  adapter;
    event_code_e code;
  } event_t;

  logic                ev_ready    [Ports];
  logic                ev_valid_u  [Ports];
  logic                ev_hotplug_u[Ports];
  logic                ev_unplug_u [Ports];
  adp_field_t          ev_adapter_u[Ports];
  event_code_e         ev_code_u   [Ports];
  logic                err_ready;
  logic                pkt_valid;
  logic        [  3:0] pkt_pdf;
  logic        [127:0] pkt_data;
  logic                unused_idle;

  // Adapter and code reduced to one free bit each
  for (genvar p = 0; p < Ports; p++) begin : g_port
    assign ev_valid_u[p] = ev_valid[p];
    assign ev_hotplug_u[p] = ev_hotplug[p];
    assign ev_unplug_u[p] = ev_unplug[p];
    assign ev_adapter_u[p] = adp_field_t'(ev_adapter_bit[p]);
    assign ev_code_u[p] = event_code_e'({ev_code_bit[p], 1'b0});
  end

  hu_ctl_notif #(
      .Ports       (Ports),
      .QueueDepth  (QueueDepth),
      .TimeoutShift(TimeoutShift)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .ev_valid     (ev_valid_u),
      .ev_ready     (ev_ready),
      .ev_hotplug   (ev_hotplug_u),
      .ev_unplug    (ev_unplug_u),
      .ev_adapter   (ev_adapter_u),
      .ev_code      (ev_code_u),
      .err_valid    (err_valid),
      .err_ready    (err_ready),
      .err_adapter  (adp_field_t'(err_adapter_bit)),
      .err_code     (event_code_e'({err_code_bit, 1'b0})),
      .ack_valid    (ack_valid),
      .ack_hotplug  (ack_hotplug),
      .ack_seq      (ack_seq),
      .topo_id      (topo_id),
      .notif_timeout(notif_timeout),
      .pkt_valid    (pkt_valid),
      .pkt_ready    (pkt_ready),
      .pkt_pdf      (pkt_pdf),
      .pkt_data     (pkt_data),
      .idle_next    (unused_idle)
  );

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (rst);
    assume (notif_timeout < 8'd4);
  end

  // Intake as seen at the handshakes, at most one a cycle
  logic [Ports:0] takes;
  logic intake;
  event_t in_event;

  always_comb begin
    takes = '0;
    in_event = '{hotplug: 1'b0, unplug: 1'b0, adapter: '0, code: EvErrConn};
    takes[Ports] = err_valid && err_ready;
    if (takes[Ports])
      in_event = '{
          hotplug: 1'b0,
          unplug: 1'b0,
          adapter: adp_field_t'(err_adapter_bit),
          code: event_code_e'({err_code_bit, 1'b0})
      };
    for (int p = 0; p < Ports; p++) begin
      takes[p] = ev_valid[p] && ev_ready[p];
      if (takes[p])
        in_event = '{
            hotplug: ev_hotplug[p],
            unplug: ev_unplug[p],
            adapter: ev_adapter_u[p],
            code: ev_code_u[p]
        };
    end
  end

  assign intake = (takes != '0);

  // Reference: accepted events in order (entry 0 outstanding), the sequence
  // number of entry 0, whether it has been sent, and two wait counters
  event_t [RefDepth-1:0] ref_events;
  logic [CountBits-1:0] ref_count;
  seq_t ref_seq;
  logic ref_sent;
  logic [TimerBits-1:0] ref_bound;
  logic [WaitBits-1:0] since_send;
  logic [WaitBits-1:0] unsent_wait;
  logic retire;
  logic send;
  logic [CountBits-1:0] ref_slot;
  logic [31:0] exp_dw3;

  assign retire = ack_valid && ref_sent && (ref_count != '0) &&
      (ack_hotplug == ref_events[0].hotplug) && (ack_seq == ref_seq);
  assign send = pkt_valid && pkt_ready;
  assign ref_slot = retire ? ref_count - 1'b1 : ref_count;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      ref_count <= '0;
      ref_seq <= '0;
      ref_sent <= 1'b0;
      since_send <= '0;
      unsent_wait <= '0;
    end else begin
      ref_count <= ref_count + CountBits'(intake) - CountBits'(retire);
      if (retire) ref_seq <= ref_seq + 1'b1;
      if (retire) ref_sent <= 1'b0;
      else if (send) ref_sent <= 1'b1;
      if (send) since_send <= '0;
      else if (since_send != WaitMax) since_send <= since_send + 1'b1;
      if (send || retire || (ref_count == '0) || ref_sent) unsent_wait <= '0;
      else if (unsent_wait != WaitMax) unsent_wait <= unsent_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (send) ref_bound <= {notif_timeout, TimeoutShift'(0)};
    for (int i = 0; i < RefDepth; i++) begin
      if (retire && i < RefDepth - 1) ref_events[i] <= ref_events[(i<RefDepth-1)?i+1 : i];
      if (intake && ref_slot == CountBits'(i)) ref_events[i] <= in_event;
    end
  end

  always_comb begin
    if (ref_events[0].hotplug)
      exp_dw3 = hotplug_dw3_t'{
          unplug: ref_events[0].unplug,
          seq: ref_seq,
          rsvd28: '0,
          adapter: ref_events[0].adapter
      };
    else
      exp_dw3 = notif_dw3_t'{
          seq: ref_seq,
          rsvd29: '0,
          adapter: ref_events[0].adapter,
          code: ref_events[0].code
      };
  end

  // One event accepted at a time, and never past the queue
  a_one_intake :
  assert property (@(posedge clk) rst || ((takes & (takes - 1'b1)) == '0));

  a_room :
  assert property (@(posedge clk) rst || !intake || ref_count != CountBits'(RefDepth));

  // Only the outstanding event goes out, with its own kind, fields and number
  a_sent_outstanding :
  assert property (@(posedge clk) rst || !pkt_valid || ref_count != '0);

  a_sent_kind :
  assert property (@(posedge clk) rst || !pkt_valid ||
                   pkt_pdf == (ref_events[0].hotplug ? 4'(CtlHotPlug) : 4'(CtlNotif)));

  a_sent_dw3 :
  assert property (@(posedge clk) rst || !pkt_valid || pkt_data[95:64] == exp_dw3);

  // The first copy of a new outstanding event is offered within two cycles
  a_first_offer :
  assert property (@(posedge clk) rst || unsent_wait < WaitBits'(FirstOffer) || pkt_valid);

  // A copy is offered again once the timeout has run, and not before
  a_resend :
  assert property (@(posedge clk) rst || !ref_sent || ref_bound == '0 ||
                   since_send < WaitBits'(ref_bound) || pkt_valid || retire);

  a_not_early :
  assert property (@(posedge clk) rst || !pkt_valid || !ref_sent ||
                   (ref_bound != '0 && since_send >= WaitBits'(ref_bound)));

endmodule
