// Internal PCIe port on one PCIe adapter: a data link layer and its sideband
module hu_sys_pcie #(
    parameter string Name = "pcie"
) (
    input  logic         clk,
    input  logic         rst,
    output logic         in_valid,
    input  logic         in_ready,
    output logic         in_sop,
    output logic         in_eop,
    output logic         in_kind,
    output logic [ 12:0] in_len,
    output logic [255:0] in_data,
    output logic [  4:0] in_last,
    output logic         in_nullify,
    input  logic         out_valid,
    input  logic         out_sop,
    input  logic         out_eop,
    input  logic         out_kind,
    input  logic [ 12:0] out_len,
    input  logic [255:0] out_data,
    input  logic [  4:0] out_last,
    input  logic         out_nullify,
    output logic         os_in_valid,
    input  logic         os_in_ready,
    output logic [127:0] os_in_data,
    input  logic         os_out_valid,
    input  logic [127:0] os_out_data,
    output logic         ei_in,
    input  logic         ei_out,
    output logic [  4:0] ltssm,
    output logic         link_up,
    input  logic         tunnel_up,
    output logic         perst_n_in,
    input  logic         perst_n_out
);
  import hu_ref_pkg::*;

  // Knobs: idle cycles between packets, and the share of TLP beats after
  // the first that wait a cycle with in_valid low
  int packet_gap = 0;
  int beat_gap_percent = 0;
  bit log_packets = 0;

  typedef struct {
    bit     kind;
    int     len;
    bytes_t data;
    bit     nullify;
  } dll_pkt_t;

  int errors = 0;
  dll_pkt_t send_q[$];
  dll_pkt_t received[$];
  bit [127:0] os_received[$];
  bit sending = 0;
  int sent_count = 0;
  int received_count = 0;

  // Rate counters: bytes of packets taken whole by the router and of
  // packets delivered whole to the port, and cycles the router held a beat
  longint taken_bytes = 0;
  longint delivered_bytes = 0;
  longint held_cycles = 0;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // The port idles in electrical idle with its link down and PERST# high
  initial begin
    in_valid = 0;
    in_sop = 0;
    in_eop = 0;
    in_kind = 0;
    in_len = '0;
    in_data = '0;
    in_last = '0;
    in_nullify = 0;
    os_in_valid = 0;
    os_in_data = '0;
    ei_in = 1;
    ltssm = '0;
    link_up = 0;
    perst_n_in = 1;
  end

  task automatic send(bit kind, bytes_t data, bit nullify = 0);
    dll_pkt_t packet;
    packet.kind = kind;
    packet.len = data.size();
    packet.data = data;
    packet.nullify = nullify;
    send_q.push_back(packet);
  endtask

  function automatic bit idle();
    return send_q.size() == 0 && !sending;
  endfunction

  //--------------------------------------------------------------------------
  // Port to router. The ready is sampled at the clock edge that takes the
  // beat, as the router sees it.

  initial begin
    forever begin
      @(posedge clk);
      if (!rst && send_q.size() != 0) drive();
    end
  end

  task automatic drive();
    dll_pkt_t packet;
    int beats;
    sending = 1;
    while (send_q.size() != 0) begin
      packet = send_q.pop_front();
      beats  = (packet.len + 31) / 32;
      if (log_packets)
        $display(
            "%s: cycle %0d sends %s of %0d bytes",
            Name,
            cycle,
            packet.kind ? "DLLP" : "TLP",
            packet.len
        );
      for (int b = 0; b < beats; b++) begin
        bit [255:0] data;
        data = '0;
        for (int i = 0; i < 32 && 32 * b + i < packet.len; i++)
        data[32*(i/4)+31-8*(i%4)-:8] = packet.data[32*b+i];

        // A TLP may pause between its beats
        if (b > 0 && packet.kind == 0 && $urandom_range(99) < beat_gap_percent) begin
          in_valid <= 0;
          @(posedge clk);
        end
        in_valid <= 1;
        in_sop <= (b == 0);
        in_eop <= (b == beats - 1);
        in_kind <= packet.kind;
        in_len <= 13'(packet.len);
        in_data <= data;
        in_last <= 5'((packet.len - 1) % 32);
        in_nullify <= (b == beats - 1) && packet.nullify;
        do @(posedge clk); while (!in_ready || rst);
      end
      in_valid <= 0;
      in_sop <= 0;
      in_eop <= 0;
      in_nullify <= 0;
      sent_count++;
      taken_bytes += packet.len;
      repeat (packet_gap) @(posedge clk);
    end
    sending = 0;
  endtask

  //--------------------------------------------------------------------------
  // Router to port: beats of one packet, gaps allowed, no back-pressure

  bytes_t open_data;
  bit open_kind;
  int open_len;
  bit is_open = 0;

  function automatic void error(string text);
    $error("%s: %s", Name, text);
    errors++;
  endfunction

  // A held cycle right after a taken beat marks a ready that drops between
  // beats rather than for a long stall
  longint held_after_taken = 0;
  bit taken_last = 0;

  always @(posedge clk) begin
    if (!rst && in_valid && !in_ready) begin
      held_cycles++;
      if (taken_last) held_after_taken++;
    end
    taken_last = !rst && in_valid && in_ready;
    if (rst) is_open = 0;
    else begin
      if (out_valid) take_beat();
      if (os_out_valid) os_received.push_back(os_out_data);
    end
  end

  function automatic void take_beat();
    int count;
    dll_pkt_t packet;
    if (out_sop) begin
      if (is_open) error("start while a packet is open");
      open_data.delete();
      open_kind = out_kind;
      open_len  = int'(out_len);
      is_open   = 1;
    end else if (!is_open) begin
      error("beat outside a packet");
      return;
    end
    count = out_eop ? int'(out_last) + 1 : 32;
    for (int i = 0; i < count; i++) open_data.push_back(out_data[32*(i/4)+31-8*(i%4)-:8]);
    if (!out_eop) return;
    packet.kind = open_kind;
    packet.len = open_len;
    packet.data = open_data;
    packet.nullify = out_nullify;
    received.push_back(packet);
    received_count++;
    if (!out_nullify) delivered_bytes += open_data.size();
    is_open = 0;
    if (log_packets)
      $display(
          "%s: cycle %0d receives %s of %0d bytes%s",
          Name,
          cycle,
          open_kind ? "DLLP" : "TLP",
          open_data.size(),
          out_nullify ? " nullified" : ""
      );
  endfunction

endmodule
