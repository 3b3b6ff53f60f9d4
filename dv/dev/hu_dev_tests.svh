// Top-level tests of the device build

  // Enumeration through port 0: every space the CM walks
  task automatic test_enum();
    dws_t values;
    int next;
    int hops;
    bit seen_tmu;
    bit seen_vsec;

    // Uninitialized Unplugged until the upstream link is up
    port_up(0);
    cfg_read(SpaceRouter, 0, 0, 16, values);

    // Router capability chain
    next = model.router_space[1][7:0];
    hops = 0;
    seen_tmu = 0;
    seen_vsec = 0;
    while (next != 0 && hops < 8) begin
      cfg_read(SpaceRouter, 0, next, 1, values);
      if (values.size() == 0) break;
      if (values[0][15:8] == 8'h03) seen_tmu = 1;
      if (values[0][15:8] == 8'h05) seen_vsec = 1;
      next = values[0][7:0];
      hops++;
    end
    check(seen_tmu && seen_vsec, "router capability chain lacks the TMU capability or the VSEC");

    // Every adapter: basic registers and capabilities, path entry 0, counters
    for (int adp = 0; adp < 8; adp++) begin
      cfg_read(SpaceAdapter, adp, 0, model.adapter_dws(adp), values);
      if (model.has_paths(adp)) cfg_read(SpacePath, adp, 0, 4, values);
      cfg_read(SpaceCounter, adp, 0, 40, values);
    end

    // TMU capability takes the HiFi values
    cfg_write1(SpaceRouter, 0, 9, {8'd30, 8'd0, 16'd3125});
    cfg_write1(SpaceRouter, 0, 10, {16'h0, 8'd16, 8'd255});
    cfg_read(SpaceRouter, 0, 8, 3, values);

    // Requests the router refuses
    cfg_read(SpaceRouter, 0, 0, 0, values);
    cfg_read(SpaceRouter, 0, 0, 61, values);
    cfg_read(SpaceRouter, 0, 12, 8, values);
    cfg_read(SpacePath, 2, 0, 1, values);
    cfg_read(SpacePath, 0, 0, 1, values);
    cfg_read(SpaceAdapter, 8, 0, 1, values);
    cfg_read(SpaceAdapter, Down1, 8, 60, values);
    cfg_read(SpacePath, Down2, 200, 60, values);

    // Lane 1 adapters and entry 0 ignore writes; DHP follows Lock
    cfg_write1(SpaceAdapter, 2, 11, 32'h3);
    cfg_write1(SpacePath, Up, 1, 32'h0000_000F);
    cfg_write1(SpaceAdapter, Down1, 11, 32'h1);
    cfg_write1(SpaceAdapter, Down1, 11, 32'h3);
    cfg_write1(SpaceAdapter, Down2, 11, 32'h3);
    cfg_read(SpaceAdapter, 2, 8, 4, values);
    cfg_read(SpacePath, Up, 0, 2, values);
    cfg_read(SpaceAdapter, Down1, 8, 4, values);
    cfg_read(SpaceAdapter, Down2, 8, 4, values);

    // TopologyID, Valid, Configuration Valid: Enumerated
    enumerate();
    cfg_read(SpaceRouter, 0, 0, 8, values);
    check(values.size() == 8 && values[6][5:4] == 2, "router not Enumerated after TopologyID Valid");
  endtask

  task automatic run_test(string name);
    case (name)
      "enum": test_enum();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
