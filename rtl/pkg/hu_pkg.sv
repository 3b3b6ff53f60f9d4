// Standard layouts, after "USB4 v2 configuration space and tunneling"
package hu_pkg;

  // Datapath geometry
  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned BeatDws = BeatBits / 32;
  localparam int unsigned MaxPayloadBytes = 256;
  localparam int unsigned MaxIntBeats = MaxPayloadBytes / BeatBytes;  // 8
  localparam int unsigned MaxLaneBeats = MaxIntBeats + 1;  // 9
  localparam int unsigned NumAdp = 10;
  localparam int unsigned NumHopIds = 128;
  // Copies of an enqueue event's input HopID for each crossbar scheduler,
  // one per group of 16 flows
  localparam int unsigned HopIdCopies = 8;

  typedef logic [BeatBits-1:0] beat_t;
  typedef logic [6:0] hopid_t;
  typedef logic [3:0] adp_t;
  typedef logic [5:0] adp_field_t;  // adapter number as the registers hold it
  typedef logic [8:0] len_t;  // payload bytes, 1 to 256
  typedef logic [2:0] dwidx_t;  // DW of a beat, 0 to 7
  typedef logic [31:0] dw_t;
  typedef logic [3:0] beatcnt_t;  // internal beats of a packet, 1 to 8

  // Transport header (section 1). The reference table swaps Length and HEC,
  // but the HEC covers bits 31:8 and cannot cover itself, so HEC sits in 7:0.
  typedef struct packed {
    logic [3:0] pdf;
    logic       suppid;
    logic [3:0] rsvd;
    hopid_t     hopid;
    logic [7:0] length;
    logic [7:0] hec;
  } hdr_t;

  localparam logic [7:0] HecInit = 8'h00;
  localparam logic [7:0] HecPoly = 8'h07;
  localparam logic [7:0] HecXorOut = 8'h55;

  // CRC-8 over header bits 31:8, most significant bit first
  function automatic logic [7:0] hec_calc(input logic [23:0] covered);
    logic [7:0] crc;
    crc = HecInit;
    for (int i = 23; i >= 0; i--) begin
      if (crc[7] ^ covered[i]) crc = {crc[6:0], 1'b0} ^ HecPoly;
      else crc = {crc[6:0], 1'b0};
    end
    return crc ^ HecXorOut;
  endfunction

  // Payload byte length from the Length field
  function automatic len_t hdr_len(input logic [7:0] length);
    return (length == 8'h00) ? len_t'(256) : len_t'(length);
  endfunction

  // Control packets (section 6)
  localparam logic [31:0] Crc32Poly = 32'h1EDC6F41;
  localparam logic [31:0] Crc32Init = 32'hFFFFFFFF;
  localparam logic [31:0] Crc32XorOut = 32'hFFFFFFFF;

  typedef enum logic [3:0] {
    CtlRead        = 4'h1,
    CtlWrite       = 4'h2,
    CtlNotif       = 4'h3,
    CtlNotifAck    = 4'h4,
    CtlHotPlug     = 4'h5,
    CtlIdomReq     = 4'h6,
    CtlIdomResp    = 4'h7,
    CtlEnhNotifAck = 4'h8
  } ctl_pdf_e;

  localparam int unsigned MaxCtlDataDws = 60;

  // Read and Write Request DW3 (table 6-2)
  typedef logic [12:0] cfg_addr_t;
  typedef logic [5:0] cfg_size_t;
  localparam int unsigned ReqAddrLsb = 0;
  localparam int unsigned ReqAddrMsb = 12;
  localparam int unsigned ReqSizeLsb = 13;
  localparam int unsigned ReqSizeMsb = 18;
  localparam int unsigned ReqAdpLsb = 19;
  localparam int unsigned ReqAdpMsb = 24;

  // USB3 Gen X tunneled packets (table 9-2)
  typedef enum logic [3:0] {
    U3Lfps      = 4'h0,
    U3OrdSet    = 4'h1,
    U3LinkCmd   = 4'h2,
    U3Header    = 4'h3,
    U3DataStart = 4'h4,
    U3DataMid   = 4'h5,
    U3DataEnd   = 4'h6,
    U3NullDph   = 4'h7,
    U3Pm        = 4'hE
  } u3_pdf_e;

  localparam hopid_t Usb3OutHopId = 7'd8;
  localparam hopid_t PcieOutHopId = Usb3OutHopId;

  // Router configuration space basic registers (section 3, table 8-3)
  typedef struct packed {
    logic [15:0] product_id;
    logic [15:0] vendor_id;
  } router_cs0_t;

  typedef struct packed {
    logic [7:0] revision;
    logic       rsvd23;
    logic [2:0] depth;
    logic [5:0] max_adapter;
    logic [5:0] upstream_adapter;
    logic [7:0] next_cap;
  } router_cs1_t;

  typedef logic [31:0] router_cs2_t;  // TopologyID Low

  // Adapter type triplets (section 4), ADP_CS_2 layout
  typedef struct packed {
    logic [7:0] fixed01;
    logic [7:0] protocol;
    logic [7:0] version;
    logic [7:0] subtype;
  } adp_cs2_t;

  localparam logic [7:0] AdpCs2Fixed = 8'h01;

  typedef enum logic [1:0] {
    AdpKindNone,
    AdpKindLane,
    AdpKindHia,
    AdpKindUsb3
  } adp_kind_e;

  typedef struct packed {
    logic [7:0] protocol;
    logic [7:0] version;
    logic [7:0] subtype;
  } adp_type_t;

  // Path configuration space entry (section 5, table 8-22)
  typedef struct packed {
    logic [6:0] rsvd31;
    logic       pmps;
    logic [6:0] credits;
    adp_field_t out_adapter;
    logic [3:0] rsvd10;
    hopid_t     out_hopid;
  } path_cs0_t;

  typedef struct packed {
    logic        valid;
    logic [2:0]  rsvd30;
    logic        ese;
    logic        ise;
    logic [1:0]  rsvd24;
    logic        ce;
    logic [10:0] counter_id;
    logic        rsvd11;
    logic [2:0]  priority_;
    logic [3:0]  rsvd7;
    logic [3:0]  weight;
  } path_cs1_t;

  typedef struct packed {
    path_cs1_t dw1;
    path_cs0_t dw0;
  } path_entry_t;

  // Credit classes of a buffer cell
  typedef enum logic [1:0] {
    ClassNfc,
    ClassDed,
    ClassShared
  } credit_class_e;

  // Packet descriptor, carried beside the first internal beat. With
  // head_valid the first payload DW rides here and beat i holds payload DWs
  // 8i+1 to 8i+8; without it beat i holds payload DWs 8i to 8i+7.
  typedef struct packed {
    logic       head_valid;
    dw_t        head;
    logic [3:0] pdf;
    logic       suppid;
    len_t       len;
    adp_t       in_adp;
    hopid_t     in_hopid;
    adp_t       out_adp;
    hopid_t     out_hopid;
  } pkt_desc_t;

  // Internal beats of a packet without a head DW
  function automatic beatcnt_t len_beats(input len_t len);
    return beatcnt_t'((len + 9'd31) >> 5);
  endfunction

  // Payload DWs of a packet, ceil(len/4)
  function automatic logic [6:0] len_dws(input len_t len);
    return 7'((len + 9'd3) >> 2);
  endfunction

  // Internal beats of a packet in either form: max(1, ceil((D-1)/8)) with a
  // head DW, where D = ceil(len/4) payload DWs
  function automatic beatcnt_t pkt_beats(input len_t len, input logic head_valid);
    logic [6:0] dws;
    dws = len_dws(len);
    if (!head_valid) return len_beats(len);
    return (dws <= 7'd9) ? beatcnt_t'(1) : beatcnt_t'((dws + 7'd6) >> 3);
  endfunction

  // The path in was is gone from now: it turned invalid or goes elsewhere.
  // With the two swapped it tells that now sets up a path that was lacked.
  function automatic logic path_removed(input path_entry_t was, input path_entry_t now);
    return was.dw1.valid && (!now.dw1.valid ||
        (was.dw0.out_adapter != now.dw0.out_adapter) ||
        (was.dw0.out_hopid != now.dw0.out_hopid) ||
        (was.dw0.credits != now.dw0.credits));
  endfunction

endpackage
