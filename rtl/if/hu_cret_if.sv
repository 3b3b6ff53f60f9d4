// Cells freed in the packet buffer, its occupancy read port, the credit
// records sent to the partner and the room left for raising a grant
interface hu_cret_if;
  import hu_pkg::*;
  import hu_own_pkg::*;

  logic         deq_valid;
  hopid_t       deq_hopid;
  logic         flush_valid;
  hopid_t       flush_hopid;
  logic         flush_busy;
  logic         drop_valid;
  hopid_t       drop_hopid;

  logic         occ_req;
  hopid_t       occ_hopid;
  logic   [7:0] occ_count;

  logic         rec_valid;
  crec_t        rec;
  logic   [6:0] room;

  modport buffer(
      output deq_valid,
      output deq_hopid,
      output flush_valid,
      output flush_hopid,
      output flush_busy,
      output drop_valid,
      output drop_hopid,
      input occ_req,
      input occ_hopid,
      output occ_count,
      input rec_valid,
      input rec,
      output room
  );
  modport rx(
      input deq_valid,
      input deq_hopid,
      input flush_valid,
      input flush_hopid,
      input flush_busy,
      input drop_valid,
      input drop_hopid,
      output occ_req,
      output occ_hopid,
      input occ_count,
      output rec_valid,
      output rec,
      input room
  );
endinterface
