// AXI4 memory with random latency, backpressure and error responses
module hu_tb_axi_mem (
    input  logic         clk,
    input  logic         rst,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp
);
  // Knobs
  int ready_percent = 75;
  int latency_min = 2;
  int latency_max = 24;
  longint error_lo = -1;
  longint error_hi = -1;
  int errors;
  int read_bursts;
  int write_bursts;

  // Byte-addressed store; AXI byte lane i carries address base + i
  byte unsigned mem[longint];

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlvErr = 2'b10;

  longint cycle;
  always @(posedge clk) cycle <= rst ? 0 : cycle + 1;

  // Backdoor for the connection manager model, which plays host software
  function automatic void poke(longint addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned peek(longint addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void poke32(longint addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) mem[addr+i] = value[8*i+:8];
  endfunction

  function automatic bit [31:0] peek32(longint addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = peek(addr + i);
    return value;
  endfunction

  function automatic void poke64(longint addr, bit [63:0] value);
    for (int i = 0; i < 8; i++) mem[addr+i] = value[8*i+:8];
  endfunction

  function automatic bit [63:0] peek64(longint addr);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = peek(addr + i);
    return value;
  endfunction

  function automatic bit in_error(longint addr);
    return error_lo >= 0 && addr >= error_lo && addr <= error_hi;
  endfunction

  typedef struct {
    bit [3:0] id;
    longint addr;
    int beats;
    int size;
    bit [1:0] burst;
    longint due;
  } burst_t;

  burst_t read_q[$];
  burst_t write_q[$];
  burst_t resp_q[$];
  bit [1:0] resp_code[$];

  function automatic longint beat_addr(burst_t burst, int beat);
    longint step;
    step = longint'(1) << burst.size;
    if (burst.burst == 2'b00) return burst.addr;
    return (burst.addr & ~(step - 1)) + beat * step;
  endfunction

  function automatic void check_burst(burst_t burst, string what);
    if (burst.size > 5) begin
      $error("axi: %s size %0d wider than the bus", what, burst.size);
      errors++;
    end
    if (burst.burst == 2'b10 || burst.burst == 2'b11) begin
      $error("axi: %s burst type %0d", what, burst.burst);
      errors++;
    end
    if (((burst.addr & 4095) + burst.beats * (longint'(1) << burst.size)) > 4096 &&
        burst.burst == 2'b01) begin
      $error("axi: %s at %h of %0d beats crosses 4 KiB", what, burst.addr, burst.beats);
      errors++;
    end
  endfunction

  // Address channels
  always @(posedge clk) begin
    if (rst) begin
      arready <= 0;
      awready <= 0;
      wready  <= 0;
    end else begin
      arready <= ($urandom_range(99) < ready_percent);
      awready <= ($urandom_range(99) < ready_percent);
      wready  <= ($urandom_range(99) < ready_percent);
    end
  end

  // The memory shares the router's reset, so a reset ends every burst in flight
  always @(posedge clk) begin
    if (rst) begin
      read_q.delete();
      write_q.delete();
      resp_q.delete();
      resp_code.delete();
    end
    if (!rst && arvalid && arready) begin
      burst_t burst;
      burst.id = arid;
      burst.addr = araddr;
      burst.beats = arlen + 1;
      burst.size = arsize;
      burst.burst = arburst;
      burst.due = cycle + $urandom_range(latency_max, latency_min);
      check_burst(burst, "read");
      read_q.push_back(burst);
      read_bursts++;
    end
    if (!rst && awvalid && awready) begin
      burst_t burst;
      burst.id = awid;
      burst.addr = awaddr;
      burst.beats = awlen + 1;
      burst.size = awsize;
      burst.burst = awburst;
      burst.due = 0;
      check_burst(burst, "write");
      write_q.push_back(burst);
      write_bursts++;
    end
  end

  // Read data, one burst at a time in order
  int read_beat = 0;
  always @(posedge clk) begin
    if (rst) begin
      rvalid <= 0;
      rlast  <= 0;
      read_beat = 0;
    end else begin
      if (rvalid && rready) begin
        if (rlast) begin
          void'(read_q.pop_front());
          read_beat = 0;
        end else read_beat++;
        rvalid <= 0;
      end
      if ((!rvalid || rready) && read_q.size() != 0 && read_q[0].due <= cycle && $urandom_range(
              99
          ) < ready_percent) begin
        burst_t burst;
        longint addr;
        bit [255:0] data;
        burst = read_q[0];
        addr  = beat_addr(burst, read_beat);
        for (int i = 0; i < 32; i++) data[8*i+:8] = peek((addr & ~longint'(31)) + i);
        rvalid <= 1;
        rid <= burst.id;
        rdata <= data;
        rresp <= in_error(addr) ? RespSlvErr : RespOkay;
        rlast <= (read_beat == burst.beats - 1);
      end
    end
  end

  // Write data follows the write addresses in order; AXI lets a data beat
  // come before its address, so beats wait here for theirs
  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit last;
  } wbeat_t;
  wbeat_t wbeats[$];
  int write_beat = 0;
  bit write_err = 0;
  always @(posedge clk) begin
    if (rst) begin
      write_beat = 0;
      wbeats.delete();
    end else begin
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        wbeats.push_back(beat);
      end
      while (wbeats.size() != 0 && write_q.size() != 0) begin
        burst_t burst;
        longint addr;
        wbeat_t beat;
        beat  = wbeats.pop_front();
        burst = write_q[0];
        addr  = beat_addr(burst, write_beat) & ~longint'(31);
        if (in_error(addr)) write_err = 1;
        else for (int i = 0; i < 32; i++) if (beat.strb[i]) mem[addr+i] = beat.data[8*i+:8];
        if (beat.last != (write_beat == burst.beats - 1)) begin
          $error("axi: wlast %0d on beat %0d of %0d", beat.last, write_beat, burst.beats);
          errors++;
        end
        if (write_beat == burst.beats - 1) begin
          burst.due = cycle + $urandom_range(latency_max, latency_min);
          resp_q.push_back(burst);
          resp_code.push_back(write_err ? RespSlvErr : RespOkay);
          void'(write_q.pop_front());
          write_beat = 0;
          write_err  = 0;
        end else write_beat++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) bvalid <= 0;
    else begin
      if (bvalid && bready) bvalid <= 0;
      if ((!bvalid || bready) && resp_q.size() != 0 && resp_q[0].due <= cycle) begin
        bvalid <= 1;
        bid <= resp_q[0].id;
        bresp <= resp_code[0];
        void'(resp_q.pop_front());
        void'(resp_code.pop_front());
      end
    end
  end

endmodule
