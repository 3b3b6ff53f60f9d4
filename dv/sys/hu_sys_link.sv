// Cable between two USB4 ports: the logical layers of both ends, one link
// state for both, Link Recovery on request, unplug and plug
module hu_sys_link (
    input  logic         clk,
    input  logic         rst,
    output logic         a_rx_valid,
    output logic         a_rx_sop,
    output logic [  2:0] a_rx_sop_dw,
    output logic         a_rx_eop,
    output logic [  2:0] a_rx_eop_dw,
    output logic [255:0] a_rx_data,
    input  logic         a_tx_valid,
    output logic         a_tx_ready,
    input  logic         a_tx_sop,
    input  logic [  2:0] a_tx_sop_dw,
    input  logic         a_tx_eop,
    input  logic [  2:0] a_tx_eop_dw,
    input  logic [255:0] a_tx_data,
    input  logic         a_tx_poison,
    output logic         a_crec_in_valid,
    output logic [ 25:0] a_crec_in,
    input  logic         a_crec_out_valid,
    input  logic [ 25:0] a_crec_out,
    output logic         a_link_up,
    output logic         a_link_recovery,
    input  logic         a_lr_req,
    output logic         b_rx_valid,
    output logic         b_rx_sop,
    output logic [  2:0] b_rx_sop_dw,
    output logic         b_rx_eop,
    output logic [  2:0] b_rx_eop_dw,
    output logic [255:0] b_rx_data,
    input  logic         b_tx_valid,
    output logic         b_tx_ready,
    input  logic         b_tx_sop,
    input  logic [  2:0] b_tx_sop_dw,
    input  logic         b_tx_eop,
    input  logic [  2:0] b_tx_eop_dw,
    input  logic [255:0] b_tx_data,
    input  logic         b_tx_poison,
    output logic         b_crec_in_valid,
    output logic [ 25:0] b_crec_in,
    input  logic         b_crec_out_valid,
    input  logic [ 25:0] b_crec_out,
    output logic         b_link_up,
    output logic         b_link_recovery,
    input  logic         b_lr_req
);

  // Knobs
  int train_cycles = 40;
  int recovery_cycles = 24;
  bit recover_after_loss = 1;

  logic link_up = 0;
  logic link_recovery = 0;
  logic settle = 0;
  logic boundary_stop;
  bit loss_pending = 0;
  int loss_wait = 0;
  logic hold_records = 0;
  bit recovering = 0;
  int recoveries = 0;
  int lr_requests = 0;
  int unplugs = 0;
  longint unplug_cycle = -1;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  assign a_link_up = link_up;
  assign b_link_up = link_up;
  assign a_link_recovery = link_recovery;
  assign b_link_recovery = link_recovery;

  hu_sys_half #(
      .Name("cable a to b")
  ) a_to_b (
      .clk           (clk),
      .rst           (rst),
      .link_up       (link_up),
      .link_recovery (link_recovery),
      .settle        (settle),
      .boundary_stop (boundary_stop),
      .hold_records  (hold_records),
      .tx_valid      (a_tx_valid),
      .tx_ready      (a_tx_ready),
      .tx_sop        (a_tx_sop),
      .tx_sop_dw     (a_tx_sop_dw),
      .tx_eop        (a_tx_eop),
      .tx_eop_dw     (a_tx_eop_dw),
      .tx_data       (a_tx_data),
      .tx_poison     (a_tx_poison),
      .crec_out_valid(a_crec_out_valid),
      .crec_out      (a_crec_out),
      .rx_valid      (b_rx_valid),
      .rx_sop        (b_rx_sop),
      .rx_sop_dw     (b_rx_sop_dw),
      .rx_eop        (b_rx_eop),
      .rx_eop_dw     (b_rx_eop_dw),
      .rx_data       (b_rx_data),
      .crec_in_valid (b_crec_in_valid),
      .crec_in       (b_crec_in)
  );

  hu_sys_half #(
      .Name("cable b to a")
  ) b_to_a (
      .clk           (clk),
      .rst           (rst),
      .link_up       (link_up),
      .link_recovery (link_recovery),
      .settle        (settle),
      .boundary_stop (boundary_stop),
      .hold_records  (hold_records),
      .tx_valid      (b_tx_valid),
      .tx_ready      (b_tx_ready),
      .tx_sop        (b_tx_sop),
      .tx_sop_dw     (b_tx_sop_dw),
      .tx_eop        (b_tx_eop),
      .tx_eop_dw     (b_tx_eop_dw),
      .tx_data       (b_tx_data),
      .tx_poison     (b_tx_poison),
      .crec_out_valid(b_crec_out_valid),
      .crec_out      (b_crec_out),
      .rx_valid      (a_rx_valid),
      .rx_sop        (a_rx_sop),
      .rx_sop_dw     (a_rx_sop_dw),
      .rx_eop        (a_rx_eop),
      .rx_eop_dw     (a_rx_eop_dw),
      .rx_data       (a_rx_data),
      .crec_in_valid (a_crec_in_valid),
      .crec_in       (a_crec_in)
  );

  function automatic bit synced();
    return link_up && !link_recovery && !settle && a_to_b.synced && b_to_a.synced;
  endfunction

  function automatic int errors();
    return a_to_b.errors + b_to_a.errors;
  endfunction

  // Cable state
  task automatic plug();
    repeat (train_cycles) @(posedge clk);
    link_up <= 1;
    link_recovery <= 0;
  endtask

  task automatic unplug();
    @(posedge clk);
    pull();
  endtask

  function automatic void pull();
    link_up <= 0;
    link_recovery <= 0;
    settle <= 0;
    hold_records <= 0;
    unplugs++;
    unplug_cycle = cycle + 1;
  endfunction

  // Unplug while a tunneled packet (of one HopID, or any) is halfway onto
  // the receive stream of side a (to_a) or side b, with more than one beat
  // of it still to come
  function automatic bit cut_now(bit to_a, int hopid);
    bit [31:0] header;
    header = to_a ? b_to_a.open_header : a_to_b.open_header;
    if (!(to_a ? b_to_a.open : a_to_b.open)) return 0;
    if (header[22:16] == 0 || hopid >= 0 && int'(header[22:16]) != hopid) return 0;
    return (to_a ? b_to_a.open_words.size() : a_to_b.open_words.size()) > 8;
  endfunction

  task automatic unplug_mid_packet(bit to_a, int hopid = -1, int limit = 20000);
    int waited;
    waited = 0;
    @(posedge clk);
    while (waited < limit) begin
      if (cut_now(to_a, hopid)) break;
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $error("cable: no packet in flight to unplug in the middle of after %0d cycles", limit);
      a_to_b.errors++;
    end
    $display("cable: unplugged at cycle %0d with header %08h on its way to side %s, %0d DWs short",
             cycle, to_a ? b_to_a.open_header : a_to_b.open_header, to_a ? "a" : "b",
             to_a ? b_to_a.open_words.size() : a_to_b.open_words.size());
    pull();
  endtask

  // Link Recovery: the logical layers stop taking packets, settle
  // everything handed to them, then hold Recovery on both ends
  task automatic recover();
    int waited;
    recoveries++;
    settle <= 1;
    @(posedge clk);
    waited = 0;
    while (link_up && !(a_to_b.quiet() && b_to_a.quiet()) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    hold_records <= 1;
    @(posedge clk);
    while (link_up && !(a_to_b.records_empty() && b_to_a.records_empty())) @(posedge clk);
    if (link_up) begin
      link_recovery <= 1;
      repeat (recovery_cycles) @(posedge clk);
      link_recovery <= 0;
    end
    settle <= 0;
    hold_records <= 0;
    @(posedge clk);
    recovering = 0;
  endtask

  task automatic start_recovery();
    if (recovering) return;
    recovering = 1;
    fork
      recover();
    join_none
  endtask

  always @(posedge clk) begin
    if (!rst && link_up && (a_lr_req || b_lr_req)) begin
      lr_requests++;
      start_recovery();
    end
  end

  // A packet lost whole leaves a debited credit behind, so the logical
  // layer that noticed the loss asks for Recovery, which recounts it. It
  // waits for the directed losses still due and for both senders to reach
  // a packet boundary, so the Recovery cuts no further packet.
  always @(a_to_b.lost_packet or b_to_a.lost_packet) begin
    if (recover_after_loss) loss_pending = 1;
  end

  assign boundary_stop = loss_pending && a_to_b.lose_count == 0 && b_to_a.lose_count == 0;

  always @(posedge clk) begin
    if (!link_up || recovering) begin
      loss_pending = 0;
      loss_wait = 0;
    end else if (boundary_stop) begin
      loss_wait++;
      if (!a_to_b.tx_open && !b_to_a.tx_open || loss_wait > 3000) begin
        loss_pending = 0;
        loss_wait = 0;
        start_recovery();
      end
    end
  end

endmodule
