// AXI4 memory for the host interface adapter tests: random ready, latency and
// per-beat read interleaving across IDs, in order within an ID, with error regions
module hu_hia_tb_mem
  import hu_hia_tb_pkg::*;
(
    input logic clk,
    input logic rst,
    hu_axi_if.slave axi
);

  typedef struct {
    bit [3:0]        id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    bit [1:0]        resp;
  } rd_t;

  typedef struct {
    bit [3:0]        id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     got;
    bit [1:0]        resp;
  } wr_t;

  typedef struct {
    bit [3:0]        id;
    bit [1:0]        resp;
    longint unsigned due;
  } b_t;

  rd_t reads[$];
  wr_t writes[$];
  b_t responses[$];
  longint unsigned cycle;
  int cur_read;
  int cur_b;

  function automatic void check_burst(longint unsigned addr, bit [7:0] len, bit [2:0] size,
                                      bit [1:0] burst, string chan);
    check(size == 3'd5, $sformatf("%s size %0d", chan, size));
    check(burst == 2'b01, $sformatf("%s burst type %0d", chan, burst));
    check(len <= 8'd7, $sformatf("%s length %0d beats", chan, len + 1));
    check(addr[4:0] == 5'd0, $sformatf("%s address %h not beat aligned", chan, addr));
    check((addr >> 12) == ((addr + 32 * (len + 1) - 1) >> 12), $sformatf(
          "%s burst at %h of %0d beats crosses 4 KiB", chan, addr, len + 1));
  endfunction

  // Oldest request of each ID that is due; pick one at random
  function automatic int pick_read();
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_b();
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    foreach (responses[i]) begin
      if (!seen[responses[i].id]) begin
        seen[responses[i].id] = 1'b1;
        if (responses[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      axi.arready <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.rvalid  <= 1'b0;
      axi.bvalid  <= 1'b0;
      reads.delete();
      writes.delete();
      responses.delete();
      cycle <= 0;
      cur_read = -1;
      cur_b = -1;
    end else begin
      cycle <= cycle + 1;

      // Read requests
      if (axi.arvalid && axi.arready) begin
        rd_t req;
        check_burst(axi.araddr, axi.arlen, axi.arsize, axi.arburst, "AR");
        req.id = axi.arid;
        req.addr = axi.araddr;
        req.beats = axi.arlen + 1;
        req.sent = 0;
        req.due = cycle + $urandom_range(max_latency);
        void'(in_error(req.addr, 32 * req.beats, 1'b0, req.resp));
        reads.push_back(req);
      end
      axi.arready <= ($urandom_range(99) < ready_pct);

      // Read data, a beat at a time from any due ID
      if (axi.rvalid && axi.rready) begin
        reads[cur_read].sent++;
        if (reads[cur_read].sent == reads[cur_read].beats) reads.delete(cur_read);
        axi.rvalid <= 1'b0;
        cur_read = -1;
      end
      if (!axi.rvalid || cur_read < 0) begin
        int pick;
        pick = ($urandom_range(99) < beat_pct) ? pick_read() : -1;
        if (pick >= 0) begin
          rd_t req;
          bit [255:0] data;
          req = reads[pick];
          for (int b = 0; b < 32; b++) data[8*b+:8] = mem_rd8(req.addr + 32 * req.sent + b);
          cur_read = pick;
          axi.rvalid <= 1'b1;
          axi.rid <= req.id;
          axi.rdata <= data;
          axi.rresp <= req.resp;
          axi.rlast <= (req.sent + 1 == req.beats);
        end
      end

      // Write requests; W waits for its AW
      if (axi.awvalid && axi.awready) begin
        wr_t req;
        check_burst(axi.awaddr, axi.awlen, axi.awsize, axi.awburst, "AW");
        req.id = axi.awid;
        req.addr = axi.awaddr;
        req.beats = axi.awlen + 1;
        req.got = 0;
        void'(in_error(req.addr, 32 * req.beats, 1'b1, req.resp));
        writes.push_back(req);
      end
      axi.awready <= ($urandom_range(99) < ready_pct);

      if (axi.wvalid && axi.wready) begin
        wr_t req;
        req = writes[0];
        check(axi.wlast == (req.got + 1 == req.beats), $sformatf(
              "wlast %0d on beat %0d of %0d", axi.wlast, req.got, req.beats));
        if (req.resp == 2'b00) begin
          for (int b = 0; b < 32; b++) begin
            if (axi.wstrb[b]) mem[req.addr+32*req.got+b] = axi.wdata[8*b+:8];
          end
        end
        writes[0].got++;
        if (writes[0].got == writes[0].beats) begin
          b_t resp;
          resp.id   = req.id;
          resp.resp = req.resp;
          resp.due  = cycle + $urandom_range(max_latency);
          responses.push_back(resp);
          void'(writes.pop_front());
        end
      end
      axi.wready <= (writes.size() > 0 || (axi.awvalid && axi.awready)) && ($urandom_range(
          99
      ) < ready_pct);

      // Write responses
      if (axi.bvalid && axi.bready) begin
        responses.delete(cur_b);
        axi.bvalid <= 1'b0;
        cur_b = -1;
      end
      if (!axi.bvalid || cur_b < 0) begin
        int pick;
        pick = ($urandom_range(99) < beat_pct) ? pick_b() : -1;
        if (pick >= 0) begin
          cur_b = pick;
          axi.bvalid <= 1'b1;
          axi.bid <= responses[pick].id;
          axi.bresp <= responses[pick].resp;
        end
      end
    end
  end

endmodule
