// Control unit. Control packets from the crossbar wait in a counted input
// buffer, pass the head DW merge, and are written into a ring of beats while
// their CRC is checked, and a record per packet is queued once the check is
// done. One packet at a time is then routed: forwarded
// unchanged up or down, or executed here as a Read or Write Request whose
// words go through the configuration unit one DW per cycle and whose
// response is assembled with its CRC before it leaves. Notifications and
// Hot Plug Events share the output and go out between packets. Every
// destination has its own share of the store's cells, and a packet whose
// destination has none left is dropped and counted rather than waited on.
module hu_ctl
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
  import hu_ctl_pkg::*;
#(
    parameter build_e Build = BuildHost
) (
    input logic clk,
    input logic rst,
    input logic clear,

    hu_egr_if.egress egr,
    hu_enq_if.src    enq,
    hu_cret_if.rx    cret,
    hu_cfg_if.ctl    cfg,
    hu_notify_if.dst notify[NumPorts],

    input rtr_ctl_t              rtr,
    input logic     [NumAdp-1:0] adp_up,
    input logic                  upstream_loss,

    hu_cnt_if.src cnt,
    output logic idle
);

  localparam int unsigned UpAdp = upstream_adapter(Build);
  localparam int unsigned RingBeats = tx_buf_beats(Build, 0);
  localparam int unsigned PtrBits = $clog2(RingBeats);
  localparam int unsigned DwBits = 32;
  localparam len_t MinCtlLen = len_t'(16);
  localparam int unsigned RouteDws = 3;

  typedef struct packed {
    tag_t        tag;
    logic        ok;
    logic        poison;
    logic [31:0] crc;
  } rec_t;

  // Input buffer entry, in either form
  typedef struct packed {
    beat_t data;
    logic  sop;
    logic  eop;
    logic  poison;
    tag_t  tag;
    logic  head_valid;
    dw_t   head;
  } in_t;

  typedef enum logic [3:0] {
    EsIdle,
    EsHead,
    EsDecide,
    EsFwd,
    EsErr,
    EsPrep,
    EsRdIssue,
    EsRdWait,
    EsWrIssue,
    EsWrWait,
    EsFin,
    EsEmit,
    EsFree
  } estate_e;

  function automatic logic [31:0] reflect32(input logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = value[31-i];
    return result;
  endfunction

  localparam logic [31:0] PolyRefl = reflect32(Crc32Poly);

  typedef logic [31:0][2*32-1:0] step_rows_t;

  // Only the matrix below is built with this bitwise step
  function automatic logic [31:0] feed_dw(input logic [31:0] state, input logic [31:0] dw);
    logic [31:0] s;
    s = state;
    for (int b = 3; b >= 0; b--) begin
      for (int i = 0; i < 8; i++) begin
        if (s[0] ^ dw[8*b+i]) s = (s >> 1) ^ PolyRefl;
        else s = s >> 1;
      end
    end
    return s;
  endfunction

  // One DW step as an XOR tree per bit over {state, DW}
  function automatic step_rows_t step_rows();
    step_rows_t rows;
    logic [2*32-1:0] unit;
    logic [31:0] s;
    rows = '0;
    for (int b = 0; b < 2 * 32; b++) begin
      unit = '0;
      unit[b] = 1'b1;
      s = feed_dw(unit[63:32], unit[31:0]);
      for (int i = 0; i < 32; i++) rows[i][b] = s[i];
    end
    return rows;
  endfunction

  localparam step_rows_t StepRows = step_rows();

  function automatic logic [NumAdp-1:0] lane0_targets();
    logic [NumAdp-1:0] mask;
    mask = '0;
    for (int a = 0; a < NumAdp; a++) begin
      mask[a] = (adp_role(Build, a) == RoleLane0) && (a != UpAdp);
    end
    return mask;
  endfunction

  localparam logic [NumAdp-1:0] DownPorts = lane0_targets();

  // Store cells: each down port gets an equal share and the upstream adapter
  // the rest, so a stalled destination can only fill its own
  localparam int unsigned StoreCells = buf_cells(Build, 0);
  localparam int unsigned DownShare = StoreCells / ($countones(DownPorts) + 1);
  localparam int unsigned UpShare = StoreCells - $countones(DownPorts) * DownShare;
  localparam int unsigned ShareBits = $clog2(UpShare + 1);

  typedef logic [ShareBits-1:0] share_t;

  function automatic share_t share(input int unsigned adp);
    if (adp == UpAdp) return share_t'(UpShare);
    if (DownPorts[adp]) return share_t'(DownShare);
    return '0;
  endfunction

  logic flush;
  logic forget;

  // Input buffer and head DW merge
  in_t in_new;
  in_t in_head;
  logic in_valid;
  logic in_pop;
  logic [$clog2(RingBeats+1)-1:0] in_count;
  logic in_room_unused;
  pkt_desc_t merge_in_desc;
  logic merge_ready;
  logic merged_valid;
  logic merged_sop;
  logic merged_eop;
  beat_t merged_data;
  pkt_desc_t merged_desc;
  logic merged_poison;
  logic merge_busy_next;
  logic ring_ready_q;
  logic [PtrBits:0] ring_used_q;
  logic [PtrBits:0] ring_used_next;

  // Ingress
  logic rx_valid;
  logic [PtrBits-1:0] wr_ptr_q;
  tag_t rx_tag_q;
  tag_t rx_tag;
  logic crc_valid;
  logic crc_ok;
  logic [31:0] crc_value;
  tag_t crc_tag;
  logic crc_poison;
  logic rx_poison_q;
  logic rx_poison;
  rec_t rec_in;
  rec_t rec_head;
  logic rec_valid;
  logic rec_pop;
  logic rec_ready;
  logic [$clog2(RingBeats+1)-1:0] rec_count;
  logic rx_mid_q;
  logic crc_busy_next;

  // Ring read port
  logic ram_re;
  logic [PtrBits-1:0] ram_raddr;
  beat_t ram_rdata;

  // Engine
  estate_e state_q;
  rec_t cur_q;
  logic [PtrBits-1:0] rd_base_q;
  logic [31:0] route_high_q;
  logic [31:0] route_low_q;
  req_dw3_t dw3_q;
  notif_dw3_t dw3_notif;
  beatcnt_t beats_q;
  act_e act;
  act_e act_q;
  adp_t dest;
  adp_t dest_q;
  event_code_e err_code;
  event_code_e err_code_q;
  adp_field_t err_adp;
  adp_field_t err_adp_q;
  logic count_drop;
  logic count_q;
  logic poison_q;
  logic ack_valid_q;
  logic ack_hotplug_q;
  seq_t ack_seq_q;

  // Store shares
  share_t credit_q[NumAdp];
  logic [NumAdp-1:0] room;
  logic reserve;
  logic reserved_q;
  logic refund;
  logic notif_room;

  // Configuration requests
  logic [1:0] prep_q;
  cfg_addr_t addr_q;
  cfg_size_t issue_left_q;
  cfg_size_t resp_left_q;
  logic [2:0] lane_q;
  beatcnt_t wr_beat_q;
  logic err_seen_q;
  logic req_failed;
  logic req_accept;
  logic resp_take;

  // Response assembly
  beat_t emit_beat;
  logic emit_sop;
  logic emit_eop;
  len_t emit_len;

  // Forwarding
  beatcnt_t fwd_rd_idx_q;
  beatcnt_t fwd_sent_q;
  logic beat_avail_q;
  logic fwd_issue;

  // Output
  logic out_valid_q;
  logic out_free;
  logic eng_mid_q;
  logic eng_valid;
  logic eng_sop;
  logic eng_eop;
  beat_t eng_data;
  pkt_desc_t eng_desc;
  logic eng_take;
  logic notif_take;

  // Notification engine
  logic notif_valid;
  logic [3:0] notif_pdf;
  logic [127:0] notif_data;
  logic err_valid;
  logic err_ready;
  logic [NumPorts-1:0] intake_full_q;
  logic intake_valid[NumPorts];
  logic intake_ready[NumPorts];
  logic intake_hotplug_q[NumPorts];
  logic intake_unplug_q[NumPorts];
  adp_field_t intake_adapter_q[NumPorts];
  event_code_e intake_code_q[NumPorts];
  logic intake_idle_next;
  logic ev_valid[NumPorts];
  logic ev_ready[NumPorts];
  logic ev_hotplug[NumPorts];
  logic ev_unplug[NumPorts];
  adp_field_t ev_adapter[NumPorts];
  event_code_e ev_code[NumPorts];

  logic notif_idle_next;
  logic front_idle;
  logic engine_idle_next;
  logic hotplug_hold_q;
  logic hold_next;
  logic err_next;
  logic queue_room_next;
  logic [NumPorts-1:0] intake_full_next;
  logic [NumPorts-1:0] intake_valid_next;
  logic [NumPorts-1:0] ev_ready_next;
  logic [NumPorts-1:0] ev_ready_q;

  logic unused_bits;

  // Router clear and upstream loss, registered at the input
  logic clear_q;
  logic loss_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      clear_q <= 1'b0;
      loss_q  <= 1'b0;
    end else begin
      clear_q <= clear;
      loss_q  <= upstream_loss;
    end
  end

  assign flush = clear_q;
  assign forget = clear_q || loss_q;

  //--------------------------------------------------------------------------
  // Input buffer, counted by the crossbar, and head DW merge

  assign in_new = '{
          data: egr.data,
          sop: egr.sop,
          eop: egr.eop,
          poison: egr.poison,
          tag: tag_t'{egr.desc.pdf, egr.desc.len, egr.desc.in_adp},
          head_valid: egr.desc.head_valid,
          head: egr.desc.head
      };

  hu_fifo #(
      .Width($bits(in_t)),
      .Depth(RingBeats)
  ) u_in (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (egr.valid && !flush),
      .in_ready (in_room_unused),
      .in_data  (in_new),
      .out_valid(in_valid),
      .out_ready(in_pop),
      .out_data (in_head),
      .count    (in_count)
  );

  assign in_pop = in_valid && merge_ready;

  always_comb begin
    merge_in_desc = '0;
    merge_in_desc.pdf = in_head.tag.pdf;
    merge_in_desc.len = in_head.tag.len;
    merge_in_desc.in_adp = in_head.tag.in_adp;
    merge_in_desc.head_valid = in_head.head_valid;
    merge_in_desc.head = in_head.head;
  end

  hu_head_merge u_merge (
      .clk       (clk),
      .rst       (rst),
      .flush     (flush),
      .in_valid  (in_valid),
      .in_ready  (merge_ready),
      .in_sop    (in_head.sop),
      .in_eop    (in_head.eop),
      .in_data   (in_head.data),
      .in_desc   (merge_in_desc),
      .in_poison (in_head.poison),
      .out_valid (merged_valid),
      .out_ready (ring_ready_q),
      .out_sop   (merged_sop),
      .out_eop   (merged_eop),
      .out_data  (merged_data),
      .out_desc  (merged_desc),
      .out_poison(merged_poison),
      .busy_next (merge_busy_next)
  );

  // Room goes back one per crossbar beat, as it leaves the input buffer
  always_ff @(posedge clk) begin
    if (rst) egr.room_ret <= 1'b0;
    else egr.room_ret <= in_pop;
  end

  // Ring fill, in merged beats. A packet's beats are freed when it is
  // retired, and the ready is registered from the next fill.
  always_comb begin
    ring_used_next = ring_used_q + (PtrBits + 1)'(rx_valid) -
        ((state_q == EsFree) ? (PtrBits + 1)'(beats_q) : '0);
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      ring_used_q  <= '0;
      ring_ready_q <= 1'b0;
    end else begin
      ring_used_q  <= ring_used_next;
      ring_ready_q <= (ring_used_next < (PtrBits + 1)'(RingBeats));
    end
  end

  //--------------------------------------------------------------------------
  // Ingress ring and CRC check

  assign rx_valid = merged_valid && ring_ready_q && !rst;
  assign rx_tag = merged_sop ? tag_t
'{merged_desc.pdf, merged_desc.len, merged_desc.in_adp}
      : rx_tag_q;

  always_ff @(posedge clk) begin
    if (rst || flush) wr_ptr_q <= '0;
    else if (rx_valid) wr_ptr_q <= wr_ptr_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rx_valid && merged_sop) rx_tag_q <= rx_tag;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) rx_mid_q <= 1'b0;
    else if (rx_valid) rx_mid_q <= !merged_eop;
  end

  // A packet poisoned on any beat is marked in its record at the last one
  assign rx_poison = rx_poison_q || merged_poison;

  always_ff @(posedge clk) begin
    if (rst || flush) rx_poison_q <= 1'b0;
    else if (rx_valid) rx_poison_q <= rx_poison && !merged_eop;
  end

  hu_ram_1r1w #(
      .Depth(RingBeats),
      .Width(BeatBits)
  ) u_ring (
      .clk  (clk),
      .we   (rx_valid),
      .waddr(wr_ptr_q),
      .wdata(merged_data),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  hu_ctl_rxcrc #(
      .TagBits($bits(tag_t) + 1)
  ) u_rxcrc (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (rx_valid),
      .in_sop   (merged_sop),
      .in_eop   (merged_eop),
      .in_data  (merged_data),
      .in_len   (rx_tag.len),
      .in_tag   ({rx_poison, rx_tag}),
      .out_valid(crc_valid),
      .out_ok   (crc_ok),
      .out_crc  (crc_value),
      .out_tag  ({crc_poison, crc_tag}),
      .busy_next(crc_busy_next)
  );

  assign rec_in = '{tag: crc_tag, ok: crc_ok, poison: crc_poison, crc: crc_value};

  // The ring holds at most RingBeats packets, so the record queue never fills
  hu_fifo #(
      .Width($bits(rec_t)),
      .Depth(RingBeats)
  ) u_records (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (crc_valid),
      .in_ready (rec_ready),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec_head),
      .count    (rec_count)
  );

  // Reserved and unneeded fields; the record queue cannot overflow
  assign unused_bits = ^{
      rec_ready,
      in_room_unused,
      merged_desc.suppid,
      merged_desc.in_hopid,
      merged_desc.out_adp,
      merged_desc.out_hopid,
      merged_desc.head_valid,
      merged_desc.head,
      rtr.config_valid,
      rtr.sleep_req,
      cret.flush_valid,
      cret.flush_hopid,
      cret.flush_busy,
      cret.drop_valid,
      cret.drop_hopid,
      cret.occ_count,
      cret.room,
      route_high_q[31:24],
      dw3_notif.rsvd29,
      dw3_notif.adapter,
      dw3_notif.code
  };

  assign egr.ded_ok = '1;
  assign egr.ded_last = '0;
  assign egr.shared_ok = 1'b1;
  assign egr.hold = 1'b0;
  assign egr.discard = 1'b0;

  //--------------------------------------------------------------------------
  // Routing decision

  assign dw3_notif = notif_dw3_t'(dw3_q);
  assign req_failed = ((state_q == EsRdWait) || (state_q == EsWrWait)) && (resp_left_q == '0) &&
      err_seen_q;

  // The route decode takes the topology from a register, since the path
  // from the router's configuration through the decode to the store shares
  // is too long for one cycle. It changes only on a configuration write.
  route_t topo_id_q;
  logic topo_valid_q;
  logic [2:0] depth_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      topo_id_q    <= '0;
      topo_valid_q <= 1'b0;
      depth_q      <= '0;
    end else begin
      topo_id_q    <= rtr.topo_id;
      topo_valid_q <= rtr.topo_valid;
      depth_q      <= rtr.depth;
    end
  end

  hu_ctl_dec #(
      .Build    (Build),
      .DownPorts(DownPorts)
  ) u_dec (
      .clk(clk),
      .rst(rst),
      .forget(forget),
      .decide(state_q == EsDecide),
      .req_failed(req_failed),
      .tag(cur_q.tag),
      .ok(cur_q.ok && !cur_q.poison),
      .crc(cur_q.crc),
      .route({route_high_q[23:0], route_low_q}),
      .dw3(dw3_q),
      .topo_id(topo_id_q),
      .topo_valid(topo_valid_q),
      .depth(depth_q),
      .adp_up(adp_up),
      .room(room),
      .act(act),
      .dest(dest),
      .err_code(err_code),
      .err_adp(err_adp),
      .count_drop(count_drop)
  );

  //--------------------------------------------------------------------------
  // Engine

  assign rec_pop = (state_q == EsIdle) && rec_valid;
  assign req_accept = cfg.req_valid && cfg.req_ready;
  assign resp_take = cfg.resp_valid && ((state_q == EsRdIssue) || (state_q == EsRdWait) ||
                                        (state_q == EsWrIssue) || (state_q == EsWrWait));

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      state_q   <= EsIdle;
      rd_base_q <= '0;
    end else begin
      unique case (state_q)
        EsIdle: if (rec_valid) state_q <= EsHead;
        EsHead: state_q <= EsDecide;
        EsDecide: begin
          unique case (act)
            ActFwd: state_q <= EsFwd;
            ActErr: state_q <= EsErr;
            ActRead, ActWrite, ActReplay: state_q <= EsPrep;
            default: state_q <= EsFree;
          endcase
        end
        EsFwd: if (eng_take && eng_eop) state_q <= EsFree;
        EsErr: state_q <= EsFree;
        EsPrep: begin
          if (prep_q == 2'(RouteDws - 1)) begin
            unique case (act_q)
              ActRead:  state_q <= EsRdIssue;
              ActWrite: state_q <= EsWrIssue;
              default:  state_q <= EsFin;
            endcase
          end
        end
        EsRdIssue: if (req_accept && (issue_left_q == '0)) state_q <= EsRdWait;
        EsWrIssue: if (req_accept && (issue_left_q == '0)) state_q <= EsWrWait;
        EsRdWait, EsWrWait: begin
          if (resp_left_q == '0) state_q <= err_seen_q ? EsErr : EsFin;
        end
        EsFin: state_q <= EsEmit;
        EsEmit: if (eng_take && eng_eop) state_q <= EsFree;
        EsFree: begin
          state_q   <= EsIdle;
          rd_base_q <= rd_base_q + PtrBits'(beats_q);
        end
        default: state_q <= EsIdle;
      endcase
    end
  end

  // Packet under work
  always_ff @(posedge clk) begin
    if (rec_pop) cur_q <= rec_head;
    if (state_q == EsHead) begin
      route_high_q <= ram_rdata[0*DwBits+:DwBits];
      route_low_q <= ram_rdata[1*DwBits+:DwBits];
      dw3_q <= req_dw3_t'(ram_rdata[2*DwBits+:DwBits]);
      beats_q <= pkt_beats(cur_q.tag.len, 1'b0);
    end
    if (state_q == EsDecide) begin
      act_q <= act;
      dest_q <= dest;
      err_code_q <= err_code;
      err_adp_q <= err_adp;
    end
    if ((state_q == EsRdWait) || (state_q == EsWrWait)) begin
      err_code_q <= EvErrAddr;
      err_adp_q  <= dw3_q.adapter;
    end
  end

  // Drop counts and acknowledgements. A packet that arrived poisoned is
  // dropped like one with a bad CRC but counted as Poisoned.
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      count_q <= 1'b0;
      poison_q <= 1'b0;
      ack_valid_q <= 1'b0;
    end else begin
      count_q <= ((state_q == EsDecide) && count_drop && !cur_q.poison) ||
          ((state_q == EsErr) && !err_ready);
      poison_q <= (state_q == EsDecide) && cur_q.poison;
      ack_valid_q <= (state_q == EsDecide) && (act == ActAck);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == EsDecide) begin
      ack_hotplug_q <= (cur_q.tag.pdf == CtlNotif);
      ack_seq_q <= dw3_notif.seq;
    end
  end

  assign cnt.err_inc = (NumErrCnt'(count_q) << ErrCtl) | (NumErrCnt'(poison_q) << ErrPoisoned);
  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = SetPackets;

  //--------------------------------------------------------------------------
  // Store shares. A cell is taken from the destination's share when the
  // packet is decided (or a notification is taken) and comes back when the
  // store frees it, so the decoder drops a packet whose share is used up
  // instead of letting it wait in front of the others.

  assign reserve = (state_q == EsDecide) &&
      ((act == ActFwd) || (act == ActRead) || (act == ActWrite) || (act == ActReplay));
  assign refund = (state_q == EsFree) && reserved_q;

  always_ff @(posedge clk) begin
    if (rst || flush) reserved_q <= 1'b0;
    else if (reserve) reserved_q <= 1'b1;
    else if ((eng_take && eng_sop) || (state_q == EsFree)) reserved_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAdp; a++) begin
      if (rst || flush) begin
        credit_q[a] <= share(a);
      end else begin
        credit_q[a] <= credit_q[a] - share_t'(reserve && (dest == adp_t'(a))) -
            share_t'(notif_take && (a == UpAdp)) +
            share_t'(cret.deq_valid && (cret.deq_hopid == hopid_t'(a))) +
            share_t'(refund && (dest_q == adp_t'(a)));
      end
    end
  end

  always_comb begin
    for (int a = 0; a < NumAdp; a++) room[a] = (credit_q[a] != '0);
  end

  // A notification leaves the decide cycle's cell to the engine
  assign notif_room = (state_q == EsDecide) ? (credit_q[UpAdp] > share_t'(1)) : room[UpAdp];

  assign cret.occ_req = 1'b0;
  assign cret.occ_hopid = '0;
  assign cret.rec_valid = 1'b0;
  assign cret.rec = '0;

  //--------------------------------------------------------------------------
  // Configuration requests

  always_ff @(posedge clk) begin
    if (state_q == EsDecide) begin
      prep_q <= '0;
      addr_q <= dw3_q.addr;
      issue_left_q <= dw3_q.size - 1'b1;
      resp_left_q <= dw3_q.size;
      lane_q <= 3'(RouteDws);
      wr_beat_q <= '0;
      err_seen_q <= 1'b0;
    end else begin
      if (state_q == EsPrep) prep_q <= prep_q + 1'b1;
      if (req_accept) begin
        addr_q <= addr_q + 1'b1;
        issue_left_q <= issue_left_q - 1'b1;
        lane_q <= lane_q + 1'b1;
        if (lane_q == 3'(BeatDws - 1)) wr_beat_q <= wr_beat_q + 1'b1;
      end
      if (resp_take) begin
        resp_left_q <= resp_left_q - 1'b1;
        if (cfg.resp_err) err_seen_q <= 1'b1;
      end
    end
  end

  assign cfg.req_valid = (state_q == EsRdIssue) || (state_q == EsWrIssue);
  assign cfg.req_write = (state_q == EsWrIssue);
  assign cfg.req_last = (issue_left_q == '0);
  assign cfg.req_space = dw3_q.cs;
  assign cfg.req_adp = dw3_q.adapter;
  assign cfg.req_addr = addr_q;
  assign cfg.req_wdata = ram_rdata[DwBits*lane_q+:DwBits];

  // Ring reads: head beat, write data beats, forwarded beats
  assign fwd_issue = (state_q == EsFwd) && (fwd_rd_idx_q < beats_q) && (!beat_avail_q || eng_take);

  always_comb begin
    ram_re = 1'b0;
    ram_raddr = rd_base_q;
    if (rec_pop) begin
      ram_re = 1'b1;
    end else if ((state_q == EsWrIssue) && req_accept && (lane_q == 3'(BeatDws - 1)) &&
                 (issue_left_q != '0)) begin
      ram_re = 1'b1;
      ram_raddr = rd_base_q + PtrBits'(wr_beat_q) + 1'b1;
    end else if (fwd_issue) begin
      ram_re = 1'b1;
      ram_raddr = rd_base_q + PtrBits'(fwd_rd_idx_q);
    end
  end

  //--------------------------------------------------------------------------
  // Response assembly

  hu_ctl_resp #(
      .StepRows(StepRows)
  ) u_resp (
      .clk       (clk),
      .start     (state_q == EsDecide),
      .prep      (state_q == EsPrep),
      .prep_idx  (prep_q),
      .topo_id   (rtr.topo_id),
      .dw3       (dw3_q),
      .read_phase((state_q == EsRdIssue) || (state_q == EsRdWait)),
      .read_valid(cfg.resp_valid),
      .read_data (cfg.resp_rdata),
      .finish    (state_q == EsFin),
      .take      ((state_q == EsEmit) && eng_take),
      .data      (emit_beat),
      .sop       (emit_sop),
      .eop       (emit_eop),
      .len       (emit_len)
  );

  //--------------------------------------------------------------------------
  // Forwarding: the head beat is already in the ring's read register

  always_ff @(posedge clk) begin
    if (state_q == EsDecide) begin
      fwd_rd_idx_q <= beatcnt_t'(1);
      fwd_sent_q   <= '0;
      beat_avail_q <= 1'b1;
    end else if (state_q == EsFwd) begin
      if (fwd_issue) fwd_rd_idx_q <= fwd_rd_idx_q + 1'b1;
      if (eng_take) fwd_sent_q <= fwd_sent_q + 1'b1;
      if (fwd_issue) beat_avail_q <= 1'b1;
      else if (eng_take) beat_avail_q <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // Output: engine packets, notifications between them

  always_comb begin
    eng_valid = 1'b0;
    eng_sop = 1'b0;
    eng_eop = 1'b0;
    eng_data = ram_rdata;
    eng_desc = '{
        head_valid: 1'b0,
        head: '0,
        pdf: cur_q.tag.pdf,
        suppid: 1'b0,
        len: cur_q.tag.len,
        in_adp: cur_q.tag.in_adp,
        in_hopid: '0,
        out_adp: dest_q,
        out_hopid: '0
    };
    if (state_q == EsFwd) begin
      eng_valid = beat_avail_q;
      eng_sop   = (fwd_sent_q == '0);
      eng_eop   = (fwd_sent_q == beats_q - 1'b1);
    end else if (state_q == EsEmit) begin
      eng_valid = 1'b1;
      eng_sop = emit_sop;
      eng_eop = emit_eop;
      eng_data = emit_beat;
      eng_desc.len = emit_len;
      eng_desc.in_adp = '0;
      eng_desc.out_adp = adp_t'(UpAdp);
    end
  end

  assign out_free   = !out_valid_q || enq.ready;
  assign notif_take = notif_valid && notif_room && out_free && !eng_mid_q;
  assign eng_take   = eng_valid && out_free && !notif_take;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_valid_q <= 1'b0;
      eng_mid_q   <= 1'b0;
    end else begin
      if (notif_take || eng_take) out_valid_q <= 1'b1;
      else if (enq.ready) out_valid_q <= 1'b0;
      if (eng_take) eng_mid_q <= !eng_eop;
    end
  end

  always_ff @(posedge clk) begin
    if (notif_take) begin
      enq.sop <= 1'b1;
      enq.eop <= 1'b1;
      enq.data <= beat_t'(notif_data);
      enq.desc <= '{
          head_valid: 1'b0,
          head: '0,
          pdf: notif_pdf,
          suppid: 1'b0,
          len: MinCtlLen,
          in_adp: '0,
          in_hopid: '0,
          out_adp: adp_t'(UpAdp),
          out_hopid: '0
      };
    end else if (eng_take) begin
      enq.sop  <= eng_sop;
      enq.eop  <= eng_eop;
      enq.data <= eng_data;
      enq.desc <= eng_desc;
    end
  end

  assign enq.valid  = out_valid_q;
  assign enq.poison = 1'b0;

  //--------------------------------------------------------------------------
  // Notification engine

  // Hot Plug Events stay in the link units while the router is in Sleep.
  // The hold is a cycle late at both ends, which is safe because Sleep entry
  // waits out a port change in the two cycles before it.
  always_ff @(posedge clk) begin
    if (rst) hotplug_hold_q <= 1'b0;
    else hotplug_hold_q <= rtr.asleep;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_notify
    assign ev_valid[p] = notify[p].valid && !(hotplug_hold_q && notify[p].hotplug);
    assign ev_hotplug[p] = notify[p].hotplug;
    assign ev_unplug[p] = notify[p].unplug;
    assign ev_adapter[p] = notify[p].adapter;
    assign ev_code[p] = notify[p].code;
    assign notify[p].ready = ev_ready_q[p];
  end

  // Each link unit's event waits one cycle in a register of its own. A port
  // can hand over an event while its register is empty or moving to the
  // queue, and the move depends on the engine's error event, so that ready
  // is worked out a cycle early from the next state of every register it
  // reads. The link units then see it straight from a flop. Link units send
  // only Hot Plug Events, so the Sleep hold closes the register as a whole,
  // and an event taken just before the hold waits in it.
  assign hold_next = !rst && rtr.asleep;
  assign err_next  = !(rst || flush) && (((state_q == EsDecide) && (act == ActErr)) || req_failed);

  always_comb begin
    logic lower_valid;
    logic taken;
    logic hotplug;
    logic move;
    lower_valid = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      taken = ev_valid[p] && ev_ready[p];
      hotplug = taken ? ev_hotplug[p] : intake_hotplug_q[p];
      intake_full_next[p] = !(rst || forget) && (taken || (intake_full_q[p] && !intake_ready[p]));
      intake_valid_next[p] = intake_full_next[p] && !(hold_next && hotplug);
      move = !err_next && queue_room_next && intake_valid_next[p] && !lower_valid;
      lower_valid = lower_valid || intake_valid_next[p];
      ev_ready_next[p] = !hold_next && (!intake_full_next[p] || move);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) ev_ready_q <= '1;
    else ev_ready_q <= ev_ready_next;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_intake
    assign ev_ready[p] = ev_ready_q[p];
    assign intake_valid[p] = intake_full_q[p] && !(hotplug_hold_q && intake_hotplug_q[p]);

    always_ff @(posedge clk) begin
      if (rst || forget) begin
        intake_full_q[p] <= 1'b0;
      end else if (ev_valid[p] && ev_ready[p]) begin
        intake_full_q[p] <= 1'b1;
      end else if (intake_ready[p]) begin
        intake_full_q[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ev_valid[p] && ev_ready[p]) begin
        intake_hotplug_q[p] <= ev_hotplug[p];
        intake_unplug_q[p]  <= ev_unplug[p];
        intake_adapter_q[p] <= ev_adapter[p];
        intake_code_q[p]    <= ev_code[p];
      end
    end
  end

  always_comb begin
    intake_idle_next = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      if ((intake_full_q[p] && !intake_ready[p]) || (ev_valid[p] && ev_ready[p])) begin
        intake_idle_next = 1'b0;
      end
    end
    if (rst || forget) intake_idle_next = 1'b1;
  end

  assign err_valid = (state_q == EsErr);

  hu_ctl_notif #(
      .Ports(NumPorts)
  ) u_notif (
      .clk          (clk),
      .rst          (rst),
      .flush        (forget),
      .ev_valid     (intake_valid),
      .ev_ready     (intake_ready),
      .ev_hotplug   (intake_hotplug_q),
      .ev_unplug    (intake_unplug_q),
      .ev_adapter   (intake_adapter_q),
      .ev_code      (intake_code_q),
      .err_valid    (err_valid),
      .err_ready    (err_ready),
      .err_adapter  (err_adp_q),
      .err_code     (err_code_q),
      .ack_valid    (ack_valid_q),
      .ack_hotplug  (ack_hotplug_q),
      .ack_seq      (ack_seq_q),
      .topo_id      (rtr.topo_id),
      .notif_timeout(rtr.notif_timeout),
      .room_next    (queue_room_next),
      .pkt_valid    (notif_valid),
      .pkt_ready    (notif_take),
      .pkt_pdf      (notif_pdf),
      .pkt_data     (notif_data),
      .idle_next    (notif_idle_next)
  );

  //--------------------------------------------------------------------------
  // Idle: no event, packet, request or response anywhere in the unit

  always_comb begin
    logic next_mid;
    logic next_out;

    next_mid = rx_valid ? !merged_eop : rx_mid_q;
    next_out = (notif_take || eng_take) || (out_valid_q && !enq.ready);
    engine_idle_next = rst || flush || (((state_q == EsIdle) && !rec_valid) || (state_q == EsFree))
        && (rec_count + $bits(rec_count)'(crc_valid) == $bits(rec_count)'(rec_pop)) &&
        !crc_busy_next && !next_mid && !next_out;
  end

  // Nothing buffered or in the merge in the next cycle
  always_comb begin
    logic [$bits(in_count)-1:0] in_count_next;
    in_count_next = in_count + $bits(in_count)'(egr.valid) - $bits(in_count)'(in_pop);
    front_idle = rst || flush || ((in_count_next == '0) && !merge_busy_next);
  end

  always_ff @(posedge clk) begin
    idle <= notif_idle_next && engine_idle_next && intake_idle_next && front_idle;
  end

endmodule
