// Ingress lookup port of a path table: entry valid one cycle after the request
interface hu_lookup_if;
  import hu_pkg::*;

  logic        req;
  hopid_t      hopid;
  logic        valid;
  path_entry_t entry;

  modport user(output req, output hopid, input valid, input entry);
  modport table_(input req, input hopid, output valid, output entry);
endinterface
