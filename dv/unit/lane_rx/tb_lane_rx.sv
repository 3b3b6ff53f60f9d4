// Lane ingress testbench. It plays the logical layer, the path table, the
// buffer's credit returns and the link unit, and a model of the receive rules
// reads the same beats as the design and predicts every enqueued packet,
// counter pulse and credit record.
module tb_lane_rx;

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned Adp = 1;
  localparam int unsigned Watchdog = 600000;
  localparam int unsigned Latency = 4;
  localparam int unsigned PoolCells = 32;
  localparam int StoreCells = 92;  // dedicated cells of the lane store
  localparam int RoomDelay = 4;  // a record shows in the room this late at most
  localparam int RaiseGap = 7;  // least spacing of two raise SETs, with a registered room

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic lr_req;

  always #5 clk = ~clk;

  // The link unit registers the pins, so its state follows them by a cycle.
  // With +pins the stand-in below keeps that lag, and otherwise the state
  // moves with the pins.
  bit   pin_lead = 1'b0;
  logic link_up_pin;
  logic link_recovery_pin;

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
      .clk              (clk),
      .rst              (rst),
      .clear            (clear),
      .lane             (lane),
      .link             (link),
      .link_up_pin      (link_up_pin),
      .link_recovery_pin(link_recovery_pin),
      .lookup           (lookup),
      .pathev           (pathev),
      .enq              (enq),
      .cret             (cret),
      .crec             (crec),
      .lr_req           (lr_req),
      .cnt              (cnt)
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

  function automatic bit header_good(logic [31:0] header);
    return crc8_bits(72'(header[31:8]), 24) == header[7:0];
  endfunction

  // Header decode: accepted as is, or with the one flipped bit that makes it
  // good, or not at all
  function automatic int decode_header(input logic [31:0] header, output logic [31:0] fixed);
    fixed = header;
    if (header_good(header)) return 0;
    for (int b = 0; b < 32; b++) begin
      logic [31:0] trial;
      trial = header ^ (32'd1 << b);
      if (header_good(trial)) begin
        fixed = trial;
        return 1;
      end
    end
    return 2;
  endfunction

  function automatic int unsigned length_bytes(logic [7:0] length);
    return (length == 0) ? 256 : int'(length);
  endfunction

  // Internal beats of the head form
  function automatic int unsigned head_form_beats(int unsigned len);
    int unsigned dws;
    dws = (len + 3) / 4;
    if (dws <= 1) return 1;
    return (dws - 1 + 7) / 8;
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

  function automatic path_entry_t entry_of(hopid_t h);
    return (h == '0) ? control_entry() : paths[h];
  endfunction

  always_ff @(posedge clk) begin
    lookup.valid <= lookup.req;
    lookup.entry <= entry_of(lookup.hopid);
  end

  //--------------------------------------------------------------------------
  // Lane items: one per cycle, with the link state of that cycle

  typedef struct {
    logic   valid;
    logic   sop;
    dwidx_t sop_dw;
    logic   eop;
    dwidx_t eop_dw;
    beat_t  data;
    bit     down;
    bit     recovery;
  } beat_item_t;

  beat_item_t lane_queue[$];
  longint unsigned queued_total = 0;  // items ever queued

  function automatic beat_item_t idle_item();
    beat_item_t item;
    item.valid = 1'b0;
    item.sop = 1'b0;
    item.sop_dw = dwidx_t'($urandom);
    item.eop = 1'b0;
    item.eop_dw = dwidx_t'($urandom);
    item.data = {8{$urandom}};
    item.down = 0;
    item.recovery = 0;
    return item;
  endfunction

  task automatic push_item(beat_item_t item);
    lane_queue.push_back(item);
    queued_total++;
  endtask

  // Position in lane_queue of the item with absolute number n
  function automatic int queue_slot(longint unsigned n);
    return int'(n - (queued_total - lane_queue.size()));
  endfunction

  //--------------------------------------------------------------------------
  // Packets to send, and the packer that lays them into beats

  typedef enum {
    EndEop,  // eop at the last DW
    EndGap,  // no eop, the beat is filled and a cycle without valid follows
    EndSop   // no eop, the beat is filled and the next packet starts next
  } end_e;

  typedef struct {
    hopid_t      hopid;
    logic [3:0]  pdf;
    logic        suppid;
    int unsigned len;
    logic [31:0] dws[$];       // header as sent, then the payload DWs as sent
    int unsigned flips;
    end_e        ending;
    int          start_dw;     // -1: right after the previous packet
    int unsigned idle_before;  // extra cycles without valid before the start
    bit          overrun;      // start as early as packing allows, ignoring spacing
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
      // Padding is sent as zero, but the router must not rely on it.
      for (int j = 0; j < 4; j++)
      if (4 * i + j >= len && $urandom_range(0, 3) != 0) word[31-8*j-:8] = '0;
      f.dws.push_back(word);
    end
    f.flips = 0;
    f.ending = EndEop;
    f.start_dw = -1;
    f.idle_before = 0;
    f.overrun = 0;
    return f;
  endfunction

  task automatic flip_header(ref frame_t f, input int unsigned a, input int signed b);
    f.dws[0][a] = ~f.dws[0][a];
    f.flips = 1;
    if (b >= 0) begin
      f.dws[0][b] = ~f.dws[0][b];
      f.flips = 2;
    end
  endtask

  beat_item_t      pk_beat;
  bit              pk_open = 0;
  int unsigned     pk_pos = 0;
  longint unsigned pk_number = 0;
  longint          last_good_start = -1000;
  int unsigned     last_good_beats = 1;
  bit              pk_cut_next = 0;  // the previous packet waits for a start to end it

  task automatic pk_close();
    if (pk_open) push_item(pk_beat);
    pk_open = 0;
  endtask

  task automatic pk_new();
    pk_beat = idle_item();
    pk_beat.valid = 1'b1;
    pk_number = queued_total;
    pk_pos = 0;
    pk_open = 1;
  endtask

  task automatic queue_idle(int unsigned cycles);
    pk_close();
    repeat (cycles) push_item(idle_item());
  endtask

  // Lay a packet into the stream and return the numbers of the items that
  // hold its start and its last DW
  task automatic queue_frame(frame_t f, output longint unsigned start_number,
                             output longint unsigned end_number);
    int unsigned count;
    int unsigned first_dw;
    bit          here;
    longint      earliest;

    count = f.dws.size();
    first_dw = (f.start_dw < 0) ? pk_pos : f.start_dw;
    earliest = f.overrun || pk_cut_next ? longint'(queued_total) :
        last_good_start + longint'(last_good_beats);
    here = pk_open && !pk_beat.sop && pk_pos < 8 && first_dw >= pk_pos && f.idle_before == 0 &&
        longint'(pk_number) >= earliest &&
        !(pk_beat.eop && f.ending == EndEop && first_dw + count <= 8);
    if (pk_cut_next) here = 0;
    if (!here) begin
      pk_close();
      repeat (f.idle_before) push_item(idle_item());
      while (longint'(queued_total) < earliest) push_item(idle_item());
      pk_new();
      first_dw = (f.start_dw < 0) ? 0 : f.start_dw;
    end
    pk_cut_next = 0;

    pk_beat.sop = 1'b1;
    pk_beat.sop_dw = dwidx_t'(first_dw);
    start_number = pk_number;
    pk_pos = first_dw;
    for (int k = 0; k < count; k++) begin
      if (pk_pos == 8) begin
        pk_close();
        pk_new();
      end
      pk_beat.data[32*pk_pos+:32] = f.dws[k];
      pk_pos++;
    end
    end_number = pk_number;

    case (f.ending)
      EndEop: begin
        pk_beat.eop = 1'b1;
        pk_beat.eop_dw = dwidx_t'(pk_pos - 1);
        if (pk_pos == 8) pk_close();
      end
      EndGap: begin
        pk_close();
        push_item(idle_item());
      end
      default: begin
        pk_close();
        pk_cut_next = 1;
      end
    endcase
    if (f.flips <= 1) begin
      last_good_start = longint'(start_number);
      last_good_beats = head_form_beats(f.len);
    end
  endtask

  task automatic send(frame_t f);
    longint unsigned start_number;
    longint unsigned end_number;
    queue_frame(f, start_number, end_number);
  endtask

  // Items from number n on see the link down or in Recovery
  task automatic cut_link(longint unsigned n, int unsigned cycles, bit recovery);
    pk_close();
    while (queued_total < n + cycles) push_item(idle_item());
    for (longint unsigned k = n; k < n + cycles; k++) begin
      int slot;
      slot = queue_slot(k);
      if (recovery) lane_queue[slot].recovery = 1;
      else lane_queue[slot].down = 1;
    end
  endtask

  //--------------------------------------------------------------------------
  // Model of the receive rules, fed with every cycle's inputs

  typedef struct {
    pkt_desc_t   desc;
    beat_t       beats[$];
    logic        poison;
    int unsigned start_cycle;
    int          count_set;    // counter set of the path, -1 for none
  } expect_t;

  typedef struct {
    bit          accepted;
    logic [31:0] dws[$];
    pkt_desc_t   desc;
    int unsigned start_cycle;
    int          count_set;
  } model_open_t;

  expect_t     expect_pkt          [        $];
  model_open_t mopen;
  bit          m_open = 0;
  int          m_last_good = -1000;
  int unsigned m_last_beats = 1;
  int unsigned model_starts = 0;
  int unsigned model_accepts = 0;
  bit          start_dw_seen       [        8];
  bit          end_dw_seen         [        8];

  // Counter model
  int unsigned want_err            [NumErrCnt];
  int unsigned got_err             [NumErrCnt];
  int unsigned want_lr = 0;
  int unsigned got_lr = 0;
  int unsigned want_set_packets    [  CntSets];
  int unsigned want_set_poisoned   [  CntSets];
  int unsigned got_set_packets     [  CntSets];
  int unsigned got_set_poisoned    [  CntSets];

  // Credit returns of the ingress's own drops, due in the cycle the design
  // hands them to its counters
  int unsigned own_due_cycle       [        $];
  hopid_t      own_due_hopid       [        $];

  task automatic model_close();
    int unsigned len;
    int unsigned payload;
    int unsigned dws;
    int unsigned used;
    int unsigned beats;
    expect_t x;
    logic [31:0] head;

    m_open = 0;
    if (!mopen.accepted) return;
    len = mopen.desc.len;
    payload = mopen.dws.size() - 1;
    dws = (len + 3) / 4;
    used = (payload < dws) ? payload : dws;
    if (payload > dws) beats = head_form_beats(len);
    else beats = (payload <= 9) ? 1 : (payload - 1 + 7) / 8;

    head = '0;
    if (used >= 1) begin
      head = mopen.dws[1];
      for (int b = 0; b < 4; b++) if (b >= len) head[31-8*b-:8] = '0;
    end
    x.desc = mopen.desc;
    x.desc.head = head;
    x.poison = (payload != dws);
    x.start_cycle = mopen.start_cycle;
    x.count_set = mopen.count_set;
    x.beats.delete();
    for (int i = 0; i < beats; i++) begin
      beat_t beat;
      beat = '0;
      for (int j = 0; j < 8; j++) begin
        int unsigned k;
        k = 8 * i + 1 + j;
        if (k < used) begin
          logic [31:0] word;
          word = mopen.dws[1+k];
          for (int b = 0; b < 4; b++) if (4 * k + b >= len) word[31-8*b-:8] = '0;
          beat[32*j+:32] = word;
        end
      end
      x.beats.push_back(beat);
    end
    expect_pkt.push_back(x);
    if (x.poison) want_err[ErrFraming]++;
    if (x.count_set >= 0) begin
      want_set_packets[x.count_set]++;
      if (x.poison) want_set_poisoned[x.count_set]++;
    end
  endtask

  task automatic model_start(logic [31:0] header, dwidx_t sop_dw);
    logic [31:0] fixed;
    int outcome;
    hdr_t h;
    path_entry_t e;

    model_starts++;
    start_dw_seen[sop_dw] = 1;
    mopen.accepted = 0;
    mopen.dws.delete();
    mopen.dws.push_back(header);
    mopen.start_cycle = cycle;
    m_open = 1;

    outcome = decode_header(header, fixed);
    if (outcome == 2) begin
      want_err[ErrHecDropped]++;
      want_lr++;
      return;
    end
    if (outcome == 1) want_err[ErrHecCorrected]++;
    h = hdr_t'(fixed);
    e = entry_of(h.hopid);

    if (!e.dw1.valid) begin
      want_err[ErrNoPath]++;
      if (h.hopid != '0) begin
        own_due_cycle.push_back(cycle + Latency);
        own_due_hopid.push_back(h.hopid);
      end
    end else if (int'(cycle) < m_last_good + int'(m_last_beats)) begin
      want_err[ErrRxOverrun]++;
      if (h.hopid != '0) begin
        own_due_cycle.push_back(cycle + Latency);
        own_due_hopid.push_back(h.hopid);
      end
    end else begin
      mopen.accepted = 1;
      model_accepts++;
      mopen.desc = '0;
      mopen.desc.head_valid = 1'b1;
      mopen.desc.pdf = h.pdf;
      mopen.desc.suppid = h.suppid;
      mopen.desc.len = len_t'(length_bytes(h.length));
      mopen.desc.in_adp = adp_t'(Adp);
      mopen.desc.in_hopid = h.hopid;
      mopen.desc.out_adp = adp_t'(e.dw0.out_adapter);
      mopen.desc.out_hopid = e.dw0.out_hopid;
      mopen.count_set = (e.dw1.ce && e.dw1.counter_id < CntSets) ? int'(e.dw1.counter_id) : -1;
    end
    m_last_good  = cycle;
    m_last_beats = head_form_beats(length_bytes(h.length));
  endtask

  // One cycle of lane input, read as the interface specification gives it
  task automatic model_cycle(beat_item_t item);
    bit seen;
    seen = item.valid && !item.down && !item.recovery;
    if (!seen) begin
      if (m_open) model_close();
      return;
    end
    if (m_open) begin
      if (item.eop && (!item.sop || item.eop_dw < item.sop_dw)) begin
        for (int k = 0; k <= item.eop_dw; k++) mopen.dws.push_back(item.data[32*k+:32]);
        end_dw_seen[item.eop_dw] = 1;
        model_close();
      end else if (item.sop) begin
        model_close();
      end else begin
        for (int k = 0; k < 8; k++) mopen.dws.push_back(item.data[32*k+:32]);
      end
    end else if (!item.sop) begin
      want_err[ErrFraming]++;
    end
    if (item.sop) begin
      model_start(item.data[32*item.sop_dw+:32], item.sop_dw);
      if (item.eop && item.eop_dw >= item.sop_dw) begin
        for (int k = item.sop_dw + 1; k <= item.eop_dw; k++)
        mopen.dws.push_back(item.data[32*k+:32]);
        end_dw_seen[item.eop_dw] = 1;
        model_close();
      end else begin
        for (int k = item.sop_dw + 1; k < 8; k++) mopen.dws.push_back(item.data[32*k+:32]);
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Credit model: owed returns per HopID, buffer occupancy, pending SETs

  int owed[NumHopIds];
  int occ[NumHopIds];
  bit set_due[NumHopIds];
  // no SET picked since the last path change event of the HopID
  bit fresh_tb[NumHopIds];
  logic flush_busy_drv = 1'b0;
  bit returns_on = 1'b0;
  int unsigned drop_rate = 0;
  hopid_t drop_queue[$];
  int unsigned drop_cycle[$];

  // Resync tracking
  bit in_resync = 1'b0;
  int unsigned resync_next = 0;
  int unsigned resyncs_done = 0;
  int unsigned adds_seen = 0;
  int unsigned sets_seen = 0;
  logic [7:0] occ_answer = '0;
  logic occ_answer_due = 1'b0;
  logic [7:0] held_sent[NumHopIds];

  // Link drive: the test holds the link down or in Recovery, or a lane item
  // does for its own cycle. The link unit's pulses follow a cycle later.
  bit link_hold_down = 1'b1;
  bit link_hold_rec = 1'b0;
  logic link_up_drv = 1'b0;
  logic link_rec_drv = 1'b0;
  logic state_up_drv = 1'b0;
  logic state_rec_drv = 1'b0;
  logic came_up_drv = 1'b0;
  logic resync_drv = 1'b0;
  logic went_down_drv = 1'b0;

  assign link_up_pin = link_up_drv;
  assign link_recovery_pin = link_rec_drv;
  assign link.up = state_up_drv;
  assign link.recovery = state_rec_drv;
  assign link.came_up = came_up_drv;
  assign link.resync = resync_drv;
  assign link.went_down = went_down_drv;
  assign cret.flush_busy = flush_busy_drv;

  //--------------------------------------------------------------------------
  // Grant model: the allocation granted per HopID, the SETs owed, and a
  // stand-in for the buffer's committed count that drives the room as late
  // as the specification allows

  int grant_tb[NumHopIds];
  int bound_tb[NumHopIds];
  bit bound_held[NumHopIds];
  int owe_cycle[NumHopIds];  // cycle the receiver acted on the last owing event
  int target_cycle[NumHopIds][$];  // cycle from which each target applies
  int target_value[NumHopIds][$];
  int event_cycles[$];
  int committed_line[$];
  int room_line[16];
  bit over_committed = 0;
  int last_raise = -1000;
  // last SET picked as a raise, sized or keeping the grant
  int last_raise_pick = -1000;
  int last_set = -1000;
  int unsigned raises_seen = 0;
  int unsigned short_sets = 0;
  int unsigned keep_sets = 0;
  int unsigned zero_sets = 0;
  int unsigned wait_records = 0;
  int unsigned waiting_raises = 0;
  int unsigned sets_of[NumHopIds];
  hopid_t return_hop = '0;
  int unsigned return_count = 0;

  function automatic int target_of(path_entry_t e);
    return e.dw1.valid ? int'(e.dw0.credits) : 0;
  endfunction

  function automatic int target_at(int h, int at);
    for (int i = target_cycle[h].size() - 1; i >= 0; i--) begin
      if (target_cycle[h][i] <= at) return target_value[h][i];
    end
    return 0;
  endfunction

  function automatic int min_of(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int committed();
    int sum;
    sum = 0;
    for (int h = 1; h < NumHopIds; h++) begin
      sum += (grant_tb[h] > bound_tb[h]) ? grant_tb[h] : bound_tb[h];
    end
    return sum;
  endfunction

  function automatic int room_at(int at);
    return room_line[at%16];
  endfunction

  // The buffer's allocation bound follows the records as the specification
  // gives it. Only the room and the committed count depend on it. Each SET
  // is checked against the room it was given, and only a raise adds to the
  // count, so a bound a little off shapes the stimulus and nothing else.
  task automatic bound_record(crec_t r);
    int h;
    h = int'(r.hopid);
    case (r.op)
      CrecAdd: begin
        if (!bound_held[h]) bound_tb[h] = (bound_tb[h] > int'(r.count)) ? bound_tb[h] - r.count : 0;
      end
      CrecSet, CrecSync: begin
        grant_tb[h] = int'(r.count);
        if (r.count <= 8'(paths[h].dw0.credits)) begin
          bound_held[h] = 0;
        end else begin
          if (bound_tb[h] < int'(r.count)) bound_tb[h] = int'(r.count);
          bound_held[h] = 1;
        end
      end
      CrecRelease: begin
        if (!bound_held[h] && occ[h] + int'(r.count) < bound_tb[h])
          bound_tb[h] = occ[h] + int'(r.count);
      end
      default: return;
    endcase
    if (!paths[h].dw1.valid) begin
      if (occ[h] < bound_tb[h]) bound_tb[h] = occ[h];
      bound_held[h] = 0;
    end
  endtask

  // Room of this cycle, from the committed count RoomDelay cycles back
  task automatic drive_room();
    int c;
    int room;
    c = committed();
    checks++;
    if (c > StoreCells && !over_committed) begin
      fail($sformatf(
           "cycle %0d: %0d cells committed, more than the store's %0d", cycle, c, StoreCells));
    end
    over_committed = (c > StoreCells);
    committed_line.push_back(c);
    while (committed_line.size() > RoomDelay + 1) void'(committed_line.pop_front());
    room = StoreCells;
    if (committed_line.size() == RoomDelay + 1) room = StoreCells - committed_line[0];
    if (room < 0) room = 0;
    cret.room = 7'(room);
    room_line[cycle%16] = room;
  endtask

  //--------------------------------------------------------------------------
  // Release model: epochs of working cycles and the idle, young, old and due
  // state of every HopID, with the RELEASEs that the buffer port shows
  // checked against them

  typedef enum int {
    RelIdle,
    RelYoung,
    RelOld,
    RelDue
  } rel_state_e;

  // A due HopID is picked once every lower due HopID has had its RELEASE,
  // each taking its pick and at most one ADD after it. Every SET takes its
  // pick and the two cycles after it, and an ADD may also follow a RELEASE
  // picked just before h became due. With the epoch's last cycle and the
  // two cycles to the buffer port, h stays due in the model for at most
  // DueFirst, 2 per lower due HopID and PerSet per SET shown meanwhile.
  localparam int DueFirst = 4;
  localparam int PerSet = 3;
  localparam int ReleaseLatest = 4400;  // SET or SYNC to RELEASE, no SET between

  rel_state_e rel_state[NumHopIds];
  int epoch_count = 0;
  int clear_cycle = -1;
  bit [NumHopIds-1:0] due_hist[4];
  int due_age[NumHopIds];
  int due_ahead[NumHopIds];  // lower HopIDs due with it
  int due_sets[NumHopIds];  // SETs shown while it is due
  bit due_late[NumHopIds];
  bit link_synced = 1'b0;  // resync done since the link last stopped working
  bit grant_now[NumHopIds];
  int grant_cycle[NumHopIds];  // cycle of the last SET or SYNC presented
  int grant_sets[NumHopIds];  // SETs shown up to it
  int sets_shown = 0;
  int grant_work[NumHopIds];  // working cycles up to it, and up to the one before
  int grant_work_prev[NumHopIds];
  int work_count = 0;
  int stop_work = 0;
  int release_cycle[NumHopIds];
  int release_count[NumHopIds];
  int releases_of[NumHopIds];
  int carry_due[NumHopIds];  // count of a RELEASE that the next ADD must still carry
  int unsigned releases_seen = 0;
  int unsigned releases_carried = 0;
  int last_release = -1000;
  int last_release_hop = 0;
  int last_set_shown = -1000;  // no RELEASE is picked in the two cycles after a SET
  bit returned_in[8];  // a return reached the counters in that cycle

  function automatic int lowest_due(bit [NumHopIds-1:0] due);
    for (int h = 1; h < NumHopIds; h++) if (due[h]) return h;
    return 0;
  endfunction

  // A RELEASE shown in cycle k was picked in cycle k - 2, where its HopID
  // was due and the lowest due but for one picked a cycle earlier, whose
  // RELEASE shows in k - 1
  task automatic check_release();
    crec_t r;
    int h;
    int pick;
    int mark;
    bit [NumHopIds-1:0] due;
    if (crec.valid) begin
      checks++;
      if (!cret.rec_valid || cret.rec != crec.rec) begin
        fail($sformatf(
             "cycle %0d: record %p on the link is not given to the buffer", cycle, crec.rec));
      end
      return;
    end
    if (!cret.rec_valid) return;
    r = cret.rec;
    checks++;
    if (r.op != CrecRelease) begin
      fail($sformatf("cycle %0d: record %p to the buffer alone", cycle, r));
      return;
    end
    h = int'(r.hopid);
    pick = int'(cycle) - 2;
    if (h == 0 || r.held != '0) fail($sformatf("cycle %0d: RELEASE %p", cycle, r));
    if (int'(r.count) != min_of(owed[h], 255)) begin
      fail($sformatf(
           "cycle %0d: RELEASE(%0d, %0d) with %0d returns waiting", cycle, h, r.count, owed[h]));
    end
    due = due_hist[pick%4];
    if (last_release == int'(cycle) - 1) due[last_release_hop] = 1'b0;
    if (!due[h]) fail($sformatf("cycle %0d: RELEASE of HopID %0d, which was not due", cycle, h));
    else if (lowest_due(due) != h) begin
      fail($sformatf(
           "cycle %0d: RELEASE of HopID %0d before HopID %0d", cycle, h, lowest_due(due)));
    end
    // Both are shown two cycles after their pick
    if (int'(cycle) - last_set_shown <= 2) begin
      fail($sformatf("cycle %0d: RELEASE picked %0d cycles after the pick of a SET", cycle,
                     int'(cycle) - last_set_shown));
    end
    if (last_release == int'(cycle) - 1 && returned_in[(cycle-3)%8]) begin
      fail($sformatf("cycle %0d: two RELEASEs in a row while an ADD was due", cycle));
    end
    mark = grant_work[h];
    if (work_count - mark < int'(ReleaseEpoch) || work_count - stop_work < int'(ReleaseEpoch)) begin
      fail($sformatf(
           "cycle %0d: RELEASE of HopID %0d %0d working cycles after its SET or SYNC, %0d after a stop",
           cycle,
           h,
           work_count - mark,
           work_count - stop_work
           ));
    end
    if (rel_state[h] == RelDue) rel_state[h] = RelIdle;
    release_cycle[h] = int'(cycle);
    release_count[h] = int'(r.count);
    releases_of[h]++;
    releases_seen++;
    if (r.count != '0) carry_due[h] = int'(r.count);
    last_release = int'(cycle);
    last_release_hop = h;
    bound_record(r);
  endtask

  // The state rules, applied at the end of each cycle in their order
  task automatic release_model(bit returned);
    bit working;
    bit clearing;
    bit epoch_end;
    bit [NumHopIds-1:0] was_due;
    int lower;
    int lower_new;
    working = state_up_drv && !state_rec_drv;
    if (!working) link_synced = 1'b0;
    clearing = (clear_cycle == int'(cycle));
    epoch_end = working && epoch_count == int'(ReleaseEpoch) - 1;
    returned_in[cycle%8] = returned;
    for (int h = 0; h < NumHopIds; h++) due_hist[cycle%4][h] = (rel_state[h] == RelDue);
    was_due = due_hist[cycle%4];
    work_count += working ? 1 : 0;
    if (!working || clearing) stop_work = work_count;
    for (int h = 1; h < NumHopIds; h++) begin
      if (grant_now[h]) begin
        grant_work_prev[h] = grant_work[h];
        grant_work[h] = work_count;
      end
      if (clearing) rel_state[h] = RelIdle;
      else if (owe_cycle[h] == int'(cycle)) rel_state[h] = RelIdle;
      else if (grant_now[h]) rel_state[h] = RelYoung;
      else if (epoch_end && rel_state[h] == RelYoung) rel_state[h] = RelOld;
      else if (epoch_end && rel_state[h] == RelOld) rel_state[h] = RelDue;
      else if (!working && rel_state[h] == RelOld) rel_state[h] = RelYoung;
      grant_now[h] = 0;
    end

    // Due time, counted on a synced working link only, since the resync
    // makes every HopID young with its SYNC
    lower = 0;
    lower_new = 0;
    for (int h = 1; h < NumHopIds; h++) begin
      if (rel_state[h] != RelDue || !working || !link_synced) begin
        due_age[h]   = 0;
        due_ahead[h] = 0;
        due_sets[h]  = 0;
      end else begin
        due_ahead[h] = (due_age[h] == 0) ? lower : due_ahead[h] + lower_new;
        due_age[h]++;
        if (due_age[h] > DueFirst + 2 * due_ahead[h] + PerSet * due_sets[h] && !due_late[h]) begin
          due_late[h] = 1;
          fail($sformatf(
               "cycle %0d: HopID %0d due for %0d cycles without a RELEASE, behind %0d due HopIDs and %0d SETs",
               cycle,
               h,
               due_age[h],
               due_ahead[h],
               due_sets[h]
               ));
        end
      end
      if (rel_state[h] == RelDue) lower++;
      if (rel_state[h] == RelDue && !was_due[h]) lower_new++;
    end
    epoch_count = (!working || clearing) ? 0 : (epoch_count + 1) % int'(ReleaseEpoch);
  endtask

  //--------------------------------------------------------------------------
  // Output monitor. The design's packets are collected whole and compared in
  // order with the model's once both exist.

  typedef struct {
    pkt_desc_t   desc;
    beat_t       beats[$];
    logic        poison;
    int unsigned sop_cycle;
  } got_t;

  got_t        got_pkt               [$];
  got_t        cur;
  bit          cur_open = 1'b0;
  int unsigned cur_last_cycle = 0;
  int unsigned packets_compared = 0;
  int unsigned poisoned_compared = 0;

  task automatic compare_packets();
    while (got_pkt.size() != 0 && expect_pkt.size() != 0) begin
      got_t g;
      expect_t x;
      g = got_pkt.pop_front();
      x = expect_pkt.pop_front();
      checks++;
      packets_compared++;
      if (x.poison) poisoned_compared++;
      if (g.desc != x.desc) begin
        fail($sformatf(
             "packet of cycle %0d: descriptor %p, expected %p", x.start_cycle, g.desc, x.desc));
      end
      if (g.sop_cycle != x.start_cycle + Latency) begin
        fail($sformatf(
             "packet of cycle %0d enqueued in cycle %0d, not after %0d cycles",
             x.start_cycle,
             g.sop_cycle,
             Latency
             ));
      end
      if (g.poison != x.poison) begin
        fail($sformatf(
             "packet of cycle %0d (Length %0d): poison %0b, expected %0b",
             x.start_cycle,
             x.desc.len,
             g.poison,
             x.poison
             ));
      end
      if (g.beats.size() != x.beats.size()) begin
        fail($sformatf(
             "packet of cycle %0d (Length %0d): %0d beats, expected %0d",
             x.start_cycle,
             x.desc.len,
             g.beats.size(),
             x.beats.size()
             ));
      end else begin
        for (int i = 0; i < g.beats.size(); i++) begin
          if (g.beats[i] != x.beats[i]) begin
            fail($sformatf(
                 "packet of cycle %0d (Length %0d) beat %0d: %h, expected %h",
                 x.start_cycle,
                 x.desc.len,
                 i,
                 g.beats[i],
                 x.beats[i]
                 ));
          end
        end
      end
    end
  endtask

  task automatic check_enq();
    if (!enq.valid) return;
    checks++;
    if (enq.sop) begin
      if (cur_open) fail($sformatf("cycle %0d: sop inside a packet", cycle));
      cur.desc = enq.desc;
      cur.beats.delete();
      cur.sop_cycle = cycle;
      cur_open = 1'b1;
      if (enq.desc.in_hopid != '0) begin
        path_entry_t e;
        e = paths[enq.desc.in_hopid];
        // A packet the buffer drops is not enqueued, so it leaves the
        // packets count of its set.
        if (drop_rate != 0 && $urandom_range(0, 99) < drop_rate) begin
          drop_queue.push_back(enq.desc.in_hopid);
          drop_cycle.push_back(cycle);
          if (e.dw1.ce && e.dw1.counter_id < CntSets) want_set_packets[e.dw1.counter_id]--;
        end else begin
          occ[enq.desc.in_hopid]++;
        end
      end
    end else if (!cur_open) begin
      fail($sformatf("cycle %0d: beat outside a packet", cycle));
      return;
    end else if (cur_last_cycle != cycle - 1) begin
      fail($sformatf("cycle %0d: gap inside a packet", cycle));
    end
    cur_last_cycle = cycle;
    cur.beats.push_back(enq.data);
    if (!enq.eop && enq.poison) fail($sformatf("cycle %0d: poison without eop", cycle));
    if (enq.eop) begin
      cur.poison = enq.poison;
      got_pkt.push_back(cur);
      cur_open = 1'b0;
    end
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
      if (in_resync && state_up_drv && !state_rec_drv) begin
        fail($sformatf("cycle %0d: gap in the resync records", cycle));
      end
      return;
    end
    r = crec.rec;
    checks++;
    if (!link_up_prev) fail($sformatf("cycle %0d: credit record while the link is down", cycle));
    if (r.op == CrecSet) begin
      last_set_shown = int'(cycle);
      sets_shown++;
      for (int h = 1; h < NumHopIds; h++) if (due_age[h] != 0) due_sets[h]++;
    end
    if (r.op == CrecSet || r.op == CrecSync) begin
      grant_now[r.hopid]   = 1;
      grant_cycle[r.hopid] = int'(cycle);
      grant_sets[r.hopid]  = sets_shown;
    end
    case (r.op)
      CrecSharedSet: begin
        if (r.count != PoolCells) fail($sformatf("SHARED_SET of %0d", r.count));
        in_resync   = 1'b1;
        resync_next = 1;
      end
      CrecSync: begin
        int read;
        int target;
        int want;
        if (!in_resync) fail("SYNC outside a resync");
        if (r.hopid != hopid_t'(resync_next))
          fail($sformatf("SYNC of HopID %0d, expected %0d", r.hopid, resync_next));
        // read two cycles before it is presented, and never above the grant
        read   = int'(cycle) - 2;
        target = target_at(r.hopid, read);
        want   = min_of(target, grant_tb[r.hopid]);
        if (int'(r.count) != want) begin
          fail($sformatf(
               "SYNC of HopID %0d grants %0d, expected %0d (target %0d, granted %0d)",
               r.hopid,
               r.count,
               want,
               target,
               grant_tb[r.hopid]
               ));
        end
        if (r.held != held_sent[r.hopid])
          fail($sformatf(
               "SYNC of HopID %0d holds %0d, buffer said %0d", r.hopid, r.held, held_sent[r.hopid]
               ));
        if (int'(r.count) == target && owe_cycle[r.hopid] < read) set_due[r.hopid] = 0;
        bound_record(r);
        resync_next++;
      end
      CrecSyncDone: begin
        if (!in_resync || resync_next != NumHopIds) fail("SYNC_DONE before every SYNC");
        in_resync = 1'b0;
        link_synced = 1'b1;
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
        // The RELEASE left its count in the counter, so the next ADD has it
        if (carry_due[r.hopid] != 0) begin
          checks++;
          if (int'(r.count) < carry_due[r.hopid]) begin
            fail($sformatf(
                 "cycle %0d: ADD(%0d, %0d) after a RELEASE that carried %0d",
                 cycle,
                 r.hopid,
                 r.count,
                 carry_due[r.hopid]
                 ));
          end
          carry_due[r.hopid] = 0;
          releases_carried++;
        end
        if (int'(cycle) - last_raise < RaiseGap) wait_records++;
        bound_record(r);
      end
      CrecSet: begin
        // picked two cycles before it is presented, with the room of the
        // cycle before the pick
        int pick;
        int target;
        int grant;
        int want;
        pick   = int'(cycle) - 2;
        target = target_at(r.hopid, pick);
        grant  = grant_tb[r.hopid];
        if (in_resync) fail("SET during a resync");
        if (!set_due[r.hopid]) fail($sformatf("SET of HopID %0d that was not owed", r.hopid));
        if (flush_hist[1]) fail("SET picked while the buffer was flushing");
        if (pick inside {event_cycles})
          fail($sformatf("cycle %0d: SET picked in the cycle of a path change event", cycle));
        if (int'(cycle) == last_set + 1)
          fail($sformatf("cycle %0d: SET right behind a SET", cycle));
        last_set = int'(cycle);
        if (target <= grant) begin
          want = target;
          if (int'(cycle) - last_raise < RaiseGap) wait_records++;
        end else if (fresh_tb[r.hopid] && owe_cycle[r.hopid] < pick &&
                     (room_at(pick - 1) == 0 || int'(cycle) - last_raise < RaiseGap ||
                      last_raise_pick == pick - 2)) begin
          // The first SET after an event goes out without room and keeps
          // the grant, which releases the bound the event held. A raise in
          // the stage after the pick also keeps the room from the next one.
          want = grant;
          keep_sets++;
          last_raise_pick = pick;
        end else begin
          int room;
          last_raise_pick = pick;
          room = room_at(pick - 1);
          if (room == 0)
            fail($sformatf("cycle %0d: raise SET of HopID %0d with no room", cycle, r.hopid));
          if (int'(cycle) - last_raise < RaiseGap) begin
            fail($sformatf(
                 "cycle %0d: raise SET of HopID %0d %0d cycles after the last",
                 cycle,
                 r.hopid,
                 int'(cycle) - last_raise
                 ));
          end
          want = min_of(target, grant + room);
          last_raise = int'(cycle);
          raises_seen++;
          if (want < target) short_sets++;
        end
        if (int'(r.count) != want) begin
          fail($sformatf(
               "cycle %0d: SET(%0d, %0d), expected %0d (target %0d, granted %0d)",
               cycle,
               r.hopid,
               r.count,
               want,
               target,
               grant
               ));
        end
        if (int'(r.count) == target && owe_cycle[r.hopid] < pick) set_due[r.hopid] = 0;
        if (owe_cycle[r.hopid] < pick) fresh_tb[r.hopid] = 0;
        if (r.count == '0) zero_sets++;
        sets_of[r.hopid]++;
        if ($test$plusargs("trace_sets")) $display("cycle %0d: SET(%0d, %0d)", cycle, r.hopid, r.count);
        sets_seen++;
        bound_record(r);
      end
      CrecRelease: begin
        fail($sformatf("cycle %0d: RELEASE(%0d, %0d) on the link", cycle, r.hopid, r.count));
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
      carry_due[cret.occ_hopid] = 0;
    end
  endtask

  // Returns the buffer sends: dequeues, flushes and overflow drops
  task automatic drive_returns();
    cret.deq_valid   = 1'b0;
    cret.flush_valid = 1'b0;
    cret.drop_valid  = 1'b0;
    // The buffer reports a drop in the cycle after the first beat.
    if (drop_queue.size() != 0 && drop_cycle[0] < cycle) begin
      cret.drop_valid = 1'b1;
      cret.drop_hopid = drop_queue.pop_front();
      void'(drop_cycle.pop_front());
      owed[cret.drop_hopid]++;
    end
    if (return_count != 0 && occ[return_hop] > 0) begin
      cret.deq_valid = 1'b1;
      cret.deq_hopid = return_hop;
      occ[return_hop]--;
      owed[return_hop]++;
      return_count--;
      return;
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

  //--------------------------------------------------------------------------
  // One cycle: check what the last edge produced, then drive the next inputs

  logic [1:0] up_hist = '0;
  logic [1:0] rec_hist = '0;

  task automatic step();
    logic due;
    logic [7:0] value;
    beat_item_t item;
    bit returned;
    @(negedge clk);
    cycle++;
    // The receiver acts on the clear a cycle after it is driven
    if (clear) clear_cycle = int'(cycle);
    check_enq();
    compare_packets();
    check_counters();
    check_crec();
    check_release();
    drive_room();
    link_up_prev = state_up_drv;
    flush_hist = {flush_hist[2:0], flush_busy_drv};

    // Occupancy answer for the request seen last cycle
    cret.occ_count = occ_answer_due ? occ_answer : 8'hxx;
    answer_occ(due, value);
    drive_returns();
    occ_answer_due = due;
    occ_answer = value;
    returned = cret.deq_valid || cret.flush_valid || cret.drop_valid;
    while (own_due_cycle.size() != 0 && own_due_cycle[0] == cycle) begin
      returned = 1;
      owed[own_due_hopid[0]]++;
      void'(own_due_cycle.pop_front());
      void'(own_due_hopid.pop_front());
    end

    pathev.valid = 1'b0;
    clear = 1'b0;

    if (lane_queue.size() != 0) item = lane_queue.pop_front();
    else item = idle_item();
    lane.valid = item.valid;
    lane.sop = item.sop;
    lane.sop_dw = item.sop_dw;
    lane.eop = item.eop;
    lane.eop_dw = item.eop_dw;
    lane.data = item.data;

    link_up_drv = !(link_hold_down || item.down);
    link_rec_drv = link_hold_rec || item.recovery;
    item.down = !link_up_drv;
    item.recovery = link_rec_drv;
    model_cycle(item);

    // The link unit's state and pulses, a cycle after the change
    state_up_drv = pin_lead ? up_hist[0] : link_up_drv;
    state_rec_drv = pin_lead ? rec_hist[0] : link_rec_drv;
    went_down_drv = up_hist[1] && !up_hist[0];
    came_up_drv = !up_hist[1] && up_hist[0];
    resync_drv = up_hist[0] && rec_hist[1] && !rec_hist[0];
    up_hist = {up_hist[0], link_up_drv};
    rec_hist = {rec_hist[0], link_rec_drv};
    if (went_down_drv) begin
      for (int h = 0; h < NumHopIds; h++) begin
        owed[h] = 0;
        carry_due[h] = 0;
      end
      in_resync = 1'b0;
    end
    if (!state_up_drv || state_rec_drv) in_resync = 1'b0;
    release_model(returned);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    pk_close();
    while (lane_queue.size() != 0) step();
    run(12);
    last_good_start = -1000;
    pk_cut_next = 0;
  endtask

  // Path changes go out as events, as the path table sends them
  task automatic set_path(hopid_t h, path_entry_t e);
    path_entry_t old_e;
    bit changed;
    bit setup;
    bit removal;
    old_e = paths[h];
    paths[h] = e;
    step();
    if (old_e != e && (old_e.dw1.valid || e.dw1.valid)) begin
      pathev.valid = 1'b1;
      pathev.hopid = h;
      pathev.old_entry = old_e;
      pathev.new_entry = e;
      changed = old_e.dw0.out_adapter != e.dw0.out_adapter ||
          old_e.dw0.out_hopid != e.dw0.out_hopid || old_e.dw0.credits != e.dw0.credits;
      setup = e.dw1.valid && (!old_e.dw1.valid || changed);
      removal = old_e.dw1.valid && (!e.dw1.valid || changed);
      // The receiver acts on the event in the next cycle, and its target
      // follows a cycle later
      if (setup || removal) begin
        set_due[h]   = 1;
        fresh_tb[h]  = 1;
        owe_cycle[h] = int'(cycle) + 1;
        if (bound_tb[h] < grant_tb[h]) bound_tb[h] = grant_tb[h];
        bound_held[h] = 1;
      end
      target_cycle[h].push_back(int'(cycle) + 2);
      target_value[h].push_back(target_of(e));
      event_cycles.push_back(int'(cycle) + 1);
      if (event_cycles.size() > 16) void'(event_cycles.pop_front());
    end
  endtask

  function automatic path_entry_t random_path(bit valid);
    path_entry_t e;
    e = {$urandom, $urandom};
    e.dw1.valid = valid;
    // The CM keeps the allocations of a lane within its 92 dedicated cells,
    // mostly. Ten paths of up to 15 cells go past that now and then.
    e.dw0.credits = {3'b000, e.dw0.credits[3:0]};
    e.dw0.out_adapter = adp_field_t'($urandom_range(0, 7));
    e.dw1.counter_id = 11'($urandom_range(0, 10));
    return e;
  endfunction

  // Link events from the test itself
  task automatic link_comes_up();
    link_hold_down = 1'b0;
    link_hold_rec  = 1'b0;
    run(142);
    if (in_resync) fail("resync did not finish in 140 cycles");
  endtask

  task automatic link_goes_down();
    link_hold_down = 1'b1;
    run(2);
  endtask

  task automatic recovery(int unsigned cycles);
    link_hold_rec = 1'b1;
    run(cycles);
    link_hold_rec = 1'b0;
    run(142);
  endtask

  //--------------------------------------------------------------------------
  // Stimulus helpers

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
        0, 7
    ))
      0: return 256;
      1: return $urandom_range(1, 4);
      2: return $urandom_range(25, 40);
      3: return $urandom_range(60, 72);
      default: return $urandom_range(1, 256);
    endcase
  endfunction

  function automatic hopid_t pick_hop();
    if ($urandom_range(0, 7) == 0) return '0;
    return hopid_t'(hop_pool[$urandom_range(0, hop_pool.size()-1)]);
  endfunction

  function automatic hopid_t pick_valid_hop();
    for (int tries = 0; tries < 64; tries++) begin
      hopid_t h;
      h = hopid_t'(hop_pool[$urandom_range(0, hop_pool.size()-1)]);
      if (paths[h].dw1.valid) return h;
    end
    return '0;
  endfunction

  // A framing fault on a frame, or none
  task automatic spoil_frame(ref frame_t f, input int unsigned kind);
    case (kind)
      0: begin
        int unsigned cut;
        cut = $urandom_range(1, f.dws.size() - 1);
        repeat (cut) void'(f.dws.pop_back());
      end
      1: repeat ($urandom_range(1, 20)) f.dws.push_back($urandom);
      2: f.ending = EndGap;
      3: f.ending = EndSop;
      default: ;
    endcase
  endtask

  //--------------------------------------------------------------------------
  // Tests

  // Every start DW with every Length, packed as tightly as spacing allows
  task automatic test_lengths();
    setup_paths(4, 0);
    for (int dw = 0; dw < 8; dw++) begin
      for (int len = 1; len <= 256; len++) begin
        frame_t f;
        f = new_frame(pick_valid_hop(), len);
        f.start_dw = dw;
        send(f);
      end
    end
    for (int i = 0; i < 64; i++) begin
      frame_t f;
      f = new_frame(pick_hop(), 256);
      if (i % 2 == 1) f.start_dw = $urandom_range(0, 7);
      send(f);
      send(new_frame(pick_hop(), 4));
    end
    for (int len = 1; len <= 256; len++) send(new_frame(pick_hop(), len));
    drain();
    checks++;
    for (int dw = 0; dw < 8; dw++) begin
      if (!start_dw_seen[dw] || !end_dw_seen[dw])
        fail($sformatf("DW %0d never started or ended a packet", dw));
    end
    if (want_err[ErrRxOverrun] != 0) fail("spacing by the rule still gave overruns");
  endtask

  // Every single-bit error over the header, Length bits included
  task automatic test_hec_single();
    setup_paths(6, 2);
    for (int rep = 0; rep < 6; rep++) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        frame_t f;
        f = new_frame(pick_hop(), random_len());
        flip_header(f, bit_index, -1);
        if ($urandom_range(0, 1) == 0) f.start_dw = $urandom_range(0, 7);
        send(f);
        if ($urandom_range(0, 3) == 0) queue_idle($urandom_range(1, 3));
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
        send(f);
      end
      drain();
    end

    // A corrected Length bit sets the spacing window: the next start comes
    // right at the end of the true window
    for (int bit_index = 8; bit_index < 16; bit_index++) begin
      frame_t f;
      f = new_frame(pick_valid_hop(), $urandom_range(37, 256));
      flip_header(f, bit_index, -1);
      f.start_dw = $urandom_range(0, 7);
      send(f);
      send(new_frame(pick_valid_hop(), random_len()));
    end
    drain();
    checks++;
    if (want_err[ErrRxOverrun] != 0) fail("a corrected Length broke the spacing window");
  endtask

  // Every two-bit error is dropped, counted and requests Link Recovery
  task automatic test_hec_double();
    setup_paths(6, 0);
    for (int a = 0; a < 32; a++) begin
      for (int b = a + 1; b < 32; b++) begin
        frame_t f;
        f = new_frame(pick_hop(), $urandom_range(1, 40));
        flip_header(f, a, b);
        if ($urandom_range(0, 1) == 0) f.start_dw = $urandom_range(0, 7);
        send(f);
      end
    end
    // Good packets after all that still flow
    for (int i = 0; i < 20; i++) send(new_frame(pick_hop(), random_len()));
    drain();
  endtask

  // Early and late ends, gaps, a start inside a packet, stray beats, and a
  // start beat whose end belongs to no packet
  task automatic test_framing();
    setup_paths(5, 1);
    for (int i = 0; i < 500; i++) begin
      frame_t f;
      f = new_frame(pick_hop(), random_len());
      if ($urandom_range(0, 1) == 0) f.start_dw = $urandom_range(0, 7);
      spoil_frame(f, $urandom_range(0, 5));
      send(f);
      case ($urandom_range(
          0, 9
      ))
        0: queue_idle($urandom_range(1, 2));
        1: begin
          // stray beats outside a packet
          beat_item_t stray;
          pk_close();
          push_item(idle_item());
          repeat ($urandom_range(
              1, 3
          )) begin
            stray = idle_item();
            stray.valid = 1'b1;
            stray.eop = 1'($urandom);
            push_item(stray);
          end
          push_item(idle_item());
        end
        2: begin
          // a start whose beat also carries an end for no packet
          frame_t g;
          longint unsigned start_number;
          longint unsigned end_number;
          pk_close();
          g = new_frame(pick_hop(), $urandom_range(30, 256));
          g.start_dw = $urandom_range(1, 7);
          queue_frame(g, start_number, end_number);
          pk_close();
          lane_queue[queue_slot(start_number)].eop = 1'b1;
          lane_queue[queue_slot(start_number)].eop_dw = dwidx_t'($urandom_range(0, g.start_dw - 1));
        end
        default: ;
      endcase
    end
    drain();
    checks++;
    if (want_err[ErrFraming] < 100) fail("framing test produced few framing errors");
  endtask

  // Link drops and Recovery in mid-packet, with the next start in the beat
  // that would have held the end
  task automatic test_link_drop();
    setup_paths(5, 0);
    returns_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      frame_t f;
      frame_t g;
      longint unsigned f_start;
      longint unsigned f_end;
      longint unsigned g_start;
      longint unsigned g_end;
      longint unsigned cut_at;
      for (int i = 0; i < 8; i++) send(new_frame(pick_hop(), random_len()));
      f = new_frame(pick_valid_hop(), $urandom_range(40, 256));
      f.start_dw = $urandom_range(0, 7);
      queue_frame(f, f_start, f_end);
      g = new_frame(pick_valid_hop(), random_len());
      g.overrun = (round % 3 == 0);
      queue_frame(g, g_start, g_end);
      pk_close();
      if (round % 2 == 0) cut_at = f_end;
      else cut_at = $urandom_range(int'(f_start) + 1, int'(f_end));
      cut_link(cut_at, g_end + 3 - cut_at, round % 4 == 3);
      drain();
      run(150);
    end
    returns_on = 1'b0;
    drain();
  endtask

  // Starts and beats at the edges of the link state, by the pins: a start in
  // the first cycle of link up or after Recovery is taken, and a one-beat
  // start or a middle beat in the first cycle of link down or Recovery is not
  task automatic test_link_edge();
    setup_paths(5, 0);
    returns_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      frame_t f;
      longint unsigned f_start;
      longint unsigned f_end;
      longint unsigned first;
      int unsigned stop_cycles;
      bit rec;
      rec = (round % 2 == 1);
      stop_cycles = $urandom_range(1, 4);

      // first cycle back, on HopID 0 as before a resync, or on a path
      for (int i = 0; i < 4; i++) send(new_frame(pick_hop(), random_len()));
      drain();
      first = queued_total;
      cut_link(first, stop_cycles, rec);
      f = new_frame((round % 4 < 2) ? '0 : pick_valid_hop(), random_len());
      f.start_dw = $urandom_range(0, 7);
      f.overrun = 1;
      queue_frame(f, f_start, f_end);
      pk_close();
      checks++;
      if (f_start != first + stop_cycles) fail("start not laid in the first cycle back");
      drain();
      run(150);

      // a one-beat start in the first stopped cycle
      f = new_frame(pick_hop(), $urandom_range(1, 28));
      f.start_dw = 0;
      queue_frame(f, f_start, f_end);
      pk_close();
      cut_link(f_start, stop_cycles, rec);
      drain();
      run(150);

      // a long packet whose middle beat falls in the first stopped cycle
      f = new_frame(pick_valid_hop(), $urandom_range(100, 256));
      f.start_dw = $urandom_range(0, 7);
      queue_frame(f, f_start, f_end);
      pk_close();
      cut_link($urandom_range(int'(f_start) + 1, int'(f_end)), stop_cycles, rec);
      drain();
      run(150);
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
      for (int i = 0; i < 12; i++) send(new_frame(pick_hop(), random_len()));
      drain();
      returns_on  = 1'b1;
      wait_cycles = 0;
      if (round % 2 == 0) begin
        while (!(crec.valid && crec.rec.op == CrecAdd) && wait_cycles < 200) begin
          step();
          wait_cycles++;
        end
      end else begin
        link_hold_rec = 1'b1;
        run(4);
        link_hold_rec = 1'b0;
        run($urandom_range(4, 100));
      end
      if (crec.valid) drops_behind_record++;
      if (round % 4 < 2) begin
        link_goes_down();
        run($urandom_range(3, 10));
        link_comes_up();
      end else begin
        recovery($urandom_range(3, 10));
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
      frame_t f;
      f = new_frame(pick_hop(), random_len());
      f.overrun = ($urandom_range(0, 9) == 0);
      send(f);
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
      for (int i = 0; i < 20; i++) send(new_frame(pick_hop(), random_len()));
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
    for (int i = 0; i < 60; i++) send(new_frame(pick_hop(), random_len()));
    drain();
    link_hold_rec = 1'b1;
    run(5);
    link_hold_rec = 1'b0;
    returns_on = 1'b1;
    run(142);
    while (1) begin
      int unsigned left;
      left = 0;
      for (int h = 0; h < NumHopIds; h++) left += occ[h];
      if (left == 0) break;
      step();
    end
    returns_on = 1'b0;
  endtask

  // Starts inside the spacing window: repeated on one path, on HopID 0,
  // behind a header the HEC drops, and from the window an overrun opens
  task automatic test_overrun();
    hopid_t h;
    setup_paths(6, 1);
    returns_on = 1'b1;
    h = pick_valid_hop();
    // 11 DWs open a window of two cycles but end in the second beat, so each
    // start lands in the window of the one before
    for (int i = 0; i < 200; i++) begin
      frame_t f;
      f = new_frame(h, $urandom_range(37, 40));
      f.overrun = 1;
      send(f);
    end
    for (int i = 0; i < 40; i++) begin
      frame_t f;
      frame_t g;
      f = new_frame(pick_hop(), $urandom_range(69, 256));
      f.start_dw = $urandom_range(0, 7);
      if (i % 4 == 3) repeat (f.dws.size() - 20) void'(f.dws.pop_back());
      send(f);
      case (i % 4)
        0: begin
          g = new_frame('0, $urandom_range(1, 12));
          g.overrun = 1;
          send(g);
        end
        1: begin
          // a dropped header opens no window, so the start behind it is
          // still judged against the long packet
          g = new_frame(pick_valid_hop(), $urandom_range(1, 8));
          flip_header(g, 3, 20);
          g.overrun = 1;
          send(g);
          g = new_frame(pick_valid_hop(), $urandom_range(1, 8));
          g.overrun = 1;
          send(g);
        end
        2: begin
          // an overrun opens its own window, which the next start also breaks
          g = new_frame(pick_valid_hop(), $urandom_range(37, 40));
          g.overrun = 1;
          send(g);
          g = new_frame(pick_valid_hop(), $urandom_range(1, 8));
          g.overrun = 1;
          send(g);
        end
        default: begin
          // the long packet ends early; a start inside its window but past
          // the window of the overrun behind it is accepted
          g = new_frame(pick_valid_hop(), $urandom_range(1, 4));
          g.overrun = 1;
          send(g);
          g = new_frame(pick_valid_hop(), $urandom_range(1, 4));
          g.overrun = 1;
          g.start_dw = $urandom_range(0, 7);
          send(g);
        end
      endcase
      if ($urandom_range(0, 2) == 0) queue_idle($urandom_range(1, 3));
    end
    // traffic on the path still flows and every credit comes back
    for (int i = 0; i < 40; i++) send(new_frame(h, random_len()));
    drain();
    while (1) begin
      int unsigned left;
      left = 0;
      for (int k = 0; k < NumHopIds; k++) left += occ[k];
      if (left == 0) break;
      step();
    end
    run(300);
    returns_on = 1'b0;
    checks++;
    if (want_err[ErrRxOverrun] < 100) fail($sformatf("only %0d overruns", want_err[ErrRxOverrun]));
  endtask

  // Everything the model expected before a clear is gone with it
  task automatic forget_before_clear();
    expect_pkt.delete();
    got_pkt.delete();
    cur_open = 1'b0;
    m_open = 0;
    m_last_good = -1000;
    own_due_cycle.delete();
    own_due_hopid.delete();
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
      fresh_tb[h] = 0;
      paths[h] = '0;
      grant_tb[h] = 0;
      bound_tb[h] = 0;
      bound_held[h] = 0;
      owe_cycle[h] = 0;
      carry_due[h] = 0;
      target_cycle[h].delete();
      target_value[h].delete();
    end
    drop_queue.delete();
    return_count = 0;
    drop_cycle.delete();
  endtask

  // Upstream loss in the middle of a packet: everything in flight is gone,
  // the rest of the cut packet arrives as stray beats, and the paths and
  // return counters start from nothing.
  task automatic test_clear();
    setup_paths(6, 2);
    returns_on = 1'b1;
    for (int round = 0; round < 8; round++) begin
      frame_t f;
      longint unsigned f_start;
      longint unsigned f_end;
      for (int i = 0; i < 8; i++) send(new_frame(pick_hop(), random_len()));
      f = new_frame(pick_hop(), $urandom_range(253, 256));
      f.start_dw = $urandom_range(0, 3);
      queue_frame(f, f_start, f_end);
      pk_close();
      while (queued_total - lane_queue.size() < f_start + longint'($urandom_range(1, 7))) step();
      // The ingress registers the clear and acts on it in the next cycle,
      // so its outputs in that cycle still follow the traffic before it
      clear = 1'b1;
      step();
      forget_before_clear();
      drain();
      // Stray beats only, nothing enqueued
      for (int i = 0; i < 10; i++) send(new_frame(pick_hop(), random_len()));
      drain();
      setup_paths(6, 2);
    end
    for (int i = 0; i < 40; i++) send(new_frame(pick_hop(), random_len()));
    drain();
    returns_on = 1'b0;
  endtask

  // A one-beat packet whose start arrives in the cycle the ingress acts on
  // its registered clear is lost with the clear, so nothing of it is
  // enqueued or counted
  task automatic test_clear_start();
    setup_paths(6, 2);
    returns_on = 1'b1;
    for (int round = 0; round < 8; round++) begin
      frame_t g;
      longint unsigned g_start;
      longint unsigned g_end;
      for (int i = 0; i < 8; i++) send(new_frame(pick_hop(), random_len()));
      g = new_frame(pick_hop(), $urandom_range(1, 28));
      g.start_dw = 0;
      queue_frame(g, g_start, g_end);
      pk_close();
      while (queued_total - lane_queue.size() < g_start) step();
      clear = 1'b1;
      step();
      forget_before_clear();
      drain();
      setup_paths(6, 2);
    end
    for (int i = 0; i < 40; i++) send(new_frame(pick_hop(), random_len()));
    drain();
    returns_on = 1'b0;
  endtask

  // Everything at once, with random idle under the spacing rule and random
  // path changes between bursts
  task automatic test_random();
    setup_paths(10, 3);
    returns_on = 1'b1;
    drop_rate  = 5;
    for (int burst = 0; burst < 20; burst++) begin
      for (int i = 0; i < 60; i++) begin
        frame_t f;
        f = new_frame(pick_hop(), random_len());
        if ($urandom_range(0, 2) == 0) f.start_dw = $urandom_range(0, 7);
        case ($urandom_range(
            0, 19
        ))
          0: flip_header(f, $urandom_range(0, 31), -1);
          1: begin
            int unsigned a;
            a = $urandom_range(0, 30);
            flip_header(f, a, $urandom_range(a + 1, 31));
          end
          2, 3, 4: spoil_frame(f, $urandom_range(0, 3));
          5: f.overrun = 1;
          6: f.idle_before = $urandom_range(1, 3);
          default: ;
        endcase
        send(f);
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

  //--------------------------------------------------------------------------
  // Grants within the room. Each record is checked against the grant model
  // as it comes, and the tests below add the grants the specification's
  // examples end with.

  function automatic path_entry_t path_with(int unsigned credits);
    path_entry_t e;
    e = random_path(1);
    e.dw0.credits = 7'(credits);
    return e;
  endfunction

  function automatic path_entry_t removed(hopid_t h);
    path_entry_t e;
    e = paths[h];
    e.dw1.valid = 1'b0;
    return e;
  endfunction

  // Cells of one path leave the store one by one, gap cycles apart
  task automatic return_cells(hopid_t h, int unsigned cells, int unsigned gap);
    repeat (cells) begin
      return_hop   = h;
      return_count = 1;
      run(gap);
    end
  endtask

  task automatic fill(hopid_t h, int unsigned packets);
    for (int i = 0; i < packets; i++) send(new_frame(h, random_len()));
    drain();
  endtask

  task automatic expect_grant(hopid_t h, int want, string where);
    checks++;
    if (grant_tb[h] != want) begin
      fail($sformatf("%s: HopID %0d granted %0d, expected %0d", where, h, grant_tb[h], want));
    end
  endtask

  task automatic expect_owed(hopid_t h, bit want, string where);
    checks++;
    if (set_due[h] != want) begin
      fail($sformatf("%s: SET of HopID %0d %s", where, h, want ? "not owed" : "still owed"));
    end
  endtask

  // The example of the specification: HopIDs 11 and 10 fill the store, 10 is
  // cut to 1 while it holds 8 cells, and the raise of a new HopID 12 goes out
  // a cell at a time as those cells come home. Then removing 11 gives its
  // cells back at once, and a cut that the partner leaves unused keeps its
  // cells until they are returned.
  task automatic test_room_parts();
    returns_on = 1'b0;
    set_path(7'd11, path_with(84));
    set_path(7'd10, path_with(8));
    run(40);
    expect_grant(7'd11, 84, "store filled");
    expect_grant(7'd10, 8, "store filled");
    fill(7'd10, 8);
    set_path(7'd10, path_with(1));
    run(40);
    expect_grant(7'd10, 1, "cut");
    set_path(7'd12, path_with(7));
    run(60);
    expect_grant(7'd12, 0, "no room");
    expect_owed(7'd12, 1, "no room");
    return_cells(7'd10, 7, 30);
    run(30);
    expect_grant(7'd12, 7, "cells home");
    expect_owed(7'd12, 0, "cells home");
    checks++;
    if (sets_of[12] != 8)
      fail($sformatf("HopID 12 took %0d SETs, not one keeping the grant and one per cell", sets_of[12]));

    set_path(7'd13, path_with(50));
    run(60);
    expect_grant(7'd13, 0, "no room again");
    set_path(7'd11, removed(7'd11));
    run(60);
    expect_grant(7'd11, 0, "removal");
    expect_grant(7'd13, 50, "removal");

    // 92 - 1 - 7 - 50 = 34 of 60 now, the rest once 13's cut comes home
    set_path(7'd14, path_with(60));
    run(60);
    expect_grant(7'd14, 34, "part of a raise");
    expect_owed(7'd14, 1, "part of a raise");
    set_path(7'd13, path_with(10));
    run(40);
    fill(7'd13, 20);
    run(60);
    expect_grant(7'd14, 34, "unused cut");
    return_cells(7'd13, 20, 1);
    run(80);
    expect_grant(7'd14, 54, "cut came home");
    expect_owed(7'd14, 1, "cut came home");
  endtask

  // A path set up again while its old cell is still held, with the store
  // committed in full. The setup holds the bound at the held cell, which is
  // the room the raise needs, and only a SET releases it. The first SET
  // keeps the grant, the cell comes home, and the raise follows.
  task automatic test_keep_set();
    returns_on = 1'b0;
    set_path(7'd11, path_with(91));
    set_path(7'd12, path_with(1));
    run(40);
    expect_grant(7'd11, 91, "store committed");
    expect_grant(7'd12, 1, "store committed");
    fill(7'd12, 1);
    set_path(7'd12, removed(7'd12));
    run(40);
    expect_grant(7'd12, 0, "removal");
    set_path(7'd12, path_with(1));
    run(60);
    expect_grant(7'd12, 0, "old cell held");
    checks++;
    if (sets_of[12] != 4)
      fail($sformatf("HopID 12 took %0d SETs before its cell came home, expected 4", sets_of[12]));
    return_cells(7'd12, 1, 1);
    run(40);
    expect_grant(7'd12, 1, "cell home");
    expect_owed(7'd12, 0, "cell home");
  endtask

  // Raises that meet: each waits until the room shows the one before, while
  // a cut and the returns go on. Then two raises share what room is left.
  task automatic test_raise_wait();
    int room;
    returns_on = 1'b0;
    set_path(7'd30, path_with(20));
    run(40);
    fill(7'd30, 10);
    set_path(7'd20, path_with(10));
    set_path(7'd21, path_with(10));
    set_path(7'd22, path_with(10));
    set_path(7'd30, path_with(5));
    returns_on = 1'b1;
    run(100);
    for (int h = 20; h <= 22; h++) expect_grant(hopid_t'(h), 10, "raises in turn");
    expect_grant(7'd30, 5, "cut between raises");
    checks++;
    if (wait_records == 0) fail("no record went out while a raise waited for the room");
    while (occ[30] != 0) step();
    run(40);

    room = StoreCells - committed();
    set_path(7'd24, path_with(40));
    set_path(7'd25, path_with(40));
    run(100);
    checks++;
    if (grant_tb[24] + grant_tb[25] != min_of(80, room)) begin
      fail($sformatf(
           "HopIDs 24 and 25 granted %0d and %0d with %0d room", grant_tb[24], grant_tb[25], room));
    end
    checks++;
    if (short_sets == 0) fail("no raise was cut short by the room");
    returns_on = 1'b0;
  endtask

  // SET(h, 0) answers a removal once the flush has finished. A path set up
  // again before it goes out gets one SET of the new allocation, and removing
  // a path whose raise still waits settles it.
  task automatic test_remove_set();
    returns_on = 1'b0;
    set_path(7'd50, path_with(6));
    run(40);
    expect_grant(7'd50, 6, "setup");
    fill(7'd50, 6);
    set_path(7'd50, removed(7'd50));
    flush_busy_drv = 1'b1;
    returns_on = 1'b1;
    run(20);
    expect_owed(7'd50, 1, "flushing");
    flush_busy_drv = 1'b0;
    run(60);
    expect_grant(7'd50, 0, "removal");
    expect_owed(7'd50, 0, "removal");
    checks++;
    if (zero_sets != 1) fail($sformatf("%0d SETs of zero after one removal", zero_sets));

    set_path(7'd51, path_with(4));
    run(40);
    set_path(7'd51, removed(7'd51));
    flush_busy_drv = 1'b1;
    run(3);
    set_path(7'd51, path_with(9));
    run(10);
    flush_busy_drv = 1'b0;
    run(60);
    expect_grant(7'd51, 9, "set up again");
    checks++;
    if (sets_of[51] != 2) fail($sformatf("HopID 51 took %0d SETs, expected 2", sets_of[51]));

    set_path(7'd52, path_with(80));
    run(40);
    set_path(7'd53, path_with(20));
    run(40);
    expect_grant(7'd53, 92 - 9 - 80, "part of a raise");
    set_path(7'd53, removed(7'd53));
    run(40);
    set_path(7'd52, removed(7'd52));
    run(40);
    expect_grant(7'd52, 0, "removal");
    expect_grant(7'd53, 0, "removal of a waiting raise");
    expect_owed(7'd53, 0, "removal of a waiting raise");
    returns_on = 1'b0;
  endtask

  // A SYNC carries the lower of target and grant. A cut made while the link
  // is down goes out in the SYNC, and a raise cut short by the room stays
  // owed and goes on after SYNC_DONE as the cells of the cut come home.
  task automatic test_sync_grant(bit by_recovery);
    returns_on = 1'b0;
    set_path(7'd40, path_with(60));
    run(40);
    set_path(7'd41, path_with(40));
    run(40);
    expect_grant(7'd41, 32, "part of a raise");
    fill(7'd40, 20);
    if (by_recovery) link_hold_rec = 1'b1;
    else link_hold_down = 1'b1;
    run(4);
    set_path(7'd40, path_with(30));
    run(10);
    if (by_recovery) recovery(0);
    else link_comes_up();
    expect_grant(7'd40, 30, "SYNC");
    expect_owed(7'd40, 0, "SYNC");
    expect_grant(7'd41, 32, "SYNC");
    expect_owed(7'd41, 1, "SYNC");
    return_cells(7'd40, 20, 20);
    run(40);
    expect_grant(7'd41, 40, "after SYNC_DONE");
    expect_owed(7'd41, 0, "after SYNC_DONE");
    checks++;
    if (sets_of[41] < 3) fail($sformatf("HopID 41 took only %0d SETs", sets_of[41]));
  endtask

  // SETs owed when the link stops are kept: the SYNC settles a cut, a
  // removal and a setup that went back, and a raise goes out after it
  task automatic test_owed_link(bit by_recovery);
    int unsigned earlier[3];
    returns_on = 1'b0;
    set_path(7'd60, path_with(8));
    run(40);
    for (int i = 0; i < 3; i++) earlier[i] = sets_of[60+i];
    flush_busy_drv = 1'b1;
    set_path(7'd61, path_with(5));
    set_path(7'd60, path_with(3));
    set_path(7'd62, path_with(4));
    set_path(7'd62, removed(7'd62));
    run(10);
    if (by_recovery) link_hold_rec = 1'b1;
    else link_hold_down = 1'b1;
    run(5);
    flush_busy_drv = 1'b0;
    for (int h = 60; h <= 62; h++) expect_owed(hopid_t'(h), 1, "link stopped");
    run(5);
    if (by_recovery) recovery(0);
    else link_comes_up();
    expect_grant(7'd60, 3, "SYNC of a cut");
    expect_owed(7'd60, 0, "SYNC of a cut");
    expect_owed(7'd62, 0, "SYNC of a removal");
    run(40);
    expect_grant(7'd61, 5, "raise after SYNC_DONE");
    expect_owed(7'd61, 0, "raise after SYNC_DONE");
    checks++;
    if (sets_of[60] != earlier[0] || sets_of[61] != earlier[1] + 1 || sets_of[62] != earlier[2]) begin
      fail($sformatf(
           "SETs of HopIDs 60 to 62 after the stop: %0d %0d %0d, expected 0 1 0",
           sets_of[60] - earlier[0],
           sets_of[61] - earlier[1],
           sets_of[62] - earlier[2]
           ));
    end
  endtask

  //--------------------------------------------------------------------------
  // Release of a replaced allocation. Every RELEASE is checked as it comes
  // against the release model, and the tests below add when it must come.

  // Steps until the next RELEASE of h, or for at most the given cycles
  task automatic wait_release(hopid_t h, int unsigned cycles, string where);
    int seen;
    int unsigned waited;
    seen   = releases_of[h];
    waited = 0;
    while (releases_of[h] == seen && waited < cycles) begin
      step();
      waited++;
    end
    checks++;
    if (releases_of[h] == seen)
      fail($sformatf("%s: no RELEASE of HopID %0d in %0d cycles", where, h, cycles));
  endtask

  task automatic wait_state(hopid_t h, rel_state_e want, string where);
    int unsigned waited;
    waited = 0;
    while (rel_state[h] != want && waited < 3 * ReleaseEpoch) begin
      step();
      waited++;
    end
    checks++;
    if (rel_state[h] != want)
      fail($sformatf("%s: HopID %0d never became %s", where, h, want.name()));
  endtask

  // The resync at link up makes every HopID young, and their RELEASEs come
  // together two epochs later. The tests start once all of them are idle.
  task automatic settle_releases();
    int unsigned waited;
    bit busy;
    waited = 0;
    do begin
      busy = 0;
      for (int h = 1; h < NumHopIds; h++) if (rel_state[h] != RelIdle) busy = 1;
      if (busy) step();
      waited++;
    end while (busy && waited < 3 * ReleaseEpoch);
    checks++;
    if (busy) fail("HopIDs still waiting for their RELEASE after the first resync");
  endtask

  // The next RELEASE of h follows its last SET or SYNC after one epoch, and
  // on a link that keeps working within ReleaseLatest and PerSet cycles for
  // every SET shown between the two
  task automatic expect_release_after(hopid_t h, string where);
    int from;
    int from_sets;
    int seen;
    int latest;
    from = grant_cycle[h];
    from_sets = grant_sets[h];
    seen = releases_of[h];
    latest = from + ReleaseLatest;
    while (releases_of[h] == seen && int'(cycle) <= latest + 10) begin
      step();
      latest = from + ReleaseLatest + PerSet * (sets_shown - from_sets);
    end
    checks++;
    if (releases_of[h] == seen) begin
      fail($sformatf(
           "%s: no RELEASE of HopID %0d by cycle %0d, from the record of cycle %0d and %0d SETs since",
           where,
           h,
           cycle,
           from,
           sets_shown - from_sets
           ));
    end else if (release_cycle[h] - from < int'(ReleaseEpoch) || release_cycle[h] > latest) begin
      fail($sformatf(
           "%s: RELEASE of HopID %0d %0d cycles after the record of cycle %0d, with %0d SETs between",
           where,
           h,
           release_cycle[h] - from,
           from,
           sets_shown - from_sets
           ));
    end
  endtask

  // The case of a cut that the partner leaves unused, with the store full:
  // HopID 31 is set up in the cells that the cut of HopID 30 gave back, and
  // gets them once the RELEASE of 30 has lowered its bound
  task automatic test_release_time();
    returns_on = 1'b0;
    settle_releases();
    set_path(7'd32, path_with(52));
    set_path(7'd30, path_with(40));
    run(40);
    expect_grant(7'd30, 40, "setup");
    expect_grant(7'd32, 52, "setup");
    fill(7'd32, 20);
    return_cells(7'd32, 20, 1);
    run(40);
    set_path(7'd30, path_with(10));
    run(40);
    expect_grant(7'd30, 10, "cut");
    set_path(7'd31, path_with(30));
    run(60);
    expect_grant(7'd31, 0, "store committed");
    expect_owed(7'd31, 1, "store committed");
    expect_release_after(7'd30, "unused cut");
    checks++;
    if (release_count[30] != 0)
      fail($sformatf("RELEASE of the unused HopID 30 carried %0d", release_count[30]));
    run(60);
    expect_grant(7'd31, 30, "cut released");
    expect_owed(7'd31, 0, "cut released");
  endtask

  // Returns of h go on, one a cycle, across the pick of its RELEASE, so the
  // counter holds returns that no ADD has taken and one arrives in the
  // cycle before the RELEASE is shown
  task automatic test_release_count();
    int carried;
    returns_on = 1'b0;
    settle_releases();
    set_path(7'd40, path_with(20));
    run(40);
    fill(7'd40, 60);
    wait_state(7'd40, RelOld, "setup");
    while (epoch_count < int'(ReleaseEpoch) - 6) step();
    return_hop = 7'd40;
    return_count = 40;
    carried = releases_carried;
    wait_release(7'd40, 40, "returns flowing");
    checks++;
    if (release_count[40] < 2) begin
      fail($sformatf(
           "RELEASE of HopID 40 carried %0d, with returns every cycle", release_count[40]));
    end
    run(60);
    checks++;
    if (releases_carried == carried) fail("no ADD followed the RELEASE of HopID 40");
    return_cells(7'd40, 20, 1);
    run(40);
  endtask

  // A stop of the link while h is old sends it back to young, and the SYNC
  // of the resync makes it young again, so the RELEASE counts from the SYNC.
  // Once with Recovery, once with the link down.
  task automatic test_release_recovery();
    returns_on = 1'b0;
    settle_releases();
    for (int round = 0; round < 2; round++) begin
      int seen;
      set_path(7'd50, path_with(8 + round));
      run(40);
      wait_state(7'd50, RelOld, "before the stop");
      run($urandom_range(1, int'(ReleaseEpoch) - epoch_count - 8));
      seen = releases_of[50];
      if (round == 0) begin
        recovery($urandom_range(1, 30));
      end else begin
        link_goes_down();
        run($urandom_range(1, 30));
        link_comes_up();
      end
      checks++;
      if (releases_of[50] != seen) fail("RELEASE of HopID 50 across the stop");
      expect_release_after(7'd50, "after the resync");
    end
  endtask

  // A path change event while h is young, old or due leaves it idle until
  // the SET it owes, which the flush holds back here for longer than any
  // RELEASE could take
  task automatic test_release_event();
    hopid_t h;
    settle_releases();
    for (int round = 0; round < 3; round++) begin
      int acted;
      int seen;
      returns_on = 1'b0;
      if (round < 2) begin
        h = 7'd60;
        set_path(h, path_with(3 + round));
        run(40);
        if (round == 1) wait_state(h, RelOld, "before the event");
      end else begin
        // Ten HopIDs due at one epoch end, with returns that keep an ADD due,
        // so the highest waits for its pick long enough for the event
        h = 7'd79;
        set_path(7'd100, path_with(10));
        fill(7'd100, 40);
        while (epoch_count > int'(ReleaseEpoch) / 2) step();
        for (int k = 70; k <= 79; k++) set_path(hopid_t'(k), path_with(1));
        run(40);
        wait_state(h, RelOld, "before the event");
        while (epoch_count < int'(ReleaseEpoch) - 4) step();
        return_hop   = 7'd100;
        return_count = 40;
        wait_state(h, RelDue, "before the event");
      end
      seen = releases_of[h];
      flush_busy_drv = 1'b1;
      set_path(h, path_with(5 + round));
      acted = owe_cycle[h];
      run(ReleaseLatest + 200);
      checks++;
      if (releases_of[h] != seen && release_cycle[h] > acted + 2) begin
        fail($sformatf("round %0d: RELEASE of HopID %0d while its SET was owed", round, h));
      end
      expect_owed(h, 1, "flush held");
      flush_busy_drv = 1'b0;
      run(40);
      expect_owed(h, 0, "flush done");
      expect_release_after(h, "after the owed SET");
    end
    returns_on = 1'b0;
  endtask

  // Twelve HopIDs due at one epoch end while returns keep an ADD due in
  // every cycle: RELEASEs go lowest first, an ADD between each two
  task automatic test_release_order();
    int first;
    int adds_before;
    returns_on = 1'b0;
    settle_releases();
    set_path(7'd100, path_with(20));
    fill(7'd100, 60);
    while (epoch_count > int'(ReleaseEpoch) / 2) step();
    for (int k = 0; k < 12; k++) set_path(hopid_t'(20 + 5 * k), path_with(2));
    run(40);
    wait_state(7'd20, RelOld, "setup");
    while (epoch_count < int'(ReleaseEpoch) - 4) step();
    return_hop   = 7'd100;
    return_count = 60;
    adds_before  = adds_seen;
    wait_release(7'd20, 20, "first of twelve");
    first = release_cycle[20];
    wait_release(7'd75, 60, "last of twelve");
    checks++;
    for (int k = 1; k < 12; k++) begin
      int h;
      h = 20 + 5 * k;
      if (release_cycle[h] - release_cycle[h-5] != 2) begin
        fail($sformatf(
             "RELEASE of HopID %0d %0d cycles after that of HopID %0d, not 2 with an ADD between",
             h,
             release_cycle[h] - release_cycle[h-5],
             h - 5
             ));
      end
    end
    if (adds_seen - adds_before < 11)
      fail($sformatf("only %0d ADDs among the RELEASEs", adds_seen - adds_before));
    run(100);
  endtask

  // The latest RELEASE on a working link. HopID 127 gets its SET just after
  // an epoch end and HopIDs 1 to 110 get theirs later in the same epoch, so
  // all of them are due at once two epochs on, and returns of HopID 126 keep
  // an ADD due in every cycle. The first 100 are removed, one by one, just
  // after their RELEASE, and their SET(h, 0)s go first, so HopID 127 sees
  // its RELEASE late, within ReleaseLatest and PerSet cycles a SET.
  task automatic test_release_latest();
    localparam int Due = 110;
    localparam int Removed = 100;
    int next_removal;
    int earlier[NumHopIds];
    returns_on = 1'b0;
    settle_releases();
    earlier = releases_of;
    set_path(7'd126, path_with(20));
    fill(7'd126, 700);
    while (epoch_count != 0) step();
    set_path(7'd127, path_with(0));
    run(20);
    for (int h = 1; h <= Due; h++) set_path(hopid_t'(h), path_with(0));
    run(400);
    for (int h = 1; h <= Due; h++) expect_owed(hopid_t'(h), 0, "setup");
    expect_owed(7'd127, 0, "setup");
    checks++;
    if (grant_cycle[127] >= grant_cycle[1]) fail("SET of HopID 127 not ahead of the others");
    wait_state(7'd127, RelOld, "setup");
    while (epoch_count < int'(ReleaseEpoch) - 4) step();
    return_hop   = 7'd126;
    return_count = 700;
    wait_state(7'd1, RelDue, "due");
    next_removal = 1;
    while (next_removal <= Removed) begin
      if (releases_of[next_removal] != earlier[next_removal]) begin
        set_path(hopid_t'(next_removal), removed(hopid_t'(next_removal)));
        next_removal++;
      end else begin
        step();
      end
    end
    expect_release_after(7'd127, "behind 110 RELEASEs and 210 SETs");
    return_count = 0;
    run(100);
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
        "RxOverrun"
    };
    pk_close();
    run(300);
    compare_packets();
    if (expect_pkt.size() != 0)
      fail($sformatf("%0d expected packets never came", expect_pkt.size()));
    if (got_pkt.size() != 0)
      fail($sformatf("%0d packets came that the model did not expect", got_pkt.size()));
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
    // A raise may still wait for room that never came
    for (int h = 0; h < NumHopIds; h++) begin
      checks++;
      if (owed[h] != 0) fail($sformatf("HopID %0d: %0d credits never returned", h, owed[h]));
      if (set_due[h]) begin
        if (target_at(h, int'(cycle)) > grant_tb[h] && room_at(int'(cycle)) == 0) waiting_raises++;
        else fail($sformatf("HopID %0d: SET never sent", h));
      end
    end
    if (resyncs_done == 0) fail("no resync was seen");
    if (in_resync) fail("a resync never finished");
    $display("%0d starts, %0d accepted, %0d packets compared (%0d poisoned)", model_starts,
             model_accepts, packets_compared, poisoned_compared);
    $display("credit records: %0d ADD, %0d SET, %0d resyncs", adds_seen, sets_seen, resyncs_done);
    $display(
        "SETs: %0d raises, %0d short of the target, %0d of zero, %0d keeping the grant, %0d raises waiting at the end",
        raises_seen, short_sets, zero_sets, keep_sets, waiting_raises);
    $display("RELEASEs: %0d, %0d of them followed by an ADD that still carried their count",
             releases_seen, releases_carried);
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    pin_lead = $test$plusargs("pins") || mode == "link_edge";
    for (int h = 0; h < NumHopIds; h++) begin
      paths[h] = '0;
      owed[h] = 0;
      occ[h] = 0;
      set_due[h] = 0;
      fresh_tb[h] = 0;
      held_sent[h] = '0;
      grant_tb[h] = 0;
      bound_tb[h] = 0;
      bound_held[h] = 0;
      owe_cycle[h] = 0;
      sets_of[h] = 0;
      rel_state[h] = RelIdle;
      due_age[h] = 0;
      due_ahead[h] = 0;
      due_sets[h] = 0;
      due_late[h] = 0;
      grant_now[h] = 0;
      grant_cycle[h] = 0;
      grant_sets[h] = 0;
      grant_work[h] = 0;
      grant_work_prev[h] = 0;
      release_cycle[h] = 0;
      release_count[h] = 0;
      releases_of[h] = 0;
      carry_due[h] = 0;
    end
    for (int i = 0; i < 16; i++) room_line[i] = StoreCells;
    for (int i = 0; i < 4; i++) due_hist[i] = '0;
    for (int i = 0; i < 8; i++) returned_in[i] = 0;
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
    for (int k = 0; k < 8; k++) begin
      start_dw_seen[k] = 0;
      end_dw_seen[k]   = 0;
    end
    lane.valid = 1'b0;
    lane.sop = 1'b0;
    lane.sop_dw = '0;
    lane.eop = 1'b0;
    lane.eop_dw = '0;
    lane.data = '0;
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
    cret.room = 7'(StoreCells);

    // The testbench's own HEC against its check value and a worked header
    checks++;
    if (crc8_bits(72'h31_32_33_34_35_36_37_38_39, 72) != 8'hA1) fail("HEC check value is not A1h");
    if (make_header(4'h1, 1'b0, '0, 8'h10) != 32'h10001087) fail("worked Read Request header");

    repeat (3) @(negedge clk);
    rst = 1'b0;
    link_comes_up();

    case (mode)
      "hec_single": test_hec_single();
      "hec_double": test_hec_double();
      "lengths": test_lengths();
      "framing": test_framing();
      "link_drop": test_link_drop();
      "link_edge": test_link_edge();
      "drop_record": test_drop_record();
      "overrun": test_overrun();
      "credit": begin
        test_credit();
        if (adds_seen == 0 || sets_seen == 0) fail("credit test saw no ADD or no SET");
      end
      "clear": test_clear();
      "clear_start": test_clear_start();
      "room_parts": test_room_parts();
      "keep_set": test_keep_set();
      "raise_wait": test_raise_wait();
      "remove_set": test_remove_set();
      "sync_grant": test_sync_grant($test$plusargs("recovery"));
      "owed_link": test_owed_link($test$plusargs("recovery"));
      "release_time": test_release_time();
      "release_count": test_release_count();
      "release_recovery": test_release_recovery();
      "release_event": test_release_event();
      "release_order": test_release_order();
      "release_latest": test_release_latest();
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
