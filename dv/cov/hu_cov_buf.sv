// Buffer admission and dequeue outcomes, and Valid cleared and written again
// while the old packets are still held
module hu_cov_buf
  import hu_pkg::*;
(
    input logic              clk,
    input logic              rst,
    input logic              arrive,
    input logic              reserve_queue,
    input logic              admit,
    input logic              admit_shared,
    input logic              drop_overflow,
    input logic              drop_nopath,
    input logic              stall,
    input logic              free_empty,
    input logic              request_take,
    input logic              request_empty,
    input logic              decided,
    input logic              granted,
    input logic              discarded,
    input logic              stale,
    input logic              reading,
    input logic              pev_valid,
    input logic        [7:0] pev_queue,
    input path_entry_t       event_old,
    input path_entry_t       pev_new,
    input logic              walking,
    input logic              shared_in_use
);

  typedef enum logic [2:0] {
    InReserve,
    InDedicated,
    InShared,
    InOverflow,
    InNoPath,
    InStall
  } arrival_e;

  typedef enum logic [2:0] {
    OutGranted,
    OutPoisonedHead,
    OutDetached,
    OutEmpty,
    OutIncomplete
  } request_e;

  arrival_e arrival;
  request_e outcome;
  logic request_empty_q;

  // The queue count is read in the request cycle, as the decision follows a
  // cycle or more later
  always_ff @(posedge clk) begin
    if (request_take) request_empty_q <= request_empty;
  end

  covergroup cg_buf_arrival with function sample (bit valid, arrival_e arrival);
    cp_arrival: coverpoint arrival iff (valid) {
      bins reserve = {InReserve};
      bins dedicated = {InDedicated};
      bins shared = {InShared};
      bins overflow = {InOverflow};
      bins no_path = {InNoPath};
      bins stall = {InStall};
    }
  endgroup

  covergroup cg_buf_request with function sample (bit valid, request_e outcome);
    cp_outcome: coverpoint outcome iff (valid) {
      bins granted = {OutGranted};
      bins poisoned_head = {OutPoisonedHead};
      bins detached = {OutDetached};
      bins empty = {OutEmpty};
      bins incomplete = {OutIncomplete};
    }
  endgroup

  cg_buf_arrival cover_arrival = new();
  cg_buf_request cover_request = new();

  always_comb begin
    if (drop_nopath) arrival = InNoPath;
    else if (drop_overflow) arrival = InOverflow;
    else if (stall) arrival = InStall;
    else if (admit_shared) arrival = InShared;
    else if (reserve_queue) arrival = InReserve;
    else arrival = InDedicated;

    if (granted) outcome = OutGranted;
    else if (discarded) outcome = OutPoisonedHead;
    else if (stale) outcome = OutDetached;
    else if (request_empty_q) outcome = OutEmpty;
    else outcome = OutIncomplete;
  end

  always @(posedge clk) begin
    cover_arrival.sample(!rst && arrive && (admit || drop_overflow || drop_nopath || stall),
                         arrival);
    cover_request.sample(!rst && decided, outcome);
  end

  c_free_list_empty :
  cover property (@(posedge clk) disable iff (rst) free_empty);

  c_flush_while_reading :
  cover property (@(posedge clk) disable iff (rst) walking && reading);

  // The buffer keeps only the removal test of the old entry, so we register
  // the event's old entry here, in step with pev_new
  path_entry_t pev_old;

  always_ff @(posedge clk) pev_old <= event_old;

  logic [7:0] cleared_queue_q;
  logic cleared_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      cleared_q <= 1'b0;
      cleared_queue_q <= '0;
    end else if (pev_valid && pev_old.dw1.valid && !pev_new.dw1.valid) begin
      cleared_q <= 1'b1;
      cleared_queue_q <= pev_queue;
    end else if (!walking) begin
      cleared_q <= 1'b0;
    end
  end

  c_revalid_with_old_packets :
  cover property (@(posedge clk) disable iff (rst)
    cleared_q && walking && shared_in_use && pev_valid && pev_queue == cleared_queue_q &&
    !pev_old.dw1.valid && pev_new.dw1.valid);

endmodule
