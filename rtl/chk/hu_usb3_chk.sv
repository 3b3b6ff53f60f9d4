// Assertions of the USB3 adapter
module hu_usb3_chk
  import hu_pkg::*;
#(
    parameter int unsigned InBeats = 16,
    parameter int unsigned StoreBeats = 128
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic active,
    input logic path_enable,
    input logic path_valid,
    input logic remote_term,
    input logic from_link_valid,
    input logic enq_valid,
    input logic enq_ready,
    input logic enq_sop,
    input logic enq_eop,
    input beat_t enq_data,
    input pkt_desc_t enq_desc,
    input logic to_link_valid,
    input logic to_link_ready,
    input logic to_link_sop,
    input logic to_link_eop,
    input logic [3:0] to_link_kind,
    input beat_t to_link_data,
    input logic [5:0] to_link_bytes,
    input logic egr_valid,
    input logic egr_sop,
    input len_t egr_len,
    input logic room_ret,
    input logic [7:0] wr_ptr,
    input logic [7:0] commit_ptr,
    input logic [7:0] rd_ptr,
    input logic [7:0] seg_wr_ptr,
    input logic [7:0] seg_commit_ptr,
    input logic [7:0] seg_rd_ptr,
    input logic empty,
    input logic seg_idle,
    input logic rsm_idle,
    input logic seg_out_push,
    input logic seg_out_head,
    input logic [2:0] seg_out_count,
    input logic [2:0] seg_out_tail
);

  int   occupancy;
  logic enq_in_pkt;
  logic link_in_item;
  logic link_data_item;
  logic link_item_cut;
  int   link_item_bytes;
  int   link_dph_bytes;
  int   link_bytes_now;

  always_ff @(posedge clk) begin
    if (rst || clear) occupancy <= 0;
    else occupancy <= occupancy + int'(egr_valid) - int'(room_ret);
  end

  always_ff @(posedge clk) begin
    if (rst || clear) enq_in_pkt <= 1'b0;
    else if (enq_valid && enq_ready) enq_in_pkt <= !enq_eop;
  end

  always_ff @(posedge clk) begin
    if (rst) link_in_item <= 1'b0;
    else if (to_link_valid && to_link_ready) link_in_item <= !to_link_eop;
  end

  // Length of a data item on the link and the length its DPH gives. An
  // item that a clear cut short is left out.
  assign link_bytes_now = (to_link_sop ? 0 : link_item_bytes) + int'(to_link_bytes);

  always_ff @(posedge clk) begin
    if (rst) begin
      link_data_item  <= 1'b0;
      link_item_cut   <= 1'b0;
      link_item_bytes <= 0;
      link_dph_bytes  <= 0;
    end else begin
      if (to_link_valid && to_link_ready) begin
        link_item_bytes <= link_bytes_now;
        if (to_link_sop) begin
          link_data_item <= (to_link_kind == U3DataStart);
          link_dph_bytes <= int'({to_link_data[39:32], to_link_data[47:40]}) + 20;
        end
      end
      if (to_link_valid && to_link_ready && to_link_sop) link_item_cut <= clear;
      else if (clear) link_item_cut <= 1'b1;
    end
  end

  // path gate
  a_active_ctl :
  assert property (@(posedge clk) disable iff (rst) active |-> $past(path_enable && path_valid));
  a_remote_term :
  assert property (@(posedge clk) disable iff (rst) remote_term |-> $past(
      path_enable && path_valid
  ));

  // The crossbar shares the reset and sends nothing while it lasts. The top
  // holds the link's ready low in reset, so that one is checked there.
  a_no_egr_in_reset :
  assert property (@(posedge clk) rst && $past(rst) |-> !egr_valid);

  // tunneled packets into the buffer
  // A clear cuts the stream, so a beat waiting in the clear cycle may go.
  // The antecedent carries the sampled clear, because disable iff reads the
  // value after the edge.
  a_enq_stable :
  assert property (@(posedge clk) disable iff (rst || clear)
      !rst && enq_valid && !enq_ready && !clear |=> enq_valid && $stable(
      enq_data
  ) && $stable(
      enq_sop
  ) && $stable(
      enq_eop
  ) && $stable(
      enq_desc
  ));
  a_enq_framing :
  assert property (@(posedge clk) disable iff (rst || clear) enq_valid |-> (enq_sop == !enq_in_pkt));
  a_enq_len :
  assert property (@(posedge clk) disable iff (rst)
      enq_valid && enq_sop |-> enq_desc.len >= 1 && enq_desc.len <= MaxPayloadBytes);
  a_enq_hopid :
  assert property (@(posedge clk) disable iff (rst) enq_valid |-> enq_desc.in_hopid == Usb3OutHopId);

  // segmenter output queue, head register first
  a_seg_out_room :
  assert property (@(posedge clk) disable iff (rst || clear) seg_out_push |-> seg_out_count < 3'd4);
  a_seg_out_count :
  assert property (@(posedge clk) disable iff (rst)
      seg_out_count == 3'(seg_out_head) + seg_out_tail);
  a_seg_out_head :
  assert property (@(posedge clk) disable iff (rst) seg_out_tail != '0 |-> seg_out_head);

  // counted output buffer and reassembly store
  a_egr_len :
  assert property (@(posedge clk) disable iff (rst)
      egr_valid && egr_sop |-> egr_len >= 1 && egr_len <= MaxPayloadBytes);
  a_room_bound :
  assert property (@(posedge clk) disable iff (rst || clear) occupancy <= InBeats);
  a_room_backed :
  assert property (@(posedge clk) disable iff (rst || clear) room_ret |-> occupancy > 0 || egr_valid);
  a_store_order :
  assert property (@(posedge clk) disable iff (rst)
      8'(commit_ptr - rd_ptr) <= 8'(wr_ptr - rd_ptr) && 8'(wr_ptr - rd_ptr) <= 8'(StoreBeats));

  a_seg_store_order :
  assert property (@(posedge clk) disable iff (rst)
      8'(seg_commit_ptr - seg_rd_ptr) <= 8'(seg_wr_ptr - seg_rd_ptr)
      && 8'(seg_wr_ptr - seg_rd_ptr) <= 8'(StoreBeats));

  // empty flag: never high with anything held, and high after two idle cycles
  a_empty_safe :
  assert property (@(posedge clk) disable iff (rst) empty |-> (seg_idle && rsm_idle));
  a_empty_prompt :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && seg_idle && rsm_idle && $past(
      seg_idle && rsm_idle
  ) |-> empty);

  // A clear empties both stores in one cycle, but for the zero beat that
  // ends an item cut on its way to the link
  a_empty_clear :
  assert property (@(posedge clk) disable iff (rst) clear |=> empty == (seg_idle && rsm_idle));

  // link items
  a_link_stable :
  assert property (@(posedge clk) disable iff (rst || clear)
      !rst && to_link_valid && !to_link_ready && !clear |=> to_link_valid && $stable(
      to_link_data
  ) && $stable(
      to_link_sop
  ) && $stable(
      to_link_eop
  ) && $stable(
      to_link_kind
  ) && $stable(
      to_link_bytes
  ));
  a_link_framing :
  assert property (@(posedge clk) disable iff (rst) to_link_valid |-> (to_link_sop == !link_in_item));
  a_link_dph_length :
  assert property (@(posedge clk) disable iff (rst)
      to_link_valid && to_link_ready && to_link_eop && !clear && !link_item_cut
      && (to_link_sop ? to_link_kind == U3DataStart : link_data_item)
      |-> link_bytes_now == (to_link_sop ? int'({to_link_data[39:32], to_link_data[47:40]}) + 20 :
      link_dph_bytes));
  a_link_bytes :
  assert property (@(posedge clk) disable iff (rst)
      to_link_valid |-> to_link_bytes >= 1 && to_link_bytes <= 6'(BeatBytes)
      && (to_link_eop || to_link_bytes == 6'(BeatBytes)));

endmodule
