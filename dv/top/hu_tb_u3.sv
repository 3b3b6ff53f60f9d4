// Internal USB3 link layer on one USB3 adapter
module hu_tb_u3 #(
    parameter string Name = "usb3"
) (
    input  logic         clk,
    input  logic         rst,
    output logic         in_valid,
    input  logic         in_ready,
    output logic         in_sop,
    output logic         in_eop,
    output logic [  3:0] in_kind,
    output logic [255:0] in_data,
    output logic [  5:0] in_bytes,
    input  logic         out_valid,
    output logic         out_ready,
    input  logic         out_sop,
    input  logic         out_eop,
    input  logic [  3:0] out_kind,
    input  logic [255:0] out_data,
    input  logic [  5:0] out_bytes,
    input  logic         remote_term
);
  import hu_ref_pkg::*;

  int ready_percent = 100;
  bit drive_in_reset = 0;

  // With drop_in_reset a reset abandons the item being sent and the one
  // being received, and out_ready keeps its random draw while rst is high
  bit drop_in_reset = 0;
  longint taken_at = -1;
  longint cycle = 0;
  int errors;
  int sent_count;
  ref_pkt send_q[$];
  ref_pkt received[$];
  bit sending;

  bit in_item;
  bit [3:0] item_kind;
  bytes_t item_bytes;

  initial begin
    in_valid = 0;
    in_sop = 0;
    in_eop = 0;
    in_kind = 0;
    in_data = '0;
    in_bytes = 0;
    out_ready = 0;
    sending = 0;
    in_item = 0;
  end

  // One item: kind is its PDF, data its bytes (a data packet is DPH, payload and CRC)
  task automatic send(ref_pkt item);
    send_q.push_back(item);
  endtask

  function automatic bit idle();
    return send_q.size() == 0 && !sending;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if ((!rst || drive_in_reset) && send_q.size() != 0) drive(send_q.pop_front());
    end
  end

  task automatic drive(ref_pkt item);
    int beats;
    sending = 1;
    beats   = (item.len + 31) / 32;
    for (int b = 0; b < beats; b++) begin
      bit [255:0] data;
      int count;
      count = (b == beats - 1) ? item.len - 32 * b : 32;
      data  = '0;
      for (int i = 0; i < count; i++) data[32*(i/4)+31-8*(i%4)-:8] = item.data[32*b+i];
      in_valid <= 1;
      in_sop   <= (b == 0);
      in_eop   <= (b == beats - 1);
      in_kind  <= item.pdf;
      in_data  <= data;
      in_bytes <= 6'(count);
      @(posedge clk);
      while ((!in_ready || rst) && !(rst && drop_in_reset)) @(posedge clk);
      if (rst && drop_in_reset) break;
      if (b == 0) taken_at = cycle;
    end
    in_valid <= 0;
    in_sop   <= 0;
    in_eop   <= 0;
    sent_count++;
    sending = 0;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst && !drop_in_reset) out_ready <= 0;
    else out_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst && drop_in_reset) in_item = 0;
    if (!rst && out_valid && out_ready) begin
      if (out_sop) begin
        if (in_item) begin
          $error("%s: item restarted before its end", Name);
          errors++;
        end
        in_item   = 1;
        item_kind = out_kind;
        item_bytes.delete();
      end
      if (!in_item) begin
        $error("%s: beat outside an item", Name);
        errors++;
      end else begin
        if (!out_eop && out_bytes != 32) begin
          $error("%s: %0d bytes on a beat that is not the last", Name, out_bytes);
          errors++;
        end
        for (int i = 0; i < out_bytes && i < 32; i++)
        item_bytes.push_back(out_data[32*(i/4)+31-8*(i%4)-:8]);
        if (out_eop) begin
          ref_pkt item;
          item = new(item_kind, 7'd0, item_bytes.size());
          item.data = item_bytes;
          received.push_back(item);
          in_item = 0;
        end
      end
    end
  end

endmodule
