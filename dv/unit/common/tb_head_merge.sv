// Testbench of the head DW merge against a byte-level packet model
module tb_head_merge;
  import hu_pkg::*;

  localparam int unsigned Watchdog = 200_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic flush = 1'b0;

  logic in_valid;
  logic in_ready;
  logic in_sop;
  logic in_eop;
  beat_t in_data;
  pkt_desc_t in_desc;
  logic in_poison;
  logic out_valid;
  logic out_ready;
  logic out_sop;
  logic out_eop;
  beat_t out_data;
  pkt_desc_t out_desc;
  logic out_poison;
  logic busy_next;

  hu_head_merge u_dut (
      .clk       (clk),
      .rst       (rst),
      .flush     (flush),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_sop    (in_sop),
      .in_eop    (in_eop),
      .in_data   (in_data),
      .in_desc   (in_desc),
      .in_poison (in_poison),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_sop   (out_sop),
      .out_eop   (out_eop),
      .out_data  (out_data),
      .out_desc  (out_desc),
      .out_poison(out_poison),
      .busy_next (busy_next)
  );

  always #5 clk = ~clk;

  // One input beat and one expected output beat
  typedef struct {
    logic      sop;
    logic      eop;
    beat_t     data;
    pkt_desc_t desc;
    logic      poison;
  } beat_rec_t;

  beat_rec_t in_queue[$];
  beat_rec_t expect_queue[$];

  int unsigned in_stall_pct = 0;
  int unsigned out_stall_pct = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned packets = 0;
  int unsigned out_beats = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("%t: %s", $time, what);
    end
  endtask

  // Payload DW m, byte 4m in bits 31:24, zero past Length
  function automatic dw_t payload_dw(input byte unsigned bytes[], input int unsigned m);
    dw_t value;
    value = '0;
    for (int j = 0; j < 4; j++) begin
      if (4 * m + j < bytes.size()) value[31-8*j-:8] = bytes[4*m+j];
    end
    return value;
  endfunction

  // Queues one packet in the given form and its expected output
  task automatic add_packet(input int unsigned len, input bit head_form, input bit poison_start,
                            input bit poison_end);
    byte unsigned bytes[];
    logic [95:0] fill;
    pkt_desc_t desc;
    int unsigned in_count;
    int unsigned out_count;
    int unsigned first;
    beat_rec_t beat;

    bytes = new[len];
    foreach (bytes[i]) bytes[i] = byte'($urandom);

    fill = {$urandom, $urandom, $urandom};
    desc = pkt_desc_t'(fill[$bits(pkt_desc_t)-1:0]);
    desc.len = len_t'(len);
    desc.head_valid = head_form;
    desc.head = head_form ? payload_dw(bytes, 0) : '0;

    in_count = pkt_beats(len_t'(len), head_form);
    first = head_form ? 1 : 0;
    for (int unsigned i = 0; i < in_count; i++) begin
      beat.sop = (i == 0);
      beat.eop = (i == in_count - 1);
      beat.desc = desc;
      beat.poison = (beat.sop && poison_start) || (beat.eop && poison_end);
      for (int unsigned k = 0; k < BeatDws; k++)
      beat.data[32*k+:32] = payload_dw(bytes, first + 8 * i + k);
      in_queue.push_back(beat);
    end

    // The model counts output beats from Length alone, not from the design
    // A poisoned beat that is both start and end poisons both ends of the output
    out_count = (len + 31) / 32;
    desc.head_valid = 1'b0;
    desc.head = '0;
    if (in_count == 1) begin
      poison_start = poison_start || poison_end;
      poison_end   = poison_start;
    end
    for (int unsigned i = 0; i < out_count; i++) begin
      beat.sop = (i == 0);
      beat.eop = (i == out_count - 1);
      beat.desc = desc;
      beat.poison = (beat.sop && poison_start) || (beat.eop && poison_end);
      for (int unsigned k = 0; k < BeatDws; k++) beat.data[32*k+:32] = payload_dw(bytes, 8 * i + k);
      expect_queue.push_back(beat);
    end
    packets++;
  endtask

  // Source: a register loaded from the queue, with random idle cycles
  logic in_gap;

  always_ff @(posedge clk) begin
    in_gap <= ($urandom_range(99) < in_stall_pct);
    out_ready <= ($urandom_range(99) >= out_stall_pct);
  end

  logic driving = 1'b0;

  always @(posedge clk) begin
    if (!driving || flush) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      in_valid <= 1'b0;
      if (!in_gap && in_queue.size() > 0) begin
        beat_rec_t beat;
        beat = in_queue.pop_front();
        in_valid <= 1'b1;
        in_sop <= beat.sop;
        in_eop <= beat.eop;
        in_data <= beat.data;
        in_desc <= beat.desc;
        in_poison <= beat.poison;
      end
    end
  end

  // Handshake in the first cycle after reset
  logic rst_q = 1'b1;
  bit   first_take = 1'b0;

  always @(posedge clk) begin
    rst_q <= rst;
    if (rst_q && !rst) first_take = in_valid && in_ready;
  end

  // Sink: every beat against the model
  longint unsigned cycle = 0;
  longint unsigned last_beat_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && out_valid && out_ready) begin
      out_beats <= out_beats + 1;
      last_beat_cycle <= cycle;
      if (expect_queue.size() == 0) begin
        check(1'b0, "beat with nothing expected");
      end else begin
        beat_rec_t want;
        want = expect_queue.pop_front();
        check(out_sop == want.sop, $sformatf("sop %0b, expected %0b", out_sop, want.sop));
        check(out_eop == want.eop, $sformatf("eop %0b, expected %0b", out_eop, want.eop));
        check(out_data == want.data, $sformatf("data %h, expected %h", out_data, want.data));
        if (want.sop) begin
          check(out_desc == want.desc, $sformatf("desc %h, expected %h", out_desc, want.desc));
        end
        if (want.sop || want.eop) begin
          check(out_poison == want.poison, $sformatf(
                "poison %0b, expected %0b", out_poison, want.poison));
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    int unsigned rounds;
    int unsigned watchdog;
    longint unsigned start;
    longint unsigned want_beats;
    longint unsigned first_cycle;

    rounds = 1;
    void'($value$plusargs("in_stall_pct=%d", in_stall_pct));
    void'($value$plusargs("out_stall_pct=%d", out_stall_pct));
    void'($value$plusargs("rounds=%d", rounds));

    // With +first_cycle a packet already waits as reset ends, so its first
    // beat is offered in the first cycle after reset
    if ($test$plusargs("first_cycle")) begin
      repeat (2) @(posedge clk);
      add_packet(100, 1'b1, 1'b0, 1'b0);
      driving <= 1'b1;
      @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      @(negedge clk);
      check(first_take, "beat not taken in the first cycle after reset");
    end else begin
      repeat (3) @(posedge clk);
      rst <= 1'b0;
      driving <= 1'b1;
    end

    // Every Length in both forms, in order and then shuffled
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned lens[$];
      for (int unsigned len = 1; len <= MaxPayloadBytes; len++) begin
        lens.push_back(len);
        lens.push_back(len + 1000);
      end
      if (r > 0) lens.shuffle();
      foreach (lens[i]) begin
        add_packet(lens[i] % 1000, lens[i] > 1000, ($urandom_range(9) == 0), ($urandom_range(9
                   ) == 0));
      end
    end

    // Back to back with no stall: exactly one output beat per cycle
    @(posedge clk);
    watchdog = 0;
    while ((in_queue.size() > 0 || expect_queue.size() > 0) && watchdog < Watchdog) begin
      @(posedge clk);
      watchdog++;
    end
    check(watchdog < Watchdog, "watchdog");
    repeat (4) @(posedge clk);

    if (in_stall_pct == 0 && out_stall_pct == 0) begin
      // Several spilling and plain packets in a row
      want_beats = 0;
      for (int unsigned i = 0; i < 40; i++) begin
        int unsigned len;
        len = (i % 4 == 0) ? 36 : (i % 4 == 1) ? 68 : (i % 4 == 2) ? 256 : 100;
        add_packet(len, i % 3 != 2, 1'b0, 1'b0);
        want_beats += (len + 31) / 32;
      end
      start = out_beats;
      wait (out_beats == start + 1);
      first_cycle = last_beat_cycle;
      watchdog = 0;
      while (out_beats < start + want_beats && watchdog < Watchdog) begin
        @(posedge clk);
        watchdog++;
      end
      @(negedge clk);
      check(out_beats - start == want_beats, "beat count of the burst");
      check(last_beat_cycle - first_cycle + 1 == want_beats, $sformatf(
            "burst of %0d beats took %0d cycles", want_beats, last_beat_cycle - first_cycle + 1));
    end

    // Flush in mid-packet, then traffic again
    add_packet(256, 1'b1, 1'b0, 1'b0);
    repeat (3) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(negedge clk);
    check(!out_valid && !in_valid, "beat left by the flush");
    in_queue.delete();
    expect_queue.delete();
    @(posedge clk);
    for (int unsigned len = 30; len < 80; len++) add_packet(len, len % 2, 1'b0, 1'b1);
    watchdog = 0;
    while ((in_queue.size() > 0 || expect_queue.size() > 0) && watchdog < Watchdog) begin
      @(posedge clk);
      watchdog++;
    end
    check(watchdog < Watchdog, "watchdog after flush");
    repeat (4) @(posedge clk);
    check(!out_valid, "beat left after the last packet");

    if (checks > 0 && errors == 0)
      $display("TEST PASSED (%0d packets, %0d checks)", packets, checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
