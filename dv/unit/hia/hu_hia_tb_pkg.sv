// Host memory, error injection and reference functions for the host interface adapter tests
package hu_hia_tb_pkg;

  // Sparse host memory, bytes
  bit [7:0] mem[longint unsigned];

  // Error regions of the memory model
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              write;
    bit [1:0]        resp;
  } err_region_t;

  err_region_t err_regions[$];

  // Memory model timing: percentages and latencies in cycles
  int unsigned ready_pct = 70;
  int unsigned beat_pct = 80;
  int unsigned max_latency = 12;

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic bit [7:0] mem_rd8(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic void mem_wr32(longint unsigned addr, bit [31:0] value);
    for (int b = 0; b < 4; b++) mem[addr+b] = value[8*b+:8];
  endfunction

  function automatic bit [31:0] mem_rd32(longint unsigned addr);
    bit [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = mem_rd8(addr + b);
    return value;
  endfunction

  function automatic bit in_error(longint unsigned addr, int unsigned bytes, bit write,
                                  output bit [1:0] resp);
    resp = 2'b00;
    foreach (err_regions[i]) begin
      if (err_regions[i].write == write && addr <= err_regions[i].hi &&
          addr + bytes - 1 >= err_regions[i].lo) begin
        resp = err_regions[i].resp;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // CRC-8 over header bits 31:8, poly 07h, init 00h, xorout 55h
  function automatic bit [7:0] ref_hec(bit [31:0] header);
    bit [7:0] crc;
    bit       top;
    crc = 8'h00;
    for (int i = 31; i >= 8; i--) begin
      top = crc[7] ^ header[i];
      crc = {crc[6:0], 1'b0};
      if (top) crc = crc ^ 8'h07;
    end
    return crc ^ 8'h55;
  endfunction

  // Payload byte k of a router beat sits at DW k/4, byte 0 in bits 31:24
  function automatic bit [7:0] beat_byte(bit [255:0] beat, int unsigned k);
    int unsigned dw;
    int unsigned j;
    dw = k / 4;
    j  = k % 4;
    return beat[32*dw+31-8*j-:8];
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

endpackage
