// Crossbar to packet buffer dequeue. A request names a queue; the buffer
// answers once with a grant carrying the head packet's length and form, or a
// refusal, then streams a granted packet on its hu_pkt_if from the cycle
// after the answer at the earliest.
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
