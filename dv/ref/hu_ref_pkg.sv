// Transaction-level reference model of the router, written from the
// interface specification. It shares no function with the RTL packages:
// field positions, the HEC and the CRC-32 are coded here again from
// "USB4 v2 configuration space and tunneling", sections 1, 5 and 6.
package hu_ref_pkg;

  // HEC and CRC-32 parameters
  localparam bit [7:0] RefHecPoly = 8'h07;
  localparam bit [7:0] RefHecInit = 8'h00;
  localparam bit [7:0] RefHecXorOut = 8'h55;
  localparam bit [7:0] RefHecCheck = 8'hA1;
  localparam bit [31:0] RefCrcPoly = 32'h1EDC6F41;
  localparam bit [31:0] RefCrcInit = 32'hFFFFFFFF;
  localparam bit [31:0] RefCrcXorOut = 32'hFFFFFFFF;
  localparam bit [31:0] RefCrcCheck = 32'hE3069283;

  // Design version 2.0 in the VSEC, major in 15:8 and minor in 7:0
  localparam bit [31:0] RefVersion = 32'h0000_0200;

  // Control packet types
  localparam bit [3:0] PdfRead = 4'h1;
  localparam bit [3:0] PdfWrite = 4'h2;
  localparam bit [3:0] PdfNotif = 4'h3;
  localparam bit [3:0] PdfNotifAck = 4'h4;
  localparam bit [3:0] PdfHotPlug = 4'h5;

  // Configuration spaces selected by request DW3 bits 26:25
  localparam int SpacePath = 0;
  localparam int SpaceAdapter = 1;
  localparam int SpaceRouter = 2;
  localparam int SpaceCounter = 3;

  // Notification event codes
  localparam bit [7:0] EvConn = 8'h00;
  localparam bit [7:0] EvAddr = 8'h02;
  localparam bit [7:0] EvAdp = 8'h04;
  localparam bit [7:0] EvHotPlugAck = 8'h07;
  localparam bit [7:0] EvLen = 8'h0B;

  // Credit record opcodes
  localparam bit [2:0] RecAdd = 3'd0;
  localparam bit [2:0] RecSet = 3'd1;
  localparam bit [2:0] RecSharedSet = 3'd2;
  localparam bit [2:0] RecSync = 3'd3;
  localparam bit [2:0] RecSyncDone = 3'd4;

  // Adapter kinds of the two builds
  typedef enum int {
    KindNone,
    KindControl,
    KindLane0,
    KindLane1,
    KindHia,
    KindUsb3Down,
    KindUsb3Up,
    KindPcieDown,
    KindPcieUp
  } kind_e;

  // Adapters 0 to 9 cover both builds
  localparam int RefNumAdp = 10;

  // Adapter error counters, counter space DW 0 to 7
  localparam int CntHecCorrected = 0;
  localparam int CntHecDropped = 1;
  localparam int CntNoPath = 2;
  localparam int CntFraming = 3;
  localparam int CntOverflow = 4;
  localparam int CntPoisoned = 5;
  localparam int CntLinkDiscard = 6;
  localparam int CntCtl = 7;
  localparam int CntRxOverrun = 7;

  localparam int LanePool = 32;
  localparam int LaneNfc = 4;
  localparam int LaneCellsTotal = 128;
  localparam int LaneDedicated = LaneCellsTotal - LaneNfc - LanePool;

  // Release of a replaced allocation: no sooner than one epoch of working
  // cycles after the last SET or SYNC of its HopID, and no later than the
  // limit plus ReleasePerSet cycles for every SET presented between the two.
  // A raise that the release makes room for is presented RaiseLag cycles
  // after it at the earliest.
  localparam int ReleaseEpoch = 2048;
  localparam int ReleaseLimit = 4400;
  localparam int ReleasePerSet = 3;
  localparam int RaiseLag = 6;

  typedef byte unsigned bytes_t[$];
  typedef bit [31:0] dws_t[$];

  // The code functions sit in a class so that a simulator that inlines
  // package functions keeps a single copy of them
  class ref_code;
    // CRC-8 over a byte stream, most significant bit of each byte first
    static function bit [7:0] hec_over(bytes_t data);
      bit [7:0] state;
      bit feedback;
      state = RefHecInit;
      foreach (data[i]) begin
        for (int b = 7; b >= 0; b--) begin
          feedback = state[7] ^ data[i][b];
          state = {state[6:0], 1'b0};
          if (feedback) state = state ^ RefHecPoly;
        end
      end
      return state ^ RefHecXorOut;
    endfunction

    // HEC of header bits 31:8
    static function bit [7:0] hec_of(bit [31:0] header);
      bytes_t covered;
      covered = '{header[31:24], header[23:16], header[15:8]};
      return hec_over(covered);
    endfunction

    static function bit [31:0] reflect32(bit [31:0] value);
      bit [31:0] result;
      for (int i = 0; i < 32; i++) result[i] = value[31-i];
      return result;
    endfunction

    // CRC-32C, reflected, each byte least significant bit first
    static function bit [31:0] crc_over(bytes_t data);
      bit [31:0] state;
      bit [31:0] poly;
      poly  = reflect32(RefCrcPoly);
      state = RefCrcInit;
      foreach (data[i]) begin
        state = state ^ {24'h0, data[i]};
        for (int b = 0; b < 8; b++) begin
          if (state[0]) state = (state >> 1) ^ poly;
          else state = state >> 1;
        end
      end
      return state ^ RefCrcXorOut;
    endfunction

    // DWs to bytes, byte 0 of a DW in its bits 31:24
    static function bytes_t dws_to_bytes(dws_t dws);
      bytes_t result;
      foreach (dws[i]) begin
        result.push_back(dws[i][31:24]);
        result.push_back(dws[i][23:16]);
        result.push_back(dws[i][15:8]);
        result.push_back(dws[i][7:0]);
      end
      return result;
    endfunction

    static function dws_t bytes_to_dws(bytes_t data);
      dws_t result;
      bit [31:0] word;
      for (int i = 0; i < data.size(); i += 4) begin
        word = '0;
        for (int j = 0; j < 4; j++) if (i + j < data.size()) word[31-8*j-:8] = data[i+j];
        result.push_back(word);
      end
      return result;
    endfunction

    static function bit [31:0] crc_of_dws(dws_t dws);
      return crc_over(dws_to_bytes(dws));
    endfunction

    static function int expect32(string what, bit [31:0] seen, bit [31:0] wanted);
      if (seen == wanted) return 0;
      $error("reference model: %s is %08h, the specification gives %08h", what, seen, wanted);
      return 1;
    endfunction

    // Check values over ASCII "123456789"; returns the number of failures
    static function int selfcheck();
      bytes_t text;
      int failures;
      bit [31:0] header;
      failures = 0;
      text = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
      if (hec_over(text) !== RefHecCheck) begin
        $error("reference HEC check value %02h, expected %02h", hec_over(text), RefHecCheck);
        failures++;
      end
      if (crc_over(text) !== RefCrcCheck) begin
        $error("reference CRC-32 check value %08h, expected %08h", crc_over(text), RefCrcCheck);
        failures++;
      end

      // Worked examples of the interface specification
      failures += expect32("Read Request header", make_header(4'h1, 1'b0, 7'd0, 16), 32'h1000_1087);
      failures += expect32(
          "Write Request header", make_header(4'h2, 1'b0, 7'd0, 24), 32'h2000_185E
      );
      failures += expect32("USB3 header packet", make_header(4'h3, 1'b0, 7'd8, 20), 32'h3008_1470);
      failures += expect32("USB3 Start header", make_header(4'h4, 1'b0, 7'd8, 256), 32'h4008_007B);
      failures += expect32(
          "syndrome of bit 0", 32'(syndrome(make_header(4'h1, 1'b0, 7'd0, 16) ^ 32'h1)), 32'h01
      );
      failures += expect32(
          "syndrome of bit 8", 32'(syndrome(make_header(4'h1, 1'b0, 7'd0, 16) ^ 32'h100)), 32'h07
      );
      failures += expect32(
          "syndrome of bit 16",
          32'(syndrome(
              make_header(4'h1, 1'b0, 7'd0, 16) ^ 32'h1_0000
          )),
          32'h15
      );
      failures += expect32(
          "syndrome of bit 31",
          32'(syndrome(
              make_header(4'h1, 1'b0, 7'd0, 16) ^ 32'h8000_0000
          )),
          32'h0B
      );
      failures += expect32(
          "Read Request CRC", crc_of_dws('{32'h0, 32'h0, 32'h0400_2000}), 32'h2FC9_67AC
      );
      failures += expect32(
          "second Read Request CRC", crc_of_dws('{32'h0, 32'h1, 32'h0C00_4001}), 32'h936B_CDE3
      );

      // The code must have distance 4 over the 32 header bits.
      header = make_header(4'h1, 1'b0, 7'd0, 16);
      for (int i = 0; i < 32; i++) begin
        if (syndrome(header ^ (32'd1 << i)) == 8'h00) failures++;
        for (int j = i + 1; j < 32; j++) begin
          if (single_bit_of(syndrome(header ^ (32'd1 << i) ^ (32'd1 << j))) >= 0) begin
            $error("two-bit error %0d,%0d looks correctable", i, j);
            failures++;
          end
        end
      end
      return failures;
    endfunction

    // Header build and parse
    static function bit [31:0] make_header(bit [3:0] pdf, bit suppid, bit [6:0] hopid, int len);
      bit [31:0] header;
      header = '0;
      header[31:28] = pdf;
      header[27] = suppid;
      header[22:16] = hopid;
      header[15:8] = (len == 256) ? 8'h00 : len[7:0];
      header[7:0] = hec_of(header);
      return header;
    endfunction

    static function int length_of(bit [31:0] header);
      return (header[15:8] == 8'h00) ? 256 : int'(header[15:8]);
    endfunction

    static function bit [7:0] syndrome(bit [31:0] header);
      return hec_of(header) ^ header[7:0];
    endfunction

    // Bit position whose single error gives this syndrome, or -1
    static function int single_bit_of(bit [7:0] syn);
      bit [31:0] clean;
      clean = make_header(4'h0, 1'b0, 7'd0, 4);
      if (syn == 8'h00) return -1;
      for (int i = 0; i < 32; i++) begin
        if (syndrome(clean ^ (32'd1 << i)) == syn) return i;
      end
      return -1;
    endfunction

    // Header as the receiver sees it: 0 clean, 1 corrected, 2 uncorrectable
    static function int classify_header(bit [31:0] received, output bit [31:0] fixed);
      int position;
      fixed = received;
      if (syndrome(received) == 8'h00) return 0;
      position = single_bit_of(syndrome(received));
      if (position < 0) return 2;
      fixed = received ^ (32'd1 << position);
      return 1;
    endfunction

  endclass

  function automatic bit [7:0] hec_over(bytes_t data);
    return ref_code::hec_over(data);
  endfunction

  function automatic bit [7:0] hec_of(bit [31:0] header);
    return ref_code::hec_of(header);
  endfunction

  function automatic bit [31:0] crc_over(bytes_t data);
    return ref_code::crc_over(data);
  endfunction

  function automatic bytes_t dws_to_bytes(dws_t dws);
    return ref_code::dws_to_bytes(dws);
  endfunction

  function automatic dws_t bytes_to_dws(bytes_t data);
    return ref_code::bytes_to_dws(data);
  endfunction

  function automatic bit [31:0] crc_of_dws(dws_t dws);
    return ref_code::crc_of_dws(dws);
  endfunction

  function automatic int selfcheck();
    return ref_code::selfcheck();
  endfunction

  function automatic bit [31:0] make_header(bit [3:0] pdf, bit suppid, bit [6:0] hopid, int len);
    return ref_code::make_header(pdf, suppid, hopid, len);
  endfunction

  function automatic int length_of(bit [31:0] header);
    return ref_code::length_of(header);
  endfunction

  function automatic bit [7:0] syndrome(bit [31:0] header);
    return ref_code::syndrome(header);
  endfunction

  function automatic int single_bit_of(bit [7:0] syn);
    return ref_code::single_bit_of(syn);
  endfunction

  function automatic int classify_header(bit [31:0] received, output bit [31:0] fixed);
    return ref_code::classify_header(received, fixed);
  endfunction

  // One packet as the model sees it
  class ref_pkt;
    bit [3:0] pdf;
    bit suppid;
    bit [6:0] hopid;
    int len;
    bytes_t data;
    bit poison;
    bit may_drop;
    bit [31:0] fault;
    ref_pkt source;
    int in_adp;
    bit [6:0] in_hopid;
    int serial;
    longint sent_cycle;

    function new(bit [3:0] pdf = 0, bit [6:0] hopid = 0, int len = 4);
      this.pdf = pdf;
      this.hopid = hopid;
      this.len = len;
      this.suppid = 0;
      this.poison = 0;
      this.serial = -1;
    endfunction

    function bit [31:0] header();
      return make_header(pdf, suppid, hopid, len);
    endfunction

    function ref_pkt copy();
      ref_pkt other;
      other = new(pdf, hopid, len);
      other.suppid = suppid;
      other.data = data;
      other.poison = poison;
      other.may_drop = may_drop;
      other.fault = fault;
      other.in_adp = in_adp;
      other.in_hopid = in_hopid;
      other.serial = serial;
      other.sent_cycle = sent_cycle;
      return other;
    endfunction

    function string show();
      string text;
      text = $sformatf("pdf %0h hop %0d len %0d%s", pdf, hopid, len, poison ? " poisoned" : "");
      if (serial >= 0) text = {text, $sformatf(" (packet %0d)", serial)};
      if (fault != 0) text = {text, $sformatf(" sent with header fault %08h", fault)};
      if (sent_cycle != 0) text = {text, $sformatf(" at cycle %0d", sent_cycle)};
      else if (source != null && source.sent_cycle != 0)
        text = {text, $sformatf(" at cycle %0d", source.sent_cycle)};
      return text;
    endfunction

    // First mismatch against another packet, or an empty string
    function string differs(ref_pkt seen);
      if (seen.pdf != pdf) return $sformatf("pdf %0h, expected %0h", seen.pdf, pdf);
      if (seen.suppid != suppid) return "SuppID differs";
      if (seen.hopid != hopid) return $sformatf("HopID %0d, expected %0d", seen.hopid, hopid);
      if (seen.len != len) return $sformatf("length %0d, expected %0d", seen.len, len);
      if (seen.data.size() < len) return $sformatf("%0d payload bytes", seen.data.size());
      for (int i = 0; i < len; i++) begin
        if (seen.data[i] != data[i])
          return $sformatf("payload byte %0d is %02h, expected %02h", i, seen.data[i], data[i]);
      end
      return "";
    endfunction
  endclass

  function automatic ref_pkt random_pkt(bit [3:0] pdf, bit [6:0] hopid, int len);
    ref_pkt packet;
    packet = new(pdf, hopid, len);
    for (int i = 0; i < len; i++) packet.data.push_back(8'($urandom));
    return packet;
  endfunction

  // Lane stream form: header DW then payload DWs padded with zeros
  function automatic dws_t lane_dws(bit [31:0] header, bytes_t data, int len);
    dws_t   result;
    dws_t   words;
    bytes_t body;
    result.push_back(header);
    for (int i = 0; i < len; i++) body.push_back(data[i]);
    words = bytes_to_dws(body);
    foreach (words[i]) result.push_back(words[i]);
    return result;
  endfunction

  // Internal beats of a lane packet in the head form: max(1, ceil((D-1)/8))
  // for D payload DWs. The receive spacing rule keeps starts this far apart.
  function automatic int head_beats(int len);
    int payload_dws;
    payload_dws = (len + 3) / 4;
    return (payload_dws <= 1) ? 1 : (payload_dws - 1 + 7) / 8;
  endfunction

  // Payload bytes carried by DW index of a lane packet (DW 0 is the header)
  function automatic int payload_bytes_in_dw(int len, int index);
    int rest;
    if (index < 1) return 0;
    rest = len - 4 * (index - 1);
    return (rest >= 4) ? 4 : (rest > 0) ? rest : 0;
  endfunction

  // Receive spacing rule as a lane receiver applies it
  class ref_spacing;
    longint open_at;

    function new();
      clear();
    endfunction

    function void clear();
      open_at = 0;
    endfunction

    function bit allows(longint cycle);
      return cycle >= open_at;
    endfunction

    // A start in cycle with the header as received. Returns 1 for an
    // overrun. A header that fails the HEC opens no window, and an overrun
    // still opens its own.
    function bit start(longint cycle, bit [31:0] received);
      bit [31:0] fixed;
      bit overrun;
      if (classify_header(received, fixed) == 2) return 0;
      overrun = cycle < open_at;
      open_at = cycle + head_beats(length_of(fixed));
      return overrun;
    endfunction
  endclass

  // Payload bytes leaving a port over a window of cycles
  class ref_rate;
    longint bytes;
    longint cycles;

    function void clear();
      bytes  = 0;
      cycles = 0;
    endfunction

    function real per_cycle();
      return (cycles == 0) ? 0.0 : real'(bytes) / real'(cycles);
    endfunction
  endclass

  // One packet handed to the lane model, with how to send it and what
  // happened to it on the wire. gap -1 lets the model draw the idle DWs
  // ahead of the start, and 0 packs the packet tight.
  class lane_item;
    ref_pkt packet;
    bit [31:0] fault;
    int dw_delta;
    bit overrun;
    int start_dw;
    bit drop_at_end;
    bit report;
    bit now;
    int gap;
    dws_t words;
    bit on_wire;
    bit done;
    bit was_overrun;
    longint start_cycle;
    int placed_dw;

    function new(ref_pkt packet, bit [31:0] fault = 0, int dw_delta = 0);
      this.packet = packet;
      this.fault = fault;
      this.dw_delta = dw_delta;
      overrun = 0;
      start_dw = -1;
      drop_at_end = 0;
      report = 0;
      now = 0;
      gap = -1;
      on_wire = 0;
      done = 0;
      was_overrun = 0;
      placed_dw = -1;
    endfunction
  endclass

  // Control packets: route string, DW3, data, CRC
  typedef bit [55:0] route_t;

  function automatic dws_t make_ctl(route_t route, bit [31:0] dw3, dws_t data, bit has_dw3 = 1);
    dws_t body;
    body.push_back({8'h00, route[55:32]});
    body.push_back(route[31:0]);
    if (has_dw3) body.push_back(dw3);
    foreach (data[i]) body.push_back(data[i]);
    body.push_back(crc_of_dws(body));
    return body;
  endfunction

  // The body of a control packet without its CRC, or an empty queue if the CRC is bad
  function automatic bit ctl_crc_ok(dws_t body);
    dws_t covered;
    if (body.size() < 3) return 0;
    covered = body[0:body.size()-2];
    return crc_of_dws(covered) == body[body.size()-1];
  endfunction

  function automatic bit [31:0] req_dw3(int space, int adapter, int addr, int size, int seq);
    bit [31:0] dw3;
    dw3 = '0;
    dw3[12:0] = 13'(addr);
    dw3[18:13] = 6'(size);
    dw3[24:19] = 6'(adapter);
    dw3[26:25] = 2'(space);
    dw3[28:27] = 2'(seq);
    return dw3;
  endfunction

  function automatic ref_pkt ctl_pkt(bit [3:0] pdf, dws_t body);
    ref_pkt packet;
    packet = new(pdf, 7'd0, 4 * body.size());
    packet.data = dws_to_bytes(body);
    return packet;
  endfunction

  // Sequence number of a Notification (bits 31:30) or a Hot Plug Event
  // (bits 30:29)
  function automatic bit [1:0] event_seq_of(bit [3:0] pdf, bit [31:0] dw3);
    return (pdf == PdfHotPlug) ? dw3[30:29] : dw3[31:30];
  endfunction

  // Event sequence numbers as a CM keeps them, one count per router, found
  // by the route string its events carry. A router numbers its events from
  // 0 after reset or upstream loss, so the CM forgets a router's count when
  // it enumerates that router.
  class ref_event_seq;
    bit [1:0] last[route_t];
    bit [1:0] next[route_t];

    // 0 a new event in order, 1 a copy of the last one, 2 a new event out of order
    function int take(route_t route, bit [1:0] seq);
      int result;
      if (last.exists(route) && last[route] == seq) return 1;
      result = (seq == expected(route)) ? 0 : 2;
      last[route] = seq;
      next[route] = seq + 2'd1;
      return result;
    endfunction

    function bit [1:0] expected(route_t route);
      return next.exists(route) ? next[route] : 2'd0;
    endfunction

    function void forget(route_t route);
      last.delete(route);
      next.delete(route);
    endfunction

    function void clear();
      last.delete();
      next.delete();
    endfunction
  endclass

  // A USB3 data packet of len bytes whose DPH gives its Data Length,
  // len - 20, in bytes 6 (low) and 7. Below 20 bytes no length fits.
  function automatic ref_pkt usb3_data_pkt(int len);
    ref_pkt packet;
    packet = random_pkt(4'h4, 7'd0, len);
    if (len >= 20) begin
      packet.data[6] = 8'(len - 20);
      packet.data[7] = 8'((len - 20) >> 8);
    end
    return packet;
  endfunction

  // A reassembled data packet is delivered only at the length its DPH gives
  function automatic bit usb3_length_ok(bytes_t item);
    if (item.size() < 8) return 0;
    return item.size() == int'({item[7], item[6]}) + 20;
  endfunction

  // USB3 data packets are split into Start, Middle and End segments
  function automatic void usb3_segments(bytes_t item, ref bytes_t parts[$], ref bit [3:0] pdfs[$]);
    bytes_t part;
    int offset;
    parts.delete();
    pdfs.delete();
    if (item.size() <= 256) begin
      part = item[0:15];
      parts.push_back(part);
      pdfs.push_back(4'h4);
      part = item[16:item.size()-1];
      parts.push_back(part);
      pdfs.push_back(4'h6);
      return;
    end
    offset = 0;
    while (offset < item.size()) begin
      int stop;
      stop = (offset + 256 < item.size()) ? offset + 256 : item.size();
      part = item[offset:stop-1];
      parts.push_back(part);
      if (offset == 0) pdfs.push_back(4'h4);
      else if (stop == item.size()) pdfs.push_back(4'h6);
      else pdfs.push_back(4'h5);
      offset = stop;
    end
  endfunction

  // Sender side of the credit protocol, as the partner keeps it for the
  // router's receiver
  class ref_credit_tx;
    int credit[128];
    int alloc[128];
    int pending[128];
    int shared;
    int pool;
    bit synced;
    int errors;
    string name;

    function new(string name);
      this.name = name;
      clear();
    endfunction

    function void clear();
      foreach (credit[h]) begin
        credit[h]  = 0;
        alloc[h]   = 0;
        pending[h] = 0;
      end
      shared = 0;
      pool   = 0;
      synced = 0;
    endfunction

    function int shared_in_use();
      int used;
      used = 0;
      for (int h = 1; h < 128; h++) if (credit[h] < 0) used += -credit[h];
      return used;
    endfunction

    function bit can_send(int hopid, bit ese);
      if (hopid == 0) return 1;
      if (!synced) return 0;
      return credit[hopid] > 0 || (ese && shared > 0);
    endfunction

    function void debit(int hopid);
      if (hopid == 0) return;
      if (credit[hopid] <= 0) shared--;
      credit[hopid]--;
    endfunction

    function void apply(bit [25:0] record);
      bit [2:0] op;
      int hopid;
      int count;
      int held;
      int old;
      op = record[25:23];
      hopid = record[22:16];
      count = record[15:8];
      held = record[7:0];
      if (!synced && (op == RecAdd || op == RecSet)) return;
      case (op)
        RecAdd: begin
          if (-credit[hopid] > 0) shared += (count < -credit[hopid]) ? count : -credit[hopid];
          credit[hopid] += count;
          if (credit[hopid] > alloc[hopid]) begin
            $error("%s: ADD(%0d,%0d) leaves credit %0d above the allocation %0d", name, hopid,
                   count, credit[hopid], alloc[hopid]);
            errors++;
          end
        end
        RecSet: begin
          old = alloc[hopid];
          alloc[hopid] = count;
          credit[hopid] += count - old;
          shared = pool - shared_in_use();
        end
        RecSharedSet: begin
          pool   = count;
          shared = count;
          synced = 0;
        end
        RecSync: begin
          alloc[hopid]  = count;
          credit[hopid] = count - (held + pending[hopid]);
          if (credit[hopid] < 0) shared -= -credit[hopid];
        end
        RecSyncDone: synced = 1;
        default: begin
          $error("%s: unknown credit record op %0d", name, op);
          errors++;
        end
      endcase
      if (shared > pool) begin
        $error("%s: shared credit %0d above the pool %0d", name, shared, pool);
        errors++;
      end
    endfunction

    // Cells the partner has filled or may still fill on its credit, less the
    // shared ones that fit in the pool. The receiver's store has
    // LaneDedicated cells for the rest.
    function int committed();
      int cells;
      int shared_used;
      cells = 0;
      for (int h = 1; h < 128; h++) cells += (credit[h] < 0) ? alloc[h] - credit[h] : alloc[h];
      shared_used = shared_in_use();
      return cells - ((shared_used < pool) ? shared_used : pool);
    endfunction

    // Everything returned: every credit back at its allocation
    function int balance_errors();
      int found;
      found = 0;
      for (int h = 1; h < 128; h++) begin
        if (credit[h] != alloc[h]) begin
          $error("%s: HopID %0d ends with credit %0d of %0d", name, h, credit[h], alloc[h]);
          found++;
        end
      end
      if (shared != pool) begin
        $error("%s: shared credit ends at %0d of %0d", name, shared, pool);
        found++;
      end
      return found;
    endfunction
  endclass

  // The committed cells of a lane receiver as its partner can count them
  // from the records: K(h) = max(G(h), B(h)) summed over HopIDs 1 to 127,
  // with B(h) kept by the rules of the allocation bound. The test reports
  // each path change event it causes, and every SET it expects carries at
  // most Path Credits Allocated. A removed path is taken to hold no cells,
  // so any record of it takes B(h) to zero.
  //
  // The partner never sees a RELEASE, so we take one at the first cycle in
  // which the receiver may present it, and lower B(h) to the partner's
  // outstanding count on h. That count is the cells that the receiver holds
  // or still has to return on h plus the packets in flight, and G(h) covers
  // those unless they were sent on shared credits. A router that releases
  // by the rules therefore never fails here, and one that grants from cells
  // that it may not release yet does.
  class ref_commit_watch;
    ref_credit_tx partner;
    int granted[128];
    int bound[128];
    bit hold[128];
    bit removed[128];
    int adds_held[128];
    int adds_after[128];
    int sets[128];
    int syncs[128];
    longint granted_at[128];
    longint first_credit_at[128];
    longint set_at[$];
    longint idle_at;
    int peak;
    int errors;
    string first_error;

    function void start(ref_credit_tx partner);
      this.partner = partner;
      for (int h = 0; h < 128; h++) begin
        granted[h] = partner.alloc[h];
        bound[h] = 0;
        hold[h] = 0;
        removed[h] = 0;
        adds_held[h] = 0;
        adds_after[h] = 0;
        sets[h] = 0;
        syncs[h] = 0;
        granted_at[h] = -1;
        first_credit_at[h] = -1;
      end
      set_at.delete();
      idle_at = -1;
      peak = committed();
      errors = 0;
      first_error = "";
    endfunction

    function int committed();
      int cells;
      cells = 0;
      for (int h = 1; h < 128; h++) cells += (bound[h] > granted[h]) ? bound[h] : granted[h];
      return cells;
    endfunction

    // SETs of any HopID presented after from_cycle and before to_cycle
    function int sets_between(longint from_cycle, longint to_cycle);
      int count;
      count = 0;
      foreach (set_at[i]) if (set_at[i] > from_cycle && set_at[i] < to_cycle) count++;
      return count;
    endfunction

    // A path change event that removes or sets up a path of hopid
    function void change(int hopid, bit remove);
      if (bound[hopid] < granted[hopid]) bound[hopid] = granted[hopid];
      hold[hopid] = 1;
      removed[hopid] = remove;
    endfunction

    // Called every cycle with whether the link was up and out of Recovery
    function void tick(longint cycle, bit working);
      longint since;
      int held;
      if (!working) begin
        idle_at = cycle;
        return;
      end
      for (int h = 1; h < 128; h++) begin
        if (hold[h] || granted_at[h] < 0 || bound[h] == 0) continue;
        since = (granted_at[h] > idle_at) ? granted_at[h] : idle_at;
        if (cycle - since < ReleaseEpoch) continue;
        held = partner.alloc[h] - partner.credit[h];
        if (held < 0) held = 0;
        if (held < bound[h]) bound[h] = held;
      end
    endfunction

    function void take(bit [25:0] record, longint cycle);
      bit [2:0] op;
      int hopid;
      int count;
      int cells;
      op = record[25:23];
      hopid = record[22:16];
      count = record[15:8];
      case (op)
        RecAdd: begin
          if (hold[hopid]) adds_held[hopid] += count;
          else begin
            adds_after[hopid] += count;
            bound[hopid] = (bound[hopid] > count) ? bound[hopid] - count : 0;
          end
        end
        RecSet, RecSync: begin
          granted[hopid] = count;
          granted_at[hopid] = cycle;
          if (count != 0 && first_credit_at[hopid] < 0) first_credit_at[hopid] = cycle;
          hold[hopid] = 0;
          if (op == RecSet) begin
            sets[hopid]++;
            set_at.push_back(cycle);
          end else begin
            syncs[hopid]++;
          end
        end
        default: return;
      endcase
      if (removed[hopid]) begin
        bound[hopid] = 0;
        hold[hopid]  = 0;
      end
      cells = committed();
      if (cells > peak) peak = cells;
      if (cells > LaneDedicated) begin
        if (errors == 0)
          first_error = $sformatf(
              "record %07h at cycle %0d commits %0d cells, the store has %0d", record, cycle, cells,
              LaneDedicated);
        errors++;
      end
    endfunction
  endclass

  // Path table entry fields (section 5)
  typedef struct {
    int out_hopid;
    int out_adp;
    int credits;
    bit pmps;
    int weight;
    int prio;
    int counter_id;
    bit ce;
    bit ise;
    bit ese;
    bit valid;
  } path_t;

  function automatic path_t unpack_path(bit [31:0] dw0, bit [31:0] dw1);
    path_t entry;
    entry.out_hopid = dw0[6:0];
    entry.out_adp = dw0[16:11];
    entry.credits = dw0[23:17];
    entry.pmps = dw0[24];
    entry.weight = dw1[3:0];
    entry.prio = dw1[10:8];
    entry.counter_id = dw1[22:12];
    entry.ce = dw1[23];
    entry.ise = dw1[26];
    entry.ese = dw1[27];
    entry.valid = dw1[31];
    return entry;
  endfunction

  function automatic bit [31:0] path_dw0(int out_adp, int out_hopid, int credits);
    bit [31:0] dw;
    dw = '0;
    dw[6:0] = 7'(out_hopid);
    dw[16:11] = 6'(out_adp);
    dw[23:17] = 7'(credits);
    return dw;
  endfunction

  function automatic bit [31:0] path_dw1(bit valid, int weight, bit ise, bit ese);
    bit [31:0] dw;
    dw = '0;
    dw[3:0] = 4'(weight);
    dw[26] = ise;
    dw[27] = ese;
    dw[31] = valid;
    return dw;
  endfunction

  localparam bit [31:0] PathDw0Mask = 32'h01FF_F87F;
  localparam bit [31:0] PathDw1Mask = 32'h8CFF_F00F;

  // One router: adapters, registers, path tables and counters
  class ref_router;
    bit device;
    kind_e kind[RefNumAdp];
    int upstream;
    int num_ports;
    bit link_up[RefNumAdp];
    bit link_recovery[RefNumAdp];

    bit [31:0] router_space[16];
    bit [31:0] router_wmask[16];
    bit [31:0] adapter_space[RefNumAdp][12];
    bit [31:0] adapter_wmask[RefNumAdp][12];
    bit [31:0] path_space[RefNumAdp][256];
    int counters[RefNumAdp][8];

    // Pins of each PCIe port as the testbench drives them, and the state
    // the adapter shows on its RX EI and PERST# outputs
    bit [4:0] pcie_ltssm[RefNumAdp];
    bit pcie_link_up[RefNumAdp];
    bit pcie_ei_in[RefNumAdp];
    bit pcie_rx_ei[RefNumAdp];
    bit pcie_perst[RefNumAdp];
    bit [1:0] notif_seq;

    function new(bit device);
      this.device = device;
      num_ports = device ? 3 : 2;
      upstream = device ? 1 : 5;
      kind[0] = KindControl;
      kind[1] = KindLane0;
      kind[2] = KindLane1;
      kind[3] = KindLane0;
      kind[4] = KindLane1;
      kind[5] = device ? KindLane0 : KindHia;
      kind[6] = device ? KindLane1 : KindUsb3Down;
      kind[7] = device ? KindUsb3Up : KindUsb3Down;
      kind[8] = device ? KindPcieUp : KindPcieDown;
      kind[9] = device ? KindPcieDown : KindNone;
      for (int a = 0; a < RefNumAdp; a++) begin
        pcie_ltssm[a]   = 0;
        pcie_link_up[a] = 0;
        pcie_ei_in[a]   = 1;
      end
      reset();
    endfunction

    function int max_adapter();
      return device ? 9 : 8;
    endfunction

    function bit is_pcie(int adp);
      return kind[adp] inside {KindPcieDown, KindPcieUp};
    endfunction

    function bit has_paths(int adp);
      return kind[adp] inside {KindLane0, KindHia, KindUsb3Down, KindUsb3Up, KindPcieDown,
                               KindPcieUp};
    endfunction

    function int adapter_dws(int adp);
      case (kind[adp])
        KindLane0, KindLane1: return 12;
        KindUsb3Down, KindUsb3Up, KindPcieDown, KindPcieUp: return 10;
        default: return 8;
      endcase
    endfunction

    function int space_dws(int space, int adp);
      case (space)
        SpacePath: return has_paths(adp) ? 256 : 0;
        SpaceAdapter: return adapter_dws(adp);
        SpaceRouter: return 16;
        default: return 40;
      endcase
    endfunction

    function bit [23:0] type_of(int adp);
      case (kind[adp])
        KindLane0, KindLane1: return 24'h00_00_01;
        KindHia: return 24'h10_01_01;
        KindUsb3Down: return 24'h20_01_01;
        KindUsb3Up: return 24'h20_01_02;
        KindPcieDown: return 24'h10_01_02;
        KindPcieUp: return 24'h0E_01_01;
        default: return 24'h00_00_00;
      endcase
    endfunction

    // Registers at their defaults, no paths, counters clear
    function void reset();
      for (int i = 0; i < 16; i++) begin
        router_space[i] = '0;
        router_wmask[i] = '0;
      end
      router_space[0]  = {device ? 16'h0002 : 16'h0001, 16'h0000};
      router_space[1]  = {8'h01, 1'b0, 3'd0, 6'(max_adapter()), 6'(upstream), 8'h08};
      router_wmask[1]  = 32'h0070_0000;
      router_wmask[2]  = 32'hFFFF_FFFF;
      router_wmask[3]  = 32'h80FF_FFFF;
      router_space[4]  = {8'h20, 8'h00, 8'h00, 8'h00};
      router_wmask[4]  = 32'h0000_FFFF;
      router_wmask[5]  = 32'h8000_0007;
      router_space[8]  = {16'h0000, 8'h03, 8'h0C};
      router_wmask[9]  = 32'hFFFF_FFFF;
      router_wmask[10] = 32'h0000_FFFF;
      router_space[12] = {8'h00, 8'h01, 8'h05, 8'h00};
      router_space[13] = device ? 32'h4855_0002 : 32'h4855_0001;
      router_wmask[14] = 32'hFFFF_FFFF;
      router_space[15] = RefVersion;
      for (int a = 0; a < RefNumAdp; a++) begin
        for (int i = 0; i < 12; i++) begin
          adapter_space[a][i] = '0;
          adapter_wmask[a][i] = '0;
        end
        adapter_space[a][0] = router_space[0];
        adapter_space[a][2] = {8'h01, type_of(a)};
        adapter_space[a][3] = {
          6'h0, 6'(a), 3'h0, has_paths(a) ? 7'd127 : 7'd0, 3'h0, has_paths(a) ? 7'd127 : 7'd0
        };
        adapter_space[a][4] = {
          2'b0,
          (kind[a] == KindLane0) ? 10'(LanePool) : 10'd0,
          10'(cells_of(a)),
          (kind[a] == KindLane0) ? 10'(LaneNfc) : 10'd0
        };
        if (kind[a] == KindLane0 || kind[a] == KindLane1) begin
          adapter_space[a][1]  = 32'h0000_0008;
          adapter_space[a][8]  = {16'h0, 8'h01, 8'h0A};
          adapter_space[a][10] = {16'h0, 8'h06, 8'h00};
          if (kind[a] == KindLane0) begin
            adapter_wmask[a][9]  = 32'h0000_4000;
            adapter_wmask[a][11] = 32'h0000_0003;
          end
        end
        if (kind[a] == KindUsb3Down || kind[a] == KindUsb3Up) begin
          adapter_space[a][1] = 32'h0000_0008;
          adapter_space[a][8] = {16'h0, 8'h04, 8'h00};
          adapter_wmask[a][9] = 32'hC000_0000;
        end
        if (is_pcie(a)) begin
          adapter_space[a][1] = 32'h0000_0008;
          adapter_space[a][8] = {16'h0, 8'h04, 8'h00};
          adapter_wmask[a][9] = (kind[a] == KindPcieDown) ? 32'hC000_0000 : 32'h8000_0000;
        end
        pcie_rx_ei[a] = 1;
        pcie_perst[a] = (kind[a] == KindPcieUp);
        for (int i = 0; i < 256; i++) path_space[a][i] = '0;
        for (int i = 0; i < 8; i++) counters[a][i] = 0;
      end
      notif_seq = 0;
      dup_valid = 0;
      sleeping  = 0;
    endfunction

    // Sleep and wake of the device build
    bit sleeping;

    function void wake();
      sleeping = 0;
      router_space[5][0] = 1'b0;
      router_space[5][31] = 1'b0;
      router_space[3][31] = 1'b0;
    endfunction

    // Unplug of a downstream port: its Lane 0 adapter's paths become invalid
    function void unplug(int adp);
      link_up[adp] = 0;
      for (int h = 1; h < 128; h++) path_space[adp][2*h+1][31] = 1'b0;
    endfunction

    function int cells_of(int adp);
      case (kind[adp])
        KindLane0: return LaneCellsTotal;
        KindControl, KindHia, KindUsb3Down, KindUsb3Up, KindPcieDown, KindPcieUp: return 16;
        default: return 0;
      endcase
    endfunction

    function int lane0_of(int adp);
      return (adp % 2 == 1) ? adp : adp - 1;
    endfunction

    function bit [55:0] topology();
      return {router_space[3][23:0], router_space[2]};
    endfunction

    function bit topology_valid();
      return router_space[3][31];
    endfunction

    function int depth();
      return router_space[1][22:20];
    endfunction

    function bit is_downstream_port(int adp);
      return adp < RefNumAdp && kind[adp] == KindLane0 && adp != upstream;
    endfunction

    function int priority_for(int adp, int hopid, int out_adp);
      if (hopid == 0) return 7;
      if (kind[adp] == KindHia || (out_adp < RefNumAdp && kind[out_adp] == KindHia)) return 5;
      if (kind[adp] inside {KindUsb3Down, KindUsb3Up}) return 4;
      if (out_adp < RefNumAdp && kind[out_adp] inside {KindUsb3Down, KindUsb3Up}) return 4;
      return 2;
    endfunction

    function path_t path(int adp, int hopid);
      return unpack_path(path_space[adp][2*hopid], path_space[adp][2*hopid+1]);
    endfunction

    // USB3 path: Path Enable, Valid and entry 8 all set
    function bit usb3_active(int adp);
      return adapter_space[adp][9][31:30] == 2'b11 && path(adp, 8).valid;
    endfunction

    function bit usb3_remote_term(int adp);
      return usb3_active(adp) && link_up[lane0_of(path(adp, 8).out_adp)];
    endfunction

    function bit [31:0] read_dw(int space, int adp, int addr);
      bit [31:0] value;
      int lane0;
      case (space)
        SpaceRouter: begin
          value = router_space[addr];
          if (addr == 6) begin
            value = '0;
            value[5:4] = sleeping ? 2'd3 : topology_valid() ? 2'd2 :
                (device && !link_up[1]) ? 2'd0 : 2'd1;
            value[0] = sleeping;
            value[8] = router_space[5][31];
          end
          return value;
        end
        SpaceAdapter: begin
          value = adapter_space[adp][addr];
          if (kind[adp] inside {KindLane0, KindLane1}) begin
            lane0 = lane0_of(adp);
            if (addr == 9) begin
              value[30:27] = adapter_space[lane0][9][14] ? 4'd0 :
                  !link_up[lane0] ? 4'd1 : link_recovery[lane0] ? 4'd3 : 4'd2;
            end
            if (addr == 11) value[31] = link_up[lane0];
          end
          if (addr == 9 && kind[adp] inside {KindUsb3Down, KindUsb3Up})
            value[0] = usb3_remote_term(adp);
          if (addr == 9 && is_pcie(adp)) begin
            value[4:0] = pcie_ltssm[adp];
            value[16]  = pcie_link_up[adp];
            value[17]  = pcie_ei_in[adp];
            value[18]  = pcie_rx_ei[adp];
            if (kind[adp] == KindPcieUp) value[30] = pcie_perst[adp];
          end
          return value;
        end
        SpacePath: begin
          if (addr < 2) return (addr == 0) ? 32'h0 : 32'h8000_0700;
          value = path_space[adp][addr];
          if (addr % 2 == 1)
            value[10:8] = 3'(priority_for(adp, addr / 2, path_space[adp][addr-1][16:11]));
          return value;
        end
        default: begin
          if (addr < 8) return counters[adp][addr];
          return 32'h0;
        end
      endcase
    endfunction

    function void write_dw(int space, int adp, int addr, bit [31:0] data);
      bit [31:0] mask;
      case (space)
        SpaceRouter: begin
          mask = router_wmask[addr];
          router_space[addr] = (router_space[addr] & ~mask) | (data & mask);
        end
        SpaceAdapter: begin
          mask = adapter_wmask[adp][addr];
          if (addr == 11 && kind[adp] == KindLane0 && adapter_space[adp][11][0]) mask[1] = 1'b0;
          adapter_space[adp][addr] = (adapter_space[adp][addr] & ~mask) | (data & mask);
          // Clearing PE puts the far end back in electrical idle, and an
          // Upstream adapter asserts PERST#
          if (addr == 9 && is_pcie(adp) && !adapter_space[adp][9][31]) begin
            pcie_rx_ei[adp] = 1;
            if (kind[adp] == KindPcieUp) pcie_perst[adp] = 1;
          end
        end
        SpacePath: begin
          if (addr < 2) return;
          mask = (addr % 2 == 1) ? PathDw1Mask : PathDw0Mask;
          path_space[adp][addr] = data & mask;
        end
        default: if (addr < 8) counters[adp][addr] = 0;
      endcase
    endfunction

    // Error code of a request, or zero when it is served
    function bit [7:0] check_request(int space, int adp, int addr, int size, int data_dws,
                                     bit write);
      if (size == 0 || size > 60) return EvLen;
      if (write && data_dws != size) return EvLen;
      if (!write && data_dws != 0) return EvLen;
      if (space != SpaceRouter && adp > max_adapter()) return EvAddr;
      if (addr + size > space_dws(space, (space == SpaceRouter) ? 0 : adp)) return EvAddr;
      return 8'h00;
    endfunction

    // Route of a lane packet; returns 1 and the output when a valid path exists
    function bit route(int adp, int hopid, output int out_adp, output int out_hopid);
      path_t entry;
      out_adp   = 0;
      out_hopid = 0;
      if (!has_paths(adp)) return 0;
      if (hopid == 0) return 1;
      entry = path(adp, hopid);
      if (!entry.valid) return 0;
      out_adp   = entry.out_adp;
      out_hopid = entry.out_hopid;
      return 1;
    endfunction

    // A downward control packet: -1 local, 0 refused with error_code and
    // error_adp, else the adapter it leaves on
    function int route_down(bit [55:0] route_string, output bit [7:0] error_code,
                            output int error_adp);
      int level;
      int next;
      bit local_match;
      bit [55:0] own;
      error_code = 8'h00;
      error_adp  = 0;
      if (!topology_valid()) return -1;
      level = depth();
      own = topology();
      local_match = 1;
      for (int k = 1; k <= 7; k++) begin
        if (k <= level && route_string[8*k-1-:8] != own[8*k-1-:8]) local_match = 0;
        if (k > level && route_string[8*k-1-:8] != 0) local_match = 0;
      end
      if (local_match) return -1;
      if (level == 7) begin
        error_code = EvAdp;
        return 0;
      end
      next = route_string[8*(level+1)-1-:8];
      error_adp = next;
      if (!is_downstream_port(next)) begin
        error_code = EvAdp;
        return 0;
      end
      if (!link_up[next]) begin
        error_code = EvConn;
        return 0;
      end
      return next;
    endfunction

    // DW3 of the Hot Plug Event for a plug or unplug of a downstream port.
    // It takes the next sequence number, shared with the Notifications.
    function bit [31:0] hot_plug(int adp, bit unplugged);
      bit [31:0] dw3;
      dw3 = '0;
      dw3[5:0] = 6'(adp);
      dw3[30:29] = notif_seq;
      dw3[31] = unplugged;
      notif_seq++;
      return dw3;
    endfunction

    function dws_t notification(bit [7:0] code, int adp);
      dws_t none;
      bit [31:0] dw3;
      dw3 = '0;
      dw3[7:0] = code;
      dw3[13:8] = 6'(adp);
      dw3[31:30] = notif_seq;
      notif_seq++;
      return make_ctl(topology(), dw3, none);
    endfunction

    // Duplicate filter: sequence number and CRC of the last answered request
    bit dup_valid;
    bit [1:0] dup_seq;
    bit [31:0] dup_crc;

    // A control packet from the Upstream Adapter. action: 0 response,
    // 1 error notification, 2 forwarded to out_adp unchanged, 3 dropped
    function dws_t control_down(bit [3:0] pdf, dws_t body, output int action, output int out_adp);
      bit [7:0] code;
      int error_adp;
      int where;
      bit is_error;
      dws_t none;
      action  = 3;
      out_adp = 0;
      if (!ctl_crc_ok(body) || body.size() < 3) begin
        counters[0][CntCtl]++;
        return none;
      end
      where = route_down({body[0][23:0], body[1]}, code, error_adp);
      if (where > 0) begin
        action  = 2;
        out_adp = where;
        return body;
      end
      if (where == 0) begin
        counters[0][CntCtl]++;
        action = 1;
        return notification(code, error_adp);
      end
      if (!(pdf inside {PdfRead, PdfWrite}) || body.size() < 4) begin
        counters[0][CntCtl]++;
        return none;
      end
      body   = serve(pdf, body, is_error);
      action = is_error ? 1 : 0;
      return body;
    endfunction

    // A local Read or Write Request. Returns the response body, or a
    // notification body with is_error set.
    function dws_t serve(bit [3:0] pdf, dws_t body, output bit is_error);
      bit [31:0] dw3;
      int space;
      int adp;
      int addr;
      int size;
      int data_dws;
      bit [7:0] code;
      bit [31:0] crc;
      dws_t data;
      dws_t none;
      dw3 = body[2];
      addr = dw3[12:0];
      size = dw3[18:13];
      adp = dw3[24:19];
      space = dw3[26:25];
      crc = body[body.size()-1];
      data_dws = body.size() - 4;
      code = check_request(space, adp, addr, size, data_dws, pdf == PdfWrite);
      is_error = (code != 0);
      if (is_error) begin
        dup_valid = 0;
        counters[0][CntCtl]++;
        return notification(code, adp);
      end
      // The response carries the TopologyID from before the write, which the
      // specification leaves open for a write of ROUTER_CS_2 or 3
      if (pdf == PdfWrite) begin
        bit [55:0] route_back;
        route_back = topology();
        if (!(dup_valid && dup_seq == dw3[28:27] && dup_crc == crc))
          for (int i = 0; i < size; i++) write_dw(space, adp, addr + i, body[3+i]);
        dup_valid = 1;
        dup_seq   = dw3[28:27];
        dup_crc   = crc;
        return make_ctl(route_back, dw3, none);
      end
      for (int i = 0; i < size; i++) data.push_back(read_dw(space, adp, addr + i));
      dup_valid = 1;
      dup_seq   = dw3[28:27];
      dup_crc   = crc;
      return make_ctl(topology(), dw3, data);
    endfunction
  endclass

endpackage
