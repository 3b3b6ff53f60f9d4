// Notification engine. Hot Plug Events and error events wait in one queue,
// and one event at a time goes out with the next 2-bit sequence number. It
// is sent again every Notification Timeout x 256 cycles until an
// acknowledgement of the same kind and sequence number retires it, and an
// acknowledgement that matches nothing is ignored.
module hu_ctl_notif
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned Ports = 3,
    parameter int unsigned QueueDepth = 8,
    // Cycles per unit of Notification Timeout as a power of two. Only the
    // proofs set it below 8, to keep the timer small.
    parameter int unsigned TimeoutShift = 8
) (
    input logic clk,
    input logic rst,
    input logic flush,

    // Events from the link units
    input  logic        ev_valid  [Ports],
    output logic        ev_ready  [Ports],
    input  logic        ev_hotplug[Ports],
    input  logic        ev_unplug [Ports],
    input  adp_field_t  ev_adapter[Ports],
    input  event_code_e ev_code   [Ports],

    // Errors found by the control unit
    input  logic        err_valid,
    output logic        err_ready,
    input  adp_field_t  err_adapter,
    input  event_code_e err_code,

    // Acknowledgements addressed to this router
    input logic ack_valid,
    input logic ack_hotplug,
    input seq_t ack_seq,

    input route_t       topo_id,
    input logic   [7:0] notif_timeout,

    // The queue has room in the next cycle
    output logic room_next,

    // Packet out: route high, route low, DW3, CRC
    output logic         pkt_valid,
    input  logic         pkt_ready,
    output logic [  3:0] pkt_pdf,
    output logic [127:0] pkt_data,

    output logic idle_next
);

  localparam int unsigned EvBits = 1 + 1 + $bits(adp_field_t) + $bits(event_code_e);
  localparam int unsigned TimerBits = 8 + TimeoutShift;

  typedef struct packed {
    logic        hotplug;
    logic        unplug;
    adp_field_t  adapter;
    event_code_e code;
  } event_t;

  typedef enum logic [1:0] {
    NsIdle,
    NsBuild,
    NsSend,
    NsWait
  } nstate_e;

  function automatic logic [31:0] reflect32(input logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = value[31-i];
    return result;
  endfunction

  localparam logic [31:0] PolyRefl = reflect32(Crc32Poly);

  typedef logic [31:0][3*32-1:0] packet_rows_t;

  // Only the matrix below is built with this bitwise step
  function automatic logic [31:0] feed_dw(input logic [31:0] state, input logic [31:0] dw);
    logic [31:0] s;
    s = state;
    for (int b = 3; b >= 0; b--) begin
      for (int i = 0; i < 8; i++) begin
        if (s[0] ^ dw[8*b+i]) s = (s >> 1) ^ PolyRefl;
        else s = s >> 1;
      end
    end
    return s;
  endfunction

  // CRC of route high, route low and DW3 as one XOR tree per bit: row i
  // holds the packet bits that reach bit i from a zero state, and the
  // initial value's share is a constant.
  function automatic packet_rows_t packet_rows();
    packet_rows_t rows;
    logic [3*32-1:0] unit;
    logic [31:0] s;
    rows = '0;
    for (int b = 0; b < 3 * 32; b++) begin
      unit = '0;
      unit[b] = 1'b1;
      s = feed_dw(feed_dw(feed_dw('0, unit[95:64]), unit[63:32]), unit[31:0]);
      for (int i = 0; i < 32; i++) rows[i][b] = s[i];
    end
    return rows;
  endfunction

  localparam packet_rows_t PacketRows = packet_rows();
  localparam logic [31:0] PacketConst = feed_dw(
      feed_dw(feed_dw(Crc32Init, '0), '0), '0
  ) ^ Crc32XorOut;

  event_t in_event;
  logic in_valid;
  logic in_ready;
  event_t head;
  logic head_valid;
  logic head_pop;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  nstate_e state_q;
  seq_t seq_q;
  logic sent_once_q;
  logic cur_hotplug_q;
  logic [31:0] route_high_q;
  logic [31:0] route_low_q;
  logic [31:0] dw3_q;
  logic [31:0] crc_q;
  logic [TimerBits-1:0] timer_q;
  logic ack_match;

  // Event intake: control unit errors first, then ports by number
  always_comb begin
    in_valid  = 1'b0;
    in_event  = '{hotplug: 1'b0, unplug: 1'b0, adapter: err_adapter, code: err_code};
    err_ready = 1'b0;
    for (int p = 0; p < Ports; p++) ev_ready[p] = 1'b0;

    if (err_valid) begin
      in_valid  = 1'b1;
      err_ready = in_ready;
    end else begin
      for (int p = Ports - 1; p >= 0; p--) begin
        if (ev_valid[p]) begin
          in_valid = 1'b1;
          in_event = '{
              hotplug: ev_hotplug[p],
              unplug: ev_unplug[p],
              adapter: ev_adapter[p],
              code: ev_code[p]
          };
        end
      end
      for (int p = 0; p < Ports; p++) begin
        ev_ready[p] = in_ready && ev_valid[p];
        for (int q = 0; q < p; q++) begin
          if (ev_valid[q]) ev_ready[p] = 1'b0;
        end
      end
    end
  end

  hu_fifo #(
      .Width(EvBits),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_event),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  assign head_pop = (state_q == NsIdle) && head_valid;

  // An acknowledgement counts only once the packet has left at least once
  assign ack_match = ack_valid && sent_once_q && (ack_hotplug == cur_hotplug_q) &&
      (ack_seq == seq_q) && ((state_q == NsSend) || (state_q == NsWait));

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      state_q <= NsIdle;
      seq_q <= '0;
      sent_once_q <= 1'b0;
      timer_q <= '0;
    end else begin
      unique case (state_q)
        NsIdle: begin
          sent_once_q <= 1'b0;
          if (head_valid) state_q <= NsBuild;
        end
        NsBuild: state_q <= NsSend;
        NsSend: begin
          if (ack_match) begin
            state_q <= NsIdle;
            seq_q   <= seq_q + 1'b1;
          end else if (pkt_ready) begin
            state_q <= NsWait;
            sent_once_q <= 1'b1;
            timer_q <= {notif_timeout, TimeoutShift'(0)};
          end
        end
        NsWait: begin
          if (ack_match) begin
            state_q <= NsIdle;
            seq_q   <= seq_q + 1'b1;
          end else if (timer_q != '0) begin
            timer_q <= timer_q - 1'b1;
            if (timer_q == TimerBits'(1)) state_q <= NsSend;
          end
        end
        default: state_q <= NsIdle;
      endcase
    end
  end

  assign room_next = rst || flush || (queue_count + $bits(
      queue_count
  )'(in_valid && in_ready) != $bits(
      queue_count
  )'(QueueDepth) + $bits(
      queue_count
  )'(head_pop));

  // Nothing queued and no event out in the next cycle
  assign idle_next = rst || flush || (((state_q == NsIdle) && !head_valid) || ack_match) &&
      (queue_count + $bits(
      queue_count
  )'(in_valid && in_ready) == $bits(
      queue_count
  )'(head_pop));

  // Packet words
  always_ff @(posedge clk) begin
    if (head_pop) begin
      cur_hotplug_q <= head.hotplug;
      route_high_q  <= {8'h00, topo_id[55:32]};
      route_low_q   <= topo_id[31:0];
      if (head.hotplug)
        dw3_q <= hotplug_dw3_t'{
            unplug: head.unplug,
            seq: seq_q,
            rsvd28: '0,
            adapter: head.adapter
        };
      else
        dw3_q <= notif_dw3_t'{seq: seq_q, rsvd29: '0, adapter: head.adapter, code: head.code};
    end
    if (state_q == NsBuild) begin
      for (int i = 0; i < 32; i++) begin
        crc_q[i] <= PacketConst[i] ^ (^(PacketRows[i] &{route_high_q, route_low_q, dw3_q}));
      end
    end
  end

  assign pkt_valid = (state_q == NsSend) && !ack_match;
  assign pkt_pdf   = cur_hotplug_q ? 4'(CtlHotPlug) : 4'(CtlNotif);
  assign pkt_data  = {crc_q, dw3_q, route_low_q, route_high_q};

endmodule
