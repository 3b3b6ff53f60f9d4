// Delivery, retirement and retransmission of hu_ctl_notif against a
// reference queue of accepted events
module hu_ctl_notif_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned Ports = 3,
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned TimeoutShift = 8
) (
    input logic clk,
    input logic rst,
    input logic flush,

    input logic        ev_valid  [Ports],
    input logic        ev_ready  [Ports],
    input logic        ev_hotplug[Ports],
    input logic        ev_unplug [Ports],
    input adp_field_t  ev_adapter[Ports],
    input event_code_e ev_code   [Ports],

    input logic        err_valid,
    input logic        err_ready,
    input adp_field_t  err_adapter,
    input event_code_e err_code,

    input logic ack_valid,
    input logic ack_hotplug,
    input seq_t ack_seq,

    input logic [7:0] notif_timeout,

    input logic         pkt_valid,
    input logic         pkt_ready,
    input logic [  3:0] pkt_pdf,
    input logic [127:0] pkt_data
);

  localparam int unsigned RefDepth = QueueDepth + 1;
  localparam int unsigned CountBits = $clog2(RefDepth + 1);
  localparam int unsigned TimerBits = 8 + TimeoutShift;
  localparam int unsigned WaitBits = TimerBits + 1;
  localparam logic [WaitBits-1:0] WaitMax = '1;
  localparam int unsigned FirstOffer = 2;

  typedef struct packed {
    logic        hotplug;
    logic        unplug;
    adp_field_t  adapter;
    event_code_e code;
  } event_t;

  logic [Ports:0] takes;
  logic intake;
  event_t in_event;

  always_comb begin
    takes = '0;
    in_event = '{hotplug: 1'b0, unplug: 1'b0, adapter: err_adapter, code: err_code};
    takes[Ports] = err_valid && err_ready;
    for (int p = 0; p < Ports; p++) begin
      takes[p] = ev_valid[p] && ev_ready[p];
      if (takes[p])
        in_event = '{
            hotplug: ev_hotplug[p],
            unplug: ev_unplug[p],
            adapter: ev_adapter[p],
            code: ev_code[p]
        };
    end
  end

  assign intake = (takes != '0);

  // Reference queue, entry 0 outstanding
  event_t ref_events[RefDepth];
  logic [CountBits-1:0] ref_count;
  seq_t ref_seq;
  logic ref_sent;
  logic [TimerBits-1:0] ref_bound;
  logic [WaitBits-1:0] since_send;
  logic [WaitBits-1:0] unsent_wait;
  logic retire;
  logic send;
  logic [31:0] exp_dw3;

  assign retire = ack_valid && ref_sent && (ref_count != '0) &&
      (ack_hotplug == ref_events[0].hotplug) && (ack_seq == ref_seq);
  assign send = pkt_valid && pkt_ready;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      ref_count <= '0;
      ref_seq <= '0;
      ref_sent <= 1'b0;
      since_send <= '0;
      unsent_wait <= '0;
    end else begin
      for (int i = 0; i < RefDepth; i++) begin
        if (retire && i < RefDepth - 1) ref_events[i] <= ref_events[i+1];
        if (intake && int'(ref_count) - int'(retire) == i) ref_events[i] <= in_event;
      end
      ref_count <= ref_count + CountBits'(intake) - CountBits'(retire);
      if (retire) ref_seq <= ref_seq + 1'b1;
      if (retire) ref_sent <= 1'b0;
      else if (send) ref_sent <= 1'b1;
      if (send) ref_bound <= {notif_timeout, TimeoutShift'(0)};
      if (send) since_send <= '0;
      else if (since_send != WaitMax) since_send <= since_send + 1'b1;
      if (send || retire || (ref_count == '0) || ref_sent) unsent_wait <= '0;
      else if (unsent_wait != WaitMax) unsent_wait <= unsent_wait + 1'b1;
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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_one_intake :
  assert property ($onehot0(takes))
  else $error("notif: %0d events accepted in one cycle", $countones(takes));

  a_room :
  assert property (!intake || ref_count != CountBits'(RefDepth))
  else $error("notif: event accepted with %0d outstanding", ref_count);

  a_sent_outstanding :
  assert property (!pkt_valid || ref_count != '0)
  else $error("notif: packet offered with no event outstanding");

  a_sent_kind :
  assert property (!pkt_valid || pkt_pdf == (ref_events[0].hotplug ? 4'(CtlHotPlug) : 4'(CtlNotif)))
  else $error("notif: PDF %0h offered for the outstanding event", pkt_pdf);

  a_sent_dw3 :
  assert property (!pkt_valid || pkt_data[95:64] == exp_dw3)
  else $error("notif: DW3 %08h offered, expected %08h", pkt_data[95:64], exp_dw3);

  a_first_offer :
  assert property (unsent_wait < WaitBits'(FirstOffer) || pkt_valid)
  else $error("notif: outstanding event not offered after %0d cycles", unsent_wait);

  a_resend :
  assert property (!ref_sent || ref_bound == '0 || since_send < WaitBits'(ref_bound) || pkt_valid ||
                   retire)
  else $error("notif: no copy offered %0d cycles after the last", since_send);

  a_not_early :
  assert property (!pkt_valid || !ref_sent ||
                   (ref_bound != '0 && since_send >= WaitBits'(ref_bound)))
  else $error("notif: copy offered %0d cycles after the last, timeout %0d", since_send, ref_bound);

endmodule
