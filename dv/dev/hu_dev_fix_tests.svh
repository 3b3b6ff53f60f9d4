// Device tests of the configuration, control and USB3 units under loss and load

  // A path DW held back by an unplug walk must not be written after upstream loss
  task automatic test_loss_skid();
    dws_t data;
    int hop;
    bit held;
    bit became_valid;
    if (!$value$plusargs("hop=%d", hop)) hop = 40;
    start_all();
    repeat (50) @(posedge clk);
    data.push_back(path_dw1(1, 2, 0, 0));
    post_request(PdfWrite, SpacePath, Down1, 2 * hop + 1, 1, data);
    port_down(1);

    // the DW must reach the unit while the walk holds the table
    held = 0;
    for (int i = 0; i < 400 && !held; i++) begin
      @(posedge clk);
      held = (dut.u_core.u_cfg.skid_full_q === 1'b1);
    end
    check(held, "the path write never waited for the unplug walk");

    allow_loss_all();
    arm_loss_watch();
    port_down(0);
    model.reset();
    became_valid = 0;
    repeat (200) begin
      @(posedge clk);
      if (dut.u_core.g_port[1].u_path_tab.valid_q[hop] !== 1'b0) became_valid = 1;
    end
    check(!became_valid, $sformatf("HopID %0d of adapter 3 became valid after upstream loss", hop));
    posted.delete();
    loss_watch = 0;
  endtask

  task automatic run_fix_test(string name);
    case (name)
      "loss_skid": test_loss_skid();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
