// Unit testbench of the host interface adapter: a connection-manager model
// on AXI4-Lite, host memory on AXI4, and a router stub on lookup, enq and egr
module hu_hia_tb;
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_hia_tb_pkg::*;

  // Register offsets and fields, from the adapter's specification
  localparam bit [11:0] RId = 12'h000;
  localparam bit [11:0] RCtrl = 12'h004;
  localparam bit [11:0] RErr = 12'h008;
  localparam bit [11:0] RIntStatus = 12'h00C;
  localparam bit [11:0] RIntMask = 12'h010;
  localparam bit [11:0] RIntCtl = 12'h014;
  localparam bit [11:0] RTxBaseLo = 12'h020;
  localparam bit [11:0] RTxBaseHi = 12'h024;
  localparam bit [11:0] RTxSize = 12'h028;
  localparam bit [11:0] RTxProd = 12'h02C;
  localparam bit [11:0] RTxCons = 12'h030;
  localparam bit [11:0] RRxBaseLo = 12'h040;
  localparam bit [11:0] RRxBaseHi = 12'h044;
  localparam bit [11:0] RRxSize = 12'h048;
  localparam bit [11:0] RRxProd = 12'h04C;
  localparam bit [11:0] RRxCons = 12'h050;

  localparam int TxDone = 0;
  localparam int RxDone = 1;
  localparam int TxErr = 2;
  localparam int RxErr = 3;
  localparam int Wake = 4;
  localparam int CtrlSleep = 24;

  localparam int StOk = 0;
  localparam int StNoPath = 1;
  localparam int StBadLength = 2;
  localparam int StBadAddr = 3;
  localparam int StPoisoned = 4;

  localparam bit [31:0] Dw7Marker = 32'hCAFE_0000;
  localparam int HiaAdp = 5;
  localparam int OutRoom = 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic irq;
  logic asleep = 1'b0;
  logic idle;
  longint unsigned cycles = 0;
  longint unsigned max_cycles = 3_000_000;
  bit verbose = 0;

  always #5 clk = ~clk;

  hu_axi_if axi ();
  hu_axil_if axil ();
  hu_lookup_if lookup ();
  hu_enq_if enq ();
  hu_egr_if egr ();
  hu_cnt_if cnt ();

  hu_hia #(
      .Build(hu_build_pkg::BuildHost),
      .Adp  (HiaAdp)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .axi   (axi),
      .axil  (axil),
      .irq   (irq),
      .asleep(asleep),
      .idle  (idle),
      .lookup(lookup),
      .enq   (enq),
      .egr   (egr),
      .cnt   (cnt)
  );

  hu_hia_tb_mem u_mem (
      .clk(clk),
      .rst(rst),
      .axi(axi)
  );

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("tx done %0d ring %0d expected %0d, rx done %0d ring %0d expected %0d, room %0d",
               tx_done, tx_ring.size(), tx_exp.size(), rx_done, rx_ring.size(), rx_exp.size(),
               room);
      $fatal(1, "watchdog: no finish after %0d cycles", cycles);
    end
  end

  // Beats of a packet of len payload bytes, one beat per 32 bytes
  function automatic int beats_for(int len);
    return (len + BeatBytes - 1) / BeatBytes;
  endfunction

  // ---------------------------------------------------------------------------
  // Path table model of adapter 5
  path_entry_t paths[NumHopIds];

  function automatic path_entry_t path_read(hopid_t hopid);
    path_entry_t entry;
    entry = paths[hopid];
    if (hopid == 0) begin
      entry = '0;
      entry.dw1.valid = 1'b1;
      entry.dw1.priority_ = 3'd7;
    end
    return entry;
  endfunction

  always @(posedge clk) begin
    lookup.valid <= !rst && lookup.req;
    if (lookup.req) lookup.entry <= path_read(lookup.hopid);
  end

  // ---------------------------------------------------------------------------
  // Router stub, ingress side: random ready, every packet checked in order
  typedef struct {
    pkt_desc_t desc;
    bit [7:0]  data[MaxPayloadBytes];
  } pkt_t;

  pkt_t tx_exp[$];
  int unsigned enq_ready_pct = 70;
  int unsigned tx_seen = 0;
  int unsigned nopath_seen = 0;
  int unsigned sets_seen = 0;
  int unsigned sets_expected = 0;
  pkt_t enq_cur;
  int enq_beat = 0;

  bit tx_allow_loss = 0;
  int unsigned tx_lost = 0;
  int unsigned tx_cut = 0;

  function automatic bit pkt_matches(pkt_t seen, pkt_t exp, output string why);
    if (seen.desc != exp.desc) begin
      why = $sformatf("descriptor %p, expected %p", seen.desc, exp.desc);
      return 0;
    end
    for (int k = 0; k < BeatBytes * beats_for(int'(exp.desc.len)); k++) begin
      if (seen.data[k] != exp.data[k]) begin
        why = $sformatf("byte %0d is %h, expected %h", k, seen.data[k], exp.data[k]);
        return 0;
      end
    end
    why = "";
    return 1;
  endfunction

  // The buffer and the crossbar take the router clear through registers of
  // their own, like the adapter, so all of them act on it in the same cycle
  logic router_clear = 1'b0;

  always @(posedge clk) router_clear <= clear;

  // A router clear empties the buffer behind enq, so a beat taken in that
  // cycle and any partial packet are forgotten.
  always @(posedge clk) begin
    if (rst) begin
      enq.ready <= 1'b0;
      enq_beat = 0;
    end else begin
      if (router_clear) begin
        if (enq_beat > 0 || (enq.valid && enq.ready)) tx_cut++;
        enq_beat = 0;
      end else if (enq.valid && enq.ready) begin
        if (enq_beat == 0) begin
          check(enq.sop, "enq: first beat without sop");
          enq_cur.desc = enq.desc;
        end else begin
          check(!enq.sop, "enq: sop inside a packet");
        end
        for (int k = 0; k < BeatBytes; k++)
        enq_cur.data[BeatBytes*enq_beat+k] = beat_byte(enq.data, k);
        check(!enq.poison, "enq: poison from the adapter");
        check(!enq.sop || (!enq.desc.head_valid && enq.desc.head == '0),
              "enq: transmit packet not in the form without a head DW");
        enq_beat++;
        check(enq_beat <= beats_for(int'(enq_cur.desc.len)), "enq: packet longer than its length");
        if (enq.eop) begin
          bit matched;
          string why;
          check(enq_beat == beats_for(int'(enq_cur.desc.len)), $sformatf(
                "enq: %0d beats for %0d bytes", enq_beat, enq_cur.desc.len));
          matched = 0;
          while (!matched && tx_exp.size() > 0) begin
            matched = pkt_matches(enq_cur, tx_exp.pop_front(), why);
            if (!matched && !tx_allow_loss) begin
              check(1'b0, {"enq: ", why});
              matched = 1;
            end else if (!matched) begin
              tx_lost++;
            end
          end
          check(matched, "enq: packet with nothing expected");
          tx_seen++;
          enq_beat = 0;
        end
      end
      enq.ready <= ($urandom_range(99) < enq_ready_pct);
      if (cnt.err_inc[ErrNoPath]) nopath_seen++;
      if (cnt.set_valid) sets_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Router stub, egress side: the crossbar sends only into counted room
  int room = OutRoom;
  pkt_t rx_exp[$];
  bit rx_exp_poison[$];
  int unsigned egr_gap_pct = 20;

  // A router clear makes the crossbar count the whole buffer as room again
  always @(posedge clk) begin
    if (!rst && router_clear) begin
      room = OutRoom;
    end else if (!rst && egr.room_ret) begin
      room++;
      check(room <= OutRoom, "egr: room returned beyond the buffer");
    end
  end

  // Beats wait in a queue and one always block drives them, with random gaps
  typedef struct {
    bit         sop;
    bit         eop;
    bit         poison;
    bit [255:0] data;
    pkt_desc_t  desc;
  } egr_beat_t;

  egr_beat_t egr_queue[$];

  always @(posedge clk) begin
    if (rst) begin
      egr.valid <= 1'b0;
    end else if (egr_queue.size() > 0 && $urandom_range(99) >= egr_gap_pct) begin
      egr_beat_t beat;
      beat = egr_queue.pop_front();
      egr.valid  <= 1'b1;
      egr.sop    <= beat.sop;
      egr.eop    <= beat.eop;
      egr.poison <= beat.poison;
      egr.data   <= beat.data;
      egr.desc   <= beat.desc;
      if (verbose) $display("%0d: egress beat, sop %0d eop %0d", cycles, beat.sop, beat.eop);
    end else begin
      egr.valid <= 1'b0;
    end
  end

  // head_pct percent of the packets come in head form: payload bytes 0 to 3
  // in the descriptor, the beats from byte 4 on
  int unsigned head_pct = 0;
  int unsigned head_sent = 0;

  task automatic send_rx(input pkt_t pkt, input bit poison_sop, input bit poison_eop);
    int beats;
    int first;
    bit head_form;
    head_form = ($urandom_range(99) < head_pct);
    pkt.desc.head_valid = head_form;
    pkt.desc.head = '0;
    if (head_form) begin
      for (int k = 0; k < 4; k++) begin
        if (k < int'(pkt.desc.len)) pkt.desc.head[31-8*k-:8] = pkt.data[k];
      end
      head_sent++;
    end
    first = head_form ? 4 : 0;
    beats = head_form ? int'(pkt_beats(pkt.desc.len, 1'b1)) : beats_for(int'(pkt.desc.len));
    while (room < beats) @(posedge clk);
    room -= beats;
    if (verbose) $display("%0d: egress packet of %0d bytes, room %0d", cycles, pkt.desc.len, room);
    rx_exp.push_back(pkt);
    rx_exp_poison.push_back(poison_sop || poison_eop);
    for (int b = 0; b < beats; b++) begin
      egr_beat_t beat;
      beat.data = '0;
      for (int k = 0; k < BeatBytes; k++) begin
        int unsigned idx;
        idx = first + BeatBytes * b + k;
        if (idx < pkt.desc.len) beat.data[32*(k/4)+31-8*(k%4)-:8] = pkt.data[idx];
      end
      beat.sop = (b == 0);
      beat.eop = (b == beats - 1);
      beat.desc = (b == 0) ? pkt.desc : pkt_desc_t'($urandom());
      beat.poison = (beats == 1) ? (poison_sop || poison_eop) :
          (b == 0) ? poison_sop : ((b == beats - 1) ? poison_eop : 1'b0);
      egr_queue.push_back(beat);
    end
  endtask

  function automatic pkt_t random_pkt(int len);
    pkt_t pkt;
    pkt.desc = '0;
    pkt.desc.pdf = 4'($urandom());
    pkt.desc.suppid = 1'($urandom());
    pkt.desc.len = len_t'(len);
    pkt.desc.in_adp = adp_t'($urandom_range(7));
    pkt.desc.in_hopid = hopid_t'($urandom());
    pkt.desc.out_adp = adp_t'(HiaAdp);
    pkt.desc.out_hopid = hopid_t'($urandom());
    for (int k = 0; k < MaxPayloadBytes; k++) pkt.data[k] = 8'($urandom());
    return pkt;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  task automatic axil_write(input bit [11:0] addr, input bit [31:0] data);
    axil.awvalid <= 1'b1;
    axil.awaddr  <= addr;
    axil.wvalid  <= 1'b1;
    axil.wdata   <= data;
    axil.wstrb   <= 4'hF;
    do @(posedge clk); while (!(axil.awready && axil.wready));
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    axil.bready  <= 1'b1;
    do @(posedge clk); while (!axil.bvalid);
    check(axil.bresp == 2'b00, "axil: write response not OKAY");
    axil.bready <= 1'b0;
  endtask

  task automatic axil_read(input bit [11:0] addr, output bit [31:0] data);
    axil.arvalid <= 1'b1;
    axil.araddr  <= addr;
    do @(posedge clk); while (!axil.arready);
    axil.arvalid <= 1'b0;
    axil.rready  <= 1'b1;
    do @(posedge clk); while (!axil.rvalid);
    data = axil.rdata;
    check(axil.rresp == 2'b00, "axil: read response not OKAY");
    axil.rready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Connection-manager model of the transmit ring
  typedef struct {
    longint unsigned desc_addr;
    longint unsigned buf_addr;
    int              len;
    bit [3:0]        pdf;
    bit              suppid;
    bit [6:0]        hopid;
    bit              int_flag;
    bit              nowb;
    int              status;
    bit [31:0]       dw[8];
    pkt_t            pkt;
  } txd_t;

  longint unsigned tx_base = 64'h0000_0001_0000_0000;
  longint unsigned rx_base = 64'h0000_0001_8000_0040;
  longint unsigned next_page = 64'h0000_0002_0000_0000;
  int tx_size = 8;
  int rx_size = 8;
  int tx_prod = 0;
  int tx_cons = 0;
  int rx_prod = 0;
  int rx_cons = 0;
  txd_t tx_ring[$];
  bit [7:0] tx_fill = 8'h00;
  int unsigned tx_done = 0;
  int unsigned rx_done = 0;
  int unsigned tx_int_done = 0;

  // A fresh page per buffer, placed anywhere in it so that some cross 4 KiB
  function automatic longint unsigned new_buffer(int len);
    longint unsigned addr;
    addr = next_page + 32 * $urandom_range(127);
    next_page += 64'h2000;
    return addr;
  endfunction

  function automatic int expected_status(txd_t d);
    path_entry_t entry;
    if (d.len == 0 || d.len > 256) return StBadLength;
    if (d.buf_addr[4:0] != 0) return StBadAddr;
    entry = path_read(d.hopid);
    if (d.hopid != 0 && !entry.dw1.valid) return StNoPath;
    return StOk;
  endfunction

  function automatic void post_tx(int len, bit [6:0] hopid, bit int_flag, bit nowb,
                                  int misalign = 0, longint unsigned at = 0);
    txd_t d;
    path_entry_t entry;
    d.desc_addr = tx_base + 32 * tx_prod;
    d.buf_addr = ((at != 0) ? at : new_buffer(len)) + misalign;
    d.len = len;
    d.pdf = 4'($urandom());
    d.suppid = 1'($urandom());
    d.hopid = hopid;
    d.int_flag = int_flag;
    d.nowb = nowb;
    d.dw[0] = d.buf_addr[31:0];
    d.dw[1] = d.buf_addr[63:32];
    d.dw[2] = {1'b0, hopid, 3'b000, d.suppid, d.pdf, 7'd0, 9'(len)};
    d.dw[3] = {30'd0, nowb, int_flag};
    d.dw[4] = $urandom();
    d.dw[5] = $urandom();
    d.dw[6] = $urandom();
    d.dw[7] = Dw7Marker;
    for (int k = 0; k < 8; k++) mem_wr32(d.desc_addr + 4 * k, d.dw[k]);
    d.status = expected_status(d);
    entry = path_read(hopid);
    d.pkt.desc = '0;
    d.pkt.desc.pdf = d.pdf;
    d.pkt.desc.suppid = d.suppid;
    d.pkt.desc.len = len_t'(len);
    d.pkt.desc.in_adp = adp_t'(HiaAdp);
    d.pkt.desc.in_hopid = hopid;
    d.pkt.desc.out_adp = adp_t'(entry.dw0.out_adapter);
    d.pkt.desc.out_hopid = entry.dw0.out_hopid;
    // Bytes past LENGTH are zero in the router, whatever the buffer holds
    // up to the end of its last beat
    for (int k = 0; k < MaxPayloadBytes; k++) begin
      d.pkt.data[k] = (k < len) ? 8'($urandom()) : 8'h00;
      if (k < len) mem[d.buf_addr+k] = d.pkt.data[k];
      else if (len <= MaxPayloadBytes && k < BeatBytes * beats_for(misalign + len) - misalign)
        mem[d.buf_addr+k] = (tx_fill != 0) ? tx_fill : 8'($urandom_range(1, 255));
    end
    if (d.status == StOk) tx_exp.push_back(d.pkt);
    if (d.status == StOk && hopid != 0 && entry.dw1.ce) sets_expected++;
    tx_ring.push_back(d);
    tx_prod = (tx_prod + 1) % tx_size;
  endfunction

  function automatic int tx_room();
    return tx_size - 1 - ((tx_prod - tx_cons + tx_size) % tx_size);
  endfunction

  // Check every descriptor that CONS has passed
  task automatic reap_tx();
    bit [31:0] cons;
    axil_read(RTxCons, cons);
    while (tx_cons != int'(cons)) begin
      txd_t d;
      bit [31:0] dw7;
      d = tx_ring.pop_front();
      for (int k = 0; k < 7; k++) begin
        check(mem_rd32(d.desc_addr + 4 * k) == d.dw[k], $sformatf(
              "tx desc %h DW%0d changed", d.desc_addr, k));
      end
      dw7 = mem_rd32(d.desc_addr + 28);
      if (d.nowb)
        check(dw7 == Dw7Marker, $sformatf("tx desc %h written back with NOWB", d.desc_addr));
      else
        check(dw7 == {28'd0, 3'(d.status), 1'b1}, $sformatf(
              "tx desc %h DW7 %h, expected status %0d", d.desc_addr, dw7, d.status));
      if (d.int_flag) tx_int_done++;
      tx_done++;
      tx_cons = (tx_cons + 1) % tx_size;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Connection-manager model of the receive ring
  typedef struct {
    longint unsigned desc_addr;
    longint unsigned buf_addr;
    bit              int_flag;
    bit [31:0]       dw[4];
    bit [7:0]        fill[MaxPayloadBytes];
  } rxd_t;

  rxd_t rx_ring[$];
  bit rx_allow_loss = 0;
  bit rx_allow_cut = 0;
  int unsigned rx_cut = 0;
  bit rx_sender_done = 1;
  int unsigned rx_lost = 0;

  function automatic void post_rx(bit int_flag, longint unsigned at = 0);
    rxd_t d;
    d.desc_addr = rx_base + 32 * rx_prod;
    d.buf_addr = (at != 0) ? at : new_buffer(256);
    d.int_flag = int_flag;
    d.dw[0] = d.buf_addr[31:0];
    d.dw[1] = d.buf_addr[63:32];
    d.dw[2] = {31'd0, int_flag};
    d.dw[3] = $urandom();
    for (int k = 0; k < 4; k++) mem_wr32(d.desc_addr + 4 * k, d.dw[k]);
    for (int k = 4; k < 7; k++) mem_wr32(d.desc_addr + 4 * k, $urandom());
    mem_wr32(d.desc_addr + 28, Dw7Marker);
    for (int k = 0; k < MaxPayloadBytes; k++) begin
      d.fill[k] = 8'($urandom());
      mem[d.buf_addr+k] = d.fill[k];
    end
    rx_ring.push_back(d);
    rx_prod = (rx_prod + 1) % rx_size;
  endfunction

  function automatic int rx_room();
    return rx_size - 1 - ((rx_prod - rx_cons + rx_size) % rx_size);
  endfunction

  function automatic bit rx_matches(rxd_t d, pkt_t pkt, bit poison, output string why);
    bit [31:0] header;
    bit [31:0] dw5;
    int len;
    len = int'(pkt.desc.len);
    header = {pkt.desc.pdf, pkt.desc.suppid, 4'd0, pkt.desc.out_hopid, 8'(len), 8'd0};
    header[7:0] = ref_hec(header);
    dw5 = {4'd0, pkt.desc.in_adp, 1'b0, pkt.desc.in_hopid, 7'd0, 9'(len)};
    if (mem_rd32(d.desc_addr + 16) != header) begin
      why = $sformatf("header %h, expected %h", mem_rd32(d.desc_addr + 16), header);
      return 0;
    end
    if (mem_rd32(d.desc_addr + 20) != dw5) begin
      why = $sformatf("DW5 %h, expected %h", mem_rd32(d.desc_addr + 20), dw5);
      return 0;
    end
    for (int k = 0; k < MaxPayloadBytes; k++) begin
      bit [7:0] want;
      want = (k < len) ? pkt.data[k] : d.fill[k];
      if (mem_rd8(d.buf_addr + k) != want) begin
        why = $sformatf("buffer byte %0d is %h, expected %h", k, mem_rd8(d.buf_addr + k), want);
        return 0;
      end
    end
    if (mem_rd32(d.desc_addr + 28) != {28'd0, poison ? 3'(StPoisoned) : 3'(StOk), 1'b1}) begin
      why = $sformatf("DW7 %h", mem_rd32(d.desc_addr + 28));
      return 0;
    end
    why = "";
    return 1;
  endfunction

  task automatic reap_rx();
    bit [31:0] cons;
    axil_read(RRxCons, cons);
    while (rx_cons != int'(cons)) begin
      rxd_t d;
      string why;
      bit matched;
      d = rx_ring.pop_front();
      for (int k = 0; k < 4; k++) begin
        check(mem_rd32(d.desc_addr + 4 * k) == d.dw[k], $sformatf(
              "rx desc %h DW%0d changed", d.desc_addr, k));
      end
      check(mem_rd32(d.desc_addr + 24) == 32'd0, "rx desc DW6 not zero");
      matched = 0;
      while (!matched && rx_exp.size() > 0) begin
        pkt_t pkt;
        bit   poison;
        pkt = rx_exp.pop_front();
        poison = rx_exp_poison.pop_front();
        matched = rx_matches(d, pkt, poison, why);
        // A packet cut by a router clear keeps its header and completes poisoned
        if (!matched && rx_allow_cut && !poison && rx_matches(
                d, pkt, 1'b1, why
            ) == 0 && mem_rd32(
                d.desc_addr + 28
            ) == {28'd0, 3'(StPoisoned), 1'b1} && mem_rd32(
                d.desc_addr + 16
            ) [22:8] == {pkt.desc.out_hopid, 8'(pkt.desc.len)}) begin
          matched = 1;
          rx_cut++;
        end
        if (!matched && !rx_allow_loss) begin
          check(1'b0, $sformatf("rx desc %h: %s", d.desc_addr, why));
          matched = 1;
        end else if (!matched) begin
          rx_lost++;
        end
      end
      check(matched, "rx: completion with no packet sent");
      rx_done++;
      rx_cons = (rx_cons + 1) % rx_size;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ring set-up
  task automatic setup_rings(int txs, int rxs);
    tx_size = txs;
    rx_size = rxs;
    axil_write(RTxBaseLo, tx_base[31:0]);
    axil_write(RTxBaseHi, tx_base[63:32]);
    axil_write(RTxSize, txs);
    axil_write(RRxBaseLo, rx_base[31:0]);
    axil_write(RRxBaseHi, rx_base[63:32]);
    axil_write(RRxSize, rxs);
    axil_write(RCtrl, 32'h3);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Valid paths on odd HopIDs; even ones stay invalid
  task automatic setup_paths();
    for (int h = 0; h < NumHopIds; h++) begin
      paths[h] = '0;
      if (h % 2 == 1) begin
        paths[h].dw0.out_adapter = 6'($urandom_range(1, 7));
        paths[h].dw0.out_hopid = 7'($urandom_range(8, 127));
        paths[h].dw1.valid = 1'b1;
        paths[h].dw1.ce = 1'($urandom());
        paths[h].dw1.counter_id = 11'($urandom());
      end
    end
  endtask

  function automatic bit [6:0] valid_hopid();
    return 7'($urandom_range(0, 63) * 2 + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic in both directions: count packets each way, lengths from lo to hi
  task automatic traffic(int count, int lo, int hi, bit sweep);
    int tx_posted;
    int rx_posted;
    int sent;
    tx_posted = 0;
    rx_posted = 0;
    sent = 0;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          int len;
          len = sweep ? lo + (n % (hi - lo + 1)) : $urandom_range(lo, hi);
          send_rx(random_pkt(len), ($urandom_range(15) == 0), ($urandom_range(15) == 0));
        end
      end
    join_none
    while (tx_done < count || rx_done < count) begin
      while (tx_posted < count && tx_room() > 0) begin
        int len;
        len = sweep ? lo + (tx_posted % (hi - lo + 1)) : $urandom_range(lo, hi);
        post_tx(len, ($urandom_range(7) == 0) ? 7'd0 : valid_hopid(), 1'($urandom()),
                1'($urandom()));
        tx_posted++;
      end
      axil_write(RTxProd, tx_prod);
      while (rx_posted < count && rx_room() > 0) begin
        post_rx(1'($urandom()));
        rx_posted++;
      end
      axil_write(RRxProd, rx_prod);
      wait_cycles($urandom_range(50));
      reap_tx();
      reap_rx();
    end
    check(tx_exp.size() == 0, "tx: packets expected but not seen");
    check(rx_exp.size() == 0, "rx: packets sent but not received");
    check(sets_seen == sets_expected, $sformatf(
          "%0d counter-set events, expected %0d", sets_seen, sets_expected));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  task automatic test_basic();
    setup_rings(8, 8);
    traffic(12, 1, 256, 0);
  endtask

  task automatic test_traffic();
    setup_rings($urandom_range(2, 8), $urandom_range(2, 8));
    traffic(300, 1, 256, 0);
  endtask

  task automatic test_lengths();
    setup_rings(16, 16);
    traffic(256, 1, 256, 1);
  endtask

  // Buffers filled with A5h past LENGTH, over lengths that end on and off a
  // DW and a beat
  task automatic test_tx_pad();
    tx_fill = 8'hA5;
    setup_rings(16, 16);
    traffic(72, 1, 72, 1);
  endtask

  // Every flag, every status, HopID 0, PDF and SuppID patterns
  task automatic test_flags();
    bit [31:0] value;
    int unsigned nopath_expected;
    setup_rings(32, 16);
    nopath_expected = 0;
    for (int f = 0; f < 4; f++) begin
      post_tx(16, 7'd0, f[0], f[1]);
      post_tx(100, valid_hopid(), f[0], f[1]);
      post_tx(64, 7'd2, f[0], f[1]);
      nopath_expected++;
      post_tx(0, valid_hopid(), f[0], f[1]);
      post_tx(257 + $urandom_range(254), valid_hopid(), f[0], f[1]);
      post_tx(32, valid_hopid(), f[0], f[1], 4);
    end
    // Buffers across a 4 GiB boundary, split into two bursts
    post_tx(256, valid_hopid(), 1'b0, 1'b0, 0, 64'h0000_0004_FFFF_FF20);
    post_tx(100, 7'd0, 1'b0, 1'b0, 0, 64'h0000_0005_FFFF_FFE0);
    axil_write(RTxProd, tx_prod);
    do begin
      wait_cycles(20);
      reap_tx();
    end while (tx_ring.size() > 0);
    check(tx_exp.size() == 0, "tx: packets expected but not seen");
    wait_cycles(4);
    check(nopath_seen == nopath_expected, $sformatf(
          "no-path count %0d, expected %0d", nopath_seen, nopath_expected));
    // Receive: poison at start, at end, both, none, with and without INT
    for (int f = 0; f < 7; f++) post_rx(f[0]);
    post_rx(1'b1, 64'h0000_0006_FFFF_FF40);
    axil_write(RRxProd, rx_prod);
    for (int f = 0; f < 7; f++) send_rx(random_pkt(f == 6 ? 256 : 1 + 40 * f), f[1], f[2]);
    send_rx(random_pkt(256), 1'b0, 1'b0);
    do begin
      wait_cycles(20);
      reap_rx();
    end while (rx_ring.size() > 0);
    axil_read(RErr, value);
    check(value == 0, $sformatf("ERR_STATUS %h after clean traffic", value));
  endtask

  // Interrupt status, write-one-to-clear, mask, enable and holdoff
  task automatic test_irq();
    bit [31:0] value;
    longint unsigned rises[$];
    setup_rings(8, 8);
    axil_read(RId, value);
    check(value == 32'h4849_4101, $sformatf("ID %h", value));
    axil_read(12'h7FC, value);
    check(value == 0, "unmapped register not zero");
    axil_write(RIntMask, 32'h0);
    axil_write(RIntCtl, 32'h1);

    // A completion without INT sets nothing
    post_tx(8, 7'd0, 1'b0, 1'b0);
    axil_write(RTxProd, tx_prod);
    do reap_tx(); while (tx_ring.size() > 0);
    wait_cycles(4);
    axil_read(RIntStatus, value);
    check(value == 0, $sformatf("INT_STATUS %h after a completion without INT", value));

    // With INT: status set, masked off, then passed
    post_tx(8, 7'd0, 1'b1, 1'b0);
    axil_write(RTxProd, tx_prod);
    do reap_tx(); while (tx_ring.size() > 0);
    wait_cycles(4);
    axil_read(RIntStatus, value);
    check(value == (1 << TxDone), $sformatf("INT_STATUS %h, expected TX_DONE", value));
    check(irq == 1'b0, "irq with the mask clear");
    axil_write(RIntMask, 1 << RxDone);
    wait_cycles(2);
    check(irq == 1'b0, "irq with TX_DONE masked");
    axil_write(RIntMask, 1 << TxDone);
    wait_cycles(2);
    check(irq == 1'b1, "no irq with TX_DONE passed");
    axil_write(RIntCtl, 32'h0);
    wait_cycles(2);
    check(irq == 1'b0, "irq with IRQ_EN clear");
    axil_write(RIntCtl, 32'h1);
    wait_cycles(2);
    check(irq == 1'b1, "no irq after IRQ_EN set again");
    axil_write(RIntStatus, ~(32'h1 << TxDone));
    wait_cycles(2);
    check(irq == 1'b1, "writing zero cleared TX_DONE");
    axil_write(RIntStatus, 32'h1 << TxDone);
    wait_cycles(2);
    check(irq == 1'b0, "irq after TX_DONE cleared");
    axil_read(RIntStatus, value);
    check(value == 0, "INT_STATUS not clear");

    // Receive completion
    axil_write(RIntMask, 32'hF);
    post_rx(1'b1);
    axil_write(RRxProd, rx_prod);
    send_rx(random_pkt(77), 1'b0, 1'b0);
    do begin
      wait_cycles(10);
      reap_rx();
    end while (rx_ring.size() > 0);
    wait_cycles(4);
    axil_read(RIntStatus, value);
    check(value == (1 << RxDone), $sformatf("INT_STATUS %h, expected RX_DONE", value));
    check(irq == 1'b1, "no irq for RX_DONE");
    axil_write(RIntStatus, 32'hF);

    // Every completion is reported with holdoff 0
    for (int n = 0; n < 5; n++) begin
      post_tx(40, 7'd0, 1'b1, 1'b0);
      axil_write(RTxProd, tx_prod);
      do @(posedge clk); while (!irq);
      reap_tx();
      check(tx_ring.size() == 0, "irq before the completion was visible");
      axil_write(RIntStatus, 32'h1 << TxDone);
    end

    // Holdoff: reports at least that far apart, none lost at the end
    axil_write(RIntCtl, {16'd400, 15'd0, 1'b1});
    fork
      begin
        for (int n = 0; n < 6; n++) begin
          post_tx(40, 7'd0, 1'b1, 1'b0);
          axil_write(RTxProd, tx_prod);
          wait_cycles(60);
        end
      end
      begin
        longint unsigned start;
        start = cycles;
        while (cycles - start < 3000) begin
          @(posedge clk);
          if (irq) begin
            rises.push_back(cycles);
            axil_write(RIntStatus, 32'h1 << TxDone);
          end
        end
      end
    join
    reap_tx();
    check(tx_ring.size() == 0, "holdoff: completions missing");
    check(rises.size() >= 2, $sformatf("holdoff: %0d reports", rises.size()));
    for (int i = 1; i < rises.size(); i++) begin
      check(rises[i] - rises[i-1] >= 400, $sformatf(
            "holdoff: reports %0d cycles apart", rises[i] - rises[i-1]));
    end
    check(tx_exp.size() == 0, "tx: packets expected but not seen");
  endtask

  // An error response on one stream at descriptor 3, then recovery
  // Transmit write-backs issued, by descriptor address
  bit tx_wb_issued[bit [63:0]];
  bit rx_wb_issued[bit [63:0]];

  always @(posedge clk) begin
    if (!rst && axi.awvalid && axi.awready && axi.awid == 4'd0) tx_wb_issued[axi.awaddr] = 1'b1;
    if (!rst && axi.awvalid && axi.awready && axi.awid == 4'd2) rx_wb_issued[axi.awaddr] = 1'b1;
  end

  task automatic test_error(int which);
    int issued_after;
    bit [31:0] value;
    int fail_at;
    int src;
    bit tx_side;
    bit [1:0] resp;
    txd_t txd[$];
    rxd_t rxd[$];
    fail_at = 3;
    tx_side = (which < 3);
    resp = ($urandom_range(1) == 1) ? 2'b11 : 2'b10;
    src = (which % 3) + 1;
    setup_rings(16, 16);
    axil_write(RIntMask, 32'hF);
    axil_write(RIntCtl, 32'h1);
    if (tx_side) begin
      for (int n = 0; n < 8; n++) post_tx($urandom_range(1, 256), valid_hopid(), 1'b0, 1'b0);
      txd = tx_ring;
      unique case (which)
        0: err_regions.push_back('{txd[fail_at].desc_addr, txd[fail_at].desc_addr + 31, 0, resp});
        1: err_regions.push_back('{txd[fail_at].buf_addr, txd[fail_at].buf_addr, 0, resp});
        default:
        err_regions.push_back('{txd[fail_at].desc_addr, txd[fail_at].desc_addr + 31, 1, resp});
      endcase
      axil_write(RTxProd, tx_prod);
    end else begin
      for (int n = 0; n < 8; n++) post_rx(1'b0);
      rxd = rx_ring;
      unique case (which)
        3:
        err_regions.push_back('{rx_ring[fail_at].desc_addr, rx_ring[fail_at].desc_addr + 31, 0, resp
                              });
        4:
        err_regions.push_back('{rx_ring[fail_at].buf_addr, rx_ring[fail_at].buf_addr + 255, 1, resp
                              });
        default:
        err_regions.push_back('{rx_ring[fail_at].desc_addr, rx_ring[fail_at].desc_addr + 31, 1, resp
                              });
      endcase
      axil_write(RRxProd, rx_prod);
      rx_sender_done = 0;
      fork
        begin
          for (int n = 0; n < 8; n++) send_rx(random_pkt($urandom_range(1, 256)), 1'b0, 1'b0);
          rx_sender_done = 1;
        end
      join_none
    end

    // Stop, record, interrupt
    do begin
      wait_cycles(10);
      axil_read(RErr, value);
    end while (value[tx_side?0 : 1] == 1'b0);
    check(value[tx_side?1 : 0] == 1'b0, "error recorded on the other ring");
    check(value[tx_side?5 : 7-:2] == resp, $sformatf("ERR_STATUS %h: response", value));
    check(value[tx_side?10 : 14-:3] == src, $sformatf(
          "ERR_STATUS %h: source, expected %0d", value, src));
    axil_read(RIntStatus, value);
    check(value == (tx_side ? 1 << TxErr : 1 << RxErr), $sformatf("INT_STATUS %h", value));
    check(irq == 1'b1, "no irq on an error");
    wait_cycles(200);
    axil_read(RCtrl, value);
    check(value[tx_side?16 : 17] == 1'b0, "ring still running after an error");
    axil_read(tx_side ? RTxCons : RRxCons, value);
    check(value == fail_at, $sformatf("CONS %0d after an error at %0d", value, fail_at));
    if (tx_side) begin
      reap_tx();
      check(tx_done == fail_at, "tx completions before the failure");
      // A later descriptor shows DONE exactly when its write-back was issued
      // before the ring stopped, and at most three can be
      issued_after = 0;
      for (int n = fail_at; n < 8; n++) begin
        bit issued;
        issued = (n > fail_at) && tx_wb_issued.exists(txd[n].desc_addr);
        if (issued) issued_after++;
        value = mem_rd32(txd[n].desc_addr + 28);
        check(value == (issued ? 32'h1 : Dw7Marker), $sformatf(
              "tx desc %0d DW7 %h after the failure, write-back issued %0d", n, value, issued));
      end
      check(issued_after <= 3, $sformatf("%0d write-backs issued past the failure", issued_after));
    end else begin
      reap_rx();
      check(rx_done == fail_at, "rx completions before the failure");
      issued_after = 0;
      for (int n = fail_at + 1; n < 8; n++) begin
        bit issued;
        issued = rx_wb_issued.exists(rxd[n].desc_addr);
        if (issued) issued_after++;
        value = mem_rd32(rxd[n].desc_addr + 28);
        check(value[0] == issued && (issued || value == Dw7Marker), $sformatf(
              "rx desc %0d DW7 %h after the failure, write-back issued %0d", n, value, issued));
      end
      check(issued_after <= 3, $sformatf("%0d write-backs issued past the failure", issued_after));
    end

    // Recover: disable, wait idle, clear, resume from CONS
    axil_write(RCtrl, tx_side ? 32'h2 : 32'h1);
    do axil_read(RCtrl, value); while (value[tx_side?8 : 9]);
    err_regions.delete();
    axil_write(RErr, 32'h3);
    axil_write(RIntStatus, 32'hF);
    axil_read(RErr, value);
    check(value == 0, "ERR_STATUS not cleared");
    check(irq == 1'b0, "irq after clearing");
    if (tx_side) begin
      // Packets after the failed descriptor are sent again from CONS on
      tx_exp.delete();
      for (int n = 0; n < tx_ring.size(); n++) tx_exp.push_back(tx_ring[n].pkt);
      axil_write(RCtrl, 32'h3);
      do begin
        wait_cycles(20);
        reap_tx();
      end while (tx_ring.size() > 0);
      check(tx_exp.size() == 0, "tx: packets not sent after recovery");
    end else begin
      // Lost packets are skipped; the rest arrive in order
      rx_allow_loss = (which != 3);
      rx_ring.delete();
      rx_prod = rx_cons;
      for (int n = 0; n < 8; n++) post_rx(1'b0);
      axil_write(RRxProd, rx_prod);
      axil_write(RCtrl, 32'h3);
      // A packet sent after recovery ends the search for lost ones
      while (!rx_sender_done) @(posedge clk);
      send_rx(random_pkt(33), 1'b0, 1'b0);
      do begin
        wait_cycles(20);
        reap_rx();
      end while (rx_exp.size() > 0);
      if (which != 3) check(rx_lost >= 1, "rx: the failed packet was not lost");
      else check(rx_lost == 0, "rx: packet lost on a descriptor read error");
    end
  endtask

  // At least two packets in flight each way
  int tx_rd_open = 0;
  int tx_rd_max = 0;
  int rx_wr_open = 0;
  int rx_wr_max = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (axi.arvalid && axi.arready && axi.arid == 4'd1) tx_rd_open++;
      if (axi.rvalid && axi.rready && axi.rlast && axi.rid == 4'd1) tx_rd_open--;
      if (axi.awvalid && axi.awready && axi.awid == 4'd1) rx_wr_open++;
      if (axi.bvalid && axi.bready && axi.bid == 4'd1) rx_wr_open--;
      if (tx_rd_open > tx_rd_max) tx_rd_max = tx_rd_open;
      if (rx_wr_open > rx_wr_max) rx_wr_max = rx_wr_open;
    end
  end

  task automatic test_inflight();
    max_latency = 40;
    ready_pct = 100;
    beat_pct = 100;
    enq_ready_pct = 100;
    egr_gap_pct = 0;
    setup_rings(16, 16);
    traffic(40, 32, 64, 0);
    check(tx_rd_max >= 2, $sformatf("at most %0d transmit reads in flight", tx_rd_max));
    check(rx_wr_max >= 2, $sformatf("at most %0d receive writes in flight", rx_wr_max));
  endtask

  // Packets that wait whole in the adapter enter the router back to back.
  // Ready is held low until every packet has arrived, then held high, so any
  // idle cycle between two packets is the adapter's own.
  int enq_first_cycle = -1;
  int enq_last_cycle = -1;
  int enq_beats = 0;
  int cycle_now = 0;

  always @(posedge clk) begin
    cycle_now++;
    if (!rst && enq.valid && enq.ready) begin
      if (enq_first_cycle < 0) enq_first_cycle = cycle_now;
      enq_last_cycle = cycle_now;
      enq_beats++;
    end
  end

  // Up to four whole packets wait in the adapter for the router
  localparam int WaitingPackets = 4;

  task automatic test_back2back();
    int beats;
    max_latency = 4;
    ready_pct = 100;
    beat_pct = 100;
    enq_ready_pct = 0;
    setup_rings(16, 16);
    wait_cycles(4);
    beats = 0;
    for (int n = 0; n < WaitingPackets; n++) begin
      int len;
      len = (n % 2 == 0) ? 32 * (1 + n) : 4;
      post_tx(len, valid_hopid(), 1'b0, 1'b0);
      beats += beats_for(len);
    end
    axil_write(RTxProd, tx_prod);
    wait_cycles(400);
    check(enq_beats == 0, "enq: a beat taken while ready was low");
    enq_ready_pct = 100;
    wait_cycles(100);
    check(enq_beats == beats, $sformatf("enq: %0d beats, expected %0d", enq_beats, beats));
    check(enq_last_cycle - enq_first_cycle + 1 == beats, $sformatf(
          "enq: %0d beats took %0d cycles", beats, enq_last_cycle - enq_first_cycle + 1));
    reap_tx();
    check(tx_done == WaitingPackets, $sformatf(
          "%0d of %0d descriptors completed", tx_done, WaitingPackets));
    check(tx_exp.size() == 0, "tx: packets expected but not seen");
  endtask

  // Stop and restart with a new CONS, and registers that refuse writes while running
  task automatic test_restart();
    bit [31:0] value;
    setup_rings(8, 8);
    traffic(10, 1, 256, 0);
    axil_write(RTxSize, 5);
    axil_read(RTxSize, value);
    check(value == 8, "TX_SIZE written while running");
    axil_write(RCtrl, 32'h0);
    do axil_read(RCtrl, value); while (value[9:8] != 0);
    check(value == 0, $sformatf("CTRL %h after disable", value));
    // Skip two descriptors and move the base
    tx_base = 64'h0000_0003_0000_1000;
    axil_write(RTxBaseLo, tx_base[31:0]);
    axil_write(RTxBaseHi, tx_base[63:32]);
    axil_write(RTxCons, 2);
    axil_write(RTxProd, 2);
    axil_read(RTxCons, value);
    check(value == 2, "TX_CONS not writable while stopped");
    tx_cons = 2;
    tx_prod = 2;
    tx_ring.delete();
    axil_write(RCtrl, 32'h3);
    tx_done = 0;
    rx_done = 0;
    traffic(20, 1, 256, 0);
  endtask

  // Reset values and read-back of every register
  task automatic test_regs();
    bit [31:0] value;
    bit [11:0] addrs [$];
    bit [31:0] masks [$];
    addrs = '{
        RCtrl,
        RErr,
        RIntStatus,
        RIntMask,
        RIntCtl,
        RTxBaseLo,
        RTxBaseHi,
        RTxSize,
        RTxProd,
        RTxCons,
        RRxBaseLo,
        RRxBaseHi,
        RRxSize,
        RRxProd,
        RRxCons
    };
    masks = '{
        32'h0000_0003,
        32'h0,
        32'h0,
        32'h0000_001F,
        32'hFFFF_0001,
        32'hFFFF_FFE0,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'h0000_FFFF,
        32'h0000_FFFF,
        32'hFFFF_FFE0,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'h0000_FFFF,
        32'h0000_FFFF
    };
    foreach (addrs[i]) begin
      axil_read(addrs[i], value);
      check(value == 0, $sformatf("register %h resets to %h", addrs[i], value));
    end
    axil_read(RId, value);
    check(value == 32'h4849_4101, $sformatf("ID %h", value));
    for (int pass = 0; pass < 4; pass++) begin
      bit [31:0] written[$];
      // CTRL is left alone so that the rings stay idle
      foreach (addrs[i]) begin
        bit [31:0] pattern;
        pattern = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom();
        written.push_back(pattern);
        if (addrs[i] != RCtrl && addrs[i] != RErr && addrs[i] != RIntStatus)
          axil_write(addrs[i], pattern);
      end
      foreach (addrs[i]) begin
        if (addrs[i] != RCtrl && addrs[i] != RErr && addrs[i] != RIntStatus) begin
          axil_read(addrs[i], value);
          check(value == (written[i] & masks[i]), $sformatf(
                "register %h reads %h after writing %h", addrs[i], value, written[i]));
        end
      end
    end
    // Unmapped offsets read as zero and take no write
    for (int n = 0; n < 8; n++) begin
      bit [11:0] addr;
      addr = 12'h100 + 12'(4 * $urandom_range(0, 700));
      axil_write(addr, $urandom());
      axil_read(addr, value);
      check(value == 0, $sformatf("unmapped %h reads %h", addr, value));
    end
    axil_write(RIntStatus, 32'hF);
    axil_write(RErr, 32'h3);
    axil_read(RCtrl, value);
    check(value == 0, $sformatf("CTRL %h with the rings idle", value));
  endtask

  // ---------------------------------------------------------------------------
  // Sleep: the idle flag and the wake cause

  // Port-level view of the adapter's work. The flag is registered, so in each
  // cycle it must describe the cycle before: no request or beat on any AXI
  // channel, no transaction open, no egress or enqueue beat and no received
  // beat that has not been written out.
  int ar_open = 0;
  int aw_open = 0;
  int rx_beats_in = 0;
  int rx_beats_out = 0;
  int aw_id_q[$];
  bit quiet_last = 0;
  bit idle_watch = 0;

  always @(posedge clk) begin
    bit quiet;
    quiet = !axi.arvalid && !axi.awvalid && !axi.wvalid && !axi.rvalid && !axi.bvalid &&
        (ar_open == 0) && (aw_open == 0) && (rx_beats_in == rx_beats_out) && !egr.valid &&
        !enq.valid;
    if (rst) begin
      quiet = 0;
    end else begin
      if (idle_watch && idle === 1'b1)
        check(quiet_last, $sformatf("idle high in cycle %0d after a cycle with work", cycles));
      if (axi.arvalid && axi.arready) ar_open++;
      if (axi.rvalid && axi.rready && axi.rlast) ar_open--;
      if (axi.awvalid && axi.awready) begin
        aw_open++;
        aw_id_q.push_back(int'(axi.awid));
      end
      if (axi.bvalid && axi.bready) aw_open--;
      if (axi.wvalid && axi.wready) begin
        if (aw_id_q.size() > 0 && aw_id_q[0] == 1) rx_beats_out++;
        if (axi.wlast && aw_id_q.size() > 0) void'(aw_id_q.pop_front());
      end
      // W beats owed, counted when a packet starts
      if (egr.valid && egr.sop) rx_beats_in += beats_for(int'(egr.desc.len));
    end
    quiet_last = quiet;
  end

  task automatic expect_idle(input bit value, input string what);
    @(negedge clk);
    check(idle === value, $sformatf("%s: idle %0b, expected %0b", what, idle, value));
  endtask

  task automatic test_sleep_idle();
    pkt_t pkt;
    setup_rings(8, 8);
    idle_watch = 1;
    wait_cycles(20);
    expect_idle(1'b1, "enabled rings with nothing posted");

    // Receive descriptors read ahead and waiting do not count
    for (int n = 0; n < 6; n++) post_rx(1'b0);
    axil_write(RRxProd, rx_prod);
    wait_cycles(100);
    expect_idle(1'b1, "receive descriptors read ahead");

    // Both directions under traffic, then quiet again
    traffic(40, 1, 256, 0);
    wait_cycles(100);
    reap_tx();
    reap_rx();
    expect_idle(1'b1, "after traffic");

    // A packet with no posted buffer keeps the adapter busy
    while (rx_ring.size() > 0) begin
      pkt = random_pkt($urandom_range(1, 256));
      send_rx(pkt, 1'b0, 1'b0);
      wait_cycles(100);
      reap_rx();
    end
    check(rx_exp.size() == 0, "packets not written with buffers posted");
    expect_idle(1'b1, "every posted buffer used");
    pkt = random_pkt(200);
    send_rx(pkt, 1'b0, 1'b0);
    wait_cycles(10);
    for (int n = 0; n < 200; n++) expect_idle(1'b0, "a packet waiting for a buffer");
    post_rx(1'b1);
    axil_write(RRxProd, rx_prod);
    wait_cycles(200);
    reap_rx();
    check(rx_exp.size() == 0, "waiting packet not written");
    expect_idle(1'b1, "after the waiting packet was written");

    // One transmit descriptor: busy from the fetch to its write-back
    post_tx(64, valid_hopid(), 1'b0, 1'b0);
    axil_write(RTxProd, tx_prod);
    for (int n = 0; n < 3; n++) expect_idle(1'b0, "transmit descriptor posted");
    wait_cycles(200);
    reap_tx();
    check(tx_exp.size() == 0, "transmit packet not sent");
    expect_idle(1'b1, "after the transmit descriptor completed");
    idle_watch = 0;
  endtask

  // One cycle in which asleep falls, with a read of INT_STATUS accepted in
  // that cycle and, if asked, a write clearing WAKE accepted in it too
  task automatic fall_with_access(input bit clear_in_fall, output bit [31:0] read_in_fall,
                                  output bit irq_in_fall, output bit irq_after);
    @(posedge clk);
    asleep <= 1'b0;
    axil.arvalid <= 1'b1;
    axil.araddr <= RIntStatus;
    axil.rready <= 1'b0;
    if (clear_in_fall) begin
      axil.awvalid <= 1'b1;
      axil.awaddr  <= RIntStatus;
      axil.wvalid  <= 1'b1;
      axil.wdata   <= 32'(1) << Wake;
      axil.wstrb   <= 4'hF;
    end
    @(negedge clk);
    check(axil.arready, "INT_STATUS read not accepted in the cycle asleep fell");
    if (clear_in_fall) check(axil.awready && axil.wready, "write not accepted as asleep fell");
    irq_in_fall = irq;
    @(posedge clk);
    axil.arvalid <= 1'b0;
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    axil.rready  <= 1'b1;
    axil.bready  <= 1'b1;
    @(negedge clk);
    irq_after = irq;
    check(axil.rvalid, "no read data after the cycle asleep fell");
    read_in_fall = axil.rdata;
    @(posedge clk);
    axil.rready <= 1'b0;
    while (axil.bvalid) @(posedge clk);
    axil.bready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_wake();
    bit [31:0] value;
    bit irq_in_fall;
    bit irq_after;
    setup_rings(8, 8);
    axil_write(RIntMask, 32'h1F);
    axil_write(RIntCtl, 32'h1);

    // Sleep is shown in CTRL a cycle late, and nothing is raised on entry
    axil_read(RCtrl, value);
    check(value[CtrlSleep] == 1'b0, "SLEEP set before Sleep");
    @(posedge clk);
    asleep <= 1'b1;
    wait_cycles(3);
    axil_read(RCtrl, value);
    check(value[CtrlSleep] == 1'b1, "SLEEP clear in Sleep");
    axil_read(RIntStatus, value);
    check(value == 0, $sformatf("INT_STATUS %h on Sleep entry", value));
    check(!irq, "interrupt on Sleep entry");

    // Registers and rings keep working in Sleep
    axil_write(RIntMask, 32'h1F);
    axil_read(RIntMask, value);
    check(value == 32'h1F, "INT_MASK not written in Sleep");
    traffic(8, 1, 256, 0);
    wait_cycles(100);
    reap_tx();
    reap_rx();
    axil_write(RIntStatus, 32'h0F);
    axil_read(RIntStatus, value);
    check(value == 0, $sformatf("INT_STATUS %h in Sleep after the traffic", value));
    check(!irq, "interrupt in Sleep after the traffic");

    // The wake: a read accepted in the first cycle out sees WAKE clear, and
    // the interrupt rises in the next cycle
    fall_with_access(1'b0, value, irq_in_fall, irq_after);
    check(value[Wake] == 1'b0, "WAKE read as set in the first cycle out of Sleep");
    check(!irq_in_fall, "interrupt in the first cycle out of Sleep");
    check(irq_after, "no interrupt in the second cycle out of Sleep");
    axil_read(RIntStatus, value);
    check(value == (32'(1) << Wake), $sformatf("INT_STATUS %h after the wake", value));
    axil_read(RCtrl, value);
    check(value[CtrlSleep] == 1'b0, "SLEEP still set after the wake");

    // Masked, it stays pending without the interrupt, and a write of 1 clears it
    axil_write(RIntMask, 32'h0F);
    check(!irq, "interrupt with WAKE masked");
    axil_write(RIntMask, 32'h1F);
    check(irq, "no interrupt with WAKE unmasked again");
    axil_write(RIntStatus, 32'(1) << Wake);
    axil_read(RIntStatus, value);
    check(value == 0, $sformatf("INT_STATUS %h after clearing WAKE", value));
    check(!irq, "interrupt after clearing WAKE");

    // A clear accepted in the cycle of the wake loses to it
    @(posedge clk);
    asleep <= 1'b1;
    wait_cycles(5);
    fall_with_access(1'b1, value, irq_in_fall, irq_after);
    axil_read(RIntStatus, value);
    check(value == (32'(1) << Wake), $sformatf(
          "INT_STATUS %h after a clear in the cycle of the wake", value));
    axil_write(RIntStatus, 32'(1) << Wake);

    // A one-cycle Sleep is a wake too
    @(posedge clk);
    asleep <= 1'b1;
    @(posedge clk);
    asleep <= 1'b0;
    wait_cycles(2);
    axil_read(RIntStatus, value);
    check(value == (32'(1) << Wake), $sformatf("INT_STATUS %h after one cycle in Sleep", value));
    check(irq, "no interrupt after one cycle in Sleep");
  endtask

  // Router clear while a receive packet is written and a transmit packet enters
  task automatic test_clear();
    setup_rings(16, 16);
    ready_pct = 30;
    max_latency = 30;
    rx_allow_loss = 1;
    rx_allow_cut = 1;
    for (int n = 0; n < 8; n++) post_rx(1'b0);
    axil_write(RRxProd, rx_prod);
    send_rx(random_pkt(256), 1'b0, 1'b0);
    send_rx(random_pkt(256), 1'b0, 1'b0);
    while (egr_queue.size() > 0 || rx_wr_open == 0) @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    // Let the room count settle from the clear before sending again
    repeat (2) @(posedge clk);
    for (int n = 0; n < 4; n++) send_rx(random_pkt($urandom_range(1, 256)), 1'b0, 1'b0);
    do begin
      wait_cycles(20);
      reap_rx();
    end while (rx_exp.size() > 0);
    check(rx_done + rx_lost == 6, $sformatf(
          "%0d receive completions and %0d lost of 6", rx_done, rx_lost));
    check(rx_lost + rx_cut >= 1, "clear dropped no receive packet");

    ready_pct = 70;
    max_latency = 12;
    enq_ready_pct = 15;
    tx_allow_loss = 1;
    for (int n = 0; n < 6; n++) post_tx(256, valid_hopid(), 1'b0, 1'b0);
    axil_write(RTxProd, tx_prod);
    while (enq_beat == 0) @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    do begin
      wait_cycles(20);
      reap_tx();
    end while (tx_ring.size() > 0);
    wait_cycles(100);
    check(tx_cut == 1, $sformatf("%0d transmit packets cut", tx_cut));
    check(tx_seen == 5 && tx_exp.size() == 0 && tx_lost == 1, $sformatf(
          "%0d transmit packets seen, %0d lost, %0d left", tx_seen, tx_lost, tx_exp.size()));
  endtask

  // A register write in the first cycle after reset, then a read in the first
  // cycle after a second reset, which must find the reset value again
  task automatic test_first();
    bit [31:0] value;
    rst <= 1'b0;
    axil.awvalid <= 1'b1;
    axil.awaddr <= RIntMask;
    axil.wvalid <= 1'b1;
    axil.wdata <= 32'h15;
    axil.wstrb <= 4'hF;
    @(posedge clk);
    check(axil.awready && axil.wready, "write not taken in the first cycle after reset");
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    axil.bready  <= 1'b1;
    do @(posedge clk); while (!axil.bvalid);
    axil.bready <= 1'b0;
    axil_read(RIntMask, value);
    check(value == 32'h15, $sformatf("interrupt mask %08h after a write in the first cycle", value
          ));

    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    axil.arvalid <= 1'b1;
    axil.araddr <= RIntMask;
    @(posedge clk);
    check(axil.arready, "read not taken in the first cycle after reset");
    axil.arvalid <= 1'b0;
    axil.rready  <= 1'b1;
    do @(posedge clk); while (!axil.rvalid);
    check(axil.rdata == 32'h0, $sformatf("interrupt mask %08h after reset", axil.rdata));
    axil.rready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  initial begin
    string test;
    int unsigned value;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("head_pct=%d", head_pct));
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    axil.bready = 1'b0;
    axil.arvalid = 1'b0;
    axil.rready = 1'b0;
    egr.debit_valid = 1'b0;
    egr.debit_hopid = '0;
    egr.refund_valid = 1'b0;
    egr.refund_hopid = '0;
    setup_paths();
    repeat (5) @(posedge clk);
    if (test == "first") begin
      test_first();
    end else begin
      rst <= 1'b0;
      @(posedge clk);
    end

    case (test)
      "basic": test_basic();
      "traffic": test_traffic();
      "lengths": test_lengths();
      "tx_pad": test_tx_pad();
      "flags": test_flags();
      "irq": test_irq();
      "err_tx_desc": test_error(0);
      "err_tx_data": test_error(1);
      "err_tx_wb": test_error(2);
      "err_rx_desc": test_error(3);
      "err_rx_data": test_error(4);
      "err_rx_wb": test_error(5);
      "inflight": test_inflight();
      "back2back": test_back2back();
      "restart": test_restart();
      "clear": test_clear();
      "regs": test_regs();
      "sleep_idle": test_sleep_idle();
      "wake": test_wake();
      "first": ;
      default: check(1'b0, {"unknown test ", test});
    endcase

    wait_cycles(20);
    check(egr.ded_ok == '1 && egr.shared_ok && !egr.hold && !egr.discard, "egress credit outputs");
    if (head_pct > 0) check(head_sent > 0, "no packet sent in head form");
    if (errors == 0 && checks > 0) $display("TEST PASSED %s: %0d checks", test, checks);
    else $display("TEST FAILED %s: %0d errors in %0d checks", test, errors, checks);
    $finish;
  end

endmodule
