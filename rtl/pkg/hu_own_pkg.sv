// This router's own layouts. None of these are the standard's: the
// reference gives only type codes or names for them, and we placed the rest.
package hu_own_pkg;

  import hu_pkg::*;

  // Request DW3 bits beyond Address, Size and Adapter Num
  localparam int unsigned ReqCsLsb = 25;
  localparam int unsigned ReqCsMsb = 26;
  localparam int unsigned ReqSeqLsb = 27;
  localparam int unsigned ReqSeqMsb = 28;

  typedef enum logic [1:0] {
    CsPath    = 2'd0,
    CsAdapter = 2'd1,
    CsRouter  = 2'd2,
    CsCounter = 2'd3
  } cfg_space_e;

  typedef logic [1:0] seq_t;

  typedef struct packed {
    logic [2:0] rsvd29;
    seq_t       seq;
    cfg_space_e cs;
    adp_field_t adapter;
    cfg_size_t  size;
    cfg_addr_t  addr;
  } req_dw3_t;

  // Route string: byte k (1 to 7) is the adapter at level k, byte 1 in
  // Route String Low bits 7:0. Route String High bits 31:24 are reserved.
  localparam int unsigned RouteLevels = 7;
  typedef logic [55:0] route_t;

  // Notification (PDF 3h) and its acknowledgement (PDF 4h), DW3
  typedef enum logic [7:0] {
    EvErrConn   = 8'h00,  // port named by the route is down
    EvErrAddr   = 8'h02,  // read or write past the end of a space
    EvErrAdp    = 8'h04,  // route names a missing or non-lane adapter
    EvErrLen    = 8'h0B,  // request size 0, over 60, or length mismatch
    EvHotPlugAck = 8'h07  // CM to router: acknowledges a Hot Plug Event
  } event_code_e;

  typedef struct packed {
    seq_t        seq;
    logic [15:0] rsvd29;
    adp_field_t  adapter;
    event_code_e code;
  } notif_dw3_t;

  // Hot Plug Event (PDF 5h), DW3
  typedef struct packed {
    logic        unplug;
    seq_t        seq;
    logic [22:0] rsvd28;
    adp_field_t  adapter;
  } hotplug_dw3_t;

  // Notification Acknowledgement (PDF 4h) carries the notification's
  // sequence number in DW3 bits 31:30 and nothing else. Notification
  // Timeout counts units of 256 clock cycles, and 0 stops retransmission.
  localparam int unsigned NotifTimeoutUnit = 256;

  // Credit grant records, one per cycle on the sideband
  typedef enum logic [2:0] {
    CrecAdd       = 3'd0,  // count cells of hopid returned
    CrecSet       = 3'd1,  // allocation of hopid is now count
    CrecSharedSet = 3'd2,  // shared pool is count cells, resync starts
    CrecSync      = 3'd3,  // allocation count, receiver holds held cells
    CrecSyncDone  = 3'd4,  // resync finished
    CrecRelease   = 3'd5   // to our own buffer only, never on the link
  } crec_op_e;

  // A replaced allocation is released two to three epochs of working link
  // cycles after the record that replaced it
  localparam int unsigned ReleaseEpoch = 2048;

  typedef struct packed {
    crec_op_e   op;
    hopid_t     hopid;
    logic [7:0] count;
    logic [7:0] held;
  } crec_t;

  // Configuration space geometry, in DWs
  localparam cfg_addr_t RouterCapTmu = 13'h008;
  localparam cfg_addr_t RouterCapVsec = 13'h00C;
  localparam cfg_addr_t RouterSpaceDws = 13'h010;

  localparam cfg_addr_t AdpCapFirst = 13'h008;
  localparam cfg_addr_t AdpBasicDws = 13'h008;
  localparam cfg_addr_t LaneCapLane = 13'h008;
  localparam cfg_addr_t LaneCapPort = 13'h00A;
  localparam cfg_addr_t LaneSpaceDws = 13'h00C;
  localparam cfg_addr_t Usb3CapUsb3 = 13'h008;
  localparam cfg_addr_t Usb3SpaceDws = 13'h00A;
  localparam cfg_addr_t PathSpaceDws = 13'h100;
  localparam cfg_addr_t CntErrDws = 13'h008;
  localparam int unsigned CntSets = 8;
  localparam int unsigned CntSetDws = 4;
  localparam cfg_addr_t CntSpaceDws = 13'h028;

  // Capability IDs (TMU is the standard's 03h)
  localparam logic [7:0] CapIdLane = 8'h01;
  localparam logic [7:0] CapIdTmu = 8'h03;
  localparam logic [7:0] CapIdUsb3 = 8'h04;
  localparam logic [7:0] CapIdVsec = 8'h05;
  localparam logic [7:0] CapIdPort = 8'h06;

  // Capability header, first DW of every capability
  typedef struct packed {
    logic [15:0] rsvd16;
    logic [7:0]  cap_id;
    logic [7:0]  next;
  } cap_hdr_t;

  // ROUTER_CS_3: TopologyID High in 23:0, TopologyID Valid ours in 31
  typedef struct packed {
    logic        topo_valid;
    logic [6:0]  rsvd24;
    logic [23:0] topo_high;
  } router_cs3_t;

  // ROUTER_CS_4
  typedef struct packed {
    logic [7:0] usb4_version;
    logic [7:0] rsvd16;
    logic [7:0] cmuv;
    logic [7:0] notif_timeout;
  } router_cs4_t;

  localparam logic [7:0] Usb4Version = 8'h20;

  // ROUTER_CS_5: Configuration Valid and the sleep request
  typedef struct packed {
    logic        config_valid;
    logic [27:0] rsvd3;
    logic        wake_on_usb3;
    logic        wake_on_plug;
    logic        sleep;
  } router_cs5_t;

  // ROUTER_CS_6: read-only status
  typedef enum logic [1:0] {
    RsUnplugged  = 2'd0,
    RsPlugged    = 2'd1,
    RsEnumerated = 2'd2,
    RsSleep      = 2'd3
  } router_state_e;

  typedef struct packed {
    logic [22:0]   rsvd9;
    logic          config_ready;
    logic [1:0]    rsvd6;
    router_state_e state;
    logic [2:0]    rsvd1;
    logic          sleep_ready;
  } router_cs6_t;

  // TMU capability, DWs 1 and 2 after its header
  typedef struct packed {
    logic [7:0]  replenish_n;
    logic [7:0]  replenish_threshold;
    logic [15:0] replenish_timeout;
  } tmu_cs1_t;

  typedef struct packed {
    logic [15:0] rsvd16;
    logic [7:0]  adp_ts_interval;
    logic [7:0]  dir_switch_n;
  } tmu_cs2_t;

  // VSEC: header, build code, scratch
  localparam logic [7:0] VsecId = 8'h01;
  localparam logic [31:0] BuildCodeHost = 32'h4855_0001;
  localparam logic [31:0] BuildCodeDevice = 32'h4855_0002;

  // ADP_CS_3: adapter number and HopID limits
  typedef struct packed {
    logic [5:0] rsvd26;
    adp_field_t adapter;
    logic [2:0] rsvd17;
    hopid_t     max_out_hopid;
    logic [2:0] rsvd7;
    hopid_t     max_in_hopid;
  } adp_cs3_t;

  // ADP_CS_4: buffer figures, all read-only to the CM
  typedef struct packed {
    logic [1:0] rsvd30;
    logic [9:0] link_credits;
    logic [9:0] total_buffers;
    logic [9:0] nfc_buffers;
  } adp_cs4_t;

  // Lane capability DW1
  typedef enum logic [3:0] {
    LsDisabled = 4'd0,
    LsDown     = 4'd1,
    LsUp       = 4'd2,
    LsRecovery = 4'd3
  } lane_state_e;

  typedef struct packed {
    logic        rsvd31;
    lane_state_e state;
    logic [11:0] rsvd15;
    logic        lane_disable;
    logic [13:0] rsvd0;
  } lane_cs1_t;

  // USB4 port capability DW1
  typedef struct packed {
    logic        link_up;
    logic [28:0] rsvd2;
    logic        dhp;
    logic        lock;
  } port_cs1_t;

  // USB3 capability DW1
  typedef struct packed {
    logic        path_enable;
    logic        valid;
    logic [28:0] rsvd1;
    logic        remote_term;
  } usb3_cs1_t;

  // Adapter error counters, DWs 0 to 7 of the counters space
  typedef enum logic [2:0] {
    ErrHecCorrected = 3'd0,
    ErrHecDropped   = 3'd1,
    ErrNoPath       = 3'd2,
    ErrFraming      = 3'd3,
    ErrOverflow     = 3'd4,
    ErrPoisoned     = 3'd5,
    ErrLinkDiscard  = 3'd6,
    ErrCtl          = 3'd7
  } err_cnt_e;

  // DW 07h counts control unit drops at adapter 0 and spacing overruns at a
  // Lane 0 adapter, which never meet in one adapter
  localparam err_cnt_e ErrRxOverrun = ErrCtl;

  localparam int unsigned NumErrCnt = 8;

  // Counter set n sits at DW CntErrDws + 4n: packets, drops, poisoned, 0
  typedef enum logic [1:0] {
    SetPackets = 2'd0,
    SetDrops = 2'd1,
    SetPoisoned = 2'd2
  } cnt_set_e;

  // Priority assigned to a path from its adapters
  localparam logic [2:0] PrioControl = 3'd7;
  localparam logic [2:0] PrioHia = 3'd5;
  localparam logic [2:0] PrioUsb3 = 3'd4;
  localparam logic [2:0] PrioTransit = 3'd2;

  // Register state that the configuration unit hands to the datapath
  typedef struct packed {
    route_t     topo_id;
    logic       topo_valid;
    logic [2:0] depth;
    logic [7:0] notif_timeout;
    logic       config_valid;
    logic       sleep_req;
    logic       asleep;
  } rtr_ctl_t;

  typedef struct packed {
    logic lane_disable;
    logic lock;
    logic dhp;
    logic u3_path_enable;
    logic u3_valid;
  } adp_ctl_t;

  // PCIe tunneled packets. The PDF codes are the reference's, and every
  // payload layout below is this router's own.
  typedef enum logic [3:0] {
    PcieOrdSet   = 4'h1,
    PcieEi       = 4'h2,
    PcieTlp      = 4'h3,
    PcieNext     = 4'h4,
    PciePerstOn  = 4'h5,
    PciePerstOff = 4'h6,
    PcieEdb      = 4'h7
  } pcie_pdf_e;

  typedef logic [3:0] pcie_tag_t;
  typedef logic [12:0] pcie_len_t;  // data link layer packet bytes
  typedef logic [4:0] pcie_seg_idx_t;

  // Pre-Header, first payload DW of a 3h. A DLLP carries tag 0.
  typedef struct packed {
    logic        kind;    // 0 TLP, 1 DLLP
    logic [2:0]  rsvd28;
    pcie_tag_t   tag;
    logic [10:0] rsvd13;
    pcie_len_t   len;
  } pcie_prehdr_t;

  // Segment DW, first payload DW of a 4h and the only one of a 7h
  typedef struct packed {
    logic [3:0]    rsvd28;
    pcie_tag_t     tag;
    logic [18:0]   rsvd5;
    pcie_seg_idx_t index;
  } pcie_seg_dw_t;

  // What the sender does with a complete segment
  typedef enum logic [1:0] {
    PcieFateSend,
    PcieFateEdb,   // replaced by a 7h with the segment DW
    PcieFateDrop   // a nullified packet that has not left at all
  } pcie_fate_e;

  // Packet bytes per tunneled packet after its first DW
  localparam int unsigned PcieSegBytes = 252;

  // Largest TLP: 4,096 data bytes with sequence number, header, digest and
  // LCRC, rounded up. It takes 17 segments (indexes 0 to 16).
  localparam int unsigned PcieMaxPktBytes = 4128;
  localparam int unsigned PcieMaxDllpBytes = PcieSegBytes;

  // Ordered sets are 16 bytes, electrical idle and PERST packets one DW
  localparam int unsigned PcieOsBytes = 16;

  // A Downstream adapter repeats its PERST state this often while PE is set
  localparam int unsigned PciePerstRepeat = 1024;

  // Capability registers the adapter reads and drives
  typedef struct packed {
    logic pe;
    logic rst;
  } pcie_ctl_t;

  typedef struct packed {
    logic [4:0] ltssm;
    logic       link_up;
    logic       tx_ei;
    logic       rx_ei;
    logic       perst;
  } pcie_sts_t;

  // PCIe Adapter Configuration Capability, DW1
  typedef struct packed {
    logic        pe;
    logic        rst;
    logic [10:0] rsvd19;
    logic        rx_ei;
    logic        tx_ei;
    logic        link_up;
    logic [10:0] rsvd5;
    logic [4:0]  ltssm;
  } pcie_cs1_t;

  localparam cfg_addr_t PcieCapPcie = 13'h008;
  localparam cfg_addr_t PcieSpaceDws = 13'h00A;
  localparam logic [7:0] CapIdPcie = CapIdUsb3;

endpackage
