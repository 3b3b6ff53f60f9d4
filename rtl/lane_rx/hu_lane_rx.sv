// Lane ingress. Each arriving beat is registered with its framing, the header
// is taken from its start DW and corrected before the HopID addresses the path
// table, and a start is checked at cycle 3. An accepted packet then leaves one
// internal beat per cycle, each cut from a window of three lane beats at a
// fixed delay, so the first beat is enqueued at cycle 4 at every start DW and
// the spacing rule keeps two packets from ever meeting. Credit records come
// from hu_lane_rx_credit.
module hu_lane_rx #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             clear,
           hu_lane_rx_if.dst lane,
           hu_link_if.user   link,
    input  logic             link_up_pin,
    input  logic             link_recovery_pin,
           hu_lookup_if.user lookup,
           hu_pathev_if.dst  pathev,
           hu_enq_if.src     enq,
           hu_cret_if.rx     cret,
           hu_crec_if.src    crec,
    output logic             lr_req,
           hu_cnt_if.src     cnt
);

  import hu_pkg::*;
  import hu_own_pkg::*;

  localparam int unsigned HdrBits = 32;
  localparam int unsigned HecBits = 8;
  localparam int unsigned WindowDws = 2 * BeatDws + 2;
  localparam int unsigned WindowBits = $clog2(WindowDws);
  localparam logic [6:0] TotalMax = 7'h7F;

  typedef logic [BeatDws-1:0] dwmask_t;
  typedef logic [6:0] dwtotal_t;  // payload DWs, saturating
  typedef logic [2:0] beatidx_t;  // internal beat of a packet
  typedef logic [BeatBytes-1:0] bytemask_t;
  typedef logic [WindowBits-1:0] winidx_t;

  // Framing of one lane beat. The cont fields describe the packet that was
  // open when the beat arrived, the start fields the packet that starts in it.
  typedef struct packed {
    dwidx_t   sop_dw;
    dwmask_t  start_mask;
    logic     start_close;
    dwtotal_t start_total;
    dwmask_t  cont_mask;
    logic     cont_close;
    dwtotal_t cont_total;
    logic     stray;
  } frame_t;

  // Syndrome of a single-bit error in header bit i. The HEC bits give their
  // own bit; a covered bit gives the CRC of that bit alone, since the
  // initial value and XorOut cancel in the syndrome.
  function automatic logic [HdrBits-1:0][HecBits-1:0] syndrome_table();
    logic [HdrBits-1:0][HecBits-1:0] table_;
    for (int i = 0; i < HdrBits; i++) begin
      if (i < HecBits) table_[i] = HecBits'(1) << i;
      else table_[i] = hec_calc(24'(1) << (i - HecBits)) ^ hec_calc(24'd0);
    end
    return table_;
  endfunction

  localparam logic [HdrBits-1:0][HecBits-1:0] SyndromeTable = syndrome_table();

  function automatic dwmask_t dws_upto(input dwidx_t last);
    dwmask_t mask;
    for (int k = 0; k < BeatDws; k++) mask[k] = (dwidx_t'(k) <= last);
    return mask;
  endfunction

  function automatic dwmask_t dws_from(input dwidx_t first, input dwidx_t last);
    dwmask_t mask;
    for (int k = 0; k < BeatDws; k++) mask[k] = (dwidx_t'(k) >= first) && (dwidx_t'(k) <= last);
    return mask;
  endfunction

  // Payload DWs D from the Length field
  function automatic dwtotal_t payload_dws(input logic [7:0] length);
    if (length == '0) return dwtotal_t'(64);
    return dwtotal_t'(length[7:2]) + dwtotal_t'(length[1:0] != '0);
  endfunction

  // Index of the last internal beat, max(1, ceil((D-1)/8)) - 1
  function automatic beatidx_t last_beat(input logic [7:0] length);
    dwtotal_t dws;
    dws = payload_dws(length);
    return (dws <= dwtotal_t'(9)) ? '0 : beatidx_t'((dws - dwtotal_t'(2)) >> 3);
  endfunction

  // Bytes of the last internal beat inside the Length. The head DW takes
  // bytes 0 to 3, so a Length of 4 or less leaves that beat empty.
  function automatic bytemask_t tail_bytes(input logic [7:0] length);
    logic [4:0] last_byte;
    bytemask_t mask;
    last_byte = length[4:0] - 5'd5;
    for (int b = 0; b < BeatBytes; b++) mask[b] = (5'(b) <= last_byte);
    if (length != '0 && length <= 8'd4) mask = '0;
    return mask;
  endfunction

  function automatic dw_t head_bytes(input logic [7:0] length);
    dw_t mask;
    for (int b = 0; b < 4; b++) mask[31-8*b-:8] = {8{length == '0 || 8'(b) < length}};
    return mask;
  endfunction

  function automatic beat_t expand_mask(input bytemask_t mask);
    beat_t bits;
    for (int b = 0; b < BeatBytes; b++) begin
      bits[32*(b/4)+24-8*(b%4)+:8] = {8{mask[b]}};
    end
    return bits;
  endfunction

  function automatic dwtotal_t add_total(input dwtotal_t total, input logic [3:0] dws);
    logic [7:0] sum;
    sum = 8'(total) + 8'(dws);
    return sum[7] ? TotalMax : sum[6:0];
  endfunction

  // The router clear and the path change event reach many units, so each
  // takes them through a register of its own and acts on that copy alone.
  // An event still presented in the clear cycle is dropped with the rest.
  logic        clear_q;
  logic        pathev_valid_q;
  hopid_t      pathev_hopid_q;
  path_entry_t pathev_old_q;
  path_entry_t pathev_new_q;
  hu_pathev_if pathev_q ();

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) pathev_valid_q <= 1'b0;
    else pathev_valid_q <= pathev.valid;
  end

  always_ff @(posedge clk) begin
    pathev_hopid_q <= pathev.hopid;
    pathev_old_q   <= pathev.old_entry;
    pathev_new_q   <= pathev.new_entry;
  end

  assign pathev_q.valid = pathev_valid_q;
  assign pathev_q.hopid = pathev_hopid_q;
  assign pathev_q.old_entry = pathev_old_q;
  assign pathev_q.new_entry = pathev_new_q;

  // A beat counts by the port pins of its own cycle, as the link unit's
  // state lags them by a cycle. Credit records keep that registered state.
  logic link_ok;
  assign link_ok = link_up_pin && !link_recovery_pin;

  // Framing of the arriving beat
  logic     open_q;
  dwtotal_t total_q;
  logic     in_valid;
  logic     in_sop;
  logic     in_eop;
  logic     ends_open;
  logic     one_beat;
  dwidx_t   start_end_dw;
  logic     open_next;
  frame_t   in_frame;
  dw_t      lane_hdr;

  assign in_valid = lane.valid && link_ok;
  assign in_sop = in_valid && lane.sop;
  assign in_eop = in_valid && lane.eop;
  assign ends_open = in_eop && (!lane.sop || lane.eop_dw < lane.sop_dw);
  assign one_beat = in_sop && lane.eop && (lane.eop_dw >= lane.sop_dw);
  assign start_end_dw = one_beat ? lane.eop_dw : dwidx_t'(BeatDws - 1);
  assign lane_hdr = lane.data[32*lane.sop_dw+:32];

  always_comb begin
    logic [3:0] cont_dws;
    in_frame = '0;
    cont_dws = '0;
    if (open_q && in_valid && ends_open) begin
      in_frame.cont_mask = dws_upto(lane.eop_dw);
      cont_dws = 4'(lane.eop_dw) + 4'd1;
    end else if (open_q && in_valid && !lane.sop && !lane.eop) begin
      in_frame.cont_mask = '1;
      cont_dws = 4'(BeatDws);
    end
    in_frame.cont_close = open_q && (!in_valid || lane.sop || lane.eop);
    in_frame.cont_total = add_total(total_q, cont_dws);
    in_frame.sop_dw = lane.sop_dw;
    in_frame.start_mask = in_sop ? dws_from(lane.sop_dw, start_end_dw) : '0;
    in_frame.start_close = one_beat;
    in_frame.start_total = dwtotal_t'(start_end_dw) - dwtotal_t'(lane.sop_dw);
    in_frame.stray = in_valid && !lane.sop && !open_q;
  end

  assign open_next = in_sop ? !one_beat : (open_q && in_valid && !lane.eop);

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_next;
    end
  end

  always_ff @(posedge clk) begin
    total_q <= in_sop ? in_frame.start_total : in_frame.cont_total;
  end

  // Stage 0: input register
  logic   s0_valid_q;
  logic   s0_sop_q;
  frame_t s0_frame_q;
  beat_t  s0_data_q;
  dw_t    s0_hdr_q;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      s0_valid_q <= 1'b0;
      s0_sop_q   <= 1'b0;
      s0_frame_q <= '0;
    end else begin
      s0_valid_q <= in_valid;
      s0_sop_q   <= in_sop;
      s0_frame_q <= in_frame;
    end
  end

  always_ff @(posedge clk) begin
    s0_data_q <= lane.data;
    s0_hdr_q  <= lane_hdr;
  end

  // Stage 1: HEC syndrome
  logic                 s1_valid_q;
  logic                 s1_sop_q;
  frame_t               s1_frame_q;
  beat_t                s1_data_q;
  dw_t                  s1_hdr_q;
  logic   [HecBits-1:0] s1_syndrome_q;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      s1_valid_q <= 1'b0;
      s1_sop_q   <= 1'b0;
      s1_frame_q <= '0;
    end else begin
      s1_valid_q <= s0_valid_q;
      s1_sop_q   <= s0_sop_q;
      s1_frame_q <= s0_frame_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_data_q     <= s0_data_q;
    s1_hdr_q      <= s0_hdr_q;
    s1_syndrome_q <= hec_calc(s0_hdr_q[31:8]) ^ s0_hdr_q[7:0];
  end

  // Stage 2: correction, then the path lookup
  logic [HdrBits-1:0] flip;
  // The reserved bits and the HEC are not needed once the header is corrected.
  // verilator lint_off UNUSEDSIGNAL
  hdr_t               fixed_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic               hec_bad;
  logic               hec_fixed;

  always_comb begin
    for (int i = 0; i < HdrBits; i++) flip[i] = (s1_syndrome_q == SyndromeTable[i]);
    fixed_hdr = hdr_t'(s1_hdr_q ^ flip);
    hec_fixed = (s1_syndrome_q != '0) && (flip != '0);
    hec_bad   = (s1_syndrome_q != '0) && (flip == '0);
  end

  assign lookup.req   = s1_valid_q && s1_sop_q && !hec_bad;
  assign lookup.hopid = fixed_hdr.hopid;

  logic         s2_valid_q;
  logic         s2_sop_q;
  frame_t       s2_frame_q;
  beat_t        s2_data_q;
  logic   [3:0] s2_pdf_q;
  logic         s2_suppid_q;
  hopid_t       s2_hopid_q;
  logic   [7:0] s2_length_q;
  logic         s2_bad_q;
  logic         s2_fixed_q;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      s2_valid_q <= 1'b0;
      s2_sop_q   <= 1'b0;
      s2_frame_q <= '0;
      s2_bad_q   <= 1'b0;
      s2_fixed_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_sop_q   <= s1_sop_q;
      s2_frame_q <= s1_frame_q;
      s2_bad_q   <= hec_bad;
      s2_fixed_q <= hec_fixed;
    end
  end

  always_ff @(posedge clk) begin
    s2_data_q   <= s1_data_q;
    s2_pdf_q    <= fixed_hdr.pdf;
    s2_suppid_q <= fixed_hdr.suppid;
    s2_hopid_q  <= fixed_hdr.hopid;
    s2_length_q <= fixed_hdr.length;
  end

  // Stage 3: checks of a start
  logic     start_good;
  logic     path_missing;
  logic     in_window;
  logic     accept;
  logic     drop_nopath;
  logic     drop_overrun;
  beatidx_t window_q;

  assign start_good = s2_sop_q && !s2_bad_q;
  assign path_missing = !lookup.entry.dw1.valid;
  assign in_window = (window_q != '0);
  assign accept = start_good && !path_missing && !in_window;
  assign drop_nopath = start_good && path_missing;
  assign drop_overrun = start_good && !path_missing && in_window;

  // Spacing window: cycles left before the next start may come. Every start
  // with a good or corrected header reloads it, an overrun included.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      window_q <= '0;
    end else if (start_good) begin
      window_q <= last_beat(s2_length_q);
    end else if (window_q != '0) begin
      window_q <= window_q - beatidx_t'(1);
    end
  end

  // Packet being sent. A first beat takes its values from stage 2, later
  // beats from the registers loaded with the first.
  logic      emit_q;
  beatidx_t  index_q;
  beatidx_t  last_q;
  dwidx_t    shift_q;
  dwtotal_t  dws_q;
  bytemask_t tail_q;

  logic      sending;
  beatidx_t  index;
  beatidx_t  last;
  dwidx_t    shift;
  dwtotal_t  dws;
  bytemask_t tail;

  assign sending = accept || emit_q;
  assign index = emit_q ? index_q : '0;
  assign last = emit_q ? last_q : last_beat(s2_length_q);
  assign shift = emit_q ? shift_q : s2_frame_q.sop_dw;
  assign dws = emit_q ? dws_q : payload_dws(s2_length_q);
  assign tail = emit_q ? tail_q : tail_bytes(s2_length_q);

  // Window of lane DWs: stage 2, stage 1, then DWs 0 and 1 of stage 0. Beat
  // i of a packet that started in cycle t is cut here in cycle t + 3 + i,
  // when stage 2 holds lane beat i of the packet. Only the packet's own DWs
  // are marked valid, so DWs past its delivered end read as zero.
  dw_t                      win_data    [WindowDws];
  logic     [WindowDws-1:0] win_valid;
  logic                     open_after2;
  logic                     open_after1;
  dwtotal_t                 total;

  always_comb begin
    for (int k = 0; k < BeatDws; k++) begin
      win_data[k] = s2_data_q[32*k+:32];
      win_data[BeatDws+k] = s1_data_q[32*k+:32];
    end
    win_data[2*BeatDws] = s0_data_q[31:0];
    win_data[2*BeatDws+1] = s0_data_q[63:32];

    open_after2 = emit_q ? !s2_frame_q.cont_close : !s2_frame_q.start_close;
    open_after1 = open_after2 && !s1_frame_q.cont_close;
    win_valid[BeatDws-1:0] = emit_q ? s2_frame_q.cont_mask : s2_frame_q.start_mask;
    win_valid[2*BeatDws-1:BeatDws] = open_after2 ? s1_frame_q.cont_mask : '0;
    win_valid[WindowDws-1:2*BeatDws] = open_after1 ? s0_frame_q.cont_mask[1:0] : '0;

    if (open_after1) total = s0_frame_q.cont_total;
    else if (open_after2) total = s1_frame_q.cont_total;
    else if (emit_q) total = s2_frame_q.cont_total;
    else total = s2_frame_q.start_total;
  end

  // Realignment: beat DW j is window DW shift + 2 + j, the head DW is
  // window DW shift + 1
  beat_t cut;
  dw_t   head_dw;
  logic  more;
  logic  last_by_length;
  logic  eop;
  logic  poison;
  beat_t out_data;

  always_comb begin
    for (int j = 0; j < BeatDws; j++) begin
      winidx_t pick;
      pick = winidx_t'(shift) + winidx_t'(j + 2);
      cut[32*j+:32] = win_valid[pick] ? win_data[pick] : '0;
    end
    head_dw = win_valid[winidx_t'(shift)+winidx_t'(1)] ? win_data[winidx_t'(shift)+winidx_t'(1)] :
        '0;
    more = win_valid[winidx_t'(shift)+winidx_t'(BeatDws+2)];
  end

  // A beat is the last when the packet's DWs stop inside it or it is the
  // last one its Length allows. The delivered total then tells an early or
  // a late end from an exact one.
  assign last_by_length = (index == last);
  assign eop = !more || last_by_length;
  assign poison = (total != dws);
  assign out_data = last_by_length ? (cut & expand_mask(tail)) : cut;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      emit_q  <= 1'b0;
      index_q <= '0;
    end else if (sending) begin
      emit_q  <= !eop;
      index_q <= index + beatidx_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      last_q  <= last;
      shift_q <= shift;
      dws_q   <= dws;
      tail_q  <= tail;
    end
  end

  // Enqueue register
  pkt_desc_t desc;
  logic      enq_valid_q;
  logic      enq_sop_q;
  logic      enq_eop_q;
  logic      enq_poison_q;
  beat_t     enq_data_q;
  pkt_desc_t enq_desc_q;

  always_comb begin
    desc = '0;
    desc.head_valid = 1'b1;
    desc.head = head_dw & head_bytes(s2_length_q);
    desc.pdf = s2_pdf_q;
    desc.suppid = s2_suppid_q;
    desc.len = hdr_len(s2_length_q);
    desc.in_adp = adp_t'(Adp);
    desc.in_hopid = s2_hopid_q;
    desc.out_adp = adp_t'(lookup.entry.dw0.out_adapter);
    desc.out_hopid = lookup.entry.dw0.out_hopid;
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      enq_valid_q  <= 1'b0;
      enq_sop_q    <= 1'b0;
      enq_eop_q    <= 1'b0;
      enq_poison_q <= 1'b0;
    end else begin
      enq_valid_q  <= sending;
      enq_sop_q    <= accept;
      enq_eop_q    <= sending && eop;
      enq_poison_q <= sending && eop && poison;
    end
  end

  always_ff @(posedge clk) begin
    if (sending) enq_data_q <= out_data;
    if (accept) enq_desc_q <= desc;
  end

  assign enq.valid = enq_valid_q;
  assign enq.sop = enq_sop_q;
  assign enq.eop = enq_eop_q;
  assign enq.poison = enq_poison_q;
  assign enq.data = enq_data_q;
  assign enq.desc = enq_desc_q;

  // Error counters and the Link Recovery request. A stray beat never meets
  // the end of a poisoned packet in one cycle: the beat that stage 2 holds
  // while a packet's last beat is cut belongs to that packet.
  logic   [NumErrCnt-1:0] err_q;
  logic                   lr_req_q;
  logic                   own_drop_q;
  hopid_t                 own_drop_hopid_q;
  logic                   framing;

  assign framing = (sending && eop && poison) || (s2_valid_q && s2_frame_q.stray);

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      err_q <= '0;
      lr_req_q <= 1'b0;
      own_drop_q <= 1'b0;
    end else begin
      err_q <= '0;
      err_q[ErrHecCorrected] <= s2_sop_q && s2_fixed_q;
      err_q[ErrHecDropped] <= s2_sop_q && s2_bad_q;
      err_q[ErrNoPath] <= drop_nopath;
      err_q[ErrRxOverrun] <= drop_overrun;
      err_q[ErrFraming] <= framing;
      lr_req_q <= s2_sop_q && s2_bad_q;
      own_drop_q <= (drop_nopath || drop_overrun) && (s2_hopid_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    own_drop_hopid_q <= s2_hopid_q;
  end

  assign cnt.err_inc = err_q;
  assign lr_req = lr_req_q;

  // Counter sets. A one-beat packet can be enqueued and poisoned in the
  // same cycle, so poisoned counts wait per set and go out in cycles with
  // no enqueue to count.
  logic                   entry_counts;
  logic                   count_q;
  logic     [        2:0] set_q;
  logic                   count_enq_q;
  logic     [        2:0] count_enq_set_q;
  logic                   count_wait_q;
  logic     [        2:0] count_wait_set_q;
  logic                   count_take;
  logic     [        2:0] count_set;
  logic                   poison_now;
  logic     [        7:0] owed_q           [CntSets];
  logic     [CntSets-1:0] owed_any;
  logic     [        2:0] owed_pick;
  logic                   set_valid_q;
  logic     [        2:0] set_id_q;
  cnt_set_e               set_kind_q;

  assign entry_counts = lookup.entry.dw1.ce && (lookup.entry.dw1.counter_id < 11'(CntSets));
  assign count_set = emit_q ? set_q : lookup.entry.dw1.counter_id[2:0];

  always_ff @(posedge clk) begin
    if (accept) begin
      count_q <= entry_counts;
      set_q   <= lookup.entry.dw1.counter_id[2:0];
    end
  end

  // A packet counts once the buffer has kept it. The buffer answers a first
  // beat with its drop report in the cycle after the enqueue, and a packet
  // it drops for overflow counts only as a drop, which the buffer sends
  // itself.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      count_enq_q  <= 1'b0;
      count_wait_q <= 1'b0;
    end else begin
      count_enq_q  <= accept && entry_counts;
      count_wait_q <= count_enq_q;
    end
  end

  always_ff @(posedge clk) begin
    count_enq_set_q  <= count_set;
    count_wait_set_q <= count_enq_set_q;
  end

  assign count_take = count_wait_q && !cret.drop_valid;
  assign poison_now = sending && eop && poison && (emit_q ? count_q : entry_counts);

  always_comb begin
    owed_pick = '0;
    for (int n = CntSets - 1; n >= 0; n--) begin
      owed_any[n] = (owed_q[n] != '0);
      if (owed_any[n]) owed_pick = 3'(n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      for (int n = 0; n < CntSets; n++) owed_q[n] <= '0;
      set_valid_q <= 1'b0;
    end else begin
      set_valid_q <= count_take || (owed_any != '0);
      for (int n = 0; n < CntSets; n++) begin
        logic take;
        logic add;
        take = !count_take && (owed_any != '0) && (owed_pick == 3'(n));
        add  = poison_now && (count_set == 3'(n)) && (owed_q[n] != 8'hFF);
        // A step up or down is picked last, because add comes late from the
        // start check, so the increment and decrement are worked out early.
        if (add && !take) owed_q[n] <= owed_q[n] + 8'd1;
        else if (take && !add) owed_q[n] <= owed_q[n] - 8'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    set_id_q   <= count_take ? count_wait_set_q : owed_pick;
    set_kind_q <= count_take ? SetPackets : SetPoisoned;
  end

  assign cnt.set_valid = set_valid_q;
  assign cnt.set_id = 11'(set_id_q);
  assign cnt.set_kind = set_kind_q;

  // Credit records
  hu_lane_rx_credit #(
      .Build(Build),
      .Adp  (Adp)
  ) u_credit (
      .clk           (clk),
      .rst           (rst),
      .clear         (clear_q),
      .link          (link),
      .pathev        (pathev_q),
      .cret          (cret),
      .crec          (crec),
      .own_drop_valid(own_drop_q),
      .own_drop_hopid(own_drop_hopid_q)
  );

endmodule
