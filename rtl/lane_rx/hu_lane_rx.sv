// Lane ingress. A beat is registered, its header syndrome computed and a
// single-bit error corrected before the HopID addresses the path table. The
// packet is then checked, stripped of its header and padding, shifted so that
// payload byte 0 leads the beat, and enqueued at cycle 4. We look one beat
// ahead to tell where a packet really ends, so a short, long or cut packet is
// poisoned on its last internal beat. Credit records come from
// hu_lane_rx_credit.
module hu_lane_rx #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             clear,
           hu_lane_rx_if.dst lane,
           hu_link_if.user   link,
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
  localparam logic [3:0] BeatIndexMax = 4'hF;

  typedef logic [6:0] dwtotal_t;  // lane DWs of a packet, header included
  typedef logic [2:0] lastbeat_t;  // index of the last internal beat
  typedef logic [BeatBytes-1:0] bytemask_t;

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

  // Bytes of the last internal beat that hold payload
  function automatic bytemask_t last_byte_mask(input len_t len);
    logic [5:0] rest;
    bytemask_t mask;
    rest = 6'(len - (((len - 9'd1) >> 5) << 5));
    for (int b = 0; b < BeatBytes; b++) mask[b] = (6'(b) < rest);
    return mask;
  endfunction

  function automatic beat_t expand_mask(input bytemask_t mask);
    beat_t bits;
    for (int b = 0; b < BeatBytes; b++) begin
      bits[32*(b/4)+24-8*(b%4)+:8] = {8{mask[b]}};
    end
    return bits;
  endfunction

  function automatic logic [31:0] beat_dw(input beat_t beat, input int unsigned index);
    return beat[32*index+:32];
  endfunction

  logic link_ok;
  assign link_ok = link.up && !link.recovery;

  // Stage 0: input register
  logic   s0_valid_q;
  logic   s0_sop_q;
  logic   s0_eop_q;
  beat_t  s0_data_q;
  dwcnt_t s0_dws_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= lane.valid && link_ok;
    end
  end

  // A dws of 0 or above 8 is read as a full beat.
  always_ff @(posedge clk) begin
    s0_sop_q  <= lane.sop;
    s0_eop_q  <= lane.eop;
    s0_data_q <= lane.data;
    s0_dws_q  <= (lane.dws == '0 || lane.dws > dwcnt_t'(BeatDws)) ? dwcnt_t'(BeatDws) : lane.dws;
  end

  // Stage 1: HEC syndrome
  logic                 s1_valid_q;
  logic                 s1_sop_q;
  logic                 s1_eop_q;
  beat_t                s1_data_q;
  dwcnt_t               s1_dws_q;
  logic   [HecBits-1:0] s1_syndrome_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_sop_q      <= s0_sop_q;
    s1_eop_q      <= s0_eop_q;
    s1_data_q     <= s0_data_q;
    s1_dws_q      <= s0_dws_q;
    s1_syndrome_q <= hec_calc(s0_data_q[31:8]) ^ s0_data_q[7:0];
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
    fixed_hdr = hdr_t'(s1_data_q[31:0] ^ flip);
    hec_fixed = (s1_syndrome_q != '0) && (flip != '0);
    hec_bad   = (s1_syndrome_q != '0) && (flip == '0);
  end

  assign lookup.req   = s1_valid_q && s1_sop_q && !hec_bad;
  assign lookup.hopid = fixed_hdr.hopid;

  logic s2_valid_q;
  logic s2_sop_q;
  logic s2_eop_q;
  beat_t s2_data_q;
  dwcnt_t s2_dws_q;
  logic [3:0] s2_pdf_q;
  logic s2_suppid_q;
  hopid_t s2_hopid_q;
  logic [7:0] s2_length_q;
  logic s2_bad_q;
  logic s2_fixed_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_sop_q <= s1_sop_q;
    s2_eop_q <= s1_eop_q;
    s2_data_q <= s1_data_q;
    s2_dws_q <= s1_dws_q;
    s2_pdf_q <= fixed_hdr.pdf;
    s2_suppid_q <= fixed_hdr.suppid;
    s2_hopid_q <= fixed_hdr.hopid;
    s2_length_q <= fixed_hdr.length;
    s2_bad_q <= hec_bad;
    s2_fixed_q <= hec_fixed;
  end

  // Stage 3: lookup result and the packet's geometry
  len_t s2_len;
  assign s2_len = hdr_len(s2_length_q);

  logic              s3_valid_q;
  logic              s3_sop_q;
  logic              s3_eop_q;
  beat_t             s3_data_q;
  dwcnt_t            s3_dws_q;
  logic        [3:0] s3_pdf_q;
  logic              s3_suppid_q;
  hopid_t            s3_hopid_q;
  logic              s3_bad_q;
  logic              s3_fixed_q;
  path_entry_t       s3_entry_q;
  len_t              s3_len_q;
  lastbeat_t         s3_last_q;
  dwtotal_t          s3_total_q;
  bytemask_t         s3_mask_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_sop_q <= s2_sop_q;
    s3_eop_q <= s2_eop_q;
    s3_data_q <= s2_data_q;
    s3_dws_q <= s2_dws_q;
    s3_pdf_q <= s2_pdf_q;
    s3_suppid_q <= s2_suppid_q;
    s3_hopid_q <= s2_hopid_q;
    s3_bad_q <= s2_bad_q;
    s3_fixed_q <= s2_fixed_q;
    s3_entry_q <= lookup.entry;
    s3_len_q <= s2_len;
    s3_last_q <= lastbeat_t'((s2_len - 9'd1) >> 5);
    s3_total_q <= dwtotal_t'(9'd1 + ((s2_len + 9'd3) >> 2));
    s3_mask_q <= last_byte_mask(s2_len);
  end

  // Stage 4: checks, realignment and enqueue
  logic            open_q;
  logic            keep_q;
  logic            done_q;
  logic      [3:0] index_q;
  lastbeat_t       last_q;
  dwtotal_t        total_q;
  bytemask_t       mask_q;
  pkt_desc_t       desc_q;
  logic            count_q;
  logic      [2:0] set_q;

  logic            start;
  logic            follow;
  logic            stray;
  logic            next_follows;
  logic            ends_here;
  logic            next_empty;
  logic            path_missing;
  logic            keep;
  logic            done;
  logic      [3:0] index;
  lastbeat_t       last;
  dwtotal_t        total;
  bytemask_t       mask;
  pkt_desc_t       desc;
  logic            emit;
  logic            int_eop;
  logic      [7:0] seen_here;
  logic      [7:0] seen_next;
  logic            short_end;
  logic            long_end;
  beat_t           shifted;

  assign start = s3_valid_q && s3_sop_q;
  assign follow = s3_valid_q && !s3_sop_q && open_q;
  assign stray = s3_valid_q && !s3_sop_q && !open_q;
  assign next_follows = s2_valid_q && !s2_sop_q;
  assign ends_here = s3_eop_q || !next_follows;
  assign path_missing = !s3_entry_q.dw1.valid;

  // The descriptor is read only with a valid first beat, so its select
  // skips s3_valid_q, which already drives most of this stage.
  always_comb begin
    desc = desc_q;
    if (s3_sop_q) begin
      desc.pdf = s3_pdf_q;
      desc.suppid = s3_suppid_q;
      desc.len = s3_len_q;
      desc.in_adp = adp_t'(Adp);
      desc.in_hopid = s3_hopid_q;
      desc.out_adp = adp_t'(s3_entry_q.dw0.out_adapter);
      desc.out_hopid = s3_entry_q.dw0.out_hopid;
    end
  end

  assign keep = start ? (!s3_bad_q && !path_missing) : keep_q;
  assign done = start ? 1'b0 : done_q;
  assign index = start ? '0 : index_q;
  assign last = start ? s3_last_q : last_q;
  assign total = start ? s3_total_q : total_q;
  assign mask = start ? s3_mask_q : mask_q;

  assign emit = (start || follow) && keep && !done && (index <= 4'(last));
  // A next beat that holds only DW0 adds nothing past this beat.
  assign next_empty = next_follows && s2_eop_q && (s2_dws_q == dwcnt_t'(1));
  assign int_eop = (index == 4'(last)) || ends_here || next_empty;

  // Delivered against expected DWs, one beat ahead when this is not the end.
  // A packet that stops without its eop beat is short whatever it carried.
  assign seen_here = {index, 3'b000} + (s3_eop_q ? 8'(s3_dws_q) : 8'(BeatDws));
  assign seen_next = {index, 3'b000} + 8'(BeatDws) + (s2_eop_q ? 8'(s2_dws_q) : 8'(BeatDws));

  always_comb begin
    if (ends_here) begin
      short_end = (seen_here < 8'(total)) || !s3_eop_q;
      long_end  = seen_here > 8'(total);
    end else begin
      short_end = s2_eop_q && (seen_next < 8'(total));
      long_end  = !s2_eop_q || (seen_next > 8'(total));
    end
  end

  // Payload DWs 1 to 7 of this beat and DW 0 of the next
  always_comb begin
    for (int j = 0; j < BeatDws - 1; j++) begin
      shifted[32*j+:32] = (s3_eop_q && dwcnt_t'(j + 1) >= s3_dws_q) ? '0 :
          beat_dw(s3_data_q, j + 1);
    end
    shifted[32*(BeatDws-1)+:32] = ends_here ? '0 : beat_dw(s2_data_q, 0);
    if (index == 4'(last)) shifted = shifted & expand_mask(mask);
  end

  assign enq.valid = emit;
  assign enq.sop = start;
  assign enq.eop = int_eop;
  assign enq.data = shifted;
  assign enq.desc = desc;
  assign enq.poison = int_eop && (short_end || long_end);

  // Packet state
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      open_q  <= 1'b0;
      keep_q  <= 1'b0;
      done_q  <= 1'b0;
      index_q <= '0;
    end else if (start || follow) begin
      open_q  <= !ends_here;
      keep_q  <= keep;
      done_q  <= done || (emit && int_eop);
      index_q <= (index == BeatIndexMax) ? index : index + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      last_q  <= s3_last_q;
      total_q <= s3_total_q;
      mask_q  <= s3_mask_q;
      desc_q  <= desc;
      count_q <= s3_entry_q.dw1.ce && (s3_entry_q.dw1.counter_id < 11'(CntSets));
      set_q   <= s3_entry_q.dw1.counter_id[2:0];
    end
  end

  // Error counters and the Link Recovery request
  logic   [NumErrCnt-1:0] err_q;
  logic                   lr_req_q;
  logic                   own_drop_q;
  hopid_t                 own_drop_hopid_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      err_q <= '0;
      lr_req_q <= 1'b0;
      own_drop_q <= 1'b0;
    end else begin
      err_q <= '0;
      err_q[ErrHecCorrected] <= start && s3_fixed_q;
      err_q[ErrHecDropped] <= start && s3_bad_q;
      err_q[ErrNoPath] <= start && !s3_bad_q && path_missing;
      err_q[ErrFraming] <= (emit && int_eop && (short_end || long_end)) || stray;
      lr_req_q <= start && s3_bad_q;
      own_drop_q <= start && !s3_bad_q && path_missing && (s3_hopid_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    own_drop_hopid_q <= s3_hopid_q;
  end

  assign cnt.err_inc = err_q;
  assign lr_req = lr_req_q;

  // Counter sets. A one-beat packet can be enqueued and poisoned in the
  // same cycle, so poisoned counts wait per set and go out in cycles with
  // no enqueue to count.
  logic                   count_now;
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

  assign count_now = emit && start && s3_entry_q.dw1.ce && (s3_entry_q.dw1.counter_id < 11'(CntSets));
  assign count_set = start ? s3_entry_q.dw1.counter_id[2:0] : set_q;

  // A packet counts once the buffer has kept it. The buffer answers a first
  // beat with its drop report in the next cycle, and a packet it drops for
  // overflow counts only as a drop, which the buffer sends itself.
  always_ff @(posedge clk) begin
    if (rst || clear) count_wait_q <= 1'b0;
    else count_wait_q <= count_now;
  end

  always_ff @(posedge clk) begin
    count_wait_set_q <= count_set;
  end

  assign count_take = count_wait_q && !cret.drop_valid;
  assign poison_now = emit && int_eop && (short_end || long_end) &&
      (start ? (s3_entry_q.dw1.ce && (s3_entry_q.dw1.counter_id < 11'(CntSets))) : count_q);

  always_comb begin
    owed_pick = '0;
    for (int n = CntSets - 1; n >= 0; n--) begin
      owed_any[n] = (owed_q[n] != '0);
      if (owed_any[n]) owed_pick = 3'(n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int n = 0; n < CntSets; n++) owed_q[n] <= '0;
      set_valid_q <= 1'b0;
    end else begin
      set_valid_q <= count_take || (owed_any != '0);
      for (int n = 0; n < CntSets; n++) begin
        logic take;
        logic add;
        take = !count_take && (owed_any != '0) && (owed_pick == 3'(n));
        add  = poison_now && (count_set == 3'(n)) && (owed_q[n] != 8'hFF);
        owed_q[n] <= owed_q[n] + 8'(add) - 8'(take);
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
      .clear         (clear),
      .link          (link),
      .pathev        (pathev),
      .cret          (cret),
      .crec          (crec),
      .own_drop_valid(own_drop_q),
      .own_drop_hopid(own_drop_hopid_q)
  );

endmodule
