// One direction of the cable: the sender's logical layer takes its transmit
// stream and credit records, and the receiver's logical layer replays them.
// Packets are unpacked, may take a header fault or be lost whole, and are
// packed again onto the receive stream under the spacing rule.
module hu_sys_half #(
    parameter string Name = "half"
) (
    input  logic         clk,
    input  logic         rst,
    input  logic         link_up,
    input  logic         link_recovery,
    input  logic         settle,
    input  logic         boundary_stop,
    input  logic         hold_records,
    input  logic         tx_valid,
    output logic         tx_ready,
    input  logic         tx_sop,
    input  logic [  2:0] tx_sop_dw,
    input  logic         tx_eop,
    input  logic [  2:0] tx_eop_dw,
    input  logic [255:0] tx_data,
    input  logic         tx_poison,
    input  logic         crec_out_valid,
    input  logic [ 25:0] crec_out,
    output logic         rx_valid,
    output logic         rx_sop,
    output logic [  2:0] rx_sop_dw,
    output logic         rx_eop,
    output logic [  2:0] rx_eop_dw,
    output logic [255:0] rx_data,
    output logic         crec_in_valid,
    output logic [ 25:0] crec_in
);
  import hu_ref_pkg::*;

  // Knobs
  int ready_percent = 100;
  int gap_percent = 10;
  int gap_dws_max = 12;
  bit full_rate = 0;
  int latency = 6;
  int record_delay = 4;
  int queue_dws_max = 600;
  int flip1_percent = 0;
  int flip2_percent = 0;
  int drop_percent = 0;
  bit faults_on_control = 0;

  // Directed loss: packets of lose_hopid whose PDF is set in lose_pdfs are
  // counted, and after lose_skip of them the next lose_count are lost
  int lose_hopid = -1;
  bit [15:0] lose_pdfs = '0;
  int lose_skip = 0;
  int lose_count = 0;

  // A packet on its way, as its wire DWs with the fault it took
  typedef struct {
    dws_t words;
    bit [31:0] fault;
    longint due;
  } wire_pkt_t;

  wire_pkt_t queue[$];
  int queued_dws = 0;

  // What happened on this direction. A delivered packet is one whose every
  // DW went onto the receive stream.
  int taken_count = 0;
  longint taken_dws = 0;
  int poisoned_count = 0;
  int partial_count = 0;
  int dropped_count = 0;
  int flushed_count = 0;
  int delivered_count = 0;
  int corrected_count = 0;
  int uncorrectable_count = 0;
  int cut_count = 0;
  int errors = 0;
  bit synced = 0;
  bit log_faults = 0;
  event lost_packet;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    rx_valid = 0;
    rx_sop = 0;
    rx_sop_dw = '0;
    rx_eop = 0;
    rx_eop_dw = '0;
    rx_data = '0;
    crec_in_valid = 0;
    crec_in = '0;
  end

  function automatic void error(string text);
    $error("%s: %s", Name, text);
    errors++;
  endfunction

  //--------------------------------------------------------------------------
  // Sender side: transmit stream

  bit ready_draw = 0;
  always @(posedge clk) ready_draw <= ($urandom_range(99) < ready_percent);
  // With boundary_stop the packet in progress is finished but no new one is
  // begun, so a Recovery that follows cuts nothing
  assign tx_ready = ready_draw && !rst && link_up && !link_recovery && !settle &&
      !(boundary_stop && !tx_open) && queued_dws < queue_dws_max;

  bit tx_open = 0;
  bit [31:0] tx_words[$];

  always @(posedge clk) begin
    if (rst || !link_up || link_recovery) begin
      if (tx_open) note_partial();
      tx_open = 0;
    end else begin
      // A packet cut by Recovery is never finished, so it is dropped here
      if (settle && tx_open) begin
        note_partial();
        tx_open = 0;
      end
      if (tx_valid && tx_ready) take_beat();
    end
  end

  function automatic void take_beat();
    bit used[8];
    bit one_beat;
    bit ends_open;
    one_beat  = tx_sop && tx_eop && tx_eop_dw >= tx_sop_dw;
    ends_open = tx_eop && !one_beat;
    for (int d = 0; d < 8; d++) used[d] = 0;

    // Open packet continues from DW 0
    if (tx_open) begin
      if (tx_sop && !ends_open) begin
        error($sformatf("transmit start in DW %0d while a packet is open", tx_sop_dw));
        tx_open = 0;
      end else begin
        for (int d = 0; d <= (ends_open ? int'(tx_eop_dw) : 7); d++) begin
          tx_words.push_back(tx_data[32*d+:32]);
          used[d] = 1;
        end
        if (ends_open) finish_packet();
      end
    end else if (ends_open)
      error($sformatf("transmit end in DW %0d with no packet open", tx_eop_dw));
    else if (!tx_sop) error("transmit beat outside a packet");

    if (tx_sop) begin
      tx_open = 1;
      tx_words.delete();
      for (int d = tx_sop_dw; d <= (one_beat ? int'(tx_eop_dw) : 7); d++) begin
        tx_words.push_back(tx_data[32*d+:32]);
        used[d] = 1;
      end
      if (one_beat) finish_packet();
    end

    for (int d = 0; d < 8; d++) begin
      if (!used[d] && tx_data[32*d+:32] != 0)
        error($sformatf("transmit idle DW %0d is %08h", d, tx_data[32*d+:32]));
    end
  endfunction

  function automatic void note_partial();
    partial_count++;
    if (log_faults && tx_words.size() != 0)
      $display("%s: cycle %0d cut %08h after %0d DWs", Name, cycle, tx_words[0], tx_words.size());
  endfunction

  function automatic void finish_packet();
    bit [31:0] header;
    bit [31:0] fixed;
    wire_pkt_t packet;
    int len;
    tx_open = 0;
    header  = tx_words[0];
    taken_dws += tx_words.size();
    if (syndrome(header) != 0) error($sformatf("transmit header %08h has a bad HEC", header));
    len = length_of(header);
    if (tx_words.size() != 1 + (len + 3) / 4)
      error($sformatf(
            "transmit header %08h with %0d DWs, expected %0d",
            header,
            tx_words.size(),
            1 + (len + 3) / 4
            ));
    if (tx_poison) begin
      poisoned_count++;
      return;
    end
    taken_count++;

    packet.words = tx_words;
    packet.fault = pick_fault(header);
    packet.due   = cycle + latency;
    if (packet.fault == 32'hFFFF_FFFF) begin
      dropped_count++;
      if (log_faults) $display("%s: cycle %0d lost %08h", Name, cycle, header);
      ->lost_packet;
      return;
    end
    case (classify_header(
        header ^ packet.fault, fixed
    ))
      1: corrected_count++;
      2: uncorrectable_count++;
      default: ;
    endcase
    packet.words[0] ^= packet.fault;
    if (log_faults && packet.fault != 0)
      $display("%s: cycle %0d header %08h sent as %08h", Name, cycle, header, packet.words[0]);
    queue.push_back(packet);
    queued_dws += packet.words.size();
  endfunction

  // A header fault for this packet: 0 for none, all ones to lose the packet
  // whole
  function automatic bit [31:0] pick_fault(bit [31:0] header);
    bit [31:0] mask;
    int first;
    int second;
    int draw;
    if (int'(header[22:16]) == lose_hopid && lose_pdfs[header[31:28]]) begin
      if (lose_skip > 0) lose_skip--;
      else if (lose_count > 0) begin
        lose_count--;
        return 32'hFFFF_FFFF;
      end
    end
    if (header[22:16] == 0 && !faults_on_control) return 0;
    draw = $urandom_range(99);
    if (draw < drop_percent) return 32'hFFFF_FFFF;
    draw = $urandom_range(99);
    if (draw < flip1_percent) begin
      mask = '0;
      mask[$urandom_range(31)] = 1'b1;
      return mask;
    end
    draw = $urandom_range(99);
    if (draw < flip2_percent) begin
      first = $urandom_range(31);
      do second = $urandom_range(31); while (second == first);
      mask = '0;
      mask[first] = 1'b1;
      mask[second] = 1'b1;
      return mask;
    end
    return 0;
  endfunction

  //--------------------------------------------------------------------------
  // Receiver side: receive stream. Beats are built at the falling edge, as
  // in the lane model, so a packet queued at a rising edge is seen at once.

  ref_spacing spacing = new();
  bit open = 0;
  bit [31:0] open_header;
  bit [31:0] open_words[$];
  int gap = -1;
  longint next_start = 0;

  always @(negedge clk) build_beat();

  function automatic void build_beat();
    bit [31:0] beat[8];
    bit valid;
    bit sop;
    bit eop;
    int sop_dw;
    int eop_dw;
    int pos;
    int at;
    valid = 0;
    sop = 0;
    eop = 0;
    sop_dw = 0;
    eop_dw = 0;
    pos = 0;
    for (int d = 0; d < 8; d++) beat[d] = '0;

    if (rst || !link_up || link_recovery) begin
      if (open) begin
        cut_count++;
        open = 0;
        open_words.delete();
      end
      if (rst || !link_up) begin
        flushed_count += queue.size();
        queue.delete();
        queued_dws = 0;
        spacing.clear();
      end
      drive(0, 0, 0, 0, 0, beat);
      return;
    end

    // Rest of the open packet
    if (open) begin
      valid = 1;
      while (pos < 8 && open_words.size() != 0) begin
        beat[pos] = open_words.pop_front();
        pos++;
      end
      if (open_words.size() == 0) begin
        eop = 1;
        eop_dw = pos - 1;
        open = 0;
        delivered_count++;
      end
    end

    // At most one start, behind any end
    if (pos < 8 && (!valid || eop) && place_start(pos, eop, at)) begin
      wire_pkt_t packet;
      packet = queue.pop_front();
      queued_dws -= packet.words.size();
      void'(spacing.start(cycle, packet.words[0]));
      next_start = cycle + (9 * 4 * packet.words.size() + 199) / 200;
      gap = -1;
      open = 1;
      open_header = packet.words[0];
      open_words = packet.words;
      valid = 1;
      sop = 1;
      sop_dw = at;
      pos = at;
      while (pos < 8 && open_words.size() != 0) begin
        beat[pos] = open_words.pop_front();
        pos++;
      end
      if (open_words.size() == 0) begin
        eop = 1;
        eop_dw = pos - 1;
        open = 0;
        delivered_count++;
      end
    end
    drive(valid, sop, sop_dw, eop, eop_dw, beat);
  endfunction

  function automatic void drive(bit valid, bit sop, int sop_dw, bit eop, int eop_dw,
                                bit [31:0] beat[8]);
    rx_valid  <= valid;
    rx_sop    <= sop;
    rx_sop_dw <= 3'(sop_dw);
    rx_eop    <= eop;
    rx_eop_dw <= 3'(eop_dw);
    for (int d = 0; d < 8; d++) rx_data[32*d+:32] <= beat[d];
  endfunction

  // Whether the head of the queue starts in this beat, and at which DW
  function automatic bit place_start(int pos, bit has_end, output int at);
    int size;
    at = pos;
    if (queue.size() == 0 || queue[0].due > cycle) return 0;
    if (!full_rate && cycle < next_start) return 0;
    if (!spacing.allows(cycle)) return 0;
    size = queue[0].words.size();
    if (gap < 0) gap = ($urandom_range(99) < gap_percent) ? $urandom_range(gap_dws_max, 1) : 0;
    if (pos + gap > 7) begin
      gap -= 8 - pos;
      return 0;
    end
    at = pos + gap;

    // One end per beat
    if (has_end && at + size <= 8) begin
      gap = 0;
      return 0;
    end
    return 1;
  endfunction

  //--------------------------------------------------------------------------
  // Credit records: taken from the sender's router while the link works,
  // replayed to the other router after a fixed delay

  bit [25:0] record_pipe[$];
  longint record_due[$];

  always @(posedge clk) begin
    if (rst || !link_up) begin
      record_pipe.delete();
      record_due.delete();
    end else if (!link_recovery && !hold_records && crec_out_valid) begin
      record_pipe.push_back(crec_out);
      record_due.push_back(cycle + record_delay);
    end
  end

  always @(posedge clk) begin
    crec_in_valid <= 0;
    if (rst || !link_up || link_recovery) synced = 0;
    if (!rst && link_up && !link_recovery && record_pipe.size() != 0 && record_due[0] <= cycle)
        begin
      bit [25:0] record;
      record = record_pipe.pop_front();
      void'(record_due.pop_front());
      crec_in_valid <= 1;
      crec_in <= record;
      case (record[25:23])
        RecSharedSet: synced = 0;
        RecSyncDone: synced = 1;
        default: ;
      endcase
    end
  end

  // Nothing taken and not yet replayed
  function automatic bit quiet();
    return queue.size() == 0 && !open && !tx_open;
  endfunction

  function automatic bit records_empty();
    return record_pipe.size() == 0;
  endfunction

endmodule
