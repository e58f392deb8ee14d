// The spill host memory and model against a scripted master, without the engine.
module tb_spill_selftest;

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;
  import atr_top_tb_pkg::*;
  import atr_host_tb_pkg::*;

  localparam longint unsigned SpillBase = 64'h0000_0040_0000_0000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  atr_top_if bus (.clk(clk));
  longint unsigned cycle = 0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    bus.cycle <= cycle + 1;
  end

  atr_model law;
  atr_spill_model spill;
  atr_host_memory host;

  // SCRIPTED MASTER
  task automatic idle();
    bus.m_awvalid = 1'b0;
    bus.m_wvalid = 1'b0;
    bus.m_arvalid = 1'b0;
    bus.m_bready = 1'b1;
    bus.m_rready = 1'b1;
  endtask

  task automatic handshake_aw(bit [3:0] id, longint unsigned addr, int unsigned len);
    @(negedge clk);
    bus.m_awvalid = 1'b1;
    bus.m_awid = id;
    bus.m_awaddr = addr;
    bus.m_awlen = 8'(len);
    bus.m_awsize = 3'd5;
    bus.m_awburst = 2'b01;
    do begin
      #(SampleDelay + 1);
      if (bus.m_awready) break;
      @(negedge clk);
    end while (1);
    @(negedge clk);
    bus.m_awvalid = 1'b0;
  endtask

  task automatic send_beats(int unsigned flow, int unsigned beats, bit [31:0] salt);
    for (int unsigned k = 0; k < beats; k++) begin
      bus.m_wvalid = 1'b1;
      bus.m_wdata = {salt, 96'(k), 32'd1, 32'd0, 32'd0, 8'h01, 8'd1, 16'(flow)};
      bus.m_wstrb = '1;
      bus.m_wlast = k == beats - 1;
      do begin
        #(SampleDelay + 1);
        if (bus.m_wready) break;
        @(negedge clk);
      end while (1);
      @(negedge clk);
    end
    bus.m_wvalid = 1'b0;
  endtask

  task automatic write_back(int unsigned flow, bit [31:0] salt, int unsigned len = 15);
    handshake_aw(4'd0, SpillBase + 64'(SpillRecordBytes) * flow, len);
    send_beats(flow, len + 1, salt);
  endtask

  task automatic read(int unsigned flow, int unsigned len = 15, longint unsigned offset = 0);
    @(negedge clk);
    bus.m_arvalid = 1'b1;
    bus.m_arid = 4'(flow % 16);
    bus.m_araddr = SpillBase + 64'(SpillRecordBytes) * flow + offset;
    bus.m_arlen = 8'(len);
    bus.m_arsize = 3'd5;
    bus.m_arburst = 2'b01;
    do begin
      #(SampleDelay + 1);
      if (bus.m_arready) break;
      @(negedge clk);
    end while (1);
    @(negedge clk);
    bus.m_arvalid = 1'b0;
  endtask

  task automatic settle();
    repeat (600) @(negedge clk);
  endtask

  function automatic void make_live(int unsigned flow);
    atr_spill_id e;
    e = spill.get(flow);
    e.state = IdLive;
    e.on_chip = 1'b1;
  endfunction

  // SCENARIOS
  initial begin
    longint unsigned v, e;
    bus.rst_n = 1'b0;
    idle();
    law = new(16, 8, 12, 1'b1, 1'b1, 1'b1);
    spill = new(law);
    spill.base = SpillBase;
    spill.retry_limit = 1;
    host = new(bus, spill);
    host.set_spill_region(SpillBase, 64'(SpillRecordBytes) << 16);
    host.quiet = 1'b1;
    host.read_latency_max = 40;
    fork
      host.run();
    join_none
    repeat (3) @(negedge clk);
    bus.rst_n = 1'b1;

    // a good write-back and its fetch
    make_live(7);
    write_back(7, 32'hA);
    settle();
    read(7);
    settle();
    check(host.violations == 0 && spill.errors.size() == 0,
          $sformatf("write-back then fetch: %0d violations, %0d model errors", host.violations,
                    spill.errors.size()));
    check(spill.get(7).on_chip && host.last_r_cycle.exists(7), "fetch of ID 7 installed");
    check(host.mem[(SpillBase + 64'(SpillRecordBytes) * 7) >> 5][255:224] == 32'hA,
          "memory holds the written record");

    // a read before the write-back's response
    make_live(8);
    host.hold_writes_until = cycle + 300;
    write_back(8, 32'hB);
    v = host.violations;
    e = spill.errors.size();
    read(8);
    settle();
    check(host.violations > v, "read before the write-back's response caught by the host");
    check(spill.errors.size() > e, "read before the write-back's response caught by the model");

    // a read burst of the wrong shape, and one off a record boundary
    v = host.violations;
    read(7, 7);
    settle();
    check(host.violations > v, "read burst of 8 beats caught");
    v = host.violations;
    read(7, 15, 64);
    settle();
    check(host.violations > v, "read off a record boundary caught");

    // a retry that writes another record
    make_live(9);
    host.fail_writes[9] = 1;
    write_back(9, 32'hC);
    settle();
    v = host.violations;
    write_back(9, 32'hD);
    settle();
    check(host.violations > v, "retry with other data caught");

    // a read of an absent ID, and of a live ID never written back
    e = spill.errors.size();
    read(20);
    settle();
    check(spill.errors.size() > e, "read of an absent ID caught");
    make_live(21);
    e = spill.errors.size();
    read(21);
    settle();
    check(spill.errors.size() > e, "read of an ID never written back caught");

    // a failed write-back leaves memory as it was, and the last failure fails the ID
    make_live(10);
    write_back(10, 32'h1);
    settle();
    host.fail_writes[10] = 2;
    write_back(10, 32'h2);
    settle();
    write_back(10, 32'h2);
    settle();
    repeat (2) @(negedge clk);
    check(host.mem[(SpillBase + 64'(SpillRecordBytes) * 10) >> 5][255:224] == 32'h1,
          "memory keeps the last good record after failed write-backs");
    check(host.failures.size() == 1 && host.failures[0] == 10 && host.failure_write[0],
          "write-back failure of ID 10 reported");

    // ID states and command rules of the model, worked from the specification
    model_rules();
    report();
  end

  function automatic cmd_t command_of(cmd_op_e op, int unsigned flow, int unsigned gen);
    cmd_t c;
    c = '0;
    c.op = op;
    c.flow = 16'(flow);
    c.gen = 8'(gen);
    c.npaths = 4'd1;
    return c;
  endfunction

  function automatic fb_desc_t cnp_of(int unsigned flow, int unsigned gen, int unsigned seq);
    fb_desc_t d;
    d = '0;
    d.kind = FbCnp;
    d.flow = 16'(flow);
    d.gen = 8'(gen);
    d.seq = 16'(seq);
    return d;
  endfunction

  task automatic model_rules();
    cmd_result_t r;
    fb_result_t f;
    fb_desc_t d;
    db_desc_t b;
    longint unsigned accepted;
    law.active[0] = '0;
    law.active[0].valid = 1'b1;
    law.active[0].wnd_init = 24'd4096;
    law.active[0].wnd_ceil = 24'd65535;
    law.active[0].init_rtt_ns = 24'd1000;
    law.active[0].rate_min = 32'h0003_3333;
    law.active[0].rate_max = 32'h6400_0000;

    r = spill.command(command_of(CmdCreate, 30, 4), 0, 10);
    check(r.cpl.status == CplOk && spill.state_of(30) == IdLive, "create of an absent ID");
    spill.created_on_chip(30);
    r = spill.command(command_of(CmdCreate, 30, 5), 20, 30);
    check(r.cpl.status == CplExists, "create of a live ID is EXISTS");

    // an event parked off chip and dropped by a failure
    spill.get(30).on_chip = 1'b0;
    spill.get(30).written = 1'b1;
    accepted = law.counter[CntEvents];
    f = spill.feedback(cnp_of(30, 4, 1), 1000);
    check(f.accepted && law.counter[CntEvents] == accepted + 1, "event of an off-chip flow accepted");
    check(spill.host_failure(30, 1'b0) == 1, "failure drops one parked event");
    check(law.counter[CntEvents] == accepted && spill.counter_value(CntParkedDropped) == 1 &&
          spill.counter_value(CntFlowsFailed) == 1, "dropped event taken back and counted");
    check(spill.spill_error == 32'h8000_001E && law.irq_status[4], "SPILL_ERROR and IRQ_STATUS[4]");

    // a failed ID: cause 11 after the stateless checks, doorbells in COUNTER[18]
    f = spill.feedback(cnp_of(30, 4, 2), 1000);
    check(!f.accepted && f.cause == RejSpillFailed, "event of a failed ID is cause 11");
    d = cnp_of(30, 4, 3);
    d.kind = 3'd0;
    f = spill.feedback(d, 1000);
    check(f.cause == RejKind, "a bad kind of a failed ID is cause 1");
    b = '0;
    b.flow = 16'd30;
    b.gen = 8'd4;
    b.count = 32'd4096;
    check(spill.doorbell(b) == 32'(CntDoorbellGen), "doorbell of a failed ID in COUNTER[18]");
    r = spill.command(command_of(CmdCreate, 30, 6), 1100, 1200);
    check(r.cpl.status == CplExists, "create of a failed ID is EXISTS");
    r = spill.command(command_of(CmdModify, 30, 4), 1300, 1400);
    check(r.cpl.status == CplNoFlow && spill.state_of(30) == IdFailed, "modify of a failed ID");
    r = spill.command(command_of(CmdDestroy, 30, 3), 1500, 1600);
    check(r.cpl.status == CplOk && spill.state_of(30) == IdAbsent,
          "destroy of a failed ID with another generation");
    r = spill.command(command_of(CmdDestroy, 30, 3), 1700, 1800);
    check(r.cpl.status == CplNoFlow, "second destroy of the ID");
    f = spill.feedback(cnp_of(30, 4, 4), 2000);
    check(!f.accepted && f.cause == RejNoFlow, "event of a destroyed ID is cause 5");
  endtask

  initial begin
    #2_000_000;
    watchdog_expired("tb_spill_selftest", 200_000);
  end

endmodule
