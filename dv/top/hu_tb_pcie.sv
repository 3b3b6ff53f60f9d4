// Internal PCIe port on one PCIe adapter: a data link layer and its sideband
module hu_tb_pcie #(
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

  // A data link layer packet as it crosses the port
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
  bit [127:0] os_send_q[$];
  bit sending = 0;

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

  task automatic send_os(bit [127:0] set);
    os_send_q.push_back(set);
  endtask

  function automatic bit idle();
    return send_q.size() == 0 && !sending && os_send_q.size() == 0 && !os_in_valid;
  endfunction

  // Byte 4k+j of a beat sits at bits 32k+31-8j
  function automatic bit [255:0] beat_of(bytes_t data, int first);
    bit [255:0] beat;
    beat = '0;
    for (int i = 0; i < 32 && first + i < data.size(); i++)
    beat[32*(i/4)+31-8*(i%4)-:8] = data[first+i];
    return beat;
  endfunction

  // Sender: one packet at a time, beats back to back while the router is
  // ready. It runs as a clocked block rather than a task waiting on the
  // clock, because a waiting task may resume after the router's registers
  // have moved and then misjudge which beat the router took.
  dll_pkt_t current;
  int beat = 0;
  int beats = 0;

  // With drive_in_reset the first packet is presented while rst is high,
  // so that the router can take it in the first cycle after reset
  bit drive_in_reset = 0;

  always @(posedge clk) begin
    if (rst && !drive_in_reset) begin
      in_valid <= 0;
      in_sop <= 0;
      in_eop <= 0;
      in_nullify <= 0;
      sending = 0;
    end else begin
      if (!rst && in_valid && in_ready) beat++;
      if (sending && beat == beats) sending = 0;
      if (!sending && send_q.size() != 0) begin
        current = send_q.pop_front();
        beats = (current.data.size() + 31) / 32;
        beat = 0;
        sending = 1;
      end
      if (sending) begin
        in_valid <= 1;
        in_sop <= (beat == 0);
        in_eop <= (beat == beats - 1);
        in_kind <= current.kind;
        in_len <= 13'(current.data.size());
        in_data <= beat_of(current.data, 32 * beat);
        in_last <= 5'((current.data.size() - 1) % 32);
        in_nullify <= (beat == beats - 1) && current.nullify;
      end else begin
        in_valid <= 0;
        in_sop <= 0;
        in_eop <= 0;
        in_nullify <= 0;
      end
    end
  end

  // Ordered sets, each held until the router takes it. With drive_in_reset
  // the first one is presented while rst is high.
  always @(posedge clk) begin
    if (rst && !drive_in_reset) begin
      os_in_valid <= 0;
    end else if (!os_in_valid || (!rst && os_in_ready)) begin
      if (os_send_q.size() != 0) begin
        os_in_valid <= 1;
        os_in_data  <= os_send_q.pop_front();
      end else begin
        os_in_valid <= 0;
      end
    end
  end

  // Receiver: beats of one packet, gaps allowed, no back-pressure. With
  // drop_in_reset a reset abandons the packet being received.
  bytes_t open_data;
  bit open_kind;
  int open_len;
  bit is_open = 0;
  bit drop_in_reset = 0;

  always @(posedge clk) begin
    if (rst && drop_in_reset) is_open = 0;
    if (!rst && out_valid) begin
      if (out_sop) begin
        if (is_open) begin
          $error("%s: start while a packet is open", Name);
          errors++;
        end
        open_data.delete();
        open_kind = out_kind;
        open_len  = int'(out_len);
        is_open   = 1;
      end
      if (is_open) begin
        int count;
        count = out_eop ? int'(out_last) + 1 : 32;
        for (int i = 0; i < count; i++) open_data.push_back(out_data[32*(i/4)+31-8*(i%4)-:8]);
        if (out_eop) begin
          dll_pkt_t packet;
          packet.kind = open_kind;
          packet.len = open_len;
          packet.data = open_data;
          packet.nullify = out_nullify;
          received.push_back(packet);
          is_open = 0;
        end
      end
    end
    if (!rst && os_out_valid) os_received.push_back(os_out_data);
  end

endmodule
