// Telemetry histograms, flow selection and trace sampling against a model of the specification.
module tb_atr_tel;
  timeunit 1ns; timeprecision 100ps;

  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned Cycles = 400000;
  localparam logic [15:0] ATelMatch = 16'h03C0;
  localparam logic [15:0] ATelMask = 16'h03C4;
  localparam logic [15:0] ATelSample = 16'h03C8;
  localparam logic [15:0] ATelHistSel = 16'h03CC;
  localparam logic [15:0] ATelHistData = 16'h03D0;
  localparam logic [15:0] ATelClear = 16'h03D4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic beat = 1'b0;
  logic lane_event = 1'b0;
  logic tap_valid = 1'b0;
  tel_tap_t tap = '0;
  logic ring_drop = 1'b0;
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
      .beat_i          (beat),
      .event_i         (lane_event),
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
      .ring_drop_i     (ring_drop),
      .trace_drop_o    (trace_drop)
  );

  // MODEL
  int unsigned match = 0;
  int unsigned mask = 0;
  int unsigned settings[$] = '{0};  // TEL_SAMPLE after reset and after each write
  int unsigned current_setting = 0;  // latest setting whose first event has left the lane
  int unsigned spell_of[int unsigned];  // setting to the count it runs under, from its switch
  int unsigned spell_value[$] = '{0, 0};  // count 0 stands for none before the first switch
  int unsigned spell_count[$] = '{0, 0};
  int unsigned current_spell = 1;
  int unsigned previous_spell = 0;
  int unsigned counted_previous = 0;  // accepted events counted under the value before
  int unsigned merged = 0;  // settings whose events joined the count before them
  int unsigned rtt_hist[8][16];
  int unsigned ecn_hist[8][16];
  tel_tap_t expected[$];
  int unsigned traces = 0;
  int unsigned drops = 0;  // samples never sent
  int unsigned ring_drops = 0;
  int unsigned drop_counts = 0;
  int unsigned tap_pct = 70;
  int unsigned ready_pct = 80;
  int unsigned ring_drop_pct = 0;
  int unsigned accept_pct = 80;
  int unsigned leave_pct = 90;
  int unsigned hot_pct = 0;  // taps on one RTT and one ECN cell of one path
  int unsigned hot_path = 0;
  int unsigned hot_rtt_bin = 0;
  int unsigned hot_ecn_bin = 0;
  longint unsigned ring_drop_at[$];  // the ring drops a record it took two cycles later
  bit taps_on = 1'b0;

  // EVENT LANE
  // Beats enter a lane that keeps their order and lets each one out 4 to 40 cycles later,
  // accepted (a tap) or rejected. Each event keeps the setting in force at its beat. A few
  // beats are parked as on a spill miss: they leave 100 to 3,000 cycles later, after every
  // unparked event of an earlier beat and in any order among themselves.
  typedef struct {
    tel_tap_t    tap;
    bit          accepted;
    int unsigned setting;
    longint unsigned leave;
  } lane_entry_t;
  lane_entry_t lane[$];
  lane_entry_t parked[$];
  int leaving_parked = -1;  // the parked entry presented on the tap, or -1
  longint unsigned now = 0;
  int unsigned park_pct = 0;
  logic [OrderWidth-1:0] next_order = '0;
  int unsigned parked_taps = 0;

  // The spill unit's replays go ahead of new events. A parked beat never overtakes an
  // unparked one that transferred before it.
  function automatic int parked_ready();
    for (int i = 0; i < parked.size(); i++) begin
      if (parked[i].leave <= now &&
          (lane.size() == 0 || $signed(lane[0].tap.order - parked[i].tap.order) > 0)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // An event leaving the lane. The first one whose beat follows the latest write starts that
  // write's count; settings written between it and the count before were never in force and
  // their events join the count before. An accepted event whose beat precedes the setting in
  // force is counted under the value before it.
  function automatic void decide(lane_entry_t l);
    int unsigned latest;
    int unsigned spell;
    latest = settings.size() - 1;
    if (latest != current_setting && l.setting == latest) begin
      for (int unsigned k = current_setting + 1; k < latest; k++) begin
        spell_of[k] = current_spell;
        merged++;
      end
      previous_spell = current_spell;
      spell_value.push_back(settings[latest]);
      spell_count.push_back(0);
      current_spell = spell_value.size() - 1;
      spell_of[latest] = current_spell;
      current_setting = latest;
    end
    if (!l.accepted) return;
    if (l.setting > current_setting || spell_of[l.setting] == current_spell) begin
      spell = current_spell;
    end else begin
      spell = previous_spell;
      counted_previous++;
    end
    if (spell_value[spell] != 0) begin
      spell_count[spell]++;
      if (spell_count[spell] == spell_value[spell]) begin
        spell_count[spell] = 0;
        expected.push_back(l.tap);
      end
    end
  endfunction

  // HISTOGRAM HISTORY
  // Counts of selected taps by cycle, for the clear and for reads under traffic. A clear drops
  // or keeps each tap of the three cycles before it, so those set an upper bound.
  typedef struct {
    longint unsigned at;
    bit              rtt_valid;
    int unsigned     path;
    int unsigned     rtt_bin;
    int unsigned     ecn_bin;
  } tap_record_t;
  localparam int unsigned ClearWindow = 3;
  tap_record_t recent_taps[$];
  int unsigned rtt_extra[8][16];
  int unsigned ecn_extra[8][16];
  int unsigned clears_under_traffic = 0;
  int unsigned taps_in_clear_window = 0;
  int unsigned same_cell_pairs = 0;  // taps of one ECN cell in consecutive cycles
  bit last_tap_selected = 1'b0;
  int unsigned last_ecn_cell = 0;
  int unsigned hot_rtt_count[longint unsigned];  // by cycle, the last 64 cycles
  int unsigned hot_ecn_count[longint unsigned];

  function automatic int unsigned rtt_bin(logic [RttWidth-1:0] s);
    int msb;
    msb = -1;
    for (int b = 0; b < RttWidth; b++) begin
      if (s[b]) msb = b;
    end
    if (msb - 6 < 0) return 0;
    return (msb - 6 > 15) ? 15 : msb - 6;
  endfunction

  function automatic tel_tap_t random_tap();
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
    if ($urandom_range(1, 100) <= hot_pct) begin
      t.path = 3'(hot_path);
      t.rtt_valid = 1'b1;
      t.rtt = (hot_rtt_bin == 0) ? 24'($urandom_range(0, 127)) : 24'(1) << (hot_rtt_bin + 6);
      t.alpha[15:12] = 4'(hot_ecn_bin);
    end
    t.pos = $urandom;
    t.srtt = 28'($urandom);
    t.cwnd = 24'($urandom);
    t.rate = $urandom;
    return t;
  endfunction

  always @(posedge clk) begin
    now++;
    if (rst_n) begin
      // a clear covers the taps of its own cycle
      if (reg_write && reg_write_addr == ATelClear) begin
        for (int p = 0; p < 8; p++) begin
          for (int b = 0; b < 16; b++) begin
            rtt_hist[p][b] = 0;
            ecn_hist[p][b] = 0;
            rtt_extra[p][b] = 0;
            ecn_extra[p][b] = 0;
          end
        end
        foreach (recent_taps[i]) begin
          if (recent_taps[i].at + ClearWindow >= now) begin
            if (recent_taps[i].rtt_valid) begin
              rtt_extra[recent_taps[i].path][recent_taps[i].rtt_bin]++;
            end
            ecn_extra[recent_taps[i].path][recent_taps[i].ecn_bin]++;
            taps_in_clear_window++;
          end
        end
        if (recent_taps.size() > 0 && recent_taps[$].at + ClearWindow >= now) begin
          clears_under_traffic++;
        end
      end

      // trace records in the order of the samples; a sample skipped here was dropped
      if (trace_valid && trace_ready) begin
        tel_tap_t e;
        bit found;
        found = 1'b0;
        while (expected.size() > 0 && !found) begin
          e = expected.pop_front();
          found = trace.flow == e.flow && trace.gen == e.gen && trace.path == e.path &&
              trace.word4 == e.pos && trace.word5 == 32'(e.srtt) &&
              trace.word6 == 32'(e.cwnd) && trace.word7 == e.rate;
          if (!found) drops++;
        end
        check(found && trace.kind == RecTrace, $sformatf("trace record of flow %h pos %h",
                                                         trace.flow, trace.word4));
        traces++;
        if ($urandom_range(1, 100) <= ring_drop_pct) ring_drop_at.push_back(now + 2);
      end
      if (trace_drop) drop_counts++;
      if (ring_drop) ring_drops++;

      if (lane_event) begin
        lane_entry_t l;
        if (leaving_parked >= 0) begin
          l = parked[leaving_parked];
          parked.delete(leaving_parked);
          parked_taps += l.accepted;
        end else begin
          l = lane.pop_front();
        end
        check(l.accepted == tap_valid && l.tap == tap, "lane model and tap agree");
        if (tap_valid && (l.tap.flow & mask[15:0]) == match[15:0]) begin
          tap_record_t r;
          if (l.tap.rtt_valid) begin
            rtt_hist[l.tap.path][rtt_bin(l.tap.rtt)]++;
          end
          ecn_hist[l.tap.path][l.tap.alpha[15:12]]++;
          r.at = now;
          r.rtt_valid = l.tap.rtt_valid;
          r.path = l.tap.path;
          r.rtt_bin = rtt_bin(l.tap.rtt);
          r.ecn_bin = l.tap.alpha[15:12];
          recent_taps.push_back(r);
          if (recent_taps.size() > 8) void'(recent_taps.pop_front());
          if (last_tap_selected && recent_taps.size() > 1 && recent_taps[$-1].at + 1 == now &&
              last_ecn_cell == {l.tap.path, l.tap.alpha[15:12]}) begin
            same_cell_pairs++;
          end
          last_ecn_cell = {l.tap.path, l.tap.alpha[15:12]};
          last_tap_selected = 1'b1;
        end else begin
          last_tap_selected = 1'b0;
        end
        decide(l);
      end

      // a beat in the cycle of a write belongs to the value before it
      if (beat) begin
        lane_entry_t l;
        l.tap = random_tap();
        l.tap.order = next_order;
        next_order++;
        l.accepted = $urandom_range(1, 100) <= accept_pct;
        l.setting = settings.size() - 1;
        if ($urandom_range(1, 100) <= park_pct) begin
          l.leave = now + $urandom_range(100, 3000);
          parked.push_back(l);
        end else begin
          l.leave = now + $urandom_range(4, 40);
          if (lane.size() > 0 && lane[$].leave > l.leave) l.leave = lane[$].leave;
          lane.push_back(l);
        end
      end
      if (reg_write && reg_write_addr == ATelSample) settings.push_back(reg_wdata);
      hot_rtt_count[now] = rtt_hist[hot_path][hot_rtt_bin];
      hot_ecn_count[now] = ecn_hist[hot_path][hot_ecn_bin];
      if (now >= 64) begin
        hot_rtt_count.delete(now - 64);
        hot_ecn_count.delete(now - 64);
      end
    end

    beat <= taps_on && $urandom_range(1, 100) <= tap_pct;
    leaving_parked = parked_ready();
    if (leaving_parked >= 0) begin
      lane_event <= 1'b1;
      tap_valid <= parked[leaving_parked].accepted;
      tap <= parked[leaving_parked].tap;
    end else if (lane.size() > 0 && lane[0].leave <= now && $urandom_range(1, 100) <= leave_pct) begin
      lane_event <= 1'b1;
      tap_valid <= lane[0].accepted;
      tap <= lane[0].tap;
    end else begin
      lane_event <= 1'b0;
      tap_valid <= 1'b0;
    end
    ring_drop <= ring_drop_at.size() > 0 && ring_drop_at[0] == now;
    if (ring_drop_at.size() > 0 && ring_drop_at[0] == now) void'(ring_drop_at.pop_front());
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

  // The beats stop and the lane empties around a change of the flow set, so the model and
  // the unit agree on which events it covers. TEL_SAMPLE is written under traffic.
  task automatic quiet(int unsigned cycles);
    taps_on = 1'b0;
    repeat (3) @(posedge clk);
    while (lane.size() > 0 || parked.size() > 0) @(posedge clk);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_selection(int unsigned new_match, int unsigned new_mask,
                               int unsigned new_sample);
    quiet(4);
    write_reg(ATelMatch, new_match);
    write_reg(ATelMask, new_mask);
    match = new_match & 32'hFFFF;
    mask = new_mask & 32'hFFFF;
    taps_on = 1'b1;
    repeat ($urandom_range(0, 60)) @(posedge clk);
    write_reg(ATelSample, new_sample);
  endtask

  task automatic check_histograms(string phase, int unsigned min_used = 21);
    logic [31:0] data;
    int unsigned mismatches;
    int unsigned nonzero;
    int unsigned low;
    int unsigned high;
    quiet(4);
    mismatches = 0;
    nonzero = 0;
    for (int p = 0; p < 8; p++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int b = 0; b < 16; b++) begin
          write_reg(ATelHistSel, (p << 5) | (kind << 4) | b);
          read_reg(ATelHistData, data);
          low = kind ? ecn_hist[p][b] : rtt_hist[p][b];
          high = low + (kind ? ecn_extra[p][b] : rtt_extra[p][b]);
          if (data < low || data > high) begin
            mismatches++;
            check(1'b0, $sformatf("%s: %s bin %0d of path %0d reads %0d, expected %0d to %0d",
                                  phase, kind ? "ECN" : "RTT", b, p, data, low, high));
          end
          nonzero += (data != 0);
        end
      end
    end
    check(mismatches == 0, $sformatf("%s: histograms", phase));
    check(nonzero >= min_used, $sformatf("%s: %0d bins in use", phase, nonzero));
    taps_on = 1'b1;
  endtask

  task automatic clear_histograms();
    quiet(4);
    write_reg(ATelClear, 32'd1);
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
`ifdef ATR_SRAM_MACROS
    // two copies of each histogram, one 128 x 64 macro each
    check(atr_macro_census_pkg::count_under("tb_atr_tel.u_dut.") == 4, $sformatf(
          "%0d macros placed", atr_macro_census_pkg::count_under("tb_atr_tel.u_dut.")));
`endif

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

    // sampling every event, so the waiting record drops samples, while the ring drops too
    set_selection(16'h0003, 16'h0003, 1);
    ready_pct = 50;
    ring_drop_pct = 20;
    repeat (15000) @(posedge clk);
    check(drops > 100, $sformatf("%0d samples dropped", drops));
    check_histograms("every event sampled");
    ring_drop_pct = 0;

    // TEL_SAMPLE rewritten under traffic, each write well apart from the last
    ready_pct = 80;
    for (int i = 0; i < 40; i++) begin
      write_reg(ATelSample, $urandom_range(1, 5));
      repeat ($urandom_range(60, 400)) @(posedge clk);
    end
    write_reg(ATelSample, 0);
    repeat (200) @(posedge clk);
    ready_pct = 100;
    write_reg(ATelSample, 3);
    repeat (2000) @(posedge clk);

    // The same with beats parked as on spill misses, some writes close behind the last. A
    // parked event keeps the value of its beat while that value or the one after it is in
    // force, and its count runs on when it replays.
    park_pct = 4;
    for (int i = 0; i < 120; i++) begin
      write_reg(ATelSample, $urandom_range(1, 6));
      if ($urandom_range(1, 4) == 1) repeat ($urandom_range(0, 12)) @(posedge clk);
      else repeat ($urandom_range(60, 1500)) @(posedge clk);
    end
    quiet(4);
    park_pct = 0;
    check(parked_taps > 500, $sformatf("%0d parked events accepted", parked_taps));
    check(counted_previous > 100, $sformatf("%0d events counted under the value before",
                                            counted_previous));
    check(merged > 5, $sformatf("%0d settings never in force", merged));
    taps_on = 1'b1;
    write_reg(ATelSample, 3);
    repeat (2000) @(posedge clk);

    // a mask bit outside the match selects nothing
    clear_histograms();
    set_selection(16'h1000, 16'h000F, 0);
    repeat (3000) @(posedge clk);
    check_histograms_zero();

    // one cell of each histogram at the full event rate, alone and among others
    clear_histograms();
    hot_path = $urandom_range(0, 7);
    hot_rtt_bin = $urandom_range(0, 15);
    hot_ecn_bin = $urandom_range(0, 15);
    hot_pct = 100;
    tap_pct = 100;
    accept_pct = 100;
    leave_pct = 100;
    set_selection(0, 0, 0);
    same_cell_pairs = 0;
    repeat (3000) @(posedge clk);
    check(same_cell_pairs > 2000, $sformatf("%0d back-to-back taps of one cell",
                                            same_cell_pairs));
    check_histograms("one cell at the full rate", 2);
    hot_pct = 60;
    repeat (3000) @(posedge clk);
    check_histograms("one cell among others", 21);

    // register reads of the cells being incremented, the selection changed under traffic
    repeat (100) @(posedge clk);
    read_under_traffic();

    // clears under traffic, each followed by a check
    for (int i = 0; i < 12; i++) begin
      repeat ($urandom_range(50, 300)) @(posedge clk);
      write_reg(ATelClear, 32'd1);
      repeat ($urandom_range(0, 30)) @(posedge clk);
      check_histograms($sformatf("clear %0d under traffic", i), 2);
    end
    check(clears_under_traffic >= 12 && taps_in_clear_window >= 30, $sformatf(
          "%0d clears met %0d taps in their window", clears_under_traffic, taps_in_clear_window));
    for (int p = 0; p < 8; p++) begin
      for (int b = 0; b < 16; b++) begin
        rtt_extra[p][b] = 0;
        ecn_extra[p][b] = 0;
      end
    end
    hot_pct = 0;
    tap_pct = 70;
    accept_pct = 80;
    leave_pct = 90;

    quiet(10);
    ready_pct = 100;
    repeat (10) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d sampled events never sent", expected.size()));
    check(traces > 1000, $sformatf("%0d trace records", traces));
    check(ring_drops > 100, $sformatf("%0d ring drops", ring_drops));
    check(drop_counts == drops + ring_drops, $sformatf(
          "COUNTER[39] pulses %0d for %0d samples dropped here and %0d by the ring", drop_counts,
          drops, ring_drops));
    $display("tel: %0d trace records, %0d samples dropped, %0d ring drops, %0d settings",
             traces, drops, ring_drops, settings.size());
    $display("tel: %0d parked events accepted, %0d counted under the value before, %0d settings never in force",
             parked_taps, counted_previous, merged);
    report();
  end

  // Each read must return the count of some cycle at most ReadLag cycles back, and reads of
  // one cell never go down. A HIST_SEL write is followed by its read two cycles later, as the
  // register block allows at the earliest.
  localparam int unsigned ReadLag = 6;

  task automatic read_under_traffic();
    logic [31:0] data;
    logic [31:0] last;
    int lag;
    int unsigned max_lag;
    int unsigned reads;
    bit ecn;
    max_lag = 0;
    reads = 0;
    for (int round = 0; round < 40; round++) begin
      ecn = round[0];
      reg_write_addr <= ATelHistSel;
      reg_wdata <= 32'((hot_path << 5) | (int'(ecn) << 4) | (ecn ? hot_ecn_bin : hot_rtt_bin));
      reg_write <= 1'b1;
      @(posedge clk);
      reg_write <= 1'b0;
      reg_read_addr <= ATelHistData;
      @(posedge clk);
      last = '0;
      repeat ($urandom_range(1, 20)) begin
        @(posedge clk);
        #1;
        data = reg_rdata;
        lag = -1;
        for (int d = ReadLag; d >= 0; d--) begin
          if (ecn && hot_ecn_count.exists(now - d) && hot_ecn_count[now - d] == data) lag = d;
          if (!ecn && hot_rtt_count.exists(now - d) && hot_rtt_count[now - d] == data) lag = d;
        end
        check(lag >= 0, $sformatf("%s cell read %0d at cycle %0d, model %0d", ecn ? "ECN" : "RTT",
                                  data, now, ecn ? hot_ecn_count[now] : hot_rtt_count[now]));
        check(data >= last, "reads of one cell never go down");
        if (lag > int'(max_lag)) max_lag = lag;
        last = data;
        reads++;
      end
    end
    $display("tel: %0d reads under traffic, lag at most %0d cycles", reads, max_lag);
  endtask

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
