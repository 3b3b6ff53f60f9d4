// Testbench of the counter merge against a pulse-token model
module tb_cnt_merge;
  import hu_own_pkg::*;

  localparam int unsigned BacklogDepth = 63;
  localparam int unsigned Watchdog = 1_000_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic [NumErrCnt-1:0] extra_inc;

  hu_cnt_if first ();
  hu_cnt_if merged ();

  hu_cnt_merge u_dut (
      .clk(clk),
      .rst(rst),
      .clear(clear),
      .first(first.dst),
      .extra_inc(extra_inc),
      .merged(merged.src)
  );

  always #5 clk = ~clk;

  // Model: every input pulse is a token, one token leaves a counter per
  // cycle, and at most 63 tokens may wait. Tokens past that are lost.
  // The merged outputs are registered, so each cycle's model outputs are
  // compared one cycle later. The clear is taken through a register, and in
  // the cycle after it the outputs are low and every token, the inputs of
  // that cycle included, is dropped.
  int unsigned tokens[NumErrCnt];
  bit expect_pulse_q[NumErrCnt];
  bit expect_set_valid_q = 1'b0;
  bit clear_q_model = 1'b0;
  longint unsigned cleared[NumErrCnt];
  longint unsigned clear_cycles = 0;
  longint unsigned cleared_total = 0;
  logic [10:0] expect_set_id_q;
  cnt_set_e expect_set_kind_q;
  longint unsigned pulses_in[NumErrCnt];
  longint unsigned pulses_out[NumErrCnt];
  longint unsigned lost[NumErrCnt];
  longint unsigned both_cycles = 0;
  longint unsigned drained_cycles = 0;
  longint unsigned total_lost = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("%t: %s", $time, what);
    end
  endtask

  // Reset empties the backlog, and its pulses count as lost. The output
  // registers were last loaded in the reset cycle, which is not modelled.
  task automatic reset_model();
    foreach (tokens[e]) begin
      lost[e] += tokens[e];
      tokens[e] = 0;
      expect_pulse_q[e] = 1'b0;
    end
    expect_set_valid_q = 1'b0;
    clear_q_model = 1'b0;
  endtask

  // Compare outputs and step the model, between the falling and rising edges
  task automatic check_cycle();
    if (clear_q_model) begin
      clear_cycles++;
      for (int e = 0; e < NumErrCnt; e++) begin
        check(merged.err_inc[e] == 1'b0, $sformatf("counter %0d pulses in the clear cycle", e));
        pulses_in[e] += first.err_inc[e] + extra_inc[e];
        cleared[e] += tokens[e] + expect_pulse_q[e] + first.err_inc[e] + extra_inc[e];
        if (expect_pulse_q[e]) pulses_out[e]--;
        tokens[e] = 0;
        expect_pulse_q[e] = 1'b0;
      end
      check(merged.set_valid == 1'b0, "set_valid in the clear cycle");
      expect_set_valid_q = 1'b0;
      clear_q_model = clear;
      return;
    end
    clear_q_model = clear;

    for (int e = 0; e < NumErrCnt; e++) begin
      int unsigned waiting;
      bit expect_pulse;

      check(merged.err_inc[e] == expect_pulse_q[e], $sformatf(
            "counter %0d pulse %0b, model %0b", e, merged.err_inc[e], expect_pulse_q[e]));

      waiting = tokens[e] + first.err_inc[e] + extra_inc[e];
      expect_pulse = waiting != 0;
      expect_pulse_q[e] = expect_pulse;

      pulses_in[e] += first.err_inc[e] + extra_inc[e];
      if (first.err_inc[e] && extra_inc[e]) both_cycles++;
      if (!first.err_inc[e] && !extra_inc[e] && tokens[e] != 0) drained_cycles++;
      if (expect_pulse) begin
        waiting--;
        pulses_out[e]++;
      end
      if (waiting > BacklogDepth) begin
        lost[e] += waiting - BacklogDepth;
        waiting = BacklogDepth;
      end
      tokens[e] = waiting;
    end

    check(merged.set_valid == expect_set_valid_q, "set_valid not passed through");
    if (expect_set_valid_q) begin
      check(merged.set_id == expect_set_id_q, "set_id not passed through");
      check(merged.set_kind == expect_set_kind_q, "set_kind not passed through");
    end
    expect_set_valid_q = first.set_valid;
    expect_set_id_q = first.set_id;
    expect_set_kind_q = first.set_kind;
  endtask

  task automatic drive(input int unsigned first_pct, input int unsigned extra_pct);
    for (int e = 0; e < NumErrCnt; e++) begin
      first.err_inc[e] = ($urandom_range(99) < first_pct);
      extra_inc[e] = ($urandom_range(99) < extra_pct);
    end
    first.set_valid = $urandom_range(3) == 0;
    first.set_id = 11'($urandom);
    first.set_kind = cnt_set_e'($urandom_range(2));
  endtask

  task automatic idle_inputs();
    first.err_inc = '0;
    extra_inc = '0;
    first.set_valid = 1'b0;
    first.set_id = '0;
    first.set_kind = SetPackets;
  endtask

  int unsigned cycles = 20000;
  int unsigned first_pct = 40;
  int unsigned extra_pct = 40;
  bit need_loss = 1'b0;
  int unsigned clear_permille = 0;

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("first_pct=%d", first_pct));
    void'($value$plusargs("extra_pct=%d", extra_pct));
    void'($value$plusargs("need_loss=%d", need_loss));
    void'($value$plusargs("clear_permille=%d", clear_permille));

    idle_inputs();
    foreach (tokens[e]) begin
      tokens[e] = 0;
      expect_pulse_q[e] = 1'b0;
      pulses_in[e] = 0;
      pulses_out[e] = 0;
      lost[e] = 0;
      cleared[e] = 0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    // Random density, with quiet stretches so the backlog drains
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if ((cycle / 500) % 4 == 3) idle_inputs();
      else drive(first_pct, extra_pct);
      if (clear_permille > 0) clear = $urandom_range(999) < clear_permille;
      #1 check_cycle();
    end
    @(negedge clk) clear = 1'b0;
    idle_inputs();
    #1 check_cycle();

    // Clear with a backlog built up, pulsing through the clear
    if (clear_permille > 0) begin
      for (int unsigned cycle = 0; cycle < 40; cycle++) begin
        @(negedge clk);
        first.err_inc = '1;
        extra_inc = '1;
        clear = (cycle == 30);
        #1 check_cycle();
      end
      @(negedge clk) clear = 1'b0;
      idle_inputs();
      #1 check_cycle();
    end

    // Reset with a full backlog, then the first cycle after reset
    for (int unsigned cycle = 0; cycle < 12; cycle++) begin
      @(negedge clk);
      first.err_inc = '1;
      extra_inc = '1;
      #1 check_cycle();
    end
    @(negedge clk) rst = 1'b1;
    @(negedge clk) rst = 1'b0;
    reset_model();
    first.err_inc = '0;
    extra_inc = '1;
    #1 check_cycle();
    @(negedge clk) idle_inputs();

    // Drain and balance: every pulse came out or was lost
    #1 check_cycle();
    for (int unsigned cycle = 0; cycle < 2 * BacklogDepth + 1; cycle++) begin
      @(negedge clk);
      #1 check_cycle();
    end
    for (int e = 0; e < NumErrCnt; e++) begin
      check(tokens[e] == 0, $sformatf("counter %0d still holds %0d pulses", e, tokens[e]));
      check(pulses_in[e] == pulses_out[e] + lost[e] + cleared[e], $sformatf(
            "counter %0d: %0d in, %0d out, %0d lost, %0d cleared",
            e,
            pulses_in[e],
            pulses_out[e],
            lost[e],
            cleared[e]
            ));
    end

    check(both_cycles > 0, "no cycle had both pulses on one counter");
    check(drained_cycles > 0, "the backlog never drained on an idle cycle");
    if (need_loss) begin
      foreach (lost[e]) total_lost += lost[e];
      check(total_lost > 0, "the backlog never overflowed");
    end
    if (clear_permille > 0) begin
      foreach (cleared[e]) cleared_total += cleared[e];
      check(clear_cycles > 0 && cleared_total > 0, "no clear met a waiting pulse");
    end

    $display("checks %0d errors %0d", checks, errors);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $error("watchdog expired");
    $finish;
  end
endmodule
