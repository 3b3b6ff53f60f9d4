// Configuration port of a path table
interface hu_ptcfg_if;
  import hu_pkg::*;

  logic              ready_next;

  logic              wr_valid;
  hopid_t            wr_hopid;
  logic        [1:0] wr_mask;
  path_entry_t       wr_entry;

  logic              rd_valid;
  hopid_t            rd_hopid;
  logic              rd_resp_valid;
  path_entry_t       rd_entry;

  modport cfg(
      input ready_next,
      output wr_valid,
      output wr_hopid,
      output wr_mask,
      output wr_entry,
      output rd_valid,
      output rd_hopid,
      input rd_resp_valid,
      input rd_entry
  );
  modport table_(
      output ready_next,
      input wr_valid,
      input wr_hopid,
      input wr_mask,
      input wr_entry,
      input rd_valid,
      input rd_hopid,
      output rd_resp_valid,
      output rd_entry
  );
endinterface
