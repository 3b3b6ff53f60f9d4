// Dequeue requests from the crossbar to a packet buffer, and their answers
interface hu_deq_if;
  import hu_pkg::*;

  logic   req_valid;
  logic   req_ready;
  hopid_t req_queue;
  adp_t   req_egress;

  logic   resp_valid;
  logic   resp_grant;
  len_t   resp_len;
  logic   resp_head;

  modport xbar(
      output req_valid,
      input req_ready,
      output req_queue,
      output req_egress,
      input resp_valid,
      input resp_grant,
      input resp_len,
      input resp_head
  );
  modport buffer(
      input req_valid,
      output req_ready,
      input req_queue,
      input req_egress,
      output resp_valid,
      output resp_grant,
      output resp_len,
      output resp_head
  );
endinterface
