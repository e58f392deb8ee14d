// The spill host memory and model against a scripted master, without the engine.
module tb_spill_selftest;

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;
  import atr_top_tb_pkg::*;
  import atr_spill_model_pkg::*;
  import atr_spill_host_pkg::*;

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
  atr_spill_host host;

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
    report();
  end

  initial begin
    #2_000_000;
    watchdog_expired("tb_spill_selftest", 200_000);
  end

endmodule
