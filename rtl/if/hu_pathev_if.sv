// Path change event from one adapter's path table
interface hu_pathev_if;
  import hu_pkg::*;

  logic        valid;
  hopid_t      hopid;
  path_entry_t old_entry;
  path_entry_t new_entry;

  modport src(output valid, output hopid, output old_entry, output new_entry);
  modport dst(input valid, input hopid, input old_entry, input new_entry);
endinterface
