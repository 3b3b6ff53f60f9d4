// Types shared by the lane egress and its packer
package hu_lane_tx_pkg;
  import hu_pkg::*;

  localparam int unsigned EpochBits = 2;
  localparam int unsigned ChunkDws = BeatDws + 2;
  localparam int unsigned CarryDws = ChunkDws;

  typedef logic [EpochBits-1:0] epoch_t;
  typedef logic [6:0] pktdws_t;  // DWs of a packet on the lane, 2 to 65
  typedef logic [3:0] chunkdws_t;  // DWs of a chunk, 0 to 10

  // Attributes of the packet a chunk or the carry belongs to
  typedef struct packed {
    hopid_t  hopid;
    logic    fc;
    logic    poison;
    epoch_t  epoch;
    pktdws_t total;
  } pkt_meta_t;

  typedef struct packed {
    logic      first;
    logic      last;
    logic      ram;
    chunkdws_t dws;
    logic      fits;        // dws of at most a beat
    dwidx_t    last_dw;     // dws - 1
    len_t      len;
    hdr_t      hdr;
    logic      head_valid;
    dw_t       head;
    pkt_meta_t meta;
  } chunk_t;

  typedef struct packed {
    beat_t   data;
    logic    sop;
    dwidx_t  sop_dw;
    logic    eop;
    dwidx_t  eop_dw;
    logic    poison;
    hopid_t  end_hopid;
    logic    end_fc;
    hopid_t  start_hopid;
    logic    start_fc;
    pktdws_t start_total;
    epoch_t  epoch;
    logic    filler;
  } lane_beat_t;

endpackage
