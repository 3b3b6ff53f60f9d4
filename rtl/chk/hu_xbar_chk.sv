// Crossbar invariants seen at its ports: room, framing and one source per egress
module hu_xbar_chk
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    localparam int unsigned NumXp = num_xbar_ports(Build),
    localparam int unsigned XpBits = $clog2(NumXp)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    input logic [NumXp-1:0] egr_valid,
    input logic [NumXp-1:0] egr_sop,
    input logic [NumXp-1:0] egr_eop,
    input logic [NumXp-1:0] egr_room_ret,

    input logic [ NumXp-1:0] take,
    input logic [XpBits-1:0] head_egress[NumXp],
    input logic [ NumXp-1:0] busy,
    input logic [XpBits-1:0] owner      [NumXp]
);

  for (genvar e = 0; e < NumXp; e++) begin : g_egress
    localparam int RoomInit = int'(tx_buf_beats(Build, xbar_adapter(Build, e)));
    int space;
    logic in_packet;
    logic [NumXp-1:0] sources;
    logic [XpBits-1:0] owner_last;

    // Output buffer space as the egress frees it, kept apart from the
    // scheduler's reservations
    always_ff @(posedge clk) begin
      if (rst || clear) begin
        space <= RoomInit;
        owner_last <= '0;
        in_packet <= 1'b0;
      end else begin
        space <= space - int'(egr_valid[e]) + int'(egr_room_ret[e]);
        owner_last <= owner[e];
        if (egr_valid[e]) in_packet <= !egr_eop[e];
      end
    end

    always_comb begin
      for (int i = 0; i < NumXp; i++) begin
        sources[i] = take[i] && (head_egress[i] == XpBits'(e));
      end
    end

    a_beat_has_room :
    assert property (@(posedge clk) disable iff (rst || clear) egr_valid[e] |-> space > 0);

    a_space_bounded :
    assert property (@(posedge clk) disable iff (rst || clear) space <= RoomInit);

    a_sop_first :
    assert property (@(posedge clk) disable iff (rst || clear) egr_valid[e] && !in_packet |-> egr_sop[e]);

    a_no_sop_inside :
    assert property (@(posedge clk) disable iff (rst || clear) egr_valid[e] && in_packet |-> !egr_sop[e]);

    a_one_source :
    assert property (@(posedge clk) disable iff (rst || clear) $onehot0(sources));

    a_owner_kept_in_packet :
    assert property (@(posedge clk) disable iff (rst || clear) busy[e] |-> owner[e] == owner_last);

    a_idle_in_reset :
    assert property (@(posedge clk) rst |=> !egr_valid[e]);
  end

endmodule
