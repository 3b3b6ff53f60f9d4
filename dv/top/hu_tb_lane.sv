// Logical layer of one USB4 port, playing the link partner
module hu_tb_lane #(
    parameter string Name = "port"
) (
    input  logic         clk,
    input  logic         rst,
    output logic         rx_valid,
    output logic         rx_sop,
    output logic         rx_eop,
    output logic [255:0] rx_data,
    output logic [  3:0] rx_dws,
    input  logic         tx_valid,
    output logic         tx_ready,
    input  logic         tx_sop,
    input  logic         tx_eop,
    input  logic [255:0] tx_data,
    input  logic [  3:0] tx_dws,
    input  logic         tx_poison,
    output logic         crec_in_valid,
    output logic [ 25:0] crec_in,
    input  logic         crec_out_valid,
    input  logic [ 25:0] crec_out,
    output logic         link_up,
    output logic         link_recovery,
    input  logic         lr_req,
    input  logic         lane_disable
);
  import hu_ref_pkg::*;

  // Knobs the test sets; the pool takes effect at the next resync
  int pool = 32;
  bit full_rate = 0;
  int ready_percent = 100;
  int free_delay_min = 4;
  int free_delay_max = 12;
  bit auto_recovery = 1;
  int recovery_cycles = 20;
  bit send_shared[128];
  bit ignore_credit[128];

  // What went out and came back
  ref_pkt received[$];
  longint received_cycle[$];
  longint received_sop_cycle[$];
  longint sop_cycle;
  int sent_count;
  int received_count;
  int poisoned_count;
  int partial_count;
  int errors;
  int lr_req_count;
  int recoveries;
  longint recovery_log[$];

  // Partner's sender view of the router's receiver
  ref_credit_tx tx_credit;

  // Partner's receiver, which grants the router's sender
  int rx_alloc[128];
  bit rx_ise[128];
  int rx_occ[128];
  int rx_ret[128];
  int rx_shared_used;
  int rx_synced;
  longint free_at[$];
  int free_hop[$];
  bit [25:0] record_q[$];
  int resync_step;
  int add_next;

  longint cycle;

  typedef struct {
    ref_pkt packet;
    bit [31:0] fault;
    int dw_delta;
  } send_item_t;
  send_item_t send_q[$];

  // Header faults, framing faults and stream state
  bit sending;
  bit in_packet;
  dws_t packet_dws;
  bit [31:0] packet_header;

  initial begin
    tx_credit = new({Name, " sender"});
    for (int h = 0; h < 128; h++) begin
      send_shared[h] = 0;
      ignore_credit[h] = 0;
      rx_alloc[h] = 0;
      rx_ise[h] = 0;
      rx_occ[h] = 0;
      rx_ret[h] = 0;
    end
    rx_valid = 0;
    rx_sop = 0;
    rx_eop = 0;
    rx_data = '0;
    rx_dws = '0;
    crec_in_valid = 0;
    crec_in = '0;
    link_up = 0;
    link_recovery = 0;
    rx_shared_used = 0;
    rx_synced = 0;
    resync_step = -1;
    add_next = 1;
    cycle = 0;
    sending = 0;
    in_packet = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Queue a packet; fault flips header bits, dw_delta ends it early or late
  task automatic send(ref_pkt packet, bit [31:0] fault = 0, int dw_delta = 0);
    send_item_t item;
    item.packet = packet;
    item.fault = fault;
    item.dw_delta = dw_delta;
    send_q.push_back(item);
  endtask

  function automatic bit idle();
    return send_q.size() == 0 && !sending;
  endfunction

  // Link control
  task automatic bring_up();
    @(posedge clk);
    link_up <= 1;
    link_recovery <= 0;
    start_resync();
  endtask

  longint down_at = 0;
  task automatic take_down();
    @(posedge clk);
    down_at = cycle + 1;
    link_up <= 0;
    link_recovery <= 0;
    tx_credit.clear();
    clear_receiver();
  endtask

  // New packets stop at once; one already started ends before Recovery
  bit stopping = 0;
  task automatic recover();
    recoveries++;
    stopping = 1;
    while (sending) @(posedge clk);
    @(posedge clk);
    tx_credit.synced = 0;
    link_recovery <= 1;
    recovery_log.push_back(cycle);
    repeat (recovery_cycles) @(posedge clk);
    link_recovery <= 0;
    stopping = 0;
    start_resync();
  endtask

  function automatic void clear_receiver();
    for (int h = 0; h < 128; h++) begin
      rx_occ[h] = 0;
      rx_ret[h] = 0;
    end
    rx_shared_used = 0;
    rx_synced = 0;
    free_at.delete();
    free_hop.delete();
    record_q.delete();
    resync_step = -1;
  endfunction

  function automatic void start_resync();
    rx_synced   = 0;
    resync_step = 0;
  endfunction

  // Allocation of a HopID at the partner's receiver; sent as SET
  function automatic void grant(int hopid, int alloc, bit ise);
    rx_alloc[hopid] = alloc;
    rx_ise[hopid]   = ise;
    if (rx_synced) record_q.push_back({RecSet, 7'(hopid), 8'(alloc), 8'h00});
  endfunction

  // Send driver: one packet at a time, beats on consecutive cycles. At
  // 80 Gb/s and 450 MHz the link carries 200/9 bytes a cycle.
  longint next_start = 0;

  // A packet may start in the cycle after the previous eop beat
  initial begin
    @(posedge clk);
    forever begin
      bit started;
      started = 0;
      if (send_q.size() != 0 && !rst && link_up && !link_recovery && !stopping) begin
        send_item_t item;
        item = send_q[0];
        if ((ignore_credit[item.packet.hopid] || tx_credit.can_send(
                item.packet.hopid, send_shared[item.packet.hopid]
            )) && (full_rate || cycle >= next_start)) begin
          void'(send_q.pop_front());
          drive_packet(item);
          started = 1;
        end
      end
      if (!started) @(posedge clk);
    end
  end

  // Idle lines. They are cleared at the falling edge after a rising edge that
  // drove no beat, never at the rising edge itself, because a clear and the
  // first beat of the next packet in one time step are two nonblocking
  // assignments to one signal, and Verilator may commit them out of order.
  bit beat_driven = 0;
  always @(negedge clk) begin
    if (!beat_driven && rx_valid) clear_lines();
    beat_driven = 0;
  end

  task automatic clear_lines();
    rx_valid <= 0;
    rx_sop   <= 0;
    rx_eop   <= 0;
    rx_data  <= '0;
    rx_dws   <= '0;
  endtask

  // Drive at once, bypassing the queue and the credit gate
  task automatic drive_packet_now(ref_pkt packet);
    send_item_t item;
    item.packet = packet;
    item.fault = 0;
    item.dw_delta = 0;
    drive_packet(item);
  endtask

  task automatic drive_packet(send_item_t item);
    dws_t words;
    int   total;
    int   beats;
    sending = 1;
    tx_credit.debit(item.packet.hopid);
    words = lane_dws(item.packet.header() ^ item.fault, item.packet.data, item.packet.len);
    total = words.size() + item.dw_delta;
    if (total < 1) total = 1;
    while (words.size() < total) words.push_back(32'h0);
    beats = (total + 7) / 8;
    next_start = cycle + (9 * 4 * total + 199) / 200;
    item.packet.sent_cycle = cycle;
    sent_count++;
    for (int b = 0; b < beats; b++) begin
      if (!link_up || (b > 0 && rst)) break;
      beat_driven = 1;
      rx_valid <= 1;
      rx_sop   <= (b == 0);
      rx_eop   <= (b == beats - 1);
      rx_dws   <= (b == beats - 1) ? 4'(total - 8 * b) : 4'd8;
      for (int d = 0; d < 8; d++) rx_data[32*d+:32] <= (8 * b + d < total) ? words[8*b+d] : 32'h0;
      @(posedge clk);
    end
    sending = 0;
  endtask

  // Credit records from the router
  int held_sum = 0;
  int held_at_sync = -1;
  always @(posedge clk) begin
    // The router registers link_up, then its record, so a record in the first
    // two cycles of link down was decided before it could see the loss. Only
    // later ones count.
    if (!rst && crec_out_valid && !link_up && cycle > down_at + 1) begin
      $error("%s: credit record %07h sent at cycle %0d, %0d cycles after the link went down", Name,
             crec_out, cycle, cycle - down_at);
      errors++;
    end
    // The logical layer takes no record in a cycle without a working link
    if (!rst && crec_out_valid && link_up && !link_recovery) begin
      tx_credit.apply(crec_out);
      case (crec_out[25:23])
        RecSharedSet: held_sum = 0;
        RecSync: held_sum += crec_out[7:0];
        RecSyncDone: held_at_sync = held_sum;
        default: ;
      endcase
    end
  end

  // A router reset clears its credit state; a link that is up when reset
  // ends counts as just come up, so both ends resynchronize
  bit in_reset = 0;
  always @(posedge clk) begin
    if (rst) begin
      if (!in_reset) begin
        tx_credit.clear();
        record_q.delete();
        resync_step = -1;
        rx_synced   = 0;
      end
      in_reset = 1;
    end else if (in_reset) begin
      in_reset = 0;
      if (link_up) start_resync();
    end
  end

  // Link Recovery on request
  always @(posedge clk) begin
    if (!rst && lr_req) begin
      lr_req_count++;
      if (auto_recovery && link_up && !link_recovery)
        fork
          recover();
        join_none
    end
  end

  // Transmit stream monitor
  // Ready is held low in reset, as the router's port checker expects
  bit ready_draw = 0;
  always @(posedge clk) ready_draw <= ($urandom_range(99) < ready_percent);
  assign tx_ready = ready_draw && !rst;

  always @(posedge clk) begin
    if (!rst && tx_valid && tx_ready) take_beat();
  end

  function automatic void take_beat();
    int count;
    if (tx_sop) begin
      if (in_packet) partial_count++;
      in_packet = 1;
      sop_cycle = cycle;
      packet_dws.delete();
    end else if (!in_packet) begin
      $error("%s: transmit beat without a start of packet", Name);
      errors++;
      return;
    end
    count = tx_eop ? int'(tx_dws) : 8;
    if (tx_eop && (tx_dws == 0 || tx_dws > 8)) begin
      $error("%s: dws %0d on the last beat", Name, tx_dws);
      errors++;
    end
    if (!tx_eop && tx_dws != 8 && tx_dws != 0) begin
      $error("%s: dws %0d on a beat that is not the last", Name, tx_dws);
      errors++;
    end
    for (int d = 0; d < count; d++) packet_dws.push_back(tx_data[32*d+:32]);
    if (tx_eop) begin
      in_packet = 0;
      if (tx_poison) poisoned_count++;
      else finish_packet();
    end
  endfunction

  function automatic void finish_packet();
    ref_pkt packet;
    bit [31:0] header;
    bytes_t body;
    int len;
    header = packet_dws[0];
    if (syndrome(header) != 0) begin
      $error("%s: transmitted header %08h has a bad HEC", Name, header);
      errors++;
    end
    len = length_of(header);
    if (packet_dws.size() != 1 + (len + 3) / 4) begin
      $error("%s: header %08h with %0d DWs, expected %0d", Name, header, packet_dws.size(),
             1 + (len + 3) / 4);
      errors++;
    end
    packet = new(header[31:28], header[22:16], len);
    packet.suppid = header[27];
    for (int i = 1; i < packet_dws.size(); i++) begin
      for (int j = 0; j < 4; j++) body.push_back(packet_dws[i][31-8*j-:8]);
    end
    for (int i = 0; i < body.size(); i++) begin
      if (i < len) packet.data.push_back(body[i]);
      else if (body[i] != 0) begin
        $error("%s: padding byte %0d of header %08h is %02h", Name, i, header, body[i]);
        errors++;
      end
    end
    received.push_back(packet);
    received_cycle.push_back(cycle);
    received_sop_cycle.push_back(sop_cycle);
    received_count++;
    occupy(packet.hopid);
  endfunction

  // A cell at the partner's receiver; the router may use the shared pool only
  // where the partner allows it
  function automatic void occupy(int hopid);
    if (hopid == 0) return;
    if (rx_occ[hopid] >= rx_alloc[hopid]) begin
      if (rx_ise[hopid] && rx_shared_used < pool) rx_shared_used++;
      else begin
        $error("%s: HopID %0d received with %0d cells held of %0d allocated and no shared cell",
               Name, hopid, rx_occ[hopid], rx_alloc[hopid]);
        errors++;
      end
    end
    rx_occ[hopid]++;
    free_at.push_back(cycle + $urandom_range(free_delay_max, free_delay_min));
    free_hop.push_back(hopid);
  endfunction

  // Free cells after their delay, and return them as ADD records
  always @(posedge clk) begin
    for (int i = 0; i < free_at.size(); i++) begin
      if (free_at[i] <= cycle) begin
        int hopid;
        hopid = free_hop[i];
        if (rx_occ[hopid] > rx_alloc[hopid]) rx_shared_used--;
        rx_occ[hopid]--;
        rx_ret[hopid]++;
        free_at.delete(i);
        free_hop.delete(i);
        i--;
      end
    end
  end

  always @(posedge clk) begin
    crec_in_valid <= 0;
    if (!rst && link_up && !link_recovery) begin
      if (resync_step >= 0) begin
        crec_in_valid <= 1;
        if (resync_step == 0) crec_in <= {RecSharedSet, 7'd0, 8'(pool), 8'h00};
        else if (resync_step < 128) begin
          crec_in <= {RecSync, 7'(resync_step), 8'(rx_alloc[resync_step]), 8'(rx_occ[resync_step])};
          rx_ret[resync_step] = 0;
        end else crec_in <= {RecSyncDone, 7'd0, 8'h00, 8'h00};
        if (resync_step == 128) begin
          resync_step = -1;
          rx_synced   = 1;
        end else resync_step++;
      end else if (record_q.size() != 0) begin
        crec_in_valid <= 1;
        crec_in <= record_q.pop_front();
      end else if (rx_synced) begin
        for (int k = 0; k < 127; k++) begin
          int hopid;
          hopid = 1 + (add_next - 1 + k) % 127;
          if (rx_ret[hopid] != 0) begin
            int count;
            count = (rx_ret[hopid] > 255) ? 255 : rx_ret[hopid];
            crec_in_valid <= 1;
            crec_in <= {RecAdd, 7'(hopid), 8'(count), 8'h00};
            rx_ret[hopid] -= count;
            add_next = 1 + hopid % 127;
            break;
          end
        end
      end
    end
  end

  // Every cell back and every credit home
  function automatic int end_check();
    int found;
    found = errors + tx_credit.errors + tx_credit.balance_errors();
    for (int h = 1; h < 128; h++) begin
      if (rx_occ[h] != 0 || rx_ret[h] != 0) begin
        $error("%s: HopID %0d still holds %0d cells with %0d returns unsent", Name, h, rx_occ[h],
               rx_ret[h]);
        found++;
      end
    end
    return found;
  endfunction

endmodule
