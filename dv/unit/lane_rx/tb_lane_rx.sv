// Lane ingress testbench. The testbench plays the logical layer, the path
// table, the packet buffer's credit returns and the link unit, and a model
// written from the interface specification predicts every enqueued beat,
// counter pulse and credit record.
module tb_lane_rx;

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned Adp = 1;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Latency = 4;
  localparam int unsigned PoolCells = 32;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic lr_req;

  always #5 clk = ~clk;

  hu_lane_rx_if lane ();
  hu_link_if link ();
  hu_lookup_if lookup ();
  hu_pathev_if pathev ();
  hu_enq_if enq ();
  hu_cret_if cret ();
  hu_crec_if crec ();
  hu_cnt_if cnt ();

  hu_lane_rx #(
      .Build(BuildHost),
      .Adp  (Adp)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .lane  (lane),
      .link  (link),
      .lookup(lookup),
      .pathev(pathev),
      .enq   (enq),
      .cret  (cret),
      .crec  (crec),
      .lr_req(lr_req),
      .cnt   (cnt)
  );

  assign enq.ready = 1'b1;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(string text);
    $error("%s", text);
    errors++;
  endtask

  // HEC written from its parameters: CRC-8, poly 07h, init 00h, XorOut 55h,
  // header bits 31 down to 8 fed most significant bit first
  function automatic logic [7:0] crc8_bits(logic [71:0] bits, int unsigned count);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = count - 1; i >= 0; i--) begin
      logic top;
      top = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (top) crc ^= 8'h07;
    end
    return crc ^ 8'h55;
  endfunction

  function automatic logic [31:0] make_header(logic [3:0] pdf, logic suppid, hopid_t hopid,
                                              logic [7:0] length);
    logic [23:0] covered;
    covered = {pdf, suppid, 4'b0000, hopid, length};
    return {covered, crc8_bits(72'(covered), 24)};
  endfunction

  // Path table of the testbench, answered one cycle after the request
  path_entry_t paths[NumHopIds];

  function automatic path_entry_t control_entry();
    path_entry_t e;
    e = '0;
    e.dw1.valid = 1'b1;
    e.dw1.priority_ = 3'd7;
    return e;
  endfunction

  always_ff @(posedge clk) begin
    lookup.valid <= lookup.req;
    lookup.entry <= (lookup.hopid == '0) ? control_entry() : paths[lookup.hopid];
  end

  // Stimulus, driven at the falling edge
  typedef struct {
    logic   valid;
    logic   sop;
    logic   eop;
    beat_t  data;
    dwcnt_t dws;
  } beat_item_t;

  beat_item_t  lane_queue[$];
  int unsigned lane_sent [$];  // cycle of each sop that was driven

  typedef struct {
    pkt_desc_t   desc;
    beat_t       beats[$];
    logic        poison;
    int unsigned sop_cycle;
    int          count_set;  // counter set of the path, -1 for none
  } expect_t;

  expect_t expect_pkt[$];
  int unsigned sop_seq = 0;  // sop beats queued so far
  int unsigned sop_cycles[int unsigned];  // driven cycle per sop number
  int unsigned expect_sop_number[$];  // sop number of each expected packet

  // Counter model
  int unsigned want_err[NumErrCnt];
  int unsigned got_err[NumErrCnt];
  int unsigned want_lr = 0;
  int unsigned got_lr = 0;
  int unsigned want_set_packets[CntSets];
  int unsigned want_set_poisoned[CntSets];
  int unsigned got_set_packets[CntSets];
  int unsigned got_set_poisoned[CntSets];

  // Credit model: owed returns per HopID, buffer occupancy, pending SETs
  int owed[NumHopIds];
  int occ[NumHopIds];
  bit set_due[NumHopIds];
  int unsigned flush_low_since = 0;
  logic flush_busy_drv = 1'b0;
  bit returns_on = 1'b0;
  int unsigned drop_rate = 0;
  hopid_t drop_queue[$];
  int unsigned drop_cycle[$];

  // Resync tracking
  bit in_resync = 1'b0;
  int unsigned resync_next = 0;
  bit resync_seen_done = 1'b0;
  int unsigned resyncs_done = 0;
  int unsigned adds_seen = 0;
  int unsigned sets_seen = 0;
  logic [7:0] occ_answer = '0;
  logic occ_answer_due = 1'b0;
  logic [7:0] held_sent[NumHopIds];

  // Link drive
  logic link_up_drv = 1'b0;
  logic link_rec_drv = 1'b0;
  logic came_up_drv = 1'b0;
  logic resync_drv = 1'b0;
  logic went_down_drv = 1'b0;
  logic link_up_last = 1'b0;

  assign link.up = link_up_drv;
  assign link.recovery = link_rec_drv;
  assign link.came_up = came_up_drv;
  assign link.resync = resync_drv;
  assign link.went_down = went_down_drv;
  assign cret.flush_busy = flush_busy_drv;

  // Packet builder. Every lane packet is described by its DWs and how it
  // ends; the model below reads only this description.
  typedef enum {
    EndEop,
    EndGap,
    EndSop,
    EndDrop
  } end_e;

  typedef struct {
    hopid_t      hopid;
    logic [3:0]  pdf;
    logic        suppid;
    int unsigned len;
    logic [31:0] dws[$];   // DW0 is the header as sent, faults included
    int unsigned flips;    // header bits flipped
    end_e        ending;
    int unsigned orphans;  // beats sent after a gap, without sop
    bit          bad_dws;  // eop beat dws written as 0 when it is 8
  } frame_t;

  function automatic frame_t new_frame(hopid_t hopid, int unsigned len);
    frame_t f;
    f.hopid = hopid;
    f.pdf = 4'($urandom);
    f.suppid = 1'($urandom);
    f.len = len;
    f.dws.delete();
    f.dws.push_back(make_header(f.pdf, f.suppid, hopid, 8'(len)));
    for (int i = 0; i < (len + 3) / 4; i++) begin
      logic [31:0] word;
      word = $urandom;
      // Zero padding after the last byte
      for (int j = 0; j < 4; j++) if (4 * i + j >= len) word[31-8*j-:8] = '0;
      f.dws.push_back(word);
    end
    f.flips   = 0;
    f.ending  = EndEop;
    f.orphans = 0;
    f.bad_dws = 0;
    return f;
  endfunction

  function automatic int unsigned bits_total(frame_t f);
    return f.dws.size();
  endfunction

  // Model of the checks, in the order the specification gives them
  task automatic model_frame(frame_t f, int unsigned sop_number);
    int unsigned total;
    int unsigned delivered;
    int unsigned bytes_in;
    int unsigned beats_out;
    bit short_or_long;
    path_entry_t entry;
    expect_t x;

    total = 1 + (f.len + 3) / 4;
    delivered = f.dws.size();
    if (f.ending != EndEop) delivered = 8 * (f.dws.size() / 8);
    want_err[ErrFraming] += f.orphans;

    if (f.flips == 1) want_err[ErrHecCorrected]++;
    if (f.flips >= 2) begin
      want_err[ErrHecDropped]++;
      want_lr++;
      return;
    end

    entry = (f.hopid == 0) ? control_entry() : paths[f.hopid];
    if (!entry.dw1.valid) begin
      want_err[ErrNoPath]++;
      owed[f.hopid]++;
      return;
    end

    short_or_long = (delivered != total) || (f.ending != EndEop);
    bytes_in = 4 * (delivered - 1);
    if (bytes_in > f.len) bytes_in = f.len;
    beats_out = (bytes_in + 31) / 32;
    if (beats_out == 0) beats_out = 1;

    x.desc = '0;
    x.desc.pdf = f.pdf;
    x.desc.suppid = f.suppid;
    x.desc.len = len_t'(f.len);
    x.desc.in_adp = adp_t'(Adp);
    x.desc.in_hopid = f.hopid;
    x.desc.out_adp = adp_t'(entry.dw0.out_adapter);
    x.desc.out_hopid = entry.dw0.out_hopid;
    x.poison = short_or_long;
    x.beats.delete();
    for (int b = 0; b < beats_out; b++) begin
      beat_t beat;
      beat = '0;
      for (int byte_index = 0; byte_index < 32; byte_index++) begin
        int unsigned n;
        n = 32 * b + byte_index;
        if (n < bytes_in) begin
          beat[32*(byte_index/4)+31-8*(byte_index%4)-:8] = f.dws[1+n/4][31-8*(n%4)-:8];
        end
      end
      x.beats.push_back(beat);
    end
    x.sop_cycle = 0;
    x.count_set = (entry.dw1.ce && entry.dw1.counter_id < CntSets) ? int'(entry.dw1.counter_id) : -1;
    expect_pkt.push_back(x);
    expect_sop_number.push_back(sop_number);

    if (short_or_long) want_err[ErrFraming]++;
    if (entry.dw1.ce && entry.dw1.counter_id < CntSets) begin
      want_set_packets[entry.dw1.counter_id]++;
      if (short_or_long) want_set_poisoned[entry.dw1.counter_id]++;
    end
  endtask

  // Turn a frame into lane beats on the queue
  task automatic queue_frame(frame_t f);
    int unsigned beats;
    int unsigned sop_number;
    beats = (f.dws.size() + 7) / 8;
    if (f.ending != EndEop) beats = f.dws.size() / 8;
    sop_number = sop_seq++;
    model_frame(f, sop_number);
    for (int b = 0; b < beats; b++) begin
      beat_item_t  item;
      int unsigned in_beat;
      item.valid = 1'b1;
      item.sop = (b == 0);
      item.eop = (f.ending == EndEop) && (b == beats - 1);
      item.data = '0;
      in_beat = 0;
      for (int k = 0; k < 8; k++) begin
        if (8 * b + k < f.dws.size()) begin
          item.data[32*k+:32] = f.dws[8*b+k];
          in_beat++;
        end
      end
      item.dws = dwcnt_t'(item.eop ? in_beat : 8);
      if (item.eop && f.bad_dws && in_beat == 8) item.dws = '0;
      // Garbage beyond the valid DWs of the eop beat is ignored.
      if (item.eop) for (int k = in_beat; k < 8; k++) item.data[32*k+:32] = $urandom;
      lane_queue.push_back(item);
    end
    if (f.ending == EndGap) begin
      beat_item_t idle;
      idle = '{1'b0, 1'b0, 1'b0, '0, '0};
      lane_queue.push_back(idle);
      for (int o = 0; o < f.orphans; o++) begin
        beat_item_t orphan;
        orphan = '{1'b1, 1'b0, (o == f.orphans - 1), {8{$urandom}}, 4'd8};
        lane_queue.push_back(orphan);
      end
    end
  endtask

  task automatic queue_idle(int unsigned cycles);
    repeat (cycles) lane_queue.push_back('{1'b0, 1'b0, 1'b0, '0, '0});
  endtask

  // Output monitors
  expect_t     cur;
  bit          cur_open = 1'b0;
  int unsigned cur_beat = 0;
  int unsigned driven_sops = 0;

  task automatic check_enq();
    if (!enq.valid) return;
    checks++;
    if (enq.sop) begin
      int unsigned number;
      if (cur_open) fail($sformatf("cycle %0d: sop inside a packet", cycle));
      if (expect_pkt.size() == 0) begin
        fail($sformatf("cycle %0d: unexpected packet on HopID %0d", cycle, enq.desc.in_hopid));
        return;
      end
      cur = expect_pkt.pop_front();
      number = expect_sop_number.pop_front();
      cur_open = 1'b1;
      cur_beat = 0;
      if (enq.desc != cur.desc) begin
        fail($sformatf("cycle %0d: descriptor %p, expected %p", cycle, enq.desc, cur.desc));
      end
      if (!sop_cycles.exists(number) || cycle - sop_cycles[number] != Latency) begin
        fail($sformatf("cycle %0d: enqueue latency is not %0d cycles", cycle, Latency));
      end
      if (cur.desc.in_hopid != '0) begin
        // A packet the buffer drops is not enqueued, so it leaves the
        // packets count of its set
        if (drop_rate != 0 && $urandom_range(0, 99) < drop_rate) begin
          drop_queue.push_back(cur.desc.in_hopid);
          drop_cycle.push_back(cycle);
          if (cur.count_set >= 0) want_set_packets[cur.count_set]--;
        end else begin
          occ[cur.desc.in_hopid]++;
        end
      end
    end
    if (!cur_open) begin
      fail($sformatf("cycle %0d: beat outside a packet", cycle));
      return;
    end
    if (cur_beat >= cur.beats.size()) begin
      fail($sformatf("cycle %0d: packet longer than %0d beats", cycle, cur.beats.size()));
    end else if (enq.data != cur.beats[cur_beat]) begin
      fail($sformatf(
           "cycle %0d: beat %0d of HopID %0d is %h, expected %h",
           cycle,
           cur_beat,
           cur.desc.in_hopid,
           enq.data,
           cur.beats[cur_beat]
           ));
    end
    if (enq.eop != (cur_beat == cur.beats.size() - 1)) begin
      fail($sformatf(
           "cycle %0d: eop %0b on beat %0d of %0d", cycle, enq.eop, cur_beat, cur.beats.size()));
    end
    if (enq.eop && enq.poison != cur.poison) begin
      fail($sformatf("cycle %0d: poison %0b, expected %0b", cycle, enq.poison, cur.poison));
    end
    if (enq.sop && !enq.eop && enq.poison) fail("poison on sop of a packet not known bad");
    cur_beat++;
    if (enq.eop) cur_open = 1'b0;
  endtask

  task automatic check_counters();
    for (int i = 0; i < NumErrCnt; i++) if (cnt.err_inc[i]) got_err[i]++;
    if (lr_req) begin
      got_lr++;
      if (!cnt.err_inc[ErrHecDropped]) fail("lr_req without an HecDropped count");
    end
    if (cnt.set_valid) begin
      if (cnt.set_id >= CntSets) fail("counter set event with an ID above 7");
      else if (cnt.set_kind == SetPackets) got_set_packets[cnt.set_id]++;
      else if (cnt.set_kind == SetPoisoned) got_set_poisoned[cnt.set_id]++;
      else fail("counter set event of another kind");
    end
  endtask

  // Credit records
  logic link_up_prev = 1'b0;
  logic [3:0] flush_hist = '0;

  task automatic check_crec();
    crec_t r;
    if (!crec.valid) begin
      if (in_resync) fail($sformatf("cycle %0d: gap in the resync records", cycle));
      return;
    end
    r = crec.rec;
    checks++;
    if (!link_up_prev) fail($sformatf("cycle %0d: credit record while the link is down", cycle));
    case (r.op)
      CrecSharedSet: begin
        if (r.count != PoolCells) fail($sformatf("SHARED_SET of %0d", r.count));
        in_resync   = 1'b1;
        resync_next = 1;
      end
      CrecSync: begin
        path_entry_t e;
        if (!in_resync) fail("SYNC outside a resync");
        if (r.hopid != hopid_t'(resync_next))
          fail($sformatf("SYNC of HopID %0d, expected %0d", r.hopid, resync_next));
        e = paths[r.hopid];
        if (r.count != (e.dw1.valid ? 8'(e.dw0.credits) : 8'd0)) begin
          fail($sformatf("SYNC of HopID %0d grants %0d", r.hopid, r.count));
        end
        if (r.held != held_sent[r.hopid])
          fail($sformatf(
               "SYNC of HopID %0d holds %0d, buffer said %0d", r.hopid, r.held, held_sent[r.hopid]
               ));
        set_due[r.hopid] = 0;
        resync_next++;
      end
      CrecSyncDone: begin
        if (!in_resync || resync_next != NumHopIds) fail("SYNC_DONE before every SYNC");
        in_resync = 1'b0;
        resyncs_done++;
      end
      CrecAdd: begin
        if (in_resync) fail("ADD during a resync");
        if (r.hopid == '0 || r.count == '0) fail($sformatf("ADD(%0d, %0d)", r.hopid, r.count));
        else if (owed[r.hopid] < int'(r.count)) begin
          fail($sformatf(
               "cycle %0d: ADD(%0d, %0d) with %0d owed", cycle, r.hopid, r.count, owed[r.hopid]));
        end
        owed[r.hopid] -= int'(r.count);
        adds_seen++;
      end
      CrecSet: begin
        if (in_resync) fail("SET during a resync");
        if (!set_due[r.hopid]) fail($sformatf("SET of HopID %0d that was not set up", r.hopid));
        if (r.count != 8'(paths[r.hopid].dw0.credits))
          fail($sformatf("SET(%0d, %0d)", r.hopid, r.count));
        if (flush_hist[1]) fail("SET picked while the buffer was flushing");
        set_due[r.hopid] = 0;
        sets_seen++;
      end
      default: fail("unknown credit record");
    endcase
  endtask

  // The logical layer takes no record in the first cycle of link down or
  // Recovery, and the receiver may still show one there, decided in the
  // cycle before. Any later cycle without a working link must show none.
  logic link_ok_last = 1'b0;

  always @(posedge clk) begin
    if (!rst && crec.valid && !(link.up && !link.recovery) && !link_ok_last) begin
      fail($sformatf(
           "cycle %0d: credit record %p while the link is down or in Recovery", cycle, crec.rec));
    end
    link_ok_last <= link.up && !link.recovery;
  end

  // Occupancy read port of the buffer: value before this cycle's frees
  task automatic answer_occ(output logic due, output logic [7:0] value);
    due   = 1'b0;
    value = '0;
    if (cret.occ_req) begin
      due = 1'b1;
      value = 8'(occ[cret.occ_hopid]);
      held_sent[cret.occ_hopid] = value;
      // Returns counted before the sample are covered by held.
      owed[cret.occ_hopid] = 0;
    end
  endtask

  // Returns the buffer sends: dequeues, flushes and overflow drops
  task automatic drive_returns();
    cret.deq_valid   = 1'b0;
    cret.flush_valid = 1'b0;
    cret.drop_valid  = 1'b0;
    // the buffer reports a drop in the cycle after the first beat
    if (drop_queue.size() != 0 && drop_cycle[0] < cycle) begin
      cret.drop_valid = 1'b1;
      cret.drop_hopid = drop_queue.pop_front();
      void'(drop_cycle.pop_front());
      owed[cret.drop_hopid]++;
    end
    if (!returns_on) return;
    if ($urandom_range(0, 2) == 0) begin
      int unsigned h;
      h = $urandom_range(1, NumHopIds - 1);
      for (int i = 0; i < NumHopIds; i++) begin
        int unsigned k;
        k = 1 + (h + i) % (NumHopIds - 1);
        if (occ[k] > 0) begin
          if ($urandom_range(0, 3) == 0) begin
            cret.flush_valid = 1'b1;
            cret.flush_hopid = hopid_t'(k);
          end else begin
            cret.deq_valid = 1'b1;
            cret.deq_hopid = hopid_t'(k);
          end
          occ[k]--;
          owed[k]++;
          break;
        end
      end
    end
  endtask

  // One cycle: check what the last edge produced, then drive the next inputs
  task automatic step();
    logic due;
    logic [7:0] value;
    @(negedge clk);
    cycle++;
    check_enq();
    check_counters();
    check_crec();
    link_up_prev = link_up_drv;
    flush_hist = {flush_hist[2:0], flush_busy_drv};

    // Occupancy answer for the request seen last cycle
    cret.occ_count = occ_answer_due ? occ_answer : 8'hxx;
    answer_occ(due, value);
    drive_returns();
    occ_answer_due = due;
    occ_answer = value;

    came_up_drv = 1'b0;
    resync_drv = 1'b0;
    went_down_drv = 1'b0;
    pathev.valid = 1'b0;
    clear = 1'b0;

    if (lane_queue.size() != 0) begin
      beat_item_t item;
      item = lane_queue.pop_front();
      lane.valid = item.valid;
      lane.sop = item.sop;
      lane.eop = item.eop;
      lane.data = item.data;
      lane.dws = item.dws;
      if (item.valid && item.sop) sop_cycles[driven_sops++] = cycle;
    end else begin
      lane.valid = 1'b0;
      lane.sop   = 1'b0;
      lane.eop   = 1'b0;
      lane.data  = {8{$urandom}};
      lane.dws   = '0;
    end
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    while (lane_queue.size() != 0) step();
    run(8);
  endtask

  // Path changes go out as events, as the path table sends them
  task automatic set_path(hopid_t h, path_entry_t e);
    path_entry_t old_e;
    bit setup;
    old_e = paths[h];
    paths[h] = e;
    step();
    if (old_e != e && (old_e.dw1.valid || e.dw1.valid)) begin
      pathev.valid = 1'b1;
      pathev.hopid = h;
      pathev.old_entry = old_e;
      pathev.new_entry = e;
      setup = e.dw1.valid && (!old_e.dw1.valid || old_e.dw0.out_adapter != e.dw0.out_adapter ||
                              old_e.dw0.out_hopid != e.dw0.out_hopid ||
                              old_e.dw0.credits != e.dw0.credits);
      if (setup) set_due[h] = 1;
      if (!e.dw1.valid) set_due[h] = 0;
    end
  endtask

  function automatic path_entry_t random_path(bit valid);
    path_entry_t e;
    e = {$urandom, $urandom};
    e.dw1.valid = valid;
    e.dw0.out_adapter = adp_field_t'($urandom_range(0, 7));
    e.dw1.counter_id = 11'($urandom_range(0, 10));
    return e;
  endfunction

  // Link events
  task automatic link_comes_up();
    link_up_drv  = 1'b1;
    link_rec_drv = 1'b0;
    step();
    came_up_drv = 1'b1;
    run(140);
    if (in_resync) fail("resync did not finish in 140 cycles");
  endtask

  task automatic link_goes_down();
    link_up_drv = 1'b0;
    step();
    went_down_drv = 1'b1;
    step();
  endtask

  // Test bodies
  int unsigned hop_pool[$];

  task automatic setup_paths(int unsigned valid_count, int unsigned invalid_count);
    hop_pool.delete();
    for (int i = 0; i < valid_count + invalid_count; i++) begin
      int unsigned h;
      do h = $urandom_range(1, NumHopIds - 1); while (h inside {hop_pool});
      hop_pool.push_back(h);
      set_path(hopid_t'(h), random_path(i < valid_count));
    end
    run(4);
  endtask

  function automatic int unsigned random_len();
    case ($urandom_range(
        0, 5
    ))
      0: return 256;
      1: return $urandom_range(1, 4);
      2: return $urandom_range(25, 36);
      default: return $urandom_range(1, 256);
    endcase
  endfunction

  function automatic hopid_t pick_hop();
    if ($urandom_range(0, 7) == 0) return '0;
    return hopid_t'(hop_pool[$urandom_range(0, hop_pool.size()-1)]);
  endfunction

  task automatic flip_header(ref frame_t f, input int unsigned a, input int signed b);
    f.dws[0][a] = ~f.dws[0][a];
    f.flips = 1;
    if (b >= 0) begin
      f.dws[0][b] = ~f.dws[0][b];
      f.flips = 2;
    end
  endtask

  // Every single-bit error over the header, on several lengths
  task automatic test_hec_single();
    setup_paths(6, 2);
    for (int rep = 0; rep < 4; rep++) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        frame_t f;
        f = new_frame(pick_hop(), random_len());
        flip_header(f, bit_index, -1);
        queue_frame(f);
        if ($urandom_range(0, 1) == 0) queue_idle($urandom_range(1, 3));
      end
    end
    drain();

    // A flipped HopID bit that names another valid path still goes to the
    // path the header was sent on.
    begin
      path_entry_t e;
      e = random_path(1);
      set_path(7'h21, e);
      e = random_path(1);
      set_path(7'h20, e);
      e = random_path(1);
      set_path(7'h23, e);
      for (int bit_index = 16; bit_index < 18; bit_index++) begin
        frame_t f;
        f = new_frame(7'h21, random_len());
        flip_header(f, bit_index, -1);
        queue_frame(f);
      end
      drain();
    end
  endtask

  // Every two-bit error is dropped, counted and requests Link Recovery
  task automatic test_hec_double();
    setup_paths(6, 0);
    for (int a = 0; a < 32; a++) begin
      for (int b = a + 1; b < 32; b++) begin
        frame_t f;
        f = new_frame(pick_hop(), $urandom_range(1, 40));
        flip_header(f, a, b);
        queue_frame(f);
      end
    end
    // Good packets after all that still flow
    for (int i = 0; i < 20; i++) queue_frame(new_frame(pick_hop(), random_len()));
    drain();
  endtask

  // Every length, Length 00h, and a 256-byte packet right before a 4-byte one
  task automatic test_lengths();
    setup_paths(4, 0);
    for (int len = 1; len <= 256; len++) begin
      queue_frame(new_frame(pick_hop(), len));
    end
    for (int i = 0; i < 16; i++) begin
      queue_frame(new_frame(pick_hop(), 256));
      queue_frame(new_frame(pick_hop(), 4));
    end
    drain();
  endtask

  // Early and late ends, gaps, a sop inside a packet, stray beats, odd dws
  task automatic test_framing();
    setup_paths(5, 1);
    for (int i = 0; i < 400; i++) begin
      frame_t f;
      int unsigned kind;
      f = new_frame(pick_hop(), random_len());
      kind = $urandom_range(0, 6);
      case (kind)
        0: begin
          int unsigned cut;
          cut = $urandom_range(1, f.dws.size() - 1);
          repeat (cut) void'(f.dws.pop_back());
        end
        1: begin
          repeat ($urandom_range(1, 20)) f.dws.push_back($urandom);
        end
        2: begin
          if (f.dws.size() > 8) begin
            f.ending  = EndGap;
            f.orphans = $urandom_range(1, 3);
          end
        end
        3: begin
          if (f.dws.size() > 8) f.ending = EndSop;
        end
        4: begin
          f.bad_dws = 1;
          while (f.dws.size() % 8 != 0) f.dws.push_back('0);
        end
        default: ;
      endcase
      queue_frame(f);
      if ($urandom_range(0, 2) == 0) queue_idle($urandom_range(1, 2));
    end
    drain();
  endtask

  // Link drop in mid-packet, then the resync
  task automatic test_link_drop();
    setup_paths(5, 0);
    returns_on = 1'b1;
    for (int round = 0; round < 6; round++) begin
      frame_t f;
      int unsigned keep_beats;
      for (int i = 0; i < 10; i++) queue_frame(new_frame(pick_hop(), random_len()));
      f = new_frame(pick_hop(), $urandom_range(40, 256));
      keep_beats = $urandom_range(1, (f.dws.size() - 1) / 8);
      f.ending = EndDrop;
      while (f.dws.size() > 8 * keep_beats) void'(f.dws.pop_back());
      queue_frame(f);
      // The last beat must see the link up for one cycle.
      while (lane_queue.size() != 0) step();
      step();
      if (round % 2 == 0) begin
        link_goes_down();
        for (int h = 0; h < NumHopIds; h++) owed[h] = 0;
        run($urandom_range(3, 20));
        run(8);
        link_comes_up();
      end else begin
        link_rec_drv = 1'b1;
        run($urandom_range(10, 20));
        link_rec_drv = 1'b0;
        step();
        resync_drv = 1'b1;
        run(140);
      end
    end
    returns_on = 1'b0;
    drain();
  endtask

  // The link drops or enters Recovery right behind an ADD and in the middle
  // of a resync, so a record is ready in the cycle the link stops
  int unsigned drops_behind_record = 0;

  task automatic test_drop_record();
    setup_paths(6, 0);
    for (int round = 0; round < 12; round++) begin
      int unsigned wait_cycles;
      returns_on = 1'b0;
      for (int i = 0; i < 12; i++) queue_frame(new_frame(pick_hop(), random_len()));
      drain();
      returns_on  = 1'b1;
      wait_cycles = 0;
      if (round % 2 == 0) begin
        while (!(crec.valid && crec.rec.op == CrecAdd) && wait_cycles < 200) begin
          step();
          wait_cycles++;
        end
      end else begin
        link_rec_drv = 1'b1;
        run(4);
        link_rec_drv = 1'b0;
        step();
        resync_drv = 1'b1;
        run($urandom_range(3, 100));
      end
      in_resync = 1'b0;
      if (crec.valid) drops_behind_record++;
      if (round % 4 < 2) begin
        link_goes_down();
        for (int h = 0; h < NumHopIds; h++) owed[h] = 0;
        run($urandom_range(3, 10));
        link_comes_up();
      end else begin
        link_rec_drv = 1'b1;
        run($urandom_range(3, 10));
        link_rec_drv = 1'b0;
        step();
        resync_drv = 1'b1;
        run(140);
      end
    end
    returns_on = 1'b0;
    drain();
    checks++;
    if (drops_behind_record < 12) begin
      fail($sformatf("only %0d link stops came right behind a record", drops_behind_record));
    end
  endtask

  // Returns become ADDs, own drops too, and SETs follow revalidation
  task automatic test_credit();
    setup_paths(8, 4);
    returns_on = 1'b1;
    drop_rate  = 10;
    for (int i = 0; i < 600; i++) begin
      queue_frame(new_frame(pick_hop(), random_len()));
      if ($urandom_range(0, 3) == 0) queue_idle($urandom_range(1, 4));
    end
    drain();

    // Revalidation while the buffer flushes
    for (int round = 0; round < 12; round++) begin
      hopid_t h;
      path_entry_t e;
      h = hopid_t'(hop_pool[$urandom_range(0, hop_pool.size()-1)]);
      e = paths[h];
      case ($urandom_range(
          0, 3
      ))
        0: e.dw1.valid = ~e.dw1.valid;
        1: e.dw0.credits = e.dw0.credits + 7'd1;
        2: e.dw0.out_hopid = e.dw0.out_hopid + 7'd1;
        default: e.dw1.weight = e.dw1.weight + 4'd1;
      endcase
      set_path(h, e);
      flush_busy_drv = ($urandom_range(0, 1) == 1);
      run($urandom_range(0, 10));
      flush_busy_drv = 1'b0;
      for (int i = 0; i < 20; i++) queue_frame(new_frame(pick_hop(), random_len()));
      drain();
    end
    drop_rate = 0;

    // Empty the buffer and let every return go out
    while (1) begin
      int unsigned left;
      left = 0;
      for (int h = 0; h < NumHopIds; h++) left += occ[h];
      if (left == 0) break;
      step();
    end
    returns_on = 1'b0;

    // A resync with cells held, then everything returned
    for (int i = 0; i < 60; i++) queue_frame(new_frame(pick_hop(), random_len()));
    drain();
    link_rec_drv = 1'b1;
    run(5);
    link_rec_drv = 1'b0;
    step();
    resync_drv = 1'b1;
    returns_on = 1'b1;
    run(140);
    while (1) begin
      int unsigned left;
      left = 0;
      for (int h = 0; h < NumHopIds; h++) left += occ[h];
      if (left == 0) break;
      step();
    end
    returns_on = 1'b0;
  endtask

  // Upstream loss in the middle of a packet: everything in flight is gone,
  // the rest of the cut packet arrives as stray beats, and the paths and
  // return counters start from nothing.
  task automatic test_clear();
    setup_paths(6, 2);
    returns_on = 1'b1;
    for (int round = 0; round < 8; round++) begin
      frame_t f;
      int unsigned lead;
      for (int i = 0; i < 8; i++) queue_frame(new_frame(pick_hop(), random_len()));
      f = new_frame(pick_hop(), $urandom_range(253, 256));
      queue_frame(f);
      while (lane_queue.size() > 9) step();
      lead = $urandom_range(1, 8);
      while (lane_queue.size() > 9 - lead) step();
      clear = 1'b1;
      expect_pkt.delete();
      expect_sop_number.delete();
      cur_open = 1'b0;
      for (int i = 0; i < NumErrCnt; i++) begin
        want_err[i] = 0;
        got_err[i]  = 0;
      end
      want_lr = 0;
      got_lr  = 0;
      for (int n = 0; n < CntSets; n++) begin
        want_set_packets[n]  = 0;
        want_set_poisoned[n] = 0;
        got_set_packets[n]   = 0;
        got_set_poisoned[n]  = 0;
      end
      for (int h = 0; h < NumHopIds; h++) begin
        owed[h] = 0;
        occ[h] = 0;
        set_due[h] = 0;
        paths[h] = '0;
      end
      drop_queue.delete();
      drop_cycle.delete();
      want_err[ErrFraming] = lane_queue.size();
      drain();
      // Stray beats only, nothing enqueued
      for (int i = 0; i < 10; i++) queue_frame(new_frame(pick_hop(), random_len()));
      drain();
      setup_paths(6, 2);
    end
    for (int i = 0; i < 40; i++) queue_frame(new_frame(pick_hop(), random_len()));
    drain();
    returns_on = 1'b0;
  endtask

  // Everything at once, with random path changes between bursts
  task automatic test_random();
    setup_paths(10, 3);
    returns_on = 1'b1;
    drop_rate  = 5;
    for (int burst = 0; burst < 20; burst++) begin
      for (int i = 0; i < 60; i++) begin
        frame_t f;
        f = new_frame(pick_hop(), random_len());
        case ($urandom_range(
            0, 19
        ))
          0: flip_header(f, $urandom_range(0, 31), -1);
          1: begin
            int unsigned a;
            a = $urandom_range(0, 30);
            flip_header(f, a, $urandom_range(a + 1, 31));
          end
          2: if (f.dws.size() > 2) void'(f.dws.pop_back());
          3: f.dws.push_back($urandom);
          4: if (f.dws.size() > 8) f.ending = EndSop;
          default: ;
        endcase
        queue_frame(f);
        if ($urandom_range(0, 3) == 0) queue_idle($urandom_range(1, 3));
      end
      drain();
      begin
        hopid_t h;
        h = hopid_t'(hop_pool[$urandom_range(0, hop_pool.size()-1)]);
        set_path(h, random_path($urandom_range(0, 3) != 0));
        run($urandom_range(0, 5));
      end
    end
    drop_rate = 0;
    while (1) begin
      int unsigned left;
      left = 0;
      for (int h = 0; h < NumHopIds; h++) left += occ[h];
      if (left == 0) break;
      step();
    end
    returns_on = 1'b0;
  endtask

  // Final balance of everything the model predicted
  task automatic final_checks();
    string names[NumErrCnt] = '{
        "HecCorrected",
        "HecDropped",
        "NoPath",
        "Framing",
        "Overflow",
        "Poisoned",
        "LinkDiscard",
        "Ctl"
    };
    run(300);
    if (expect_pkt.size() != 0)
      fail($sformatf("%0d expected packets never came", expect_pkt.size()));
    if (cur_open) fail("last packet never ended");
    for (int i = 0; i < NumErrCnt; i++) begin
      checks++;
      if (got_err[i] != want_err[i]) begin
        fail($sformatf("counter %s counted %0d, expected %0d", names[i], got_err[i], want_err[i]));
      end
    end
    checks++;
    if (got_lr != want_lr)
      fail($sformatf("lr_req pulsed %0d times, expected %0d", got_lr, want_lr));
    for (int n = 0; n < CntSets; n++) begin
      checks++;
      if (got_set_packets[n] != want_set_packets[n] || got_set_poisoned[n] != want_set_poisoned[n]) begin
        fail($sformatf(
             "counter set %0d: packets %0d poisoned %0d, expected %0d and %0d",
             n,
             got_set_packets[n],
             got_set_poisoned[n],
             want_set_packets[n],
             want_set_poisoned[n]
             ));
      end
    end
    for (int h = 0; h < NumHopIds; h++) begin
      checks++;
      if (owed[h] != 0) fail($sformatf("HopID %0d: %0d credits never returned", h, owed[h]));
      if (set_due[h]) fail($sformatf("HopID %0d: SET never sent", h));
    end
    if (resyncs_done == 0) fail("no resync was seen");
    $display("credit records: %0d ADD, %0d SET, %0d resyncs", adds_seen, sets_seen, resyncs_done);
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    for (int h = 0; h < NumHopIds; h++) begin
      paths[h] = '0;
      owed[h] = 0;
      occ[h] = 0;
      set_due[h] = 0;
      held_sent[h] = '0;
    end
    for (int i = 0; i < NumErrCnt; i++) begin
      want_err[i] = 0;
      got_err[i]  = 0;
    end
    for (int n = 0; n < CntSets; n++) begin
      want_set_packets[n]  = 0;
      want_set_poisoned[n] = 0;
      got_set_packets[n]   = 0;
      got_set_poisoned[n]  = 0;
    end
    lane.valid = 1'b0;
    lane.sop = 1'b0;
    lane.eop = 1'b0;
    lane.data = '0;
    lane.dws = '0;
    pathev.valid = 1'b0;
    pathev.hopid = '0;
    pathev.old_entry = '0;
    pathev.new_entry = '0;
    cret.deq_valid = 1'b0;
    cret.deq_hopid = '0;
    cret.flush_valid = 1'b0;
    cret.flush_hopid = '0;
    cret.drop_valid = 1'b0;
    cret.drop_hopid = '0;
    cret.occ_count = '0;

    // The testbench's own HEC against its check value
    checks++;
    if (crc8_bits(72'h31_32_33_34_35_36_37_38_39, 72) != 8'hA1) fail("HEC check value is not A1h");

    repeat (3) @(negedge clk);
    rst = 1'b0;
    link_comes_up();

    case (mode)
      "hec_single": test_hec_single();
      "hec_double": test_hec_double();
      "lengths": test_lengths();
      "framing": test_framing();
      "link_drop": test_link_drop();
      "drop_record": test_drop_record();
      "credit": begin
        test_credit();
        if (adds_seen == 0 || sets_seen == 0) fail("credit test saw no ADD or no SET");
      end
      "clear": test_clear();
      default: test_random();
    endcase

    final_checks();
    if (checks > 0 && errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED checks=%0d errors=%0d", checks, errors);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $fatal(1, "watchdog: no end after %0d cycles", Watchdog);
  end

endmodule
