// Copies sent of each notification and Hot Plug Event before it retires
module hu_cov_notif (
    input logic clk,
    input logic rst,
    input logic flush,
    input logic start,
    input logic sent,
    input logic hotplug,
    input logic retire,
    input logic ack_valid,
    input logic ack_kind_match,
    input logic ack_seq_match,
    input logic waiting,
    input logic queue_full
);

  logic [7:0] copies_q;

  always_ff @(posedge clk) begin
    if (rst || flush || start) copies_q <= '0;
    else if (sent && copies_q != '1) copies_q <= copies_q + 1'b1;
  end

  covergroup cg_notif_copies with function sample (bit valid, logic [7:0] copies, bit hotplug);
    cp_copies: coverpoint copies iff (valid) {
      bins once = {1}; bins resent_once = {2}; bins resent_more = {[3 : 255]};
    }
    cp_kind: coverpoint hotplug iff (valid) {bins notification = {0}; bins hot_plug = {1};}
    x_copies_kind: cross cp_copies, cp_kind iff (valid);
  endgroup

  cg_notif_copies cover_copies = new();

  always @(posedge clk) begin
    cover_copies.sample(!rst && !flush && retire, copies_q + 8'(sent), hotplug);
  end

  // Acknowledgements that retire nothing
  c_ack_stale :
  cover property (@(posedge clk) disable iff (rst)
    ack_valid && waiting && ack_kind_match && !ack_seq_match);

  c_ack_wrong_kind :
  cover property (@(posedge clk) disable iff (rst) ack_valid && waiting && !ack_kind_match);

  c_ack_nothing_outstanding :
  cover property (@(posedge clk) disable iff (rst) ack_valid && !waiting);

  c_event_queue_full :
  cover property (@(posedge clk) disable iff (rst) queue_full);

endmodule
