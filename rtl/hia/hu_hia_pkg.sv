// Host interface adapter: register map, descriptor layouts and internal records
package hu_hia_pkg;

  import hu_pkg::*;

  // AXI4
  localparam int unsigned AxiAddrBits = 64;
  localparam int unsigned AxiIdBits = 4;
  localparam int unsigned AxiStrbBits = BeatBytes;
  localparam logic [2:0] AxiSize32 = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam int unsigned PageBeats = 4096 / BeatBytes;

  typedef logic [AxiAddrBits-1:0] axi_addr_t;
  typedef logic [1:0] axi_resp_t;
  typedef logic [AxiStrbBits-1:0] strb_t;

  // IDs per stream
  localparam logic [AxiIdBits-1:0] IdTxDesc = 4'd0;
  localparam logic [AxiIdBits-1:0] IdTxData = 4'd1;
  localparam logic [AxiIdBits-1:0] IdRxDesc = 4'd2;
  localparam logic [AxiIdBits-1:0] IdTxWb = 4'd0;
  localparam logic [AxiIdBits-1:0] IdRxData = 4'd1;
  localparam logic [AxiIdBits-1:0] IdRxWb = 4'd2;

  // Requesters at the shared AR and AW channels
  localparam int unsigned NumRdSrc = 3;
  localparam int unsigned NumWrSrc = 3;
  localparam int unsigned RdTxDesc = 0;
  localparam int unsigned RdTxData = 1;
  localparam int unsigned RdRxDesc = 2;
  localparam int unsigned WrTxWb = 0;
  localparam int unsigned WrRxData = 1;
  localparam int unsigned WrRxWb = 2;

  // Ring geometry
  localparam int unsigned DescBytes = 32;
  localparam int unsigned DescShift = $clog2(DescBytes);
  typedef logic [15:0] ring_idx_t;

  // Depths
  localparam int unsigned DescAhead = 4;  // descriptor reads and fetched descriptors per ring
  localparam int unsigned TxBufBeats = 16;  // transmit data buffer
  localparam int unsigned PktQueue = 4;  // packets between transmit stages
  localparam int unsigned WbQueue = 4;  // write-backs awaiting their response
  localparam int unsigned WrOrderDepth = 4;  // AW bursts whose W beats are not sent

  // Register offsets, bytes
  typedef logic [11:0] reg_addr_t;
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegCtrl = 12'h004;
  localparam reg_addr_t RegErrStatus = 12'h008;
  localparam reg_addr_t RegIntStatus = 12'h00C;
  localparam reg_addr_t RegIntMask = 12'h010;
  localparam reg_addr_t RegIntCtl = 12'h014;
  localparam reg_addr_t RegTxBaseLo = 12'h020;
  localparam reg_addr_t RegTxBaseHi = 12'h024;
  localparam reg_addr_t RegTxSize = 12'h028;
  localparam reg_addr_t RegTxProd = 12'h02C;
  localparam reg_addr_t RegTxCons = 12'h030;
  localparam reg_addr_t RegRxBaseLo = 12'h040;
  localparam reg_addr_t RegRxBaseHi = 12'h044;
  localparam reg_addr_t RegRxSize = 12'h048;
  localparam reg_addr_t RegRxProd = 12'h04C;
  localparam reg_addr_t RegRxCons = 12'h050;

  localparam logic [31:0] HiaIdValue = 32'h4849_4101;

  // CTRL bits
  localparam int unsigned CtrlTxEn = 0;
  localparam int unsigned CtrlRxEn = 1;
  localparam int unsigned CtrlTxBusy = 8;
  localparam int unsigned CtrlRxBusy = 9;
  localparam int unsigned CtrlTxRun = 16;
  localparam int unsigned CtrlRxRun = 17;
  localparam int unsigned CtrlSleep = 24;

  // ERR_STATUS fields
  localparam int unsigned ErrTx = 0;
  localparam int unsigned ErrRx = 1;
  localparam int unsigned ErrTxRespLsb = 4;
  localparam int unsigned ErrRxRespLsb = 6;
  localparam int unsigned ErrTxSrcLsb = 8;
  localparam int unsigned ErrRxSrcLsb = 12;

  typedef enum logic [2:0] {
    ErrSrcNone = 3'd0,
    ErrSrcDesc = 3'd1,  // descriptor read, R
    ErrSrcData = 3'd2,  // buffer read (R) or buffer write (B)
    ErrSrcWb   = 3'd3   // write-back, B
  } err_src_e;

  // INT_STATUS and INT_MASK bits
  localparam int unsigned IntTxDone = 0;
  localparam int unsigned IntRxDone = 1;
  localparam int unsigned IntTxErr = 2;
  localparam int unsigned IntRxErr = 3;
  localparam int unsigned IntWake = 4;
  localparam int unsigned NumInt = 5;

  // INT_CTL fields
  localparam int unsigned IntCtlEn = 0;
  localparam int unsigned IntCtlHoldoffLsb = 16;
  typedef logic [15:0] holdoff_t;

  // Completion status codes, descriptor DW7 bits 3:1
  typedef enum logic [2:0] {
    StOk        = 3'd0,
    StNoPath    = 3'd1,
    StBadLength = 3'd2,
    StBadAddr   = 3'd3,
    StPoisoned  = 3'd4
  } status_e;

  // Descriptor DW2 and DW3 of a transmit descriptor
  typedef struct packed {
    logic       rsvd31;
    hopid_t     hopid;
    logic [2:0] rsvd21;
    logic       suppid;
    logic [3:0] pdf;
    logic [6:0] rsvd9;
    len_t       length;
  } tx_dw2_t;

  typedef struct packed {
    logic [29:0] rsvd2;
    logic        nowb;
    logic        int_;
  } tx_dw3_t;

  // Receive descriptor DW2 and DW5
  typedef struct packed {
    logic [30:0] rsvd1;
    logic        int_;
  } rx_dw2_t;

  typedef struct packed {
    logic [3:0] rsvd28;
    adp_t       in_adp;
    logic       rsvd23;
    hopid_t     in_hopid;
    logic [6:0] rsvd9;
    len_t       length;
  } rx_dw5_t;

  // DW7 of either descriptor after write-back
  typedef struct packed {
    logic [27:0] rsvd4;
    status_e     status;
    logic        done;
  } wb_dw7_t;

  // Descriptor DWs within a beat
  localparam int unsigned DwAddrLo = 0;
  localparam int unsigned DwAddrHi = 1;
  localparam int unsigned DwCtl = 2;
  localparam int unsigned DwFlags = 3;

  // Transmit packet on its way from the descriptor to the router
  typedef struct packed {
    logic        failed;      // descriptor read failed; nothing else is valid
    axi_resp_t   resp;
    axi_addr_t   desc_addr;
    axi_addr_t   buf_addr;
    status_e     status;
    logic        int_;
    logic        nowb;
    logic        ce;
    logic [10:0] counter_id;
    pkt_desc_t   desc;
  } tx_pkt_t;

  // Completion in ring order
  typedef struct packed {
    logic      failed;
    err_src_e  src;
    axi_resp_t resp;
    axi_addr_t desc_addr;
    status_e   status;
    logic      int_;
    logic      write;
  } cmpl_t;

  // Posted receive buffer
  typedef struct packed {
    logic      failed;
    axi_resp_t resp;
    axi_addr_t desc_addr;
    axi_addr_t buf_addr;
    logic      int_;
  } rx_post_t;

  // Packet held in the receive output buffer
  typedef struct packed {
    pkt_desc_t desc;
    logic      poison;
  } rx_pkt_t;

  // Payload bytes of a DW travel byte 0 in bits 31:24 inside the router
  // and at the lowest address on AXI, so every DW is byte-reversed.
  function automatic beat_t swap_dw_bytes(input beat_t in);
    beat_t out;
    for (int dw = 0; dw < BeatDws; dw++) begin
      for (int b = 0; b < 4; b++) begin
        out[32*dw+8*b+:8] = in[32*dw+24-8*b+:8];
      end
    end
    return out;
  endfunction

  // Beats from addr to the end of its 4 KiB page
  function automatic logic [7:0] beats_to_page_end(input logic [11:DescShift] offset);
    return 8'(PageBeats) - {1'b0, offset};
  endfunction

  // Increment with the carry into each bit built as a log-depth AND prefix,
  // because synthesis otherwise leaves a 32-stage ripple chain here
  function automatic logic [31:0] increment(input logic [31:0] value);
    logic [31:0] carry;
    carry = {value[30:0], 1'b1};
    for (int d = 1; d < 32; d = d * 2) carry = carry & ((carry << d) | 32'((1 << d) - 1));
    return value ^ carry;
  endfunction

  // Start of the next 4 KiB page. The upper word increments beside the page
  // number instead of behind it, to keep the carry chain short.
  function automatic axi_addr_t next_page(input logic [AxiAddrBits-1:12] page);
    logic [31:12] low;
    logic [AxiAddrBits-1:32] high;
    low  = 20'(increment(32'(page[31:12])));
    high = (&page[31:12]) ? increment(page[AxiAddrBits-1:32]) : page[AxiAddrBits-1:32];
    return {high, low, 12'h000};
  endfunction

  // Strobes of the last beat of a packet of len bytes
  function automatic strb_t last_strb(input logic [4:0] rem);
    strb_t strb;
    for (int b = 0; b < AxiStrbBits; b++) strb[b] = (rem == 5'd0) || (5'(b) < rem);
    return strb;
  endfunction

  function automatic ring_idx_t ring_next(input ring_idx_t idx, input ring_idx_t size);
    return (idx == size - 1'b1) ? '0 : ring_idx_t'(increment(32'(idx)));
  endfunction

  // Whether ring_next gives entry 0, without waiting for its increment
  function automatic logic ring_next_zero(input ring_idx_t idx, input ring_idx_t size);
    return (idx == size - 1'b1) || (&idx);
  endfunction

  // Address of the next descriptor
  function automatic logic [31:0] next_desc(input logic [31:0] addr);
    return {(32 - DescShift)'(increment(32'(addr[31:DescShift]))), addr[DescShift-1:0]};
  endfunction

endpackage
