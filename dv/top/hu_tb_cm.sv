// Connection manager software on the host interface adapter, with its memory
module hu_tb_cm (
    input  logic         clk,
    input  logic         rst,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    input  logic [  3:0] m_axi_arid,
    input  logic [ 63:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic [  2:0] m_axi_arsize,
    input  logic [  1:0] m_axi_arburst,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,
    output logic [  3:0] m_axi_rid,
    output logic [255:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast,
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [  3:0] m_axi_awid,
    input  logic [ 63:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic [  2:0] m_axi_awsize,
    input  logic [  1:0] m_axi_awburst,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    input  logic [255:0] m_axi_wdata,
    input  logic [ 31:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    output logic [  3:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp,
    output logic         s_axil_awvalid,
    input  logic         s_axil_awready,
    output logic [ 11:0] s_axil_awaddr,
    output logic         s_axil_wvalid,
    input  logic         s_axil_wready,
    output logic [ 31:0] s_axil_wdata,
    output logic [  3:0] s_axil_wstrb,
    input  logic         s_axil_bvalid,
    output logic         s_axil_bready,
    input  logic [  1:0] s_axil_bresp,
    output logic         s_axil_arvalid,
    input  logic         s_axil_arready,
    output logic [ 11:0] s_axil_araddr,
    input  logic         s_axil_rvalid,
    output logic         s_axil_rready,
    input  logic [ 31:0] s_axil_rdata,
    input  logic [  1:0] s_axil_rresp,
    input  logic         irq
);
  import hu_ref_pkg::*;

  // Register offsets of the host interface adapter
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegErrStatus = 12'h008;
  localparam bit [11:0] RegIntStatus = 12'h00C;
  localparam bit [11:0] RegIntMask = 12'h010;
  localparam bit [11:0] RegIntCtl = 12'h014;
  localparam bit [11:0] RegTxBaseLo = 12'h020;
  localparam bit [11:0] RegTxBaseHi = 12'h024;
  localparam bit [11:0] RegTxSize = 12'h028;
  localparam bit [11:0] RegTxProd = 12'h02C;
  localparam bit [11:0] RegTxCons = 12'h030;
  localparam bit [11:0] RegRxBaseLo = 12'h040;
  localparam bit [11:0] RegRxBaseHi = 12'h044;
  localparam bit [11:0] RegRxSize = 12'h048;
  localparam bit [11:0] RegRxProd = 12'h04C;
  localparam bit [11:0] RegRxCons = 12'h050;
  localparam bit [31:0] HiaId = 32'h4849_4101;

  // Host memory map
  localparam longint TxRing = 64'h0000_0001_0000_0000;
  localparam longint RxRing = 64'h0000_0001_0001_0000;
  localparam longint TxBufs = 64'h0000_0001_0010_0000;
  localparam longint RxBufs = 64'h0000_0001_0020_0000;
  localparam int TxSize = 64;
  localparam int RxSize = 32;

  // Knobs
  int timeout_cycles = 4000;
  int retries = 3;
  bit use_irq = 1;
  bit ack_notifications = 1;

  int errors;
  int tx_prod;
  int rx_prod;
  int rx_next;
  int irq_count;
  int retry_count;
  bit [1:0] seq;

  // Packets the router sent to adapter 5
  ref_pkt ctl_rx[$];
  ref_pkt data_rx[$];
  ref_pkt ack_q[$];
  int hotplug_events;
  int notif_copies;
  int rx_status[$];
  int notif_seen;
  int hotplug_seen;
  int ack_sent;
  bit [31:0] notif_log[$];
  int rx_poisoned;
  ref_event_seq events = new();

  hu_tb_axi_mem mem (
      .clk    (clk),
      .rst    (rst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  initial begin
    s_axil_awvalid = 0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_arvalid = 0;
    s_axil_araddr = '0;
    seq = 0;
  end

  // Responses are always taken, so a response is never left waiting
  // between two accesses
  always_comb begin
    s_axil_bready = !rst;
    s_axil_rready = !rst;
  end

  // Cycle count, the same as the testbench's, and resets seen. One process
  // counts both, to keep the random stream of the memory model as it was.
  longint cycle = 0;
  int resets_seen = 0;
  logic rst_q = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_q <= rst;
    if (rst && !rst_q) resets_seen++;
  end

  // INT_STATUS as the service read it, and when
  bit [31:0] int_status_log[$];
  longint int_status_cycle[$];

  // First AW cycle of each receive buffer write, by descriptor index, and
  // the write cycle of every Hot Plug Event taken
  longint rx_write_cycle[int];
  longint hotplug_write_cycle[$];

  always @(posedge clk) begin
    if (!rst && m_axi_awvalid && m_axi_awready && m_axi_awid == 4'd1 &&
        m_axi_awaddr >= RxBufs && m_axi_awaddr < RxBufs + 256 * RxSize &&
        m_axi_awaddr[7:0] == 8'h00)
      rx_write_cycle[int'((m_axi_awaddr - RxBufs) / 256)] = cycle;
  end

  // Register access, one at a time
  bit bus_busy = 0;
  bit service_running = 0;

  // Every register access and every request runs in one worker process, so
  // its code has a single call site; callers queue a job and wait for it.
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
  } bus_job_t;
  bus_job_t bus_jobs[$];
  event bus_kick;
  int bus_issued = 0;
  int bus_done = 0;
  bit [31:0] bus_result[int];

  initial begin
    forever begin
      bus_job_t job;
      bit [31:0] value;
      // A queued job starts in its own time step, so an access can be made
      // in the first cycle after reset
      while (bus_jobs.size() == 0) @(bus_kick or posedge clk);
      job = bus_jobs.pop_front();
      if (job.write) bus_write(job.addr, job.data);
      else begin
        bus_read(job.addr, value);
        bus_result[bus_done] = value;
      end
      bus_done++;
    end
  end

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bus_job_t job;
    int ticket;
    job.write = 1;
    job.addr = addr;
    job.data = data;
    ticket = bus_issued++;
    bus_jobs.push_back(job);
    ->bus_kick;
    while (bus_done <= ticket) @(posedge clk);
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bus_job_t job;
    int ticket;
    job.write = 0;
    job.addr = addr;
    job.data = 0;
    ticket = bus_issued++;
    bus_jobs.push_back(job);
    ->bus_kick;
    while (bus_done <= ticket) @(posedge clk);
    data = bus_result[ticket];
    bus_result.delete(ticket);
  endtask

  task automatic bus_write(bit [11:0] addr, bit [31:0] data);
    bit aw_done;
    bit w_done;
    int guard;
    while (bus_busy) @(posedge clk);
    bus_busy = 1;
    s_axil_awvalid <= 1;
    s_axil_awaddr <= addr;
    s_axil_wvalid <= 1;
    s_axil_wdata <= data;
    s_axil_wstrb <= 4'hF;
    aw_done = 0;
    w_done = 0;
    guard = 0;
    do begin
      @(posedge clk);
      if (s_axil_awready && s_axil_awvalid) begin
        aw_done = 1;
        s_axil_awvalid <= 0;
      end
      if (s_axil_wready && s_axil_wvalid) begin
        w_done = 1;
        s_axil_wvalid <= 0;
      end
      guard++;
    end while (!(aw_done && w_done) && guard < 1000);
    while (!s_axil_bvalid && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 1000) begin
      $error("cm: register write %03h got no response (address %0s, data %0s)", addr,
             aw_done ? "taken" : "not taken", w_done ? "taken" : "not taken");
      errors++;
    end
    bus_busy = 0;
  endtask

  task automatic bus_read(bit [11:0] addr, output bit [31:0] data);
    int guard;
    while (bus_busy) @(posedge clk);
    bus_busy = 1;
    s_axil_arvalid <= 1;
    s_axil_araddr <= addr;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!s_axil_arready && guard < 1000);
    s_axil_arvalid <= 0;
    while (!s_axil_rvalid && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    data = s_axil_rdata;
    if (guard >= 1000) begin
      $error("cm: register read %03h got no response", addr);
      errors++;
    end
    bus_busy = 0;
  endtask

  // The bus for a caller that times its own accesses: no queued access is
  // started until it is released
  task automatic hold_bus();
    while (bus_busy || bus_jobs.size() != 0) @(posedge clk);
    bus_busy = 1;
  endtask

  function automatic void release_bus();
    bus_busy = 0;
  endfunction

  // A read by a caller that holds the bus. The address is presented from
  // the cycle after the call, and accepted is the cycle of its handshake.
  task automatic read_direct(bit [11:0] addr, output bit [31:0] data, output longint accepted);
    int guard;
    s_axil_arvalid <= 1;
    s_axil_araddr <= addr;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!s_axil_arready && guard < 1000);
    accepted = cycle;
    s_axil_arvalid <= 0;
    while (!s_axil_rvalid && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    data = s_axil_rdata;
    if (guard >= 1000) begin
      $error("cm: register read %03h got no response", addr);
      errors++;
    end
  endtask

  // Responses on the register bus, to see each access answered once
  int b_count = 0;
  int r_count = 0;
  always @(posedge clk) begin
    if (!rst && s_axil_bvalid && s_axil_bready) b_count++;
    if (!rst && s_axil_rvalid && s_axil_rready) r_count++;
  end

  // A write and a read presented together by a caller that holds the bus,
  // and held until taken. They may be presented while rst is high, so
  // nothing counts until it is low.
  task automatic write_read_held(bit [11:0] write_addr, bit [31:0] write_data,
                                 bit [11:0] read_addr, output bit [31:0] read_data,
                                 output bit [1:0] write_resp, output longint write_taken,
                                 output longint read_taken);
    bit b_done;
    bit r_done;
    int guard;
    s_axil_awvalid <= 1;
    s_axil_awaddr <= write_addr;
    s_axil_wvalid <= 1;
    s_axil_wdata <= write_data;
    s_axil_wstrb <= 4'hF;
    s_axil_arvalid <= 1;
    s_axil_araddr <= read_addr;
    b_done = 0;
    r_done = 0;
    write_taken = -1;
    read_taken = -1;
    read_data = 0;
    write_resp = 2'b11;
    guard = 0;
    while (!(b_done && r_done) && guard < 2000) begin
      @(posedge clk);
      guard++;
      if (rst) continue;
      if (s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 0;
        write_taken = cycle;
      end
      if (s_axil_wvalid && s_axil_wready) s_axil_wvalid <= 0;
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_arvalid <= 0;
        read_taken = cycle;
      end
      if (s_axil_bvalid) begin
        b_done = 1;
        write_resp = s_axil_bresp;
      end
      if (s_axil_rvalid) begin
        r_done = 1;
        read_data = s_axil_rdata;
      end
    end
    if (!(b_done && r_done)) begin
      $error("cm: held write %03h or read %03h got no response", write_addr, read_addr);
      errors++;
    end
  endtask

  // Rings
  task automatic post_rx(int index);
    longint desc;
    desc = RxRing + 32 * index;
    mem.poke64(desc, RxBufs + 256 * index);
    mem.poke32(desc + 8, 32'h1);
    mem.poke32(desc + 12, 32'h0);
    for (int k = 4; k < 8; k++) mem.poke32(desc + 4 * k, 32'hDEAD_0000 | k);
  endtask

  task automatic start();
    bit [31:0] value;
    reg_read(RegId, value);
    if (value !== HiaId) begin
      $error("cm: ID reads %08h, expected %08h", value, HiaId);
      errors++;
    end
    reg_write(RegTxBaseLo, TxRing[31:0]);
    reg_write(RegTxBaseHi, TxRing[63:32]);
    reg_write(RegTxSize, TxSize);
    reg_write(RegTxCons, 0);
    reg_write(RegTxProd, 0);
    reg_write(RegRxBaseLo, RxRing[31:0]);
    reg_write(RegRxBaseHi, RxRing[63:32]);
    reg_write(RegRxSize, RxSize);
    reg_write(RegRxCons, 0);
    for (int i = 0; i < RxSize - 1; i++) post_rx(i);
    rx_prod = RxSize - 1;
    rx_next = 0;
    reg_write(RegRxProd, rx_prod);
    tx_prod = 0;
    events.clear();
    reg_write(RegIntMask, 32'hF);
    reg_write(RegIntCtl, 32'h1);
    reg_write(RegCtrl, 32'h3);
    if (!service_running) begin
      service_running = 1;
      fork
        service();
      join_none
    end
  endtask

  // Packets are posted on the transmit ring in order by one worker
  ref_pkt tx_jobs[$];
  bit tx_posting = 0;

  function automatic void send(ref_pkt packet);
    tx_jobs.push_back(packet);
  endfunction

  initial begin
    forever begin
      ref_pkt packet;
      while (tx_jobs.size() == 0) @(posedge clk);
      tx_posting = 1;
      packet = tx_jobs.pop_front();
      post(packet);
      tx_posting = 0;
    end
  end

  function automatic bit tx_idle();
    return tx_jobs.size() == 0 && !tx_posting;
  endfunction

  task automatic post(ref_pkt packet);
    longint desc;
    longint buffer;
    bit [31:0] dw2;
    bit [31:0] cons;
    int guard;
    guard = 0;
    reg_read(RegTxCons, cons);
    while ((tx_prod + 1) % TxSize == cons && guard < 100) begin
      repeat (20) @(posedge clk);
      reg_read(RegTxCons, cons);
      guard++;
    end
    desc = TxRing + 32 * tx_prod;
    buffer = TxBufs + 256 * tx_prod;
    for (int i = 0; i < packet.len; i++) mem.poke(buffer + i, packet.data[i]);
    dw2 = '0;
    dw2[8:0] = 9'(packet.len);
    dw2[19:16] = packet.pdf;
    dw2[20] = packet.suppid;
    dw2[30:24] = packet.hopid;
    mem.poke64(desc, buffer);
    mem.poke32(desc + 8, dw2);
    mem.poke32(desc + 12, 32'h0);
    mem.poke32(desc + 28, 32'h0);
    tx_prod = (tx_prod + 1) % TxSize;
    reg_write(RegTxProd, tx_prod);
  endtask

  // Interrupt and receive ring service. A pass that a reset overtook reads
  // CONS of the new ring, so it takes nothing.
  task automatic service();
    bit [31:0] status;
    bit [31:0] cons;
    int resets_before;
    forever begin
      if (use_irq) begin
        @(posedge clk iff (irq || rst));
        if (rst) continue;
        resets_before = resets_seen;
        irq_count++;
        reg_read(RegIntStatus, status);
        int_status_log.push_back(status);
        int_status_cycle.push_back(cycle);
        reg_write(RegIntStatus, status);
        if (status[3:2] != 0) begin
          bit [31:0] err;
          reg_read(RegErrStatus, err);
          $display("cm: ring error, INT_STATUS %08h ERR_STATUS %08h", status, err);
        end
      end else begin
        repeat (16) @(posedge clk);
        resets_before = resets_seen;
      end
      reg_read(RegRxCons, cons);
      if (resets_seen != resets_before) continue;
      while (rx_next != cons) begin
        take_rx(rx_next);
        post_rx((rx_prod) % RxSize);
        rx_prod = (rx_prod + 1) % RxSize;
        rx_next = (rx_next + 1) % RxSize;
      end
      reg_write(RegRxProd, rx_prod);
    end
  endtask

  function automatic void take_rx(int index);
    longint desc;
    bit [31:0] header;
    bit [31:0] dw5;
    bit [31:0] dw7;
    ref_pkt packet;
    desc = RxRing + 32 * index;
    header = mem.peek32(desc + 16);
    dw5 = mem.peek32(desc + 20);
    dw7 = mem.peek32(desc + 28);
    if (!dw7[0]) begin
      $error("cm: receive descriptor %0d behind CONS has DONE clear", index);
      errors++;
    end
    if (mem.peek32(desc + 24) != 0) begin
      $error("cm: receive descriptor %0d DW6 is %08h", index, mem.peek32(desc + 24));
      errors++;
    end
    if (syndrome(header) != 0) begin
      $error("cm: receive header %08h has a bad HEC", header);
      errors++;
    end
    if (int'(dw5[8:0]) != length_of(header)) begin
      $error("cm: receive LENGTH %0d with header %08h", dw5[8:0], header);
      errors++;
    end
    packet = new(header[31:28], header[22:16], dw5[8:0]);
    packet.suppid = header[27];
    packet.in_hopid = dw5[22:16];
    packet.in_adp = dw5[27:24];
    packet.poison = (dw7[3:1] == 4);
    for (int i = 0; i < packet.len; i++) packet.data.push_back(mem.peek(RxBufs + 256 * index + i));
    if (packet.poison) rx_poisoned++;
    else if (dw7[3:1] != 0) begin
      $error("cm: receive status %0d", dw7[3:1]);
      errors++;
    end
    if (packet.hopid != 0) data_rx.push_back(packet);
    else if (packet.pdf == PdfHotPlug) begin
      bit [31:0] dw3;
      dw3 = bytes_to_dws(packet.data)[2];
      hotplug_seen++;
      notif_log.push_back(dw3);
      hotplug_write_cycle.push_back(rx_write_cycle.exists(index) ? rx_write_cycle[index] : -1);
      if (!event_in(packet, index)) hotplug_events++;
      ack_q.push_back(packet);
    end else if (packet.pdf == PdfNotif && packet.len == 16 && event_in(packet, index)) begin
      notif_copies++;
      ack_q.push_back(packet);
    end else ctl_rx.push_back(packet);
  endfunction

  // Events carry the route string of the router that sent them, and each
  // router numbers its own. An event with the number of the last one seen
  // from its router is a copy, acknowledged again and otherwise ignored. A
  // new event must have the next number of its router.

  typedef struct {
    route_t route;
    bit [3:0] pdf;
    bit [31:0] dw3;
    longint written;
    bit copy;
  } event_rec_t;
  event_rec_t event_log[$];

  function automatic route_t route_of(dws_t body);
    return {body[0][23:0], body[1]};
  endfunction

  // Returns 1 for a copy
  function automatic bit event_in(ref_pkt packet, int index);
    dws_t body;
    event_rec_t record;
    bit [1:0] seq_number;
    bit [1:0] wanted;
    int kind;
    body = bytes_to_dws(packet.data);
    record.route = route_of(body);
    record.pdf = packet.pdf;
    record.dw3 = body[2];
    record.written = rx_write_cycle.exists(index) ? rx_write_cycle[index] : -1;
    seq_number = event_seq_of(packet.pdf, body[2]);
    wanted = events.expected(record.route);
    kind = events.take(record.route, seq_number);
    record.copy = (kind == 1);
    event_log.push_back(record);
    if (kind == 2) begin
      $error("cm: event %0h DW3 %08h from route %014h has sequence number %0d, expected %0d",
             packet.pdf, body[2], record.route, seq_number, wanted);
      errors++;
    end
    return record.copy;
  endfunction

  // A router is numbered afresh when it is enumerated after reset or
  // upstream loss
  function automatic void forget(route_t route);
    events.forget(route);
  endfunction

  // Acknowledgements to the routers named here wait until released
  bit ack_held[route_t];

  function automatic bit held(ref_pkt packet);
    route_t route;
    route = route_of(bytes_to_dws(packet.data));
    return ack_held.exists(route) && ack_held[route];
  endfunction

  // Hot Plug Events and copies of Notifications are acknowledged as they come
  initial begin
    forever begin
      @(posedge clk);
      if (ack_q.size() != 0 && ack_notifications) begin
        for (int i = 0; i < ack_q.size(); i++) begin
          if (!held(ack_q[i])) begin
            ref_pkt event_packet;
            event_packet = ack_q[i];
            ack_q.delete(i);
            acknowledge(bytes_to_dws(event_packet.data), event_packet.pdf == PdfHotPlug);
            break;
          end
        end
      end
    end
  end

  // Control requests: send, wait for the matching answer, retry on time-out
  typedef struct {
    bit [3:0] pdf;
    bit [55:0] route;
    int space;
    int adapter;
    int addr;
    int size;
    dws_t data;
  } req_job_t;
  req_job_t req_jobs[$];
  int req_issued = 0;
  int req_done = 0;
  dws_t req_answer[int];
  bit [3:0] req_answer_pdf[int];
  bit req_ok[int];

  initial begin
    forever begin
      req_job_t job;
      dws_t answer;
      bit [3:0] answer_pdf;
      bit ok;
      while (req_jobs.size() == 0) @(posedge clk);
      job = req_jobs.pop_front();
      run_request(job.pdf, job.route, job.space, job.adapter, job.addr, job.size, job.data, answer,
                  answer_pdf, ok);
      req_answer[req_done] = answer;
      req_answer_pdf[req_done] = answer_pdf;
      req_ok[req_done] = ok;
      req_done++;
    end
  end

  task automatic request(bit [3:0] pdf, bit [55:0] route, int space, int adapter, int addr,
                         int size, dws_t data, output dws_t answer, output bit [3:0] answer_pdf,
                         output bit ok);
    req_job_t job;
    int ticket;
    job.pdf = pdf;
    job.route = route;
    job.space = space;
    job.adapter = adapter;
    job.addr = addr;
    job.size = size;
    job.data = data;
    ticket = req_issued++;
    req_jobs.push_back(job);
    while (req_done <= ticket) @(posedge clk);
    answer = req_answer[ticket];
    answer_pdf = req_answer_pdf[ticket];
    ok = req_ok[ticket];
    req_answer.delete(ticket);
    req_answer_pdf.delete(ticket);
    req_ok.delete(ticket);
  endtask

  task automatic run_request(bit [3:0] pdf, bit [55:0] route, int space, int adapter, int addr,
                         int size, dws_t data, output dws_t answer, output bit [3:0] answer_pdf,
                         output bit ok);
    bit [31:0] dw3;
    dws_t body;
    ref_pkt packet;
    int tries;
    dw3 = req_dw3(space, adapter, addr, size, seq);
    body = make_ctl(route, dw3, data);
    ok = 0;
    answer_pdf = 0;
    tries = 0;
    while (!ok && tries <= retries) begin
      int waited;
      if (tries > 0) retry_count++;
      send(ctl_pkt(pdf, body));
      waited = 0;
      while (!ok && waited < timeout_cycles) begin
        @(posedge clk);
        waited++;
        for (int i = 0; i < ctl_rx.size(); i++) begin
          dws_t got;
          got = bytes_to_dws(ctl_rx[i].data);
          // One request is outstanding, so any error notification answers it
          if (got.size() >= 4 && (ctl_rx[i].pdf == pdf && got[2] == dw3 ||
                                  ctl_rx[i].pdf == PdfNotif &&
                                  got[2][7:0] inside {EvConn, EvAddr, EvAdp, EvLen})) begin
            ref_pkt taken;
            taken = ctl_rx[i];
            answer = got;
            answer_pdf = taken.pdf;
            ctl_rx.delete(i);
            ok = 1;
            if (!ctl_crc_ok(answer)) begin
              $error("cm: answer to %0h has a bad CRC", pdf);
              errors++;
            end
            if (answer_pdf == PdfNotif && ack_notifications) begin
              if (held(taken)) ack_q.push_back(taken);
              else acknowledge(answer, 0);
            end
            break;
          end
        end
      end
      tries++;
    end
    seq = seq + 1;
  endtask

  // Acknowledge a Notification (PDF 4h) or a Hot Plug Event (Notification with EvHotPlugAck)
  task automatic acknowledge(dws_t body, bit hotplug);
    dws_t none;
    bit [31:0] dw3;
    dw3 = '0;
    if (hotplug) begin
      dw3[7:0] = EvHotPlugAck;
      dw3[13:8] = body[2][5:0];
      dw3[31:30] = body[2][30:29];
      send(ctl_pkt(PdfNotif, make_ctl({body[0][23:0], body[1]}, dw3, none)));
    end else begin
      dw3[31:30] = body[2][31:30];
      send(ctl_pkt(PdfNotifAck, make_ctl({body[0][23:0], body[1]}, dw3, none)));
    end
    ack_sent++;
  endtask

  // Register helpers on the router
  task automatic cfg_read(int space, int adapter, int addr, int size, output dws_t data,
                          output bit ok, input bit [55:0] route = 0);
    dws_t none;
    dws_t answer;
    bit [3:0] answer_pdf;
    request(PdfRead, route, space, adapter, addr, size, none, answer, answer_pdf, ok);
    data.delete();
    if (ok && answer_pdf == PdfRead) begin
      for (int i = 3; i < answer.size() - 1; i++) data.push_back(answer[i]);
    end else ok = 0;
  endtask

  task automatic cfg_write(int space, int adapter, int addr, dws_t data, output bit ok,
                           input bit [55:0] route = 0);
    dws_t answer;
    bit [3:0] answer_pdf;
    request(PdfWrite, route, space, adapter, addr, data.size(), data, answer, answer_pdf, ok);
    if (answer_pdf != PdfWrite) ok = 0;
  endtask

endmodule
