// Reference model of the PCIe adapter, with its own copy of the PDF codes and layouts
package hu_pcie_ref_pkg;

  typedef byte unsigned bytes_t[$];

  // Tunneled packet PDFs
  localparam bit [3:0] PdfOrdSet = 4'h1;
  localparam bit [3:0] PdfEi = 4'h2;
  localparam bit [3:0] PdfTlp = 4'h3;
  localparam bit [3:0] PdfNext = 4'h4;
  localparam bit [3:0] PdfPerstOn = 4'h5;
  localparam bit [3:0] PdfPerstOff = 4'h6;
  localparam bit [3:0] PdfEdb = 4'h7;

  // Sizes
  localparam int SegBytes = 252;
  localparam int MaxTlpBytes = 4128;
  localparam int MaxDllpBytes = 252;
  localparam int OrdSetBytes = 16;
  localparam int PerstPeriod = 1024;  // also the repeat of the electrical idle state
  localparam int PortBeatBytes = 32;

  // Error counters by DW of the counters space
  localparam int CntNoPath = 2;
  localparam int CntFraming = 3;
  localparam int CntPoisoned = 5;
  localparam int CntLinkDiscard = 6;
  localparam int NumCnt = 8;

  localparam bit KindTlp = 1'b0;
  localparam bit KindDllp = 1'b1;

  // A packet as the port sends it. data may hold more or fewer bytes than
  // len when the port breaks its framing.
  typedef struct {
    bit     kind;
    int     len;
    bytes_t data;
    bit     nullify;
  } port_pkt_t;

  // A packet the adapter must deliver to the port. A nullified TLP may stop
  // anywhere from min_bytes to max_bytes, and its bytes are a prefix of data.
  typedef struct {
    bit     kind;
    int     len;
    bytes_t data;
    bit     nullify;
    int     min_bytes;
    int     max_bytes;
  } port_exp_t;

  // A tunneled packet: its payload from the first DW on, without padding
  typedef struct {
    bit [3:0] pdf;
    bytes_t   data;
    bit       poison;
  } tun_pkt_t;

  // Payload DWs hold byte 0 in bits 31:24, and a 128-bit ordered set holds
  // byte 4k+j in bits 32k+31-8j

  function automatic void push_dw(ref bytes_t q, input bit [31:0] dw);
    for (int j = 0; j < 4; j++) q.push_back(dw[31-8*j-:8]);
  endfunction

  function automatic bit [31:0] first_dw(input bytes_t q);
    bit [31:0] dw;
    dw = '0;
    for (int j = 0; j < 4 && j < q.size(); j++) dw[31-8*j-:8] = q[j];
    return dw;
  endfunction

  function automatic bit [31:0] pre_header(input bit kind, input bit [3:0] tag, input int len);
    bit [31:0] dw;
    dw = '0;
    dw[31] = kind;
    dw[27:24] = tag;
    dw[12:0] = 13'(len);
    return dw;
  endfunction

  function automatic bit [31:0] seg_dw(input bit [3:0] tag, input int index);
    bit [31:0] dw;
    dw = '0;
    dw[27:24] = tag;
    dw[4:0] = 5'(index);
    return dw;
  endfunction

  function automatic tun_pkt_t tun(input bit [3:0] pdf, input bit [31:0] dw);
    tun_pkt_t t;
    t.pdf = pdf;
    t.poison = 1'b0;
    t.data = {};
    push_dw(t.data, dw);
    return t;
  endfunction

  // Segment k of a packet: bytes 252k to 252k+251 of data, behind dw
  function automatic tun_pkt_t segment(input bit [3:0] pdf, input bit [31:0] dw, input bytes_t data,
                                       input int k, input int limit);
    tun_pkt_t t;
    int last;
    t = tun(pdf, dw);
    last = SegBytes * k + SegBytes - 1;
    if (last > limit - 1) last = limit - 1;
    for (int i = SegBytes * k; i <= last; i++) t.data.push_back(data[i]);
    return t;
  endfunction

  function automatic int segments(input int bytes);
    return (bytes + SegBytes - 1) / SegBytes;
  endfunction

  function automatic tun_pkt_t ord_set(input bit [127:0] set);
    tun_pkt_t t;
    t.pdf = PdfOrdSet;
    t.poison = 1'b0;
    t.data = {};
    for (int k = 0; k < OrdSetBytes; k++) t.data.push_back(set[32*(k/4)+31-8*(k%4)-:8]);
    return t;
  endfunction

  function automatic bit [127:0] ord_set_bits(input bytes_t q);
    bit [127:0] set;
    set = '0;
    for (int k = 0; k < OrdSetBytes && k < q.size(); k++) set[32*(k/4)+31-8*(k%4)-:8] = q[k];
    return set;
  endfunction

  // -------------------------------------------------------------------------
  // Transmit: port packets into tunneled packets

  class pcie_tx_model;
    bit [3:0] tag;
    int unsigned count[NumCnt];

    // A packet the port has begun and not finished, and the bytes of it
    // taken so far. While it is open the adapter is not idle.
    bit open;
    port_pkt_t part;
    int part_bytes;

    function new();
      tag = '0;
      open = 1'b0;
      foreach (count[i]) count[i] = 0;
    endfunction

    // Tunneled packets of one packet taken while the adapter is active
    function void packet(input port_pkt_t p, ref tun_pkt_t out[$]);
      int keep;
      int pieces;
      bit broken;
      bit nullify;

      // framing that cannot be tunneled at all
      if (p.len == 0 || p.len > MaxTlpBytes || (p.kind == KindDllp && p.len > MaxDllpBytes)) begin
        count[CntFraming]++;
        return;
      end
      broken = (p.data.size() != p.len);

      if (p.kind == KindDllp) begin
        if (broken) begin
          count[CntFraming]++;
          return;
        end
        out.push_back(segment(PdfTlp, pre_header(KindDllp, 4'h0, p.len), p.data, 0, p.len));
        return;
      end

      // TLP: cut at len, nullified when broken or flagged
      keep = (p.data.size() < p.len) ? p.data.size() : p.len;
      nullify = p.nullify || broken;
      if (broken) count[CntFraming]++;
      // The 3h waits for the port beat that holds byte 251, so a TLP that
      // ends badly in that beat or before it is dropped whole
      if (nullify && (keep - 1) / PortBeatBytes <= (SegBytes - 1) / PortBeatBytes) return;
      tlp_segments(p, keep, nullify, out);
    endfunction

    // Segments of the first keep bytes of a TLP, the last one a 7h when it
    // is nullified
    function void tlp_segments(input port_pkt_t p, input int keep, input bit nullify,
                               ref tun_pkt_t out[$]);
      int pieces;
      pieces = segments(keep);
      for (int k = 0; k < pieces; k++) begin
        if (nullify && k == pieces - 1) out.push_back(tun(PdfEdb, seg_dw(tag, k)));
        else if (k == 0)
          out.push_back(segment(PdfTlp, pre_header(KindTlp, tag, p.len), p.data, 0, keep));
        else out.push_back(segment(PdfNext, seg_dw(tag, k), p.data, k, keep));
      end
      tag++;
    endfunction

    // The port has handed over the first bytes of p, whole beats, and the
    // adapter was active at its first beat. Any segment complete within
    // them leaves as usual, so the caller queues what this returns before
    // the port drives the beats.
    function void taken(input port_pkt_t p, input int bytes, ref tun_pkt_t out[$]);
      open = 1'b1;
      part = p;
      part_bytes = bytes;
      if (p.kind == KindTlp && bytes > SegBytes) begin
        tun_pkt_t whole[$];
        bit [3:0] saved;
        saved = tag;
        tlp_segments(p, bytes, 1'b0, whole);
        tag = saved;
        for (int k = 0; k < bytes / SegBytes; k++) out.push_back(whole[k]);
      end
    endfunction

    // The port stops inside the open packet, because its link went down or
    // an Upstream adapter asserted its PERST#. The adapter ends the packet
    // after the bytes taken, as nullified and without a count. A DLLP, and a
    // TLP with no complete segment, are dropped whole. Any other TLP ends
    // with a 7h of the index after its last complete segment, since the end
    // comes after the beats taken. Whatever the port sends of the packet
    // later is dropped too, and the 7h is sent only while the adapter is
    // active.
    function void stop(input bit active, ref tun_pkt_t out[$]);
      if (!open) return;
      open = 1'b0;
      if (part.kind == KindDllp || part_bytes < SegBytes) return;
      if (active) out.push_back(tun(PdfEdb, seg_dw(tag, part_bytes / SegBytes)));
      tag++;
    endfunction

    // Nothing of a port packet is held open
    function bit idle();
      return !open;
    endfunction

    // Take back the packets from index first on, which the adapter dropped
    // before they left. The tag moves on only when a TLP's 3h leaves, so
    // each 3h of a TLP among them gives its tag back.
    function void withdraw(ref tun_pkt_t out[$], input int first);
      while (out.size() > first) begin
        tun_pkt_t t;
        bit [31:0] dw;
        t  = out.pop_back();
        dw = first_dw(t.data);
        if (t.pdf == PdfTlp && dw[31] == KindTlp) tag--;
      end
    endfunction

    // A packet taken while the adapter is not active
    function void dropped(input port_pkt_t p);
      count[CntNoPath]++;
    endfunction

    function tun_pkt_t ei(input bit idle);
      return tun(PdfEi, {31'h0, idle});
    endfunction

    function tun_pkt_t perst(input bit asserted);
      return tun(asserted ? PdfPerstOn : PdfPerstOff, 32'h0);
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Receive: tunneled packets into port packets, state and counts

  class pcie_rx_model;
    bit upstream;
    bit pe;
    bit link_up;
    bit sleep;
    bit perst;  // an Upstream adapter's PERST# output, 1 while asserted
    bit ei;

    // the open TLP
    bit open;
    int open_len;
    bit [3:0] open_tag;
    int next_index;
    bytes_t so_far;

    int unsigned count[NumCnt];
    port_exp_t port_q[$];
    bit [127:0] os_q[$];
    bit ei_q[$];
    bit perst_q[$];

    function new(input bit upstream);
      this.upstream = upstream;
      pe = 1'b0;
      link_up = 1'b0;
      sleep = 1'b0;
      perst = 1'b1;
      ei = 1'b1;
      open = 1'b0;
      so_far = {};
      foreach (count[i]) count[i] = 0;
    endfunction

    function void set_ei(input bit idle);
      if (idle == ei) return;
      ei = idle;
      ei_q.push_back(idle);
    endfunction

    // End the open TLP with nullify after its bytes so far and from none to
    // extra bytes more of partial
    function void nullify(input bytes_t partial, input int extra);
      port_exp_t e;
      if (!open) return;
      e.kind = KindTlp;
      e.len = open_len;
      e.nullify = 1'b1;
      e.data = so_far;
      e.min_bytes = so_far.size();
      for (int i = 0; i < extra; i++) e.data.push_back(partial[i]);
      e.max_bytes = e.data.size();
      port_q.push_back(e);
      open   = 1'b0;
      so_far = {};
    endfunction

    // End the open TLP with nullify after exactly its bytes so far
    function void cut(input int counter);
      bytes_t none;
      if (!open) return;
      if (counter >= 0) count[counter]++;
      nullify(none, 0);
    endfunction

    function void set_perst(input bit asserted);
      if (!upstream || asserted == perst) return;
      if (asserted) cut(CntLinkDiscard);
      perst = asserted;
      perst_q.push_back(asserted);
    endfunction

    function void set_pe(input bit enable);
      if (!enable && pe) begin
        cut(CntFraming);
        set_ei(1'b1);
        set_perst(1'b1);
      end
      pe = enable;
    endfunction

    function void set_link_up(input bit up);
      if (!up) cut(CntLinkDiscard);
      link_up = up;
    endfunction

    // Entry 8 invalid or its output link down, with PE set
    function void tunnel_down();
      cut(CntFraming);
    endfunction

    function void set_sleep(input bit asleep);
      sleep = asleep;
      if (asleep) set_perst(1'b1);
    endfunction

    // Upstream loss, with PE cleared by it. The loss clears every store in
    // its cycle, so the bytes held for a part beat may be lost with it.
    function void clear();
      if (open) begin
        cut(-1);
        port_q[$].min_bytes -= port_q[$].min_bytes % PortBeatBytes;
      end
      set_perst(1'b1);
      set_ei(1'b1);
      pe = 1'b0;
    endfunction

    // Bytes of a segment after its first DW
    function automatic bytes_t body(input tun_pkt_t t);
      bytes_t q;
      for (int i = 4; i < t.data.size(); i++) q.push_back(t.data[i]);
      return q;
    endfunction

    // Bytes segment next_index of the open TLP should carry
    function int owed();
      int room;
      room = open_len - so_far.size();
      return (room < SegBytes) ? room : SegBytes;
    endfunction

    // Take the bytes of segment next_index of the open TLP
    function void take(input bytes_t q);
      int want;
      want = owed();
      if (q.size() != want) begin
        // short or long: its bytes up to the length, then nullify
        count[CntFraming]++;
        for (int i = 0; i < want && i < q.size(); i++) so_far.push_back(q[i]);
        nullify(q, 0);
        return;
      end
      for (int i = 0; i < want; i++) so_far.push_back(q[i]);
      next_index++;
      if (so_far.size() == open_len) begin
        port_exp_t e;
        e.kind = KindTlp;
        e.len = open_len;
        e.nullify = 1'b0;
        e.data = so_far;
        e.min_bytes = open_len;
        e.max_bytes = open_len;
        port_q.push_back(e);
        open   = 1'b0;
        so_far = {};
      end
    endfunction

    function void open_tlp(input bit [31:0] dw);
      open = 1'b1;
      open_len = dw[12:0];
      open_tag = dw[27:24];
      next_index = 0;
      so_far = {};
    endfunction

    function bit pre_header_ok(input bit [31:0] dw);
      int len;
      len = dw[12:0];
      if (dw[31] == KindDllp) return len <= MaxDllpBytes;
      return len != 0 && len <= MaxTlpBytes;
    endfunction

    function void receive(input tun_pkt_t t);
      bit [31:0] dw;
      bytes_t q;
      bit data;
      dw = first_dw(t.data);
      q = body(t);
      data = t.pdf inside {PdfTlp, PdfNext, PdfEdb};

      // PE, then link and PERST#, then poison
      if (!pe) begin
        count[CntNoPath]++;
        return;
      end
      if (data && (!link_up || (upstream && perst))) begin
        count[CntLinkDiscard]++;
        return;
      end
      if (t.poison) begin
        count[CntPoisoned]++;
        if (t.pdf == PdfTlp && dw[31] == KindTlp && pre_header_ok(dw)) begin
          cut(-1);
          open_tlp(dw);
          nullify(q, (q.size() < owed()) ? q.size() : owed());
        end else if (t.pdf == PdfNext && open) begin
          nullify(q, (q.size() < owed()) ? q.size() : owed());
        end else if (data) begin
          cut(-1);
        end
        return;
      end

      unique case (t.pdf)
        PdfOrdSet: begin
          if (t.data.size() != OrdSetBytes) count[CntFraming]++;
          else os_q.push_back(ord_set_bits(t.data));
        end
        PdfEi: begin
          if (t.data.size() != 4) count[CntFraming]++;
          else set_ei(dw[0]);
        end
        PdfPerstOn, PdfPerstOff: begin
          if (t.data.size() != 4 || !upstream) count[CntFraming]++;
          else if (t.pdf == PdfPerstOn) set_perst(1'b1);
          else if (!sleep) set_perst(1'b0);
        end
        PdfTlp: begin
          if (!pre_header_ok(dw)) begin
            count[CntFraming]++;
            cut(-1);
          end else if (dw[31] == KindDllp) begin
            if (q.size() != int'(dw[12:0])) begin
              count[CntFraming]++;
              cut(-1);
            end else begin
              port_exp_t e;
              cut(CntFraming);
              e.kind = KindDllp;
              e.len = q.size();
              e.data = q;
              e.nullify = 1'b0;
              e.min_bytes = q.size();
              e.max_bytes = q.size();
              port_q.push_back(e);
            end
          end else begin
            if (open) cut(CntFraming);
            open_tlp(dw);
            take(q);
          end
        end
        PdfNext, PdfEdb: begin
          if (t.pdf == PdfEdb && t.data.size() != 4) begin
            count[CntFraming]++;
          end else if (!open) begin
            count[CntFraming]++;
          end else if (dw[27:24] != open_tag || int'(dw[4:0]) != next_index) begin
            cut(CntFraming);
          end else if (t.pdf == PdfEdb) begin
            cut(-1);
          end else begin
            take(q);
          end
        end
        default: count[CntFraming]++;
      endcase
    endfunction
  endclass

endpackage
