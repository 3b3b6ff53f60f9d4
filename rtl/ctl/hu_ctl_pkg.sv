// Types shared by the control unit's engine and its decoder
package hu_ctl_pkg;
  import hu_pkg::*;

  typedef struct packed {
    logic [3:0] pdf;
    len_t       len;
    adp_t       in_adp;
  } tag_t;

  typedef enum logic [2:0] {
    ActDrop,
    ActFwd,
    ActErr,
    ActAck,
    ActRead,
    ActWrite,
    ActReplay
  } act_e;

endpackage
