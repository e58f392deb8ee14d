// Telemetry histograms, flow selection and trace sampling against a model of the specification.
module tb_atr_tel;
  timeunit 1ns; timeprecision 100ps;

  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam logic [15:0] ATelMatch = 16'h03C0;
  localparam logic [15:0] ATelMask = 16'h03C4;
  localparam logic [15:0] ATelSample = 16'h03C8;
  localparam logic [15:0] ATelHistSel = 16'h03CC;
  localparam logic [15:0] ATelHistData = 16'h03D0;
  localparam logic [15:0] ATelClear = 16'h03D4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tap_valid = 1'b0;
  tel_tap_t tap = '0;
  logic reg_write = 1'b0;
  logic [15:0] reg_write_addr = '0;
  logic [31:0] reg_wdata = '0;
  logic reg_write_hit;
  logic [15:0] reg_read_addr = '0;
  logic reg_read_hit;
  logic [31:0] reg_rdata;
  logic trace_valid;
  logic trace_ready = 1'b0;
  note_t trace;
  logic trace_drop;

  always #5 clk = ~clk;

  atr_tel u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tap_valid_i     (tap_valid),
      .tap_i           (tap),
      .reg_write_i     (reg_write),
      .reg_write_addr_i(reg_write_addr),
      .reg_wdata_i     (reg_wdata),
      .reg_write_hit_o (reg_write_hit),
      .reg_read_addr_i (reg_read_addr),
      .reg_read_hit_o  (reg_read_hit),
      .reg_rdata_o     (reg_rdata),
      .trace_valid_o   (trace_valid),
      .trace_ready_i   (trace_ready),
      .trace_o         (trace),
      .trace_drop_o    (trace_drop)
  );

  // MODEL
  int unsigned match = 0;
  int unsigned mask = 0;
  int unsigned sample = 0;
  int unsigned count = 0;
  int unsigned rtt_hist[8][16];
  int unsigned ecn_hist[8][16];
  tel_tap_t expected[$];
  int unsigned traces = 0;
  int unsigned drops = 0;
  int unsigned tap_pct = 70;
  int unsigned ready_pct = 80;
  bit taps_on = 1'b0;

  function automatic int unsigned rtt_bin(logic [RttWidth-1:0] s);
    int msb;
    msb = -1;
    for (int b = 0; b < RttWidth; b++) begin
      if (s[b]) msb = b;
    end
    if (msb - 6 < 0) return 0;
    return (msb - 6 > 15) ? 15 : msb - 6;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // trace records and drops, in the order of the samples
      if (trace_drop) begin
        check(expected.size() > 0, "drop of a sampled event");
        if (expected.size() > 0) void'(expected.pop_back());
        drops++;
      end
      if (trace_valid && trace_ready) begin
        tel_tap_t e;
        check(expected.size() > 0, "trace record of a sampled event");
        if (expected.size() > 0) begin
          e = expected.pop_front();
          check(trace.kind == RecTrace && trace.flow == e.flow && trace.gen == e.gen &&
                trace.path == e.path && trace.word4 == e.pos && trace.word5 == 32'(e.srtt) &&
                trace.word6 == 32'(e.cwnd) && trace.word7 == e.rate, $sformatf(
                "trace record of flow %h pos %h", e.flow, e.pos));
        end
        traces++;
      end

      if (tap_valid) begin
        if ((tap.flow & mask[15:0]) == match[15:0]) begin
          if (tap.rtt_valid) begin
            rtt_hist[tap.path][rtt_bin(tap.rtt)]++;
          end
          ecn_hist[tap.path][tap.alpha[15:12]]++;
        end
        if (sample != 0) begin
          count++;
          if (count == sample) begin
            count = 0;
            expected.push_back(tap);
          end
        end
      end
    end

    if (taps_on && $urandom_range(1, 100) <= tap_pct) begin
      tel_tap_t t;
      t.flow = 16'($urandom_range(0, 15)) | (16'($urandom_range(0, 1)) << 8);
      t.gen = 8'($urandom);
      t.path = 3'($urandom);
      t.rtt_valid = 1'($urandom);
      case ($urandom_range(0, 3))
        0: t.rtt = 24'($urandom_range(0, 200));
        1: t.rtt = '1;
        default: t.rtt = 24'($urandom) >> $urandom_range(0, 23);
      endcase
      t.alpha = 16'($urandom);
      t.pos = $urandom;
      t.srtt = 28'($urandom);
      t.cwnd = 24'($urandom);
      t.rate = $urandom;
      tap_valid <= 1'b1;
      tap <= t;
    end else begin
      tap_valid <= 1'b0;
    end
    trace_ready <= $urandom_range(1, 100) <= ready_pct;
  end

  // REGISTER ACCESS
  task automatic write_reg(logic [15:0] addr, logic [31:0] data);
    reg_write_addr <= addr;
    reg_wdata <= data;
    reg_write <= 1'b1;
    @(posedge clk);
    check(reg_write_hit, $sformatf("write hit at %h", addr));
    reg_write <= 1'b0;
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    reg_read_addr <= addr;
    @(posedge clk);
    #1;
    check(reg_read_hit, $sformatf("read hit at %h", addr));
    data = reg_rdata;
  endtask

  // The taps stop for a few cycles around a setting change, so the model and the unit agree
  // on which events the change covers.
  task automatic quiet(int unsigned cycles);
    taps_on = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_selection(int unsigned new_match, int unsigned new_mask,
                               int unsigned new_sample);
    quiet(4);
    write_reg(ATelMatch, new_match);
    write_reg(ATelMask, new_mask);
    write_reg(ATelSample, new_sample);
    match = new_match & 32'hFFFF;
    mask = new_mask & 32'hFFFF;
    sample = new_sample;
    count = 0;
    taps_on = 1'b1;
  endtask

  task automatic check_histograms(string phase);
    logic [31:0] data;
    int unsigned mismatches;
    int unsigned nonzero;
    quiet(4);
    mismatches = 0;
    nonzero = 0;
    for (int p = 0; p < 8; p++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int b = 0; b < 16; b++) begin
          write_reg(ATelHistSel, (p << 5) | (kind << 4) | b);
          read_reg(ATelHistData, data);
          if (data != (kind ? ecn_hist[p][b] : rtt_hist[p][b])) begin
            mismatches++;
            check(1'b0, $sformatf("%s: %s bin %0d of path %0d reads %0d, expected %0d", phase,
                                  kind ? "ECN" : "RTT", b, p, data,
                                  kind ? ecn_hist[p][b] : rtt_hist[p][b]));
          end
          nonzero += (data != 0);
        end
      end
    end
    check(mismatches == 0, $sformatf("%s: histograms", phase));
    check(nonzero > 20, $sformatf("%s: %0d bins in use", phase, nonzero));
    taps_on = 1'b1;
  endtask

  task automatic clear_histograms();
    quiet(4);
    write_reg(ATelClear, 32'd1);
    for (int p = 0; p < 8; p++) begin
      for (int b = 0; b < 16; b++) begin
        rtt_hist[p][b] = 0;
        ecn_hist[p][b] = 0;
      end
    end
    taps_on = 1'b1;
  endtask

  initial begin
    logic [31:0] data;
    for (int p = 0; p < 8; p++) begin
      for (int b = 0; b < 16; b++) begin
        rtt_hist[p][b] = 0;
        ecn_hist[p][b] = 0;
      end
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // reset values, masks and the unmapped neighbours
    read_reg(ATelMatch, data);
    check(data == 0, "TEL_MATCH reset");
    read_reg(ATelSample, data);
    check(data == 0, "TEL_SAMPLE reset");
    write_reg(ATelMatch, 32'hFFFF_FFFF);
    read_reg(ATelMatch, data);
    check(data == 32'h0000_FFFF, "TEL_MATCH bits");
    write_reg(ATelHistSel, 32'hFFFF_FFFF);
    read_reg(ATelHistSel, data);
    check(data == 32'h0000_00FF, "TEL_HIST_SEL bits");
    write_reg(ATelHistSel, 32'h0000_005A);
    read_reg(ATelHistSel, data);
    check(data == 32'h0000_005A, "TEL_HIST_SEL holds a mixed pattern");
    read_reg(ATelClear, data);
    check(data == 0, "TEL_CLEAR reads 0");
    reg_read_addr <= 16'h03D8;
    reg_write_addr <= 16'h03D0;
    @(posedge clk);
    #1;
    check(!reg_read_hit && !reg_write_hit, "TEL_HIST_DATA read-only, 0x03D8 unmapped");

    // every flow, no sampling
    set_selection(0, 0, 0);
    repeat (8000) @(posedge clk);
    check_histograms("all flows");

    // a selected flow set with sampling and a slow consumer
    clear_histograms();
    set_selection(16'h0105, 16'h010F, 7);
    ready_pct = 20;
    repeat (15000) @(posedge clk);
    check_histograms("selected flows");

    // sampling every event, so the waiting record drops samples
    set_selection(16'h0003, 16'h0003, 1);
    ready_pct = 50;
    repeat (15000) @(posedge clk);
    check(drops > 100, $sformatf("%0d samples dropped", drops));
    check_histograms("every event sampled");

    // a mask bit outside the match selects nothing
    clear_histograms();
    set_selection(16'h1000, 16'h000F, 0);
    repeat (3000) @(posedge clk);
    check_histograms_zero();

    quiet(10);
    ready_pct = 100;
    repeat (10) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d sampled events never sent", expected.size()));
    check(traces > 1000, $sformatf("%0d trace records", traces));
    report();
  end

  task automatic check_histograms_zero();
    logic [31:0] data;
    quiet(4);
    for (int p = 0; p < 8; p++) begin
      write_reg(ATelHistSel, (p << 5) | $urandom_range(0, 31));
      read_reg(ATelHistData, data);
      check(data == 0, "no flow selected");
    end
    taps_on = 1'b1;
  endtask

  initial begin
    repeat (Cycles * 4) @(posedge clk);
    watchdog_expired("tb_atr_tel", Cycles * 4);
  end

endmodule
