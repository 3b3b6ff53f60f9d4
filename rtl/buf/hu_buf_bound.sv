// Allocation bound and committed cells of a lane store. The partner spends
// the allocation it last saw, so after a cut it can still send up to the
// granted one, less the returns it has had since our SET, and ADDs that we
// send before that SET refill it. An event that removes or sets up a path
// therefore raises the bound to the grant and holds it, a SET or SYNC that
// the written allocation covers releases it, and from then on every ADD
// lowers it. Once the partner can spend only the last grant, a RELEASE
// takes it down to the cells that the partner can still fill. The committed
// cells, the larger of grant and bound summed over the HopIDs, follow each
// record, and the room left of the dedicated cells goes to the receiver
// from a register.
module hu_buf_bound
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned NumQueues = 128,
    parameter int unsigned DedCells  = 92,
    parameter int unsigned QueueBits = $clog2(NumQueues)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    // Records of the receiver
    input logic  rec_valid,
    input crec_t rec,

    // Path change event as presented, and as the buffer applies it a cycle
    // later
    input logic                        event_valid,
    input hopid_t                      event_hopid,
    input path_entry_t                 event_old,
    input path_entry_t                 event_new,
    input logic                        pev_valid,
    input logic        [QueueBits-1:0] pev_queue,
    input logic        [          6:0] pev_credits,
    input logic                        pev_path_valid,

    // Path copies and occupancy
    input logic [          6:0] pca_cfg   [NumQueues],
    input logic [NumQueues-1:0] path_valid,
    input logic [          7:0] occ       [NumQueues],

    output logic [          6:0] pca_limit [NumQueues],
    output logic [          6:0] bound     [NumQueues],
    output logic [NumQueues-1:0] bound_hold,
    output logic [          6:0] grant     [NumQueues],
    output logic [         13:0] commit,
    output logic [          6:0] room
);

  typedef logic [QueueBits-1:0] queue_t;
  typedef logic [7:0] occ_t;
  typedef logic [13:0] commit_t;

  typedef struct packed {
    logic [6:0] bound;
    logic [6:0] grant;
    logic       hold;
  } kept_t;

  queue_t                  rec_in;
  queue_t                  event_in;
  logic                    rec_valid_q;
  crec_t                   rec_q;
  logic    [NumQueues-1:0] rec_select;
  logic                    rec_on_event;
  logic    [NumQueues-1:0] pev_select;
  logic                    event_removes;
  logic                    event_sets_up;
  logic                    pev_change;
  kept_t                   rec_read_q;
  logic    [          6:0] rec_pca_q;
  logic                    rec_path_q;
  occ_t                    read_occ;
  kept_t                   event_read_q;
  logic                    rec_after_rec;
  logic                    rec_after_event;
  logic                    event_after_rec;
  logic                    event_after_event;
  kept_t                   rec_written;
  kept_t                   event_written;
  logic    [          6:0] event_pca_written;
  logic                    event_path_written;
  kept_t                   read_kept;
  logic    [          6:0] read_bound;
  logic    [          6:0] read_grant;
  logic    [          6:0] read_pca;
  logic                    read_hold;
  logic                    read_valid;
  kept_t                   event_kept;
  logic    [          6:0] rec_bound;
  logic    [          6:0] rec_grant;
  logic                    rec_hold;
  logic    [          6:0] rec_limit;
  logic    [          6:0] event_base;
  logic    [          6:0] event_grant;
  logic    [          6:0] event_bound;
  logic                    event_hold;
  logic    [          6:0] event_limit;
  logic                    commit_step;
  logic    [          6:0] commit_old;
  logic    [          6:0] commit_new;
  commit_t                 commit_next;

  assign rec_in = queue_t'(rec.hopid);
  assign event_in = queue_t'(event_hopid);
  assign event_removes = path_removed(event_old, event_new);
  assign event_sets_up = path_removed(event_new, event_old);

  // One-hot write selects, so the writes need no compare per queue
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      rec_valid_q <= 1'b0;
      rec_select  <= '0;
      pev_select  <= '0;
    end else begin
      rec_valid_q <= rec_valid && (rec.hopid != '0);
      for (int q = 0; q < NumQueues; q++) begin
        rec_select[q] <= (q != 0) && rec_valid && (rec_in == queue_t'(q));
        pev_select[q] <= (q != 0) && event_valid && (event_in == queue_t'(q));
      end
    end
  end

  // The state of a HopID is read as its record or event arrives, so the
  // next cycle starts from flops. A write at the end of the arrival cycle
  // to the same HopID is taken from its own copy instead. The occupancy is
  // that of the arrival cycle.
  always_ff @(posedge clk) begin
    rec_q <= rec;
    rec_read_q <= '{bound: bound[rec_in], grant: grant[rec_in], hold: bound_hold[rec_in]};
    rec_pca_q <= pca_cfg[rec_in];
    rec_path_q <= path_valid[rec_in];
    read_occ <= occ[rec_in];
    event_read_q <= '{
        bound: bound[event_in],
        grant: grant[event_in],
        hold: bound_hold[event_in]
    };
    pev_change <= event_removes || event_sets_up;
  end

  always_ff @(posedge clk) begin
    rec_after_rec <= rec_valid_q && (queue_t'(rec_q.hopid) == rec_in);
    rec_after_event <= pev_valid && (pev_queue == rec_in);
    event_after_rec <= rec_valid_q && (queue_t'(rec_q.hopid) == event_in);
    event_after_event <= pev_valid && (pev_queue == event_in);
    rec_written <= '{bound: rec_bound, grant: rec_grant, hold: rec_hold};
    event_written <= '{bound: event_bound, grant: event_grant, hold: event_hold};
    event_pca_written <= pev_credits;
    event_path_written <= pev_path_valid;
  end

  always_comb begin
    read_kept = rec_read_q;
    if (rec_after_event) read_kept = event_written;
    else if (rec_after_rec) read_kept = rec_written;
    read_bound = read_kept.bound;
    read_grant = read_kept.grant;
    read_hold  = read_kept.hold;
    read_pca   = rec_after_event ? event_pca_written : rec_pca_q;
    read_valid = rec_after_event ? event_path_written : rec_path_q;
    event_kept = event_read_q;
    if (event_after_event) event_kept = event_written;
    else if (event_after_rec) event_kept = rec_written;
  end

  assign rec_on_event = rec_valid_q && pev_valid && (queue_t'(rec_q.hopid) == pev_queue);

  // An ADD lowers the bound by its count, not below zero. Each copy that
  // the read can come from is lowered before the pick, so the subtraction
  // starts at the flops.
  function automatic logic [6:0] lowered(input logic [6:0] value, input logic [7:0] count);
    return (count >= 8'(value)) ? '0 : value - 7'(count);
  endfunction

  logic [6:0] add_bound;

  always_comb begin
    add_bound = lowered(rec_read_q.bound, rec_q.count);
    if (rec_after_event) add_bound = lowered(event_written.bound, rec_q.count);
    else if (rec_after_rec) add_bound = lowered(rec_written.bound, rec_q.count);
  end

  // A RELEASE lowers the bound to the cells held plus its count, in the
  // same way
  function automatic logic [6:0] released(input logic [6:0] value, input logic [8:0] fill);
    return (fill < 9'(value)) ? 7'(fill) : value;
  endfunction

  logic [8:0] release_fill;
  logic [6:0] release_bound;

  assign release_fill = 9'(read_occ) + 9'(rec_q.count);

  always_comb begin
    release_bound = released(rec_read_q.bound, release_fill);
    if (rec_after_event) release_bound = released(event_written.bound, release_fill);
    else if (rec_after_rec) release_bound = released(rec_written.bound, release_fill);
  end

  // Record presented. A path that is not valid takes no new cell, so its
  // bound falls to the cells it holds, and an ADD does not take the same
  // cells off again.
  always_comb begin
    rec_bound = read_bound;
    rec_grant = read_grant;
    rec_hold  = read_hold;
    if ((rec_q.op == CrecSet) || (rec_q.op == CrecSync)) rec_grant = 7'(rec_q.count);
    if (!read_valid) begin
      if (read_occ < occ_t'(read_bound)) rec_bound = 7'(read_occ);
      rec_hold = 1'b0;
    end else if (rec_q.op == CrecAdd) begin
      if (!read_hold) begin
        rec_bound = add_bound;
      end
    end else if (rec_q.op == CrecRelease) begin
      if (!read_hold) rec_bound = release_bound;
    end else if ((rec_q.op == CrecSet) || (rec_q.op == CrecSync)) begin
      rec_hold = rec_q.count > 8'(read_pca);
      if (rec_hold && (rec_q.count > 8'(read_bound))) rec_bound = 7'(rec_q.count);
    end
    rec_limit = (read_pca > rec_bound) ? read_pca : rec_bound;
  end

  // Path event, after a record of the same cycle. The grant and the
  // written allocation are known early, so the limit waits for the bound
  // with one compare only.
  logic [6:0] event_floor;

  always_comb begin
    event_base  = rec_on_event ? rec_bound : event_kept.bound;
    event_grant = rec_on_event ? rec_grant : event_kept.grant;
    event_hold  = pev_change || (rec_on_event ? rec_hold : event_kept.hold);
    event_floor = pev_credits;
    if (pev_change && (event_grant > event_floor)) event_floor = event_grant;
    event_bound = (pev_change && (event_grant > event_base)) ? event_grant : event_base;
    event_limit = (event_floor > event_base) ? event_floor : event_base;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int q = 0; q < NumQueues; q++) begin
        bound[q] <= '0;
        grant[q] <= '0;
        pca_limit[q] <= '0;
      end
      bound_hold <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (pev_select[q]) begin
          bound[q] <= event_bound;
          bound_hold[q] <= event_hold;
          pca_limit[q] <= event_limit;
        end else if (rec_select[q]) begin
          bound[q] <= rec_bound;
          bound_hold[q] <= rec_hold;
          pca_limit[q] <= rec_limit;
        end
        if (rec_select[q] && ((rec_q.op == CrecSet) || (rec_q.op == CrecSync))) begin
          grant[q] <= 7'(rec_q.count);
        end
      end
    end
  end

  // Committed cells. Only a record changes the larger of grant and bound
  // of its HopID, so the sum follows each record by the difference, a
  // cycle later, and the room is registered with it.
  always_ff @(posedge clk) begin
    if (rst || clear) commit_step <= 1'b0;
    else commit_step <= rec_valid_q;
  end

  always_ff @(posedge clk) begin
    commit_old <= (read_grant > read_bound) ? read_grant : read_bound;
    commit_new <= (rec_grant > rec_bound) ? rec_grant : rec_bound;
  end

  assign commit_next = commit + commit_t'(commit_new) - commit_t'(commit_old);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      commit <= '0;
      room   <= 7'(DedCells);
    end else if (commit_step) begin
      commit <= commit_next;
      room   <= (commit_next >= commit_t'(DedCells)) ? '0 : 7'(commit_t'(DedCells) - commit_next);
    end
  end

  logic [7:0] unused_rec_held;

  assign unused_rec_held = rec_q.held;

endmodule
