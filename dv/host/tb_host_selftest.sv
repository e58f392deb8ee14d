// Self-test of the host memory model and the ring model with a scripted master in place of the engine.
module tb_host_selftest;
  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;
  import atr_top_tb_pkg::*;
  import atr_host_tb_pkg::*;

  localparam longint unsigned RingBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned IndexAddr = 64'h0000_0040_1000_0008;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  atr_top_if bus (.clk(clk));
  longint unsigned cycle = 0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    bus.cycle <= cycle + 1;
    bus.time_ns <= 64'd1000 + cycle + 1;
  end

  atr_host_memory host;
  atr_ring_model ring;

  // SCRIPTED MASTER
  task automatic write_burst(longint unsigned addr, bit [255:0] data, bit [31:0] strb,
                             bit wait_response, output bit [1:0] resp);
    @(negedge clk);
    bus.m_awvalid = 1'b1;
    bus.m_awid = 4'd1;
    bus.m_awaddr = addr;
    bus.m_awlen = 8'd0;
    bus.m_awsize = 3'd5;
    bus.m_awburst = 2'b01;
    do begin
      #(SampleDelay + 1);
      if (bus.m_awready) break;
      @(negedge clk);
    end while (1);
    @(negedge clk);
    bus.m_awvalid = 1'b0;
    bus.m_wvalid = 1'b1;
    bus.m_wdata = data;
    bus.m_wstrb = strb;
    bus.m_wlast = 1'b1;
    do begin
      #(SampleDelay + 1);
      if (bus.m_wready) break;
      @(negedge clk);
    end while (1);
    @(negedge clk);
    bus.m_wvalid = 1'b0;
    resp = 2'b00;
    if (!wait_response) return;
    bus.m_bready = 1'b1;
    do begin
      #(SampleDelay + 1);
      if (bus.m_bvalid) break;
      @(negedge clk);
    end while (1);
    resp = bus.m_bresp;
    @(negedge clk);
  endtask

  // Offers one burst, its data with the address or only once the address is taken, and
  // returns whether both went through within max_cycles. On a time-out the valids drop.
  task automatic write_split(longint unsigned addr, int unsigned beats, bit data_first,
                             bit [255:0] data, int unsigned max_cycles, output bit done);
    int unsigned sent, waited;
    bit aw_done;
    @(negedge clk);
    bus.m_awvalid = 1'b1;
    bus.m_awid = 4'd1;
    bus.m_awaddr = addr;
    bus.m_awlen = 8'(beats - 1);
    bus.m_awsize = 3'd5;
    bus.m_awburst = 2'b01;
    bus.m_wvalid = data_first;
    bus.m_wdata = data;
    bus.m_wstrb = '1;
    bus.m_wlast = beats == 1;
    sent = 0;
    waited = 0;
    aw_done = 1'b0;
    while ((!aw_done || sent < beats) && waited < max_cycles) begin
      #(SampleDelay + 1);
      if (bus.m_awvalid && bus.m_awready) aw_done = 1'b1;
      if (bus.m_wvalid && bus.m_wready) sent++;
      @(negedge clk);
      waited++;
      bus.m_awvalid = !aw_done;
      bus.m_wvalid = sent < beats && (data_first || aw_done);
      bus.m_wdata = data + 256'(sent);
      bus.m_wlast = sent == beats - 1;
    end
    done = aw_done && sent == beats;
    bus.m_awvalid = 1'b0;
    bus.m_wvalid = 1'b0;
  endtask

  function automatic bit [255:0] trace_record(int unsigned flow, longint unsigned t,
                                              int unsigned pos);
    bit [255:0] r;
    r = '0;
    r[7:0] = 8'd5;
    r[31:16] = 16'(flow);
    r[39:32] = 8'd2;
    r[127:64] = t;
    r[159:128] = pos;
    return r;
  endfunction

  function automatic trace_event_t trace_event(longint unsigned t, int unsigned pos);
    trace_event_t e;
    e.gen = 8'd2;
    e.path = 3'd0;
    e.t_ns = t;
    e.index = pos;
    e.spell = 0;
    e.choices = 3'b001;
    e.payload = '{pos, 0, 0, 0};
    e.payload_mask = '{32'hFFFF_FFFF, 32'h0FFF_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFFF};
    return e;
  endfunction

  initial begin
    bit [1:0] resp;
    longint unsigned v;
    bus.rst_n = 1'b1;
    bus.m_awvalid = 1'b0;
    bus.m_wvalid = 1'b0;
    bus.m_bready = 1'b0;
    bus.m_arvalid = 1'b0;
    host = new(bus);
    ring = new();
    host.regions.push_back('{base: RingBase, size: 16 * RecordBytes});
    host.regions.push_back('{base: IndexAddr & ~64'h1F, size: RecordBytes});
    host.ring_base = RingBase;
    host.ring_bytes = 16 * RecordBytes;
    host.index_addr = IndexAddr;
    host.quiet = 1'b1;
    fork
      host.run();
    join_none
    repeat (3) @(negedge clk);

    // records, their responses, then the index: no violation
    for (int i = 0; i < 3; i++) begin
      write_burst(RingBase + 32 * i, trace_record(7, 100 + i, i), '1, 1'b1, resp);
      check(resp == 2'b00, "self-test: record OKAY");
    end
    write_burst(IndexAddr & ~64'h1F, {8{32'd3}}, 32'hF << 8, 1'b1, resp);
    check(host.violations == 0, $sformatf("self-test: ordered batch gave %0d violations",
                                          host.violations));
    check(host.read_word(IndexAddr) == 3 && host.index_b_cycles.size() == 1,
          "self-test: index value and response seen");

    // index issued before the record's response: caught
    write_burst(RingBase + 32 * 3, trace_record(7, 103, 3), '1, 1'b0, resp);
    v = host.violations;
    write_burst(IndexAddr & ~64'h1F, {8{32'd4}}, 32'hF << 8, 1'b0, resp);
    check(host.violations > v, "self-test: index before a record response caught");
    bus.m_bready = 1'b1;
    repeat (100) @(negedge clk);
    bus.m_bready = 1'b0;

    // injected error, then an index write after it: caught
    host.fail_records = 1;
    write_burst(RingBase + 32 * 4, trace_record(7, 104, 4), '1, 1'b1, resp);
    check(resp == 2'b10, $sformatf("self-test: injected SLVERR seen as %0d", resp));
    v = host.violations;
    write_burst(IndexAddr & ~64'h1F, {8{32'd5}}, 32'hF << 8, 1'b1, resp);
    check(host.violations > v, "self-test: index after a failed record caught");

    // outside every region: caught
    v = host.violations;
    write_burst(RingBase + 32 * 16, '0, '1, 1'b1, resp);
    check(host.violations > v, "self-test: write outside the regions caught");

    // data taken ahead of its address lands at that address
    host.mode = HostWFirst;
    host.beats_ahead = 0;
    v = host.violations;
    for (int i = 5; i < 9; i++) begin
      bit done;
      write_split(RingBase + 32 * i, 1, 1'b1, 256'(i) << 100, 200, done);
      check(done && host.mem[(RingBase>>5)+i] == 256'(i) << 100,
            $sformatf("self-test: record %0d written with its data ahead", i));
    end
    check(host.violations == v && host.beats_ahead > 0,
          $sformatf("self-test: %0d beats ahead of their address, %0d violations",
                    host.beats_ahead, host.violations - v));

    // awready waiting for wvalid: a master holding its data for awready is caught, one that
    // offers it goes through
    host.mode = HostAwAfterW;
    begin
      bit done;
      v = host.violations;
      write_split(RingBase + 32 * 9, 1, 1'b0, '1, StuckCycles + 20, done);
      check(!done && host.violations > v, "self-test: data held for awready caught");
      repeat (2) @(negedge clk);
      v = host.violations;
      write_split(RingBase + 32 * 10, 1, 1'b1, 256'hABCD, 200, done);
      check(done && host.violations == v && host.mem[(RingBase>>5)+10] == 256'hABCD,
            $sformatf("self-test: data offered with its address taken once wvalid is seen (%0d, %0d violations)",
                      done, host.violations - v));
    end

    // an address changed before awready: caught
    host.mode = HostPlain;
    host.ready_percent = 0;
    v = host.violations;
    @(negedge clk);
    bus.m_awvalid = 1'b1;
    bus.m_awaddr = RingBase + 32 * 11;
    repeat (3) @(negedge clk);
    bus.m_awaddr = RingBase + 32 * 12;
    repeat (2) @(negedge clk);
    bus.m_awvalid = 1'b0;
    repeat (2) @(negedge clk);
    check(host.violations > v, "self-test: address changed before awready caught");
    host.ready_percent = 70;

    // a burst across 4 KB: caught
    host.regions.push_back('{base: RingBase + 4096 - 64, size: 128});
    begin
      bit done;
      v = host.violations;
      write_split(RingBase + 4096 - 32, 2, 1'b0, '0, 200, done);
      check(done && host.violations > v, "self-test: burst across 4 KB caught");
    end

    // data offered with no address: caught
    host.mode = HostWFirst;
    v = host.violations;
    @(negedge clk);
    bus.m_wvalid = 1'b1;
    bus.m_wlast = 1'b1;
    do begin
      #(SampleDelay + 1);
      if (bus.m_wready) break;
      @(negedge clk);
    end while (1);
    @(negedge clk);
    bus.m_wvalid = 1'b0;
    repeat (2) @(negedge clk);
    check(host.violations > v, "self-test: data with no address offered caught");

    // ring model: samples skipped, an event sampled twice or early, a late write, shared times
    ring.quiet = 1'b1;
    for (int i = 0; i < 4; i++) ring.add_event(9, trace_event(200 + 20 * i, i));
    ring.take(trace_record(9, 201, 0), 1000);
    ring.take(trace_record(9, 245, 2), 1000);
    check(ring.mismatches == 0 && ring.traces == 2,
          $sformatf("self-test: ring model %0d mismatches on good records", ring.mismatches));
    ring.take(trace_record(9, 250, 1), 1000);
    check(ring.mismatches == 1, "self-test: trace record of a retired event caught");
    ring.take(trace_record(9, 255, 3), 1000);
    check(ring.mismatches == 2, "self-test: trace record before its event caught");
    ring.take(trace_record(9, 300, 3), 290);
    check(ring.mismatches == 3, "self-test: record time after its write caught");
    ring.add_event(11, trace_event(400, 5));
    ring.add_event(11, trace_event(401, 6));
    ring.take(trace_record(11, 410, 5), 1000);
    ring.take({trace_record(11, 410, 0)} & ~256'hFF | 256'h1, 1000);
    check(ring.mismatches == 4, "self-test: notification in the cycle of a trace record caught");
    ring.take(trace_record(11, 405, 6), 1000);
    check(ring.mismatches == 5, "self-test: falling record time caught");

    // sampling choices: a spell left open by a close write takes the choice its records fit
    ring.open_spell(1);
    ring.open_spell(2);
    ring.spell_allowed[2] = 3'b001;
    begin
      trace_event_t e;
      e = trace_event(500, 7);
      e.spell = 1;
      e.choices = 3'b010;
      ring.add_event(12, e);
      e = trace_event(510, 8);
      e.spell = 1;
      e.choices = 3'b011;
      ring.add_event(12, e);
      e = trace_event(520, 9);
      e.spell = 2;
      e.choices = 3'b110;
      ring.add_event(12, e);
    end
    ring.take(trace_record(12, 505, 7), 1000);
    check(ring.mismatches == 5 && ring.choices_left(1) == 3'b010,
          "self-test: a record of the carried count narrows its spell");
    ring.take(trace_record(12, 525, 9), 1000);
    check(ring.mismatches == 6, "self-test: a record of a choice its spell does not allow caught");
    begin
      longint unsigned low, high;
      ring.samples_due(low, high);
      check(low == 8 && high == 8 && ring.mismatches == 6,
            $sformatf("self-test: samples due %0d to %0d", low, high));
    end
    report();
  end

  initial begin
    wait (cycle >= 100000);
    watchdog_expired("tb_host_selftest", 100000);
  end

endmodule
