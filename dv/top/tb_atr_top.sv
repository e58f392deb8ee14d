// Top-level harness of the engine: one instance with the environment of each test area.
module tb_atr_top;

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;
  import atr_top_tb_pkg::*;
  import atr_host_tb_pkg::*;

  parameter int unsigned Flows = 4096;
  parameter int unsigned FlowSpaceLog2 = 12;
  parameter int unsigned Paths = 1;
  parameter int unsigned FineSlots = 1024;
  parameter int unsigned CoarseSlots = 1024;
  parameter bit SpillEn = 1'b0;
  parameter bit PathEn = 1'b0;
  parameter bit TelEn = 1'b0;

  localparam longint unsigned InitBound = 2 * Flows + 64;
  localparam logic [31:0] Rate1G = 32'h0020_0000;
  localparam logic [31:0] Rate100M = 32'h0003_3333;
  localparam logic [31:0] Rate800G = 32'h6400_0000;
  localparam int unsigned TimerCounters[5] = '{28, 29, 30, 31, 33};

  // CLOCK, TIME AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;

  atr_top_if bus (.clk(clk));

  longint unsigned time_base = 64'd1_000_000;
  longint unsigned cycle = 0;
  longint unsigned reset_release_cycle = 0;

  // Time and the cycle count advance at the falling edge for the next rising edge.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    bus.cycle <= cycle + 1;
    bus.time_ns <= time_base + cycles_to_ns(cycle + 1);
  end

  // DEVICE UNDER TEST
  atr_top #(
      .Flows        (Flows),
      .FlowSpaceLog2(FlowSpaceLog2),
      .Paths        (Paths),
      .FineSlots    (FineSlots),
      .CoarseSlots  (CoarseSlots),
      .SpillEn      (SpillEn),
      .PathEn       (PathEn),
      .TelEn        (TelEn)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (bus.rst_n),
      .time_ns_i       (bus.time_ns),
      .irq_o           (bus.irq),
      .s_axil_awvalid_i(bus.awvalid),
      .s_axil_awready_o(bus.awready),
      .s_axil_awaddr_i (bus.awaddr),
      .s_axil_awprot_i (bus.awprot),
      .s_axil_wvalid_i (bus.wvalid),
      .s_axil_wready_o (bus.wready),
      .s_axil_wdata_i  (bus.wdata),
      .s_axil_wstrb_i  (bus.wstrb),
      .s_axil_bvalid_o (bus.bvalid),
      .s_axil_bready_i (bus.bready),
      .s_axil_bresp_o  (bus.bresp),
      .s_axil_arvalid_i(bus.arvalid),
      .s_axil_arready_o(bus.arready),
      .s_axil_araddr_i (bus.araddr),
      .s_axil_arprot_i (bus.arprot),
      .s_axil_rvalid_o (bus.rvalid),
      .s_axil_rready_i (bus.rready),
      .s_axil_rdata_o  (bus.rdata),
      .s_axil_rresp_o  (bus.rresp),
      .s_fb_tvalid_i   (bus.fb_valid),
      .s_fb_tready_o   (bus.fb_ready),
      .s_fb_tdata_i    (bus.fb_data),
      .s_db_tvalid_i   (bus.db_valid),
      .s_db_tready_o   (bus.db_ready),
      .s_db_tdata_i    (bus.db_data),
      .m_gnt_tvalid_o  (bus.gnt_valid),
      .m_gnt_tready_i  (bus.gnt_ready),
      .m_gnt_tdata_o   (bus.gnt_data),
      .m_axi_awvalid_o (bus.m_awvalid),
      .m_axi_awready_i (bus.m_awready),
      .m_axi_awid_o    (bus.m_awid),
      .m_axi_awaddr_o  (bus.m_awaddr),
      .m_axi_awlen_o   (bus.m_awlen),
      .m_axi_awsize_o  (bus.m_awsize),
      .m_axi_awburst_o (bus.m_awburst),
      .m_axi_wvalid_o  (bus.m_wvalid),
      .m_axi_wready_i  (bus.m_wready),
      .m_axi_wdata_o   (bus.m_wdata),
      .m_axi_wstrb_o   (bus.m_wstrb),
      .m_axi_wlast_o   (bus.m_wlast),
      .m_axi_bvalid_i  (bus.m_bvalid),
      .m_axi_bready_o  (bus.m_bready),
      .m_axi_bid_i     (bus.m_bid),
      .m_axi_bresp_i   (bus.m_bresp),
      .m_axi_arvalid_o (bus.m_arvalid),
      .m_axi_arready_i (bus.m_arready),
      .m_axi_arid_o    (bus.m_arid),
      .m_axi_araddr_o  (bus.m_araddr),
      .m_axi_arlen_o   (bus.m_arlen),
      .m_axi_arsize_o  (bus.m_arsize),
      .m_axi_arburst_o (bus.m_arburst),
      .m_axi_rvalid_i  (bus.m_rvalid),
      .m_axi_rready_o  (bus.m_rready),
      .m_axi_rid_i     (bus.m_rid),
      .m_axi_rdata_i   (bus.m_rdata),
      .m_axi_rresp_i   (bus.m_rresp),
      .m_axi_rlast_i   (bus.m_rlast)
  );

  // TEST AREA
  // +AREA= chooses the area that drives the engine (top when absent) and +TEST= one of its
  // tests. The other areas stay idle for the whole run, and an area the build does not have
  // stops the run. ATR_HOST_AREA_ONLY compiles the host area alone, for a netlist in place of
  // the engine, which has none of the internal nets the other areas read.
  typedef enum {
    AreaTop,
    AreaHost,
    AreaSpill
  } area_e;

  function automatic area_e area_of_plusargs();
    string name;
    if (!$value$plusargs("AREA=%s", name)) return AreaTop;
    if (name == "host") return AreaHost;
`ifndef ATR_HOST_AREA_ONLY
    if (name == "top") return AreaTop;
    if (name == "spill" && SpillEn) return AreaSpill;
`endif
    $fatal(1, "unknown area %s", name);
    return AreaTop;
  endfunction

`ifdef ATR_HOST_AREA_ONLY
  area_e area = AreaHost;
`else
  area_e area = area_of_plusargs();
`endif

  // SHARED ENVIRONMENT
  // The spill area drives the feedback and doorbell streams and takes the grants itself, so
  // fb, db, sink and fabric stay idle there.
  atr_model model;
  atr_scoreboard sb;
  atr_axil_master axil;
  atr_fb_driver fb;
  atr_db_driver db;
  atr_grant_sink sink;
  atr_fabric fabric;
  atr_spill_model spill;  // spill area and the top area's spill tests
  atr_host_memory spill_host;
  semaphore axil_lock;  // host area, whose ring consumer reads registers beside the test

  typedef struct {
    cmd_t            cmd;
    longint unsigned t_push;
  } pending_cmd_t;
  pending_cmd_t cmd_pending[$];
  bit [7:0] flow_gen[int unsigned];
  bit fabric_on = 1'b0;
  bit filler_on = 1'b0;
  int unsigned filler_flows[$];

  longint unsigned first_fb_ready = 0;
  longint unsigned first_db_ready = 0;
  int unsigned reset_violations = 0;

  // Models and drivers are built once, with reset low from 2 ns. With rst_ni low from time 0
  // the reset synchronizer's own assertions fail in the first cycles.
  task automatic power_up();
    bus.rst_n = 1'b1;
    #2;
    bus.rst_n = 1'b0;
    bus.time_ns = time_base;
    bus.cycle = 0;
    model = new(FlowSpaceLog2, Paths, $clog2(Flows), SpillEn, PathEn, TelEn);
    sb = new(model, Paths);
    axil = new(bus);
    fb = new(bus);
    db = new(bus);
    sink = new(bus);
    fabric = new(fb);
    fb.sb = sb;
    db.sb = sb;
    sink.sb = sb;
    sink.fabric = fabric;
    void'($value$plusargs("MAX_MESSAGES=%d", max_messages));
    axil.idle();
  endtask

  // Reset goes low at the next falling edge with every queue of the shared drivers emptied, and
  // rises with the models reset. An area clears its own state between the two.
  task automatic reset_assert();
    @(negedge clk);
    bus.rst_n = 1'b0;
    fb.flush();
    db.queue.delete();
    fabric.reset();
    fabric_on = 1'b0;
    filler_on = 1'b0;
    filler_flows.delete();
    flow_gen.delete();
    cmd_pending.delete();
  endtask

  task automatic reset_release();
    model.reset();
    sb.reset();
    if (spill != null) spill.reset();
    first_fb_ready = 0;
    first_db_ready = 0;
    bus.rst_n = 1'b1;
    reset_release_cycle = cycle;
    sb.release_cycle = cycle;
  endtask

  // REGISTER ACCESS
  task automatic wait_cycles(longint unsigned n);
    for (longint unsigned i = 0; i < n; i++) @(negedge clk);
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    if (axil_lock != null) axil_lock.get(1);
    axil.read(addr, data, resp);
    if (axil_lock != null) axil_lock.put(1);
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    if (axil_lock != null) axil_lock.get(1);
    axil.write(addr, data, resp);
    if (axil_lock != null) axil_lock.put(1);
  endtask

  task automatic wr_ok(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    wr(addr, data, resp);
    check(resp == 2'b00, $sformatf("write %h = %h: response %0d", addr, data, resp));
  endtask

  task automatic rd_value(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    rd(addr, data, resp);
    check(resp == 2'b00, $sformatf("read %h: response %0d", addr, resp));
  endtask

  // Writes a register and checks the response against the model's.
  task automatic reg_write(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp, want;
    wr(addr, data, resp);
    want = model.reg_write(addr, data, 4'hF);
    check(resp == want, $sformatf("write %h: response %0d, expected %0d", addr, resp, want));
  endtask

  // PROFILES, COMMANDS AND INIT
  longint unsigned init_done_cycle = 0;
  longint unsigned status_zero_cycle = 0;  // last STATUS read with init_done 0

  // The host area's sweep monitor follows the master alone, and the spill area bounds the
  // feedback ready only.
  task automatic wait_init();
    bit [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      rd_value(RegStatus, status);
      if (!status[0]) status_zero_cycle = cycle;
      if (cycle - start > 4 * InitBound + 1000) begin
        check(1'b0, "STATUS.init_done never set");
        return;
      end
    end while (!status[0]);
    init_done_cycle = cycle;
    if (area == AreaHost) return;
    check(first_fb_ready != 0 && first_fb_ready - reset_release_cycle <= InitBound,
          $sformatf("feedback ready %0d cycles after reset, bound %0d",
                    first_fb_ready - reset_release_cycle, InitBound));
    if (area != AreaTop) return;
    check(first_db_ready != 0 && first_db_ready - reset_release_cycle <= InitBound,
          $sformatf("doorbell ready %0d cycles after reset, bound %0d",
                    first_db_ready - reset_release_cycle, InitBound));
  endtask

  function automatic profile_t make_profile(int unsigned rate_min, int unsigned rate_max,
                                            int unsigned quantum_log2,
                                            int unsigned rto_ns = 1_000_000,
                                            int unsigned wnd_init = 4096);
    profile_t p;
    p = '0;
    p.valid = 1'b1;
    p.mtu_log2 = 4'd12;
    p.quantum_log2 = 5'(quantum_log2);
    p.srtt_shift = 3'd3;
    p.clamp_shift = 3'd2;
    p.alpha_shift = 4'd4;
    p.ai = 16'd256;
    p.beta = 8'd128;
    p.target_ns = 24'd2000;
    p.wnd_init = 24'(wnd_init);
    p.wnd_floor = 24'd256;
    p.wnd_ceil = 24'd1_048_576;
    p.init_rtt_ns = 24'd1500;
    p.rate_min = rate_min;
    p.rate_max = rate_max;
    p.min_window_ns = 32'd1_000_000;
    p.burst_cycles = 24'd1024;
    p.rto_ns = rto_ns;
    return p;
  endfunction

  task automatic load_profile(int unsigned index, profile_t p, bit commit = 1'b1);
    for (int w = 0; w < int'(ProfileWordsMapped); w++) begin
      reg_write(16'(32'(RegShadowBase) + 64 * index + 4 * w), m_profile_word(p, w));
    end
    if (commit) reg_write(RegProfileCommit, 32'd1 << index);
  endtask

  function automatic cmd_t make_cmd(cmd_op_e op, int unsigned flow, int unsigned gen,
                                    int unsigned profile, int unsigned npaths = 1);
    cmd_t c;
    c = '0;
    c.op = op;
    c.flow = 16'(flow);
    c.gen = 8'(gen);
    c.profile = 4'(profile);
    c.class_id = 3'(flow % 8);
    c.npaths = 4'(npaths);
    c.tag = 8'(flow * 7 + gen);
    c.entropy = 16'(flow * 131);
    c.weight = '0;
    return c;
  endfunction

  // Pushes one command; returns the push response.
  task automatic push_command(cmd_t c, output bit [1:0] resp);
    bit [1:0] r;
    bit [31:0] args[3];
    args[0] = {1'b0, c.class_id, c.profile, c.gen, c.flow};
    args[1] = {c.entropy, c.tag, 4'b0, c.npaths};
    args[2] = c.weight;
    for (int k = 0; k < 3; k++) begin
      wr(RegCmdArg0 + 16'(4 * k), args[k], r);
      void'(model.reg_write(RegCmdArg0 + 16'(4 * k), args[k], 4'hF));
    end
    sb.command_start(int'(c.flow));
    cmd_pending.push_back('{cmd: c, t_push: bus.time_ns});
    wr(RegCmdPush, 32'(c.op), resp);
    if (resp != 2'b00) begin
      void'(cmd_pending.pop_back());
      if (cmd_pending.size() == 0 || !(cmd_pending[$].cmd.flow == c.flow)) begin
        sb.cmd_busy.delete(int'(c.flow));
      end
    end
  endtask

  // Reads completions until n have been matched against the model, in push order.
  task automatic collect(int unsigned n);
    bit [31:0] data;
    longint unsigned start;
    pending_cmd_t pc;
    cmd_result_t r;
    start = cycle;
    while (n > 0) begin
      rd_value(RegCplData, data);
      if (!data[0]) begin
        if (cycle - start > 20000 + 4 * InitBound) begin
          check(1'b0, $sformatf("%0d completions missing", n));
          return;
        end
        continue;
      end
      if (cmd_pending.size() == 0) begin
        check(1'b0, $sformatf("completion %h with no command pending", data));
        continue;
      end
      pc = cmd_pending.pop_front();
      r = sb.command_end(pc.cmd, pc.t_push, bus.time_ns);
      check(data[3:1] == r.cpl.status && data[5:4] == r.cpl.op && data[15:8] == r.cpl.tag &&
            data[31:16] == r.cpl.flow,
            $sformatf("completion %h, model status %0d op %0d tag %0d flow %0d", data,
                      r.cpl.status, r.cpl.op, r.cpl.tag, r.cpl.flow));
      if (r.cpl.status == CplOk && pc.cmd.op == CmdCreate) flow_gen[int'(pc.cmd.flow)] = pc.cmd.gen;
      if (spill != null && r.cpl.status == CplOk) spill_book(pc.cmd);
      if (pc.cmd.op == CmdDestroy) model.command_done(int'(pc.cmd.flow));
      n--;
    end
  endtask

  // The ID states of the spill model follow the completions. A create puts its flow on chip.
  function automatic void spill_book(cmd_t c);
    atr_spill_id e;
    e = spill.get(int'(c.flow));
    if (c.op == CmdCreate) begin
      e.state = IdLive;
      e.gen = c.gen;
      e.written = 1'b0;
      e.write_backs = 0;
      e.fetching = 1'b0;
      spill.created_on_chip(int'(c.flow));
    end else if (c.op == CmdDestroy) begin
      e.state = IdAbsent;
    end
  endfunction

  // Creates flows in batches of 16.
  task automatic create_flows(int unsigned ids[$], int unsigned profile, int unsigned gen,
                              int unsigned npaths = 1);
    int unsigned done;
    bit [1:0] resp;
    done = 0;
    while (done < ids.size()) begin
      int unsigned batch;
      batch = 0;
      while (batch < 16 && done + batch < ids.size()) begin
        push_command(make_cmd(CmdCreate, ids[done+batch], gen, profile, npaths), resp);
        check(resp == 2'b00, "create push");
        batch++;
      end
      collect(batch);
      done += batch;
    end
  endtask

  // WATCHDOG
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = (area == AreaTop) ? 4_000_000 : 2_000_000;
    wait (cycle >= limit);
    watchdog_expired("tb_atr_top", int'(limit));
  end

`ifndef ATR_HOST_AREA_ONLY
  if (1) begin : top_area

  // ENVIRONMENT
  atr_host_memory host;
  int unsigned filler_paths = 1;

  // PUBLISHED TABLE AND WHEEL MONITORS
  // Writes are sampled after the falling edge, so each one is the write at the next rising edge.
  always @(negedge clk) if (area == AreaTop) begin
    #(SampleDelay);
    if (sb != null) sb.now_cycle = cycle;
    if (bus.rst_n && sb != null && first_fb_ready != 0 && first_db_ready != 0) begin
      param_path_t pp_data[8];
      bit [7:0] pp_we;
      pp_we = '0;
      for (int p = 0; p < int'(Paths); p++) begin
        pp_we[p] = u_dut.pp_we[p];
        pp_data[p] = u_dut.pp_wdata[p];
      end
      sb.on_table_writes(u_dut.pf_we, 32'(u_dut.pf_addr), u_dut.pf_wdata, pp_we,
                         32'(u_dut.pp_addr), pp_data, bus.time_ns);
      if (u_dut.whl_ins_valid && u_dut.whl_ins_ready) begin
        sb.on_insert(32'(u_dut.whl_ins_slot), cycle, 64'(u_dut.whl_ins_due));
      end
    end
  end

  // INSTALL MONITOR
  // Installs as the grant lane retires them, to count the grants checked after each one and to
  // see which installs found their slot still scheduled.
  typedef struct {
    int unsigned     flow;
    longint unsigned cycle;
    bit              scheduled;
  } install_rec_t;
  install_rec_t installs[$];

  if (SpillEn) begin : gen_install_monitor
    always @(negedge clk) if (area == AreaTop) begin
      #(SampleDelay);
      if (bus.rst_n && u_dut.u_sched.s5_valid_q &&
          u_dut.u_sched.s5_q.kind == atr_sched_pkg::SchedInstall) begin
        installs.push_back('{flow: int'(u_dut.u_sched.s5_q.cmd.cmd.flow), cycle: cycle,
                             scheduled: u_dut.u_sched.s5_q.found == RunScheduled});
      end
    end
  end

  // Grants of each installed flow next_cycle the next install of its slot, all of them checked
  // against the model by the sink. Every install in the spill tests is followed by work.
  task automatic check_install_grants(string what);
    int unsigned total;
    total = 0;
    foreach (installs[i]) begin
      longint unsigned next_cycle;
      int unsigned n;
      next_cycle = cycle;
      for (int j = i + 1; j < installs.size(); j++) begin
        if (installs[j].flow % Flows == installs[i].flow % Flows) begin
          next_cycle = installs[j].cycle;
          break;
        end
      end
      n = 0;
      foreach (sink.log[k]) begin
        if (int'(sink.log[k].g.flow) == installs[i].flow && sink.log[k].cycle > installs[i].cycle &&
            sink.log[k].cycle <= next_cycle)
          n++;
      end
      $display("%s: install of flow %0d at cycle %0d on %s slot, %0d grants checked after it",
               what, installs[i].flow, installs[i].cycle,
               installs[i].scheduled ? "a scheduled" : "an idle", n);
      check(n > 0, $sformatf("%s: grants after the install of flow %0d at cycle %0d", what,
                             installs[i].flow, installs[i].cycle));
      total += n;
    end
    $display("%s: %0d installs, %0d grants after them checked against the model", what,
             installs.size(), total);
  endtask

  // RESET AND INIT SWEEP MONITOR
  bit in_reset_check = 1'b0;
  always @(negedge clk) if (area == AreaTop) begin
    #(SampleDelay);
    if (!bus.rst_n) begin
      if (bus.fb_ready !== 1'b0 || bus.db_ready !== 1'b0 || bus.gnt_valid !== 1'b0 ||
          bus.awready !== 1'b0 || bus.wready !== 1'b0 || bus.arready !== 1'b0 ||
          bus.bvalid !== 1'b0 || bus.rvalid !== 1'b0 || bus.m_awvalid !== 1'b0 ||
          bus.m_wvalid !== 1'b0 || bus.m_arvalid !== 1'b0) begin
        reset_violations++;
        if (reset_violations <= 5) check(1'b0, $sformatf("cycle %0d: output ready or valid in reset", cycle));
      end
    end else if (first_fb_ready == 0 || first_db_ready == 0) begin
      if (bus.gnt_valid !== 1'b0 || bus.m_awvalid !== 1'b0 || bus.m_wvalid !== 1'b0 ||
          bus.m_arvalid !== 1'b0) begin
        reset_violations++;
        if (reset_violations <= 5) check(1'b0, $sformatf("cycle %0d: valid during the init sweep", cycle));
      end
      if (first_fb_ready == 0 && bus.fb_ready === 1'b1) first_fb_ready = cycle;
      if (first_db_ready == 0 && bus.db_ready === 1'b1) first_db_ready = cycle;
    end
  end

  // FABRIC AND FILLER
  // The filler keeps a beat on the feedback stream every cycle with probe replies for random
  // flows, so the event lane sees one offer per clock.
  always @(negedge clk) if (area == AreaTop) begin
    if (bus.rst_n && fabric != null) begin
      if (fabric_on) fabric.step(bus.time_ns);
      if (filler_on && fb.queue.size() < 2 && filler_flows.size() > 0) begin
        fb_desc_t d;
        int unsigned f;
        f = filler_flows[$urandom_range(filler_flows.size() - 1)];
        d = '0;
        d.kind = FbProbeReply;
        d.path = 3'($urandom_range(filler_paths - 1));
        d.flow = 16'(f);
        d.gen = flow_gen[f];
        d.seq = fabric.next_seq(f);
        d.ts_echo = bus.time_ns[31:0] - 32'd1500;
        fb.queue.push_back(d);
      end
    end
  end

  // HELPERS
  task automatic apply_reset(int unsigned cycles);
    reset_assert();
    sink.stall_from = 0;
    sink.stall_to = 0;
    sink.stall_percent = 0;
    repeat (cycles) @(negedge clk);
    reset_release();
  endtask

  task automatic run_command(cmd_t c);
    bit [1:0] resp;
    push_command(c, resp);
    check(resp == 2'b00, "command push accepted");
    collect(1);
  endtask

  function automatic void ring(int unsigned flow, int unsigned count);
    db_desc_t d;
    d = '0;
    d.flow = 16'(flow);
    d.gen = flow_gen.exists(flow) ? flow_gen[flow] : 8'd0;
    d.count = count;
    db.queue.push_back(d);
  endfunction

  // Stops the fabric and waits until no beat is queued and grants have stopped, either for
  // closed windows or for an empty backlog.
  task automatic drain(longint unsigned limit, bit wait_grants = 1'b1);
    longint unsigned start, last_grant, grants;
    fabric_on = 1'b0;
    filler_on = 1'b0;
    start = cycle;
    while ((fb.queue.size() > 0 || db.queue.size() > 0) && cycle - start < limit) begin
      @(negedge clk);
    end
    grants = sink.grants;
    last_grant = cycle;
    while (wait_grants && cycle - last_grant < 4000 && cycle - start < limit) begin
      @(negedge clk);
      if (sink.grants != grants) begin
        grants = sink.grants;
        last_grant = cycle;
      end
    end
    check(cycle - start < limit, $sformatf("traffic drained within %0d cycles", limit));
    wait_cycles(100);
  endtask

  // Reads every counter with a model value and compares.
  task automatic compare_counters(bit skip_grants = 1'b0);
    bit [31:0] value;
    for (int i = 0; i < 28; i++) begin
      if (i == 23 || i == 24 || (i >= 12 && i < 16)) continue;
      if (skip_grants && (i == 21 || i == 26)) continue;
      axil.read_value(16'(32'(RegCounterBase) + 4 * i), value);
      check(value == model.counter_value(i),
            $sformatf("COUNTER[%0d] = %0d, model %0d", i, value, model.counter_value(i)));
    end

    // spill stays idle while every flow has a slot of its own
    if (SpillEn && spill == null) begin
      for (int i = CntMissFetches; i <= CntDbHeld; i++) begin
        axil.read_value(16'(32'(RegCounterBase2) + 4 * (i - 32)), value);
        check(value == 0, $sformatf("COUNTER[%0d] = %0d with no flow to spill", i, value));
      end
    end

    // timers, loss and paths; timer checks (32) are the engine's choice
    foreach (TimerCounters[k]) begin
      int unsigned i;
      i = TimerCounters[k];
      axil.read_value((i < 32) ? 16'(32'(RegCounterBase) + 4 * i) :
                                 16'(32'(RegCounterBase2) + 4 * (i - 32)), value);
      check(value == model.counter_value(i),
            $sformatf("COUNTER[%0d] = %0d, model %0d", i, value, model.counter_value(i)));
    end
  endtask

  task automatic finish_test();
    sb.final_check();
    // Tests with a host model of their own leave the silent one unstarted
    if (spill_host == null && spec_host == null) begin
      check(host.requests == 0, "no host memory request");
    end
    $display("events %0d accepted %0d, grants %0d, PARAM_FLOW writes %0d, PARAM_PATH writes %0d",
             sb.events, sb.accepted, sink.grants, sb.pf_writes, sb.pp_writes);
    report();
  endtask

  function automatic int unsigned rand_ids(int unsigned n, ref int unsigned ids[$]);
    bit used[int unsigned];
    ids.delete();
    while (ids.size() < n) begin
      int unsigned f;
      f = $urandom_range(Flows - 1);
      if (!used.exists(f)) begin
        used[f] = 1'b1;
        ids.push_back(f);
      end
    end
    return n;
  endfunction

  // INSERTION LATENCY
  task automatic report_insertions(string label, bit need_telling);
    $display("%s: %0d insertions checked against the %0d-cycle rule, %0d where the superseded gap would fail, %0d fitting only a younger gap, %0d skipped, %0d failed, oldest event missed %0d cycles",
             label, sb.insert_checks, sb.rule_cycles, sb.insert_telling, sb.insert_fresh,
             sb.insert_skipped, sb.insert_errors, sb.insert_oldest_miss);
    check(sb.insert_checks >= 100, $sformatf("%s: %0d insertions checked", label,
                                              sb.insert_checks));
    if (need_telling) begin
      check(sb.insert_telling > 0, $sformatf("%s: no insertion where a stale gap would show",
                                             label));
    end
    check(sb.insert_errors == 0, $sformatf("%s: %0d insertions missed an event %0d or more cycles old",
                                           label, sb.insert_errors, sb.rule_cycles));
  endtask

  // THROUGHPUT
  task automatic test_throughput();
    int unsigned ids[$];
    int unsigned npaths;
    longint unsigned acc0, gnt0, offered0, ready0, window;
    real fb_share, gnt_share;
    profile_t p;
    window = 20000;
    if (!$value$plusargs("PATHS=%d", npaths)) npaths = 1;
    p = make_profile(Rate800G, Rate800G, 12);
    p.wnd_init = 24'd262144;
    load_profile(0, p);
    void'(rand_ids(Flows, ids));
    create_flows(ids, 0, 1, npaths);
    filler_paths = npaths;
    foreach (ids[i]) ring(ids[i], 32'h4000_0000);
    for (int k = 0; k < 8; k++) fabric.link_bytes_per_ns[k] = 1000.0;
    check_timers = 1'b1;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.delay_ns = 1500;
    fabric_on = 1'b1;
    filler_flows = ids;
    filler_on = 1'b1;
    sb.check_insert = 1'b1;
    sb.pops_only = 1'b1;
    wait_cycles(8000);
    acc0 = sb.accepted_cycles;
    gnt0 = sb.grant_cycles;
    offered0 = fb.offered_cycles;
    ready0 = fb.ready_cycles;
    wait_cycles(window);
    fb_share = real'(sb.accepted_cycles - acc0) / real'(window);
    gnt_share = real'(sb.grant_cycles - gnt0) / real'(window);
    $display("throughput: %0d flows on %0d paths, feedback accepted on %0.2f%% of cycles, grants on %0.2f%%",
             ids.size(), npaths, 100.0 * fb_share, 100.0 * gnt_share);
    $display("throughput: feedback offered on %0.2f%% of cycles, ready on %0.2f%%, doorbells left %0d",
             100.0 * real'(fb.offered_cycles - offered0) / real'(window),
             100.0 * real'(fb.ready_cycles - ready0) / real'(window), db.queue.size());
    check(fb_share >= 0.95, $sformatf("feedback accepted on %0.4f of cycles", fb_share));
    check(gnt_share >= 0.95, $sformatf("grants on %0.4f of cycles", gnt_share));
    sb.check_insert = 1'b0;
    report_insertions("throughput", 1'b0);
    check_timers = 1'b0;
    filler_on = 1'b0;
    drain(200000, 1'b0);
    compare_counters(1'b1);
  endtask

  // LONE-FLOW PACING
  // Checks the long-run rate over the recorded grants and every spacing against budget x gap.
  task automatic pacing_check(int unsigned flow, int unsigned first, int unsigned last,
                              int unsigned rate, string label);
    real ideal, spacing, worst, bytes, cycles, measured, programmed, err, gap;
    int unsigned bad;
    gap = real'(model.flows[flow].gap) / 16777216.0;
    worst = 0.0;
    bad = 0;
    bytes = 0.0;
    for (int unsigned k = first + 1; k <= last; k++) begin
      ideal = real'(sink.log[k-1].g.budget) * gap;
      spacing = real'(sink.log[k].cycle - sink.log[k-1].cycle);
      if (spacing - ideal > worst || ideal - spacing > worst) begin
        worst = (spacing > ideal) ? spacing - ideal : ideal - spacing;
      end
      if (spacing - ideal > 8.0 || ideal - spacing > 8.0) begin
        bad++;
        if (bad <= 5) begin
          check(1'b0, $sformatf("%s grant %0d: spacing %0.0f cycles, budget x gap %0.2f", label,
                                k, spacing, ideal));
        end
      end
      bytes += real'(sink.log[k-1].g.budget);
    end
    cycles = real'(sink.log[last].cycle - sink.log[first].cycle);
    measured = bytes / cycles;
    programmed = (real'(rate) / 16777216.0) / (real'(model.cfg.clock_scale) / 16777216.0);
    err = (measured - programmed) / programmed;
    $display("%s: %0d grants, rate %0.6f bytes per cycle, programmed %0.6f, error %0.5f%%, worst spacing error %0.2f cycles, %0d spacings out of bound",
             label, last - first, measured, programmed, 100.0 * err, worst, bad);
    check(bad == 0, $sformatf("%s: %0d spacings beyond 8 cycles", label, bad));
    check(err <= 0.001 && err >= -0.001, $sformatf("%s: long-run rate error %0.5f%%", label,
                                                    100.0 * err));
  endtask

  task automatic test_pacing();
    int unsigned gbps, qlog, grants, rate, flow, count, init_rtt;
    longint unsigned start, limit;
    real per_grant;
    profile_t p;
    if (!$value$plusargs("RATE=%d", gbps)) gbps = 800;
    if (!$value$plusargs("QLOG=%d", qlog)) qlog = 16;
    if (!$value$plusargs("GRANTS=%d", grants)) grants = 10000;
    rate = int'(longint'(gbps) * 64'h0020_0000);
    p = make_profile(rate, rate, qlog);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.burst_cycles = 24'd64;
    if (!$value$plusargs("DELAY=%d", fabric.delay_ns)) fabric.delay_ns = 2000;
    if (!$value$plusargs("INIT_RTT=%d", init_rtt)) init_rtt = int'(fabric.delay_ns / 2);
    p.init_rtt_ns = 24'(init_rtt);
    load_profile(3, p);
    flow = 1 + $urandom_range(Flows - 2);
    create_flows('{flow}, 3, 9);
    count = (grants + 20) << qlog;
    fabric.link_bytes_per_ns[0] = 400.0;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric_on = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, count);
    per_grant = real'(model.flows[flow].gap) / 16777216.0 * real'(1 << qlog);
    limit = longint'(per_grant * real'(grants + 40)) + 100000;
    start = cycle;
    while (sink.log.size() < grants + 2 && cycle - start < limit) wait_cycles(100);
    check(sink.log.size() >= grants + 2, $sformatf("%0d of %0d grants in %0d cycles",
                                                  sink.log.size(), grants + 2, cycle - start));
    if (sink.log.size() >= grants + 2) begin
      pacing_check(flow, 1, grants + 1, rate, $sformatf("%0d Gb/s quantum %0d", gbps,
                                                        1 << qlog));
    end
    sink.record = 1'b0;
    drain(100000);
    compare_counters();
  endtask

  // INCAST
  task automatic test_incast();
    int unsigned ids[$];
    profile_t p;
    longint unsigned run;
    if (!$value$plusargs("CYCLES=%d", run)) run = 150000;
    p = make_profile(Rate100M, Rate800G, 12);
    p.wnd_init = 24'd8192;
    p.wnd_ceil = 24'd65536;
    p.burst_cycles = 24'd0;
    load_profile(1, p);
    void'(rand_ids(64, ids));
    $display("incast: first flow %0d", ids[0]);
    create_flows(ids, 1, 3);
    fabric.link_bytes_per_ns[0] = 100.0;
    fabric.ecn_threshold_bytes = 65536.0;
    fabric.delay_ns = 2000;
    fabric.cnp_every = 16;
    fabric.loss_per_mille = 2;
    fabric_on = 1'b1;
    sb.check_latency = 1'b1;
    sb.check_insert = 1'b1;
    foreach (ids[i]) ring(ids[i], 32'h7000_0000);
    wait_cycles(run);
    $display("incast: %0d packets, %0d marked, %0d lost; %0d wake-ups, wake latency max %0d cycles (informational)",
             fabric.packets, fabric.marked_packets, fabric.lost_packets, sb.latency.size(),
             sb.latency_max);
    $display("incast: wake-up latency up to 24 cycles %0d, to 100 %0d, to 1,000 %0d, above %0d",
             sb.latency_hist[0], sb.latency_hist[1], sb.latency_hist[2], sb.latency_hist[3]);
    check(fabric.marked_packets > 0, "the incast congested the link");
    sb.check_latency = 1'b0;
    sb.check_insert = 1'b0;
    report_insertions("incast", 1'b1);
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model",
                                          sb.write_errors));
    drain(400000);
    compare_counters();
  endtask

  // CORNER CASES
  task automatic corner_wrap();
    int unsigned ids[$];
    profile_t p;
    p = make_profile(Rate100M, Rate800G, 12);
    p.wnd_init = 24'd8192;
    load_profile(1, p);
    void'(rand_ids(8, ids));
    create_flows(ids, 1, 2);
    fabric.link_bytes_per_ns[0] = 50.0;
    fabric.ecn_threshold_bytes = 32768.0;
    fabric.delay_ns = 3000;
    fabric_on = 1'b1;
    foreach (ids[i]) ring(ids[i], 32'h1000_0000);
    check(bus.time_ns[31:0] > 32'h8000_0000, "time starts below the wrap");
    while (bus.time_ns[31:0] > 32'h8000_0000) wait_cycles(1000);
    wait_cycles(20000);
    check(model.counter[32'(RejTsFuture)] == 0 && model.counter[32'(RejTsStale)] == 0,
          "no timestamp rejects across the wrap");
    check(sb.accepted > 1000, $sformatf("%0d events accepted across the wrap", sb.accepted));
  endtask

  task automatic corner_reuse();
    fb_desc_t d;
    int unsigned flow;
    longint unsigned gen_rejects;
    flow = 77;
    load_profile(2, make_profile(Rate1G, Rate1G, 12));
    create_flows('{flow}, 2, 4);
    run_command(make_cmd(CmdDestroy, flow, 4, 2));
    create_flows('{flow}, 2, 5);
    gen_rejects = model.counter[32'(RejGen)];
    d = '0;
    d.kind = FbCnp;
    d.flow = 16'(flow);
    d.gen = 8'd4;
    d.seq = 16'd1;
    fb.queue.push_back(d);
    d.gen = 8'd5;
    d.seq = 16'd2;
    fb.queue.push_back(d);
    wait_cycles(200);
    check(model.counter[32'(RejGen)] == gen_rejects + 1, "old generation rejected");
  endtask

  // The flow waits about 20,000 cycles at 10 Gb/s; the modify to 800 Gb/s moves it up.
  task automatic corner_rate_change();
    int unsigned flow, first;
    real expected, got;
    bit [1:0] resp;
    profile_t slow, fast;
    slow = make_profile(32'h0140_0000, 32'h0140_0000, 16);
    fast = make_profile(Rate800G, Rate800G, 16);
    slow.wnd_init = 24'hFF_FFFF;
    slow.wnd_ceil = 24'hFF_FFFF;
    fast.wnd_init = 24'hFF_FFFF;
    fast.wnd_ceil = 24'hFF_FFFF;
    load_profile(4, slow);
    load_profile(5, fast);
    flow = 300;
    create_flows('{flow}, 4, 1);
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, 32'd10_000_000);
    while (sink.log.size() == 0) @(negedge clk);
    first = 0;
    wait_cycles(20);
    check(sink.log.size() == 1, "one grant before the modify");
    push_command(make_cmd(CmdModify, flow, 1, 5), resp);
    collect(1);
    while (sink.log.size() < 3 && sink.log[0].cycle + 30000 > cycle) @(negedge clk);
    check(sink.log.size() >= 3, "grants after the rate change");
    if (sink.log.size() >= 2) begin
      expected = 65536.0 * real'(model.flows[flow].gap) / 16777216.0;
      got = real'(sink.log[1].cycle - sink.log[0].cycle);
      $display("rate change: second grant after %0.0f cycles, expected %0.1f at the new gap",
               got, expected);
      check(got <= expected + 8.0 && got >= expected - 8.0,
            $sformatf("second grant after %0.0f cycles, new due %0.1f", got, expected));
    end
    sink.record = 1'b0;
    run_command(make_cmd(CmdDestroy, flow, 1, 5));
  endtask

  task automatic corner_stall();
    int unsigned flow, n0, burst_grants;
    longint unsigned stall_end;
    profile_t p;
    p = make_profile(Rate800G, Rate800G, 16);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.burst_cycles = 24'd1024;
    load_profile(6, p);
    flow = 1234;
    create_flows('{flow}, 6, 2);
    fabric.link_bytes_per_ns[0] = 400.0;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.delay_ns = 2000;
    fabric_on = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, 32'd1300 << 16);
    while (sink.log.size() < 200) @(negedge clk);
    sink.stall_from = cycle + 2;
    sink.stall_to = cycle + 2002;
    stall_end = sink.stall_to;
    n0 = sink.log.size();
    while (cycle < stall_end + 60) @(negedge clk);
    burst_grants = 0;
    foreach (sink.log[i]) if (sink.log[i].cycle >= stall_end && sink.log[i].cycle < stall_end + 60) burst_grants++;
    $display("stall: %0d grants in the 60 cycles after a 2,000-cycle stall", burst_grants);
    check(burst_grants <= 1024 / 251 + 3, $sformatf("%0d grants released after the stall",
                                                   burst_grants));
    n0 = sink.log.size() + 10;
    while (sink.log.size() < n0 + 1001) @(negedge clk);
    pacing_check(flow, n0, n0 + 1000, Rate800G, "800 Gb/s after a stall");
    sink.record = 1'b0;
  endtask

  task automatic test_corner();
    string which;
    if (!$value$plusargs("CASE=%s", which)) which = "all";
    if (which == "all" || which == "reuse") corner_reuse();
    if (which == "all" || which == "rate") corner_rate_change();
    if (which == "all" || which == "stall") corner_stall();
    if (which == "all" || which == "wrap") begin
      fabric_on = 1'b0;
      drain(100000);
      compare_counters();
      // restart with the time base just below the 32-bit wrap
      time_base = 64'h1_0000_0000 - 64'd200_000 - cycles_to_ns(cycle + 20);
      apply_reset(8);
      wait_init();
      corner_wrap();
    end
    fabric_on = 1'b1;
    drain(400000);
    compare_counters();
  endtask

  // BAD FEEDBACK
  // The forms of a phase: clean, bad events added beside the clean stream (25 per 100 good
  // ones, so 20% of all events), 20% of ACKs dropped, 20% of events replaced by bad ones, and
  // 20% of ACKs replaced by a malformed beat, an old sequence number or the last ACK again.
  // Every form with bad events also inflates 1% of RTT samples.
  typedef enum int unsigned {
    BadClean,
    BadAdded,
    BadDropped,
    BadReplaced,
    BadAckReplaced
  } bad_form_e;

  // Sets the fabric up for one form, on every flow not spared.
  function automatic void bad_form(bad_form_e form);
    fabric.drop_percent = (form == BadDropped) ? 20 : 0;
    fabric.inflate_per_mille = (form inside {BadAdded, BadReplaced, BadAckReplaced}) ? 10 : 0;
    fabric.junk_percent = (form == BadAdded) ? 25 : (form inside {BadReplaced, BadAckReplaced}) ?
                          20 : 0;
    fabric.junk_replace = form inside {BadReplaced, BadAckReplaced};
    fabric.junk_acks = form == BadAckReplaced;
    fabric.max_rtt_ns = int'(model.cfg.max_rtt_ns);
    fabric.dropped = 0;
    fabric.inflated = 0;
    fabric.inflated_stale = 0;
    fabric.junk = 0;
  endfunction

  function automatic void bad_form_off();
    fabric.drop_percent = 0;
    fabric.inflate_per_mille = 0;
    fabric.junk_percent = 0;
    fabric.junk_replace = 1'b0;
    fabric.junk_acks = 1'b0;
  endfunction

  // A flow whose completed count has not moved since it was taken, while bytes are in flight,
  // has stalled.
  function automatic int unsigned stalled_flows(int unsigned ids[$], int unsigned completed[$]);
    int unsigned stalled;
    stalled = 0;
    foreach (ids[i]) begin
      if (model.flows[ids[i]].completed[0] == completed[i] &&
          model.flows[ids[i]].granted[0] != model.flows[ids[i]].completed[0])
        stalled++;
    end
    return stalled;
  endfunction

  // Returns the mean published window of the flows over the second half of the run.
  task automatic bad_phase(int unsigned ids[$], bad_form_e form, longint unsigned run,
                           output real mean);
    real sum;
    longint unsigned samples, events0, accepted0, rejects;
    int unsigned half_completed[$], stalled;
    profile_t p;
    apply_reset(8);
    wait_init();
    p = make_profile(Rate100M, Rate800G, 12);
    p.wnd_init = 24'd8192;
    p.wnd_ceil = 24'd65536;
    load_profile(1, p);
    create_flows(ids, 1, 6);
    fabric.link_bytes_per_ns[0] = 50.0;
    fabric.ecn_threshold_bytes = 65536.0;
    fabric.delay_ns = 3000;
    fabric.cnp_every = 0;
    bad_form(form);
    events0 = sb.events;
    accepted0 = sb.accepted;
    fabric_on = 1'b1;
    foreach (ids[i]) ring(ids[i], 32'h7000_0000);
    wait_cycles(run / 2);
    foreach (ids[i]) half_completed.push_back(model.flows[ids[i]].completed[0]);
    sum = 0.0;
    samples = 0;
    for (longint unsigned c = 0; c < run / 2; c += 100) begin
      wait_cycles(100);
      foreach (ids[i]) begin
        sum += real'(model.flows[ids[i]].window[0]);
        samples++;
      end
    end
    mean = sum / real'(samples);

    // A stalled flow leaves its bandwidth to the others.
    stalled = stalled_flows(ids, half_completed);
    check(stalled == 0, $sformatf("%s: %0d flows stalled with bytes in flight", form.name(),
                                  stalled));
    check(sb.write_errors == 0, $sformatf("%s: %0d PARAM writes differ from the model",
                                          form.name(), sb.write_errors));
    drain(400000);
    compare_counters();
    rejects = (sb.events - events0) - (sb.accepted - accepted0);
    check(rejects == fabric.junk + fabric.inflated_stale,
          $sformatf("%s: %0d events rejected, %0d bad events and %0d stale samples sent",
                    form.name(), rejects, fabric.junk, fabric.inflated_stale));
    $display("bad feedback %s: mean window %0.0f bytes", form.name(), mean);
    $display("bad feedback %s: %0d dropped, %0d inflated (%0d stale), %0d bad, %0d rejected",
             form.name(), fabric.dropped, fabric.inflated, fabric.inflated_stale, fabric.junk,
             rejects);
    bad_form_off();
  endtask

  function automatic profile_t groups_profile(int unsigned rto_ns);
    profile_t p;
    p = make_profile(Rate100M, Rate800G, 12, rto_ns);
    p.ai = 16'd128;
    p.beta = 8'd200;
    p.target_ns = 24'd1500;
    p.clamp_shift = 3'd3;
    p.wnd_floor = 24'd256;
    p.wnd_init = 24'd4096;
    p.wnd_ceil = 24'd65536;
    p.init_rtt_ns = 24'd3000;
    p.min_window_ns = 32'd200_000;
    p.burst_cycles = 24'd256;
    return p;
  endfunction

  function automatic void groups_fabric(int unsigned ids[$]);
    foreach (ids[i]) begin
      fabric.link_of[ids[i]] = i / 16;
      if (i < 16) fabric.spared[ids[i]] = 1'b1;
    end
    fabric.link_bytes_per_ns[0] = 50.0;
    fabric.link_bytes_per_ns[1] = 50.0;
    fabric.ecn_threshold_bytes = 50.0 * 400.0 * 125.0 / 48.0;
    fabric.delay_ns = cycles_to_ns(600);
    fabric.cnp_every = 0;
  endfunction

  // Starts the groups from reset with new flow IDs and a backlog on every flow, and returns the
  // counts the end-of-run checks are taken against.
  task automatic groups_start(int unsigned rto_ns, bad_form_e form, output int unsigned ids[$],
                              output longint unsigned events0, output longint unsigned accepted0,
                              output longint unsigned errors0);
    apply_reset(8);
    wait_init();
    load_profile(1, groups_profile(rto_ns));
    void'(rand_ids(32, ids));
    create_flows(ids, 1, 7);
    // The first ACKs then come well after init_rtt_ns, so their epoch verdict does not hang on
    // the create times the model cannot see.
    wait_cycles(2000);
    groups_fabric(ids);
    bad_form(form);
    events0 = sb.events;
    accepted0 = sb.accepted;
    errors0 = sb.write_errors;
    fabric_on = 1'b1;
    foreach (ids[i]) ring(ids[i], 32'h7000_0000);
  endtask

  // Two groups of 16 flows at small windows, each group on a 400 Gb/s bottleneck of its own
  // with 600 cycles of propagation and marks above 400 cycles of queue. Group 1 has 20% of its
  // ACKs replaced by bad beats and 1% of its samples inflated. Returns the mean window of each
  // group in packets over cycles 80,000 to 120,000 of the traffic.
  task automatic bad_groups(output real clean, output real bad);
    int unsigned ids[$], completed[$], stalled;
    real sum[2];
    longint unsigned samples, events0, accepted0, errors0, rejects;
    groups_start(1_000_000, BadAckReplaced, ids, events0, accepted0, errors0);
    wait_cycles(80000);
    foreach (ids[i]) completed.push_back(model.flows[ids[i]].completed[0]);
    sum = '{0.0, 0.0};
    samples = 0;
    for (int unsigned c = 0; c < 40000; c += 100) begin
      wait_cycles(100);
      foreach (ids[i]) sum[i/16] += real'(model.flows[ids[i]].window[0]);
      samples++;
    end
    clean = sum[0] / real'(samples * 16 * 4096);
    bad = sum[1] / real'(samples * 16 * 4096);

    stalled = stalled_flows(ids, completed);
    check(stalled == 0, $sformatf("groups: %0d flows stalled with bytes in flight", stalled));
    check(sb.write_errors == 0, $sformatf("groups: %0d PARAM writes differ from the model",
                                          sb.write_errors));
    drain(400000);
    compare_counters();
    rejects = (sb.events - events0) - (sb.accepted - accepted0);
    check(rejects == fabric.junk + fabric.inflated_stale,
          $sformatf("groups: %0d events rejected, %0d bad events and %0d stale samples sent",
                    rejects, fabric.junk, fabric.inflated_stale));
    $display("bad feedback groups: mean window %0.3f packets clean, %0.3f with ACKs replaced",
             clean, bad);
    $display("bad feedback groups: %0d inflated (%0d stale), %0d bad, %0d rejected",
             fabric.inflated, fabric.inflated_stale, fabric.junk, rejects);
    bad_form_off();
  endtask

  // One run of the groups with a retransmit timeout of about two round trips, from reset and
  // with new flow IDs. Group 1 has its ACKs replaced as in bad_groups, or is left clean as a
  // control. A group-1 flow is stalled in a sample when it has bytes in flight and its
  // completed count has not moved for 5,000 cycles.
  task automatic timer_groups_run(string label, bit replace_acks, output atr_groups_tally tally);
    int unsigned ids[$], completed[$], last_completed[$], stalled;
    longint unsigned last_progress[$];
    longint unsigned events0, accepted0, rejects, timeouts0, errors0;
    tally = new();
    groups_start(10_000, replace_acks ? BadAckReplaced : BadClean, ids, events0, accepted0,
                 errors0);
    foreach (ids[i]) begin
      last_completed.push_back(model.flows[ids[i]].completed[0]);
      last_progress.push_back(cycle);
    end
    timeouts0 = 0;

    // samples over cycles 80,000 to 120,000
    for (int unsigned c = 100; c <= 120000; c += 100) begin
      wait_cycles(100);
      if (c == 80000) begin
        foreach (ids[i]) completed.push_back(model.flows[ids[i]].completed[0]);
        timeouts0 = model.counter[CntTimeouts];
      end
      for (int i = 16; i < 32; i++) begin
        if (model.flows[ids[i]].completed[0] != last_completed[i]) begin
          last_completed[i] = model.flows[ids[i]].completed[0];
          last_progress[i] = cycle;
        end
      end
      if (c <= 80000) continue;
      foreach (ids[i]) begin
        atr_model_flow f;
        real window;
        f = model.flows[ids[i]];
        window = real'(f.window[0]) / 4096.0;
        tally.window[i/16] += window;
        if (i < 16) continue;
        if (f.granted[0] != f.completed[0] && cycle - last_progress[i] >= 5000) begin
          tally.stalled++;
          tally.stalled_window += window;
        end else begin
          tally.active_window += window;
        end
        tally.debt += real'(int'(fabric.receiver_position(ids[i], 0) - f.completed[0])) / 4096.0;
      end
      tally.samples++;
    end
    foreach (ids[i]) begin
      tally.delivered[i/16] += real'(model.flows[ids[i]].completed[0] - completed[i]);
    end
    tally.link_bytes = fabric.link_bytes_per_ns[0] * real'(cycles_to_ns(40000));
    tally.timeouts = model.counter[CntTimeouts];
    tally.window_timeouts = tally.timeouts - timeouts0;
    tally.path_failures = model.counter[CntPathFailures];
    stalled = stalled_flows(ids, completed);
    check(stalled == 0, $sformatf("%s: %0d flows stalled with bytes in flight", label, stalled));

    // A flow with bytes in flight keeps timing out and granting once the fabric stops, so the
    // timers are turned off by a commit before the drain. Destroying the flows instead races
    // their timeouts, which the scoreboard cannot place between a destroy's push and its
    // completion.
    bad_form_off();
    load_profile(1, groups_profile(0));
    drain(400000);
    check(sb.write_errors == errors0, $sformatf("%s: %0d PARAM writes differ from the model",
                                                label, sb.write_errors - errors0));
    compare_counters();
    rejects = (sb.events - events0) - (sb.accepted - accepted0);
    check(rejects == fabric.junk + fabric.inflated_stale,
          $sformatf("%s: %0d events rejected, %0d bad events and %0d stale samples sent",
                    label, rejects, fabric.junk, fabric.inflated_stale));
    $display("%s: %0d inflated (%0d stale), %0d bad, %0d rejected", label, fabric.inflated,
             fabric.inflated_stale, fabric.junk, rejects);
  endtask

  // Four runs with group 1's ACKs replaced and four with both groups clean, each set checked on
  // its means over the four runs.
  task automatic timer_groups();
    atr_groups_tally total[2];
    string name[2];
    name = '{"timer", "timer control"};
    for (int set = 0; set < 2; set++) begin
      total[set] = new();
      for (int r = 1; r <= 4; r++) begin
        atr_groups_tally run;
        string label;
        label = $sformatf("%s run %0d", name[set], r);
        timer_groups_run(label, set == 0, run);
        run.print(label);
        total[set].add(run);
      end
      total[set].print($sformatf("%s over 4 runs", name[set]));
    end
    check(total[0].mean(1) >= 0.9 * total[0].mean(0) &&
          total[0].mean(1) <= 1.1 * total[0].mean(0),
          $sformatf("timer: small windows with 20%% of ACKs replaced %0.3f packets, clean group %0.3f",
                    total[0].mean(1), total[0].mean(0)));
    check(total[1].mean(1) >= 0.9 * total[1].mean(0) &&
          total[1].mean(1) <= 1.1 * total[1].mean(0),
          $sformatf("timer control: group 1 clean %0.3f packets, group 0 %0.3f",
                    total[1].mean(1), total[1].mean(0)));
  endtask

  task automatic test_badfb();
    int unsigned ids[$];
    real clean, added, dropped, replaced, acks_replaced, group_clean, group_bad;
    longint unsigned run;
    string which;
    if (!$value$plusargs("CYCLES=%d", run)) run = 200000;
    if (!$value$plusargs("CASE=%s", which)) which = "all";
    if (which == "all" || which == "phases") begin
      void'(rand_ids(8, ids));
      bad_phase(ids, BadClean, run, clean);
      bad_phase(ids, BadAdded, run, added);
      bad_phase(ids, BadDropped, run, dropped);
      bad_phase(ids, BadReplaced, run, replaced);
      bad_phase(ids, BadAckReplaced, run, acks_replaced);
      check(added >= 0.9 * clean && added <= 1.1 * clean,
            $sformatf("window with bad events added %0.0f, clean %0.0f", added, clean));
      check(dropped >= 0.9 * clean && dropped <= 1.1 * clean,
            $sformatf("window with 20%% of ACKs dropped %0.0f, clean %0.0f", dropped, clean));
      check(replaced >= 0.9 * clean && replaced <= 1.1 * clean,
            $sformatf("window with 20%% of events replaced by bad ones %0.0f, clean %0.0f",
                      replaced, clean));
      check(acks_replaced >= 0.9 * clean && acks_replaced <= 1.1 * clean,
            $sformatf("window with 20%% of ACKs replaced by bad ones %0.0f, clean %0.0f",
                      acks_replaced, clean));
    end
    if (which == "timer") timer_groups();
    if (which == "all" || which == "groups") begin
      bad_groups(group_clean, group_bad);
      check(group_bad >= 0.9 * group_clean && group_bad <= 1.1 * group_clean,
            $sformatf("small windows with 20%% of ACKs replaced %0.3f packets, clean group %0.3f",
                      group_bad, group_clean));
    end
  endtask

  // DOORBELLS
  task automatic test_doorbell();
    int unsigned flow;
    longint unsigned start;
    profile_t p;
    p = make_profile(32'h0C80_0000, 32'h0C80_0000, 12);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    load_profile(2, p);
    flow = 4000;
    create_flows('{flow}, 2, 3);
    fabric.link_bytes_per_ns[0] = 400.0;
    fabric.delay_ns = 2000;
    fabric_on = 1'b1;
    ring(flow, 100_000);
    ring(flow, 50_000);
    ring(flow, 100_000);
    ring(flow, 100_000 + 32'h8000_0000);
    start = cycle;
    while (db.queue.size() > 0) @(negedge clk);
    while (model.backlog(flow) != 0 && cycle - start < 100000) @(negedge clk);
    wait_cycles(20000);
    check(model.flows[flow].granted_flow == 100_000,
          $sformatf("granted %0d bytes for a count of 100,000", model.flows[flow].granted_flow));
    check(model.counter[CntDoorbellStale] == 3, "late, duplicated and far doorbells ignored");
    $display("doorbell: granted %0d, window %0d, outstanding %0d", model.flows[flow].granted_flow,
             model.flows[flow].window[0], model.flows[flow].granted[0] - model.flows[flow].completed[0]);
    ring(flow, 200_000);
    start = cycle;
    // the driver empties its queue before the beat transfers, so wait for the model's count
    while (db.queue.size() > 0 || model.flows[flow].prod != 200_000) @(negedge clk);
    while (model.backlog(flow) != 0 && cycle - start < 100000) @(negedge clk);
    wait_cycles(2000);
    check(model.flows[flow].granted_flow == 200_000,
          $sformatf("grants resume after a later doorbell: granted %0d of 200,000",
                    model.flows[flow].granted_flow));
    drain(100000);
    compare_counters();
  endtask

  // RESET
  task automatic test_reset();
    int unsigned ids[$];
    bit [31:0] value;
    bit [1:0] resp;
    fb_desc_t d;
    db_desc_t b;
    profile_t p;
    // traffic, then a reset in the middle of it
    p = make_profile(Rate100M, Rate800G, 12);
    load_profile(1, p);
    void'(rand_ids(32, ids));
    create_flows(ids, 1, 1);
    fabric.link_bytes_per_ns[0] = 50.0;
    fabric.delay_ns = 2000;
    fabric_on = 1'b1;
    foreach (ids[i]) ring(ids[i], 32'h1000_0000);
    wait_cycles(64'(20000 + $urandom_range(1000)));
    check(sink.grants > 0 && sb.accepted > 0, "traffic before the reset");

    // offer a beat on every port in the first cycle after the reset ends
    @(negedge clk);
    bus.rst_n = 1'b0;
    fb.flush();
    db.queue.delete();
    fabric.reset();
    fabric_on = 1'b0;
    cmd_pending.delete();
    repeat (5) @(negedge clk);
    model.reset();
    sb.reset();
    first_fb_ready = 0;
    first_db_ready = 0;
    d = '0;
    d.kind = FbCnp;
    d.flow = 16'(ids[0]);
    d.gen = 8'd1;
    fb.queue.push_back(d);
    b = '0;
    b.flow = 16'(ids[0]);
    b.gen = 8'd1;
    b.count = 32'd1000;
    db.queue.push_back(b);
    sink.stall_percent = 0;
    @(negedge clk);
    bus.rst_n = 1'b1;
    reset_release_cycle = cycle;
    sb.release_cycle = cycle;
    axil.read(RegId, value, resp, 1'b1);
    check(resp == 2'b00 && value == IdValue, $sformatf("ID right after reset: %h", value));
    axil.read(RegStatus, value, resp);
    check(resp == 2'b00 && !value[0], "STATUS.init_done is 0 during the sweep");
    axil.read(RegCounterBase + 16'(4 * 16), value, resp);
    check(value == 0, "event counter cleared by reset");
    wait_init();
    wait_cycles(100);
    check(model.counter[32'(RejNoFlow)] == 1 && model.counter[CntDoorbellGen] == 1,
          "beats offered across the reset are taken after the sweep and rejected");
    compare_counters();
    axil.read(RegActiveBase + 16'(64 * 1), value, resp);
    check(value == 0, "active profile cleared by reset");
    check(reset_violations == 0, $sformatf("%0d outputs active in reset or the sweep",
                                           reset_violations));

    // the flows are gone: build again and run
    load_profile(1, p);
    create_flows(ids, 1, 2);
    fabric_on = 1'b1;
    foreach (ids[i]) ring(ids[i], 32'h0100_0000);
    wait_cycles(20000);
    check(sb.accepted > 0, "traffic after the reset");
    drain(400000);
    compare_counters();
  endtask

  // REGISTERS
  task automatic check_read(bit [15:0] addr, string what);
    bit [31:0] value, want;
    bit [1:0] resp;
    bit ok;
    want = model.reg_read(addr, ok);
    axil.read(addr, value, resp);
    check(resp == (ok ? 2'b00 : 2'b10) && value == want,
          $sformatf("%s %h: %h resp %0d, expected %h resp %0d", what, addr, value, resp, want,
                    ok ? 0 : 2));
  endtask

  task automatic test_regs();
    bit [31:0] value;
    bit [1:0] resp;
    bit [15:0] unmapped[10] = '{16'h000C, 16'h0030, 16'h0060, 16'h0300, 16'h0580, 16'h1038,
                                16'h103C, 16'h2038, 16'h3000, 16'hFFFC};
    bit [15:0] readonly[9] = '{RegId, RegVersion, RegBuild, RegStatus, RegCmdStatus,
                               RegCplStatus, 16'h0400, 16'h046C, 16'h2000};
    int unsigned flow, pushed;

    // reset values
    foreach (readonly[i]) if (readonly[i] != RegStatus && readonly[i] != RegCmdStatus) check_read(readonly[i], "reset value");
    axil.read_value(RegStatus, value);
    check(value == 32'd1, $sformatf("STATUS after the sweep %h", value));
    foreach (unmapped[i]) check_read(unmapped[i], "unmapped read");
    for (int a = 'h20; a <= 'h28; a += 4) check_read(16'(a), "reset value");
    for (int a = 'h40; a < 'h60; a += 4) check_read(16'(a), "reset value");
    for (int a = 'h80; a <= 'h84; a += 4) check_read(16'(a), "reset value");
    for (int a = 'h100; a <= 'h108; a += 4) check_read(16'(a), "reset value");
    check_read(RegCplData, "reset value");
    for (int a = 'h400; a < 'h480; a += 4) check_read(16'(a), "reset value");
    for (int p = 0; p < 16; p++) begin
      for (int w = 0; w < 16; w++) begin
        check_read(16'('h1000 + 64 * p + 4 * w), "shadow");
        check_read(16'('h2000 + 64 * p + 4 * w), "active");
      end
    end

    if (SpillEn) spill_regs();

    // read and write back, with reserved bits
    for (int i = 0; i < 40; i++) begin
      bit [15:0] addrs[9] = '{RegClockScale, RegMaxRtt, RegSeqAhead, RegClassQuantum + 16'(4 * (i % 8)),
                              RegIrqEnable, RegCmdArg0, RegCmdArg1, RegCmdArg2,
                              16'('h1000 + 64 * (i % 16) + 4 * (i % 14))};
      foreach (addrs[k]) begin
        reg_write(addrs[k], $urandom());
        check_read(addrs[k], "read back");
      end
    end
    reg_write(RegClockScale, ClockScaleReset);
    reg_write(RegMaxRtt, 32'(MaxRttReset));
    reg_write(RegSeqAhead, 32'(SeqAheadReset));
    reg_write(RegIrqEnable, 32'd0);

    // SLVERR
    foreach (unmapped[i]) begin
      axil.write(unmapped[i], 32'hFFFF_FFFF, resp);
      check(resp == 2'b10, $sformatf("unmapped write %h: response %0d", unmapped[i], resp));
    end
    foreach (readonly[i]) begin
      axil.write(readonly[i], 32'hFFFF_FFFF, resp);
      check(resp == 2'b10, $sformatf("read-only write %h: response %0d", readonly[i], resp));
    end
    axil.write(RegCplData, 32'hFFFF_FFFF, resp);
    check(resp == 2'b10, "write to CPL_DATA");
    axil.write(RegMaxRtt, 32'h0000_1234, resp, 4'h3);
    check(resp == 2'b10, "partial strobe");
    axil.write(16'h1004, 32'h0000_1234, resp, 4'h0);
    check(resp == 2'b10, "empty strobe");
    foreach (readonly[i]) if (readonly[i] != RegStatus && readonly[i] != RegCmdStatus) check_read(readonly[i], "after SLVERR");
    check_read(RegMaxRtt, "after a partial strobe");
    check_read(16'h1004, "after an empty strobe");

    // write and read pending together: the write goes first
    fork
      axil.write(RegClockScale, 32'h0055_5555, resp);
      begin
        bit [1:0] r;
        axil.read(RegClockScale, value, r);
      end
    join
    void'(model.reg_write(RegClockScale, 32'h0055_5555, 4'hF));
    check(value == 32'h0055_5555, $sformatf("read beside a write returned %h", value));
    reg_write(RegClockScale, ClockScaleReset);

    // command statuses
    load_profile(1, make_profile(Rate100M, Rate800G, 12));
    reg_write(RegIrqEnable, 32'h1F);
    flow = 12;
    begin
      cmd_t list[10];
      list[0] = make_cmd(CmdCreate, flow, 1, 1);
      list[1] = make_cmd(CmdCreate, flow, 2, 1);  // EXISTS
      list[2] = make_cmd(CmdModify, flow, 2, 1);  // NO_FLOW
      list[3] = make_cmd(CmdModify, flow, 1, 7);  // BAD_PROFILE
      list[4] = make_cmd(CmdCreate, flow + 1, 1, 1, 0);  // BAD_ARG paths 0
      list[5] = make_cmd(CmdCreate, flow + 1, 1, 7, 2);  // BAD_ARG before BAD_PROFILE
      list[6] = make_cmd(CmdNone, flow + 1, 1, 1);  // BAD_ARG opcode
      list[7] = make_cmd(CmdCreate, 1 << FlowSpaceLog2, 1, 1);  // BAD_ARG flow range
      list[8] = make_cmd(CmdDestroy, flow, 1, 1);
      list[9] = make_cmd(CmdDestroy, flow, 1, 1);  // NO_FLOW
      foreach (list[i]) begin
        push_command(list[i], resp);
        check(resp == 2'b00, "push");
        collect(1);
      end
    end
    axil.read_value(RegIrqStatus, value);
    check(value[0] == 1'b1 && bus.irq == 1'b1, "completion interrupt raised");
    reg_write(RegIrqStatus, 32'h1);
    wait_cycles(2);
    check(bus.irq == 1'b0, "interrupt cleared by write-one");

    // command overflow: 16 completions unread and 16 commands waiting fill both queues
    // Commands taken from the queue by the lanes wait in flight, so more than 32 pushes can
    // pass before the queue itself is full.
    pushed = 0;
    for (int i = 0; i < 120; i++) begin
      push_command(make_cmd(CmdCreate, 100 + i, 1, 1), resp);
      if (resp != 2'b00) break;
      pushed++;
    end
    axil.read_value(RegCmdStatus, value);
    check(value[8] == 1'b1 && value[4:0] == 5'd16, $sformatf("CMD_STATUS after SLVERR %h", value));
    axil.read_value(RegCplStatus, value);
    check(value[4:0] == 5'd16, $sformatf("CPL_STATUS %h", value));
    $display("command overflow after %0d pushes", pushed);
    check(pushed >= 32 && pushed < 120, $sformatf("%0d pushes accepted before SLVERR", pushed));
    axil.read_value(RegIrqStatus, value);
    check(value[1] == 1'b1, "overflow interrupt");
    model.irq_status[IrqCmdOverflow] = 1'b1;
    collect(pushed);
    axil.read_value(RegCplData, value);
    check(value == 0, "completion queue empty");

    // misaligned addresses are unmapped
    reg_write(16'h1008 + 16'(64 * 5), 32'h0012_3456);
    begin
      bit [15:0] misaligned[12] = '{16'h0001, 16'h0022, 16'h0023, 16'h0025, 16'h0102, 16'h010D,
                                    16'h0111, 16'h0201, 16'h0403, 16'h0482, 16'h1009, 16'h2002};
      foreach (misaligned[i]) check_read(misaligned[i], "misaligned read");
      foreach (misaligned[i]) reg_write(misaligned[i], 32'hFFFF_FFFF);
    end
    check_read(RegClockScale, "after a misaligned write");
    check_read(RegMaxRtt, "after a misaligned write");
    check_read(RegCmdArg0, "after a misaligned write");
    check_read(16'h1008, "after a misaligned write");
    for (int p = 0; p < 16; p++) check_read(16'('h2000 + 64 * p), "active after a misaligned commit");
    check_read(16'h2008 + 16'(64 * 5), "active after a misaligned commit");

    // write-only registers read as 0 and do nothing
    check_read(RegCmdPush, "write-only read");
    check_read(RegProfileCommit, "write-only read");
    check_read(RegCounterClear, "write-only read");
    wait_cycles(300);
    axil.read_value(RegCmdStatus, value);
    check(value == 0, $sformatf("CMD_STATUS %h after a misaligned push and a read of CMD_PUSH",
                                value));
    axil.read_value(RegCplStatus, value);
    check(value == 0, $sformatf("CPL_STATUS %h after a misaligned push and a read of CMD_PUSH",
                                value));
    check_read(RegCplData, "no completion");
    check_read(16'h2008 + 16'(64 * 5), "active after a read of PROFILE_COMMIT");
    check(model.counter[CntCommands] > 0, "a counter is nonzero before the reads");
    compare_counters();

    // a read that arrives with or after a write's address waits for the write
    begin
      bit [31:0] values[4] = '{32'h0011_1111, 32'h0022_2222, 32'h0033_3333, 32'h0044_4444};
      int unsigned w_delays[4] = '{3, 4, 0, 6};
      int unsigned b_delays[4] = '{0, 2, 8, 5};
      for (int k = 0; k < 4; k++) begin
        bit [1:0] wresp, rresp;
        bit [31:0] got;
        longint unsigned aw_before;
        aw_before = axil.aw_count;
        fork
          axil.write_split(RegClockScale, values[k], w_delays[k], b_delays[k], wresp);
          begin
            // case 0 offers the read with the address, the others after its handshake
            if (k != 0) begin
              while (axil.aw_count == aw_before) @(negedge clk);
            end
            axil.read(RegClockScale, got, rresp);
          end
        join
        void'(model.reg_write(RegClockScale, values[k], 4'hF));
        check(wresp == 2'b00 && rresp == 2'b00 && got == values[k],
              $sformatf("read %s the address of a write with data %0d cycles late and bready %0d: %h resp %0d, written %h",
                        k == 0 ? "with" : "after", w_delays[k], b_delays[k], got, rresp,
                        values[k]));
      end
    end
    reg_write(RegClockScale, ClockScaleReset);

    // profile commit between events
    begin
      profile_t a, b;
      fb_desc_t d;
      a = make_profile(Rate100M, Rate800G, 12);
      b = a;
      b.rate_min = 32'h0A00_0000;
      b.rate_max = 32'h0A00_0000;
      load_profile(8, a);
      create_flows('{500}, 8, 1);
      d = '0;
      d.kind = FbCnp;
      d.flow = 16'd500;
      d.gen = 8'd1;
      d.seq = 16'd10;
      fb.queue.push_back(d);
      wait_cycles(100);
      load_profile(8, b, 1'b0);
      reg_write(RegProfileCommit, 32'h100);
      wait_cycles(40);
      d.seq = 16'd11;
      fb.queue.push_back(d);
      wait_cycles(100);
    end
    reg_write(RegCounterClear, 32'd1);
    compare_counters();
  endtask

  // DIRECTED HELPERS
  // Each call takes one cycle and offers its beat in the next one, so consecutive calls give
  // back-to-back beats.
  task automatic fb_send(fb_desc_t d);
    @(negedge clk);
    #(SampleDelay + 2);
    fb.queue.push_back(d);
  endtask

  task automatic db_send(int unsigned flow, int unsigned count);
    @(negedge clk);
    #(SampleDelay + 2);
    ring(flow, count);
  endtask

  // An ACK of every byte granted on path 0 so far, with an RTT sample of sample_ns.
  function automatic fb_desc_t make_ack(int unsigned flow, int unsigned sample_ns);
    fb_desc_t d;
    d = '0;
    d.kind = FbAck;
    d.flow = 16'(flow);
    d.gen = flow_gen[flow];
    d.seq = fabric.next_seq(flow);
    d.pos = model.flows[flow].granted[0];
    d.ts_echo = bus.time_ns[31:0] - 32'(sample_ns);
    return d;
  endfunction

  task automatic wait_granted(int unsigned flow, int unsigned bytes, longint unsigned limit,
                              output bit ok);
    longint unsigned start;
    start = cycle;
    ok = 1'b0;
    if (!model.flows.exists(flow)) return;
    while (model.flows[flow].granted_flow != bytes && cycle - start < limit) @(negedge clk);
    ok = model.flows[flow].granted_flow == bytes;
  endtask

  // GRANT LANE RACES
  // One flow at a fixed 300 Gb/s with a window of 0, so the one-packet allowance of the open
  // test admits one budget, a grant closes the path and the next pop comes about 42 cycles
  // later. Every round starts idle with nothing in flight.
  localparam int unsigned RaceBudget = 4096;

  // A fresh flow for every round, so one lost wakeup does not strand the rounds after it.
  task automatic race_setup(int unsigned first, int unsigned count, ref int unsigned ids[$]);
    profile_t p;
    p = make_profile(300 * 32'h0020_0000, 300 * 32'h0020_0000, 12);
    p.wnd_init = 24'd0;
    p.wnd_floor = 24'd0;
    p.wnd_ceil = 24'd0;
    load_profile(10, p);
    ids.delete();
    for (int unsigned i = 0; i < count; i++) ids.push_back(first + i);
    create_flows(ids, 10, 7);
    wait_cycles(2000);
  endtask

  // kind 0: second doorbell offset cycles after the first, ACK after the first grant
  // kind 1: backlog of two budgets, ACK offset cycles after the first grant
  // kind 2: second doorbell offset cycles after the first grant, ACK delay cycles later
  task automatic race_round(int unsigned flow, int unsigned kind, int unsigned offset,
                            int unsigned delay, ref int unsigned stranded);
    bit ok;
    longint unsigned g1;
    case (kind)
      0: begin
        db_send(flow, RaceBudget);
        wait_cycles(64'(offset));
        db_send(flow, 2 * RaceBudget);
      end
      default: db_send(flow, RaceBudget * (kind == 1 ? 2 : 1));
    endcase
    wait_granted(flow, RaceBudget, 4000, ok);
    check(ok, $sformatf("race kind %0d offset %0d: first grant", kind, offset));
    g1 = cycle;
    case (kind)
      0: begin
        wait_cycles(64'(offset) % 8 + 8);
        fb_send(make_ack(flow, 1500));
      end
      1: begin
        wait_cycles(64'(offset));
        fb_send(make_ack(flow, 1500));
      end
      default: begin
        wait_cycles(64'(offset));
        db_send(flow, 2 * RaceBudget);
        wait_cycles(64'(delay));
        while (cycle < g1 + 8) @(negedge clk);
        fb_send(make_ack(flow, 1500));
      end
    endcase
    wait_granted(flow, 2 * RaceBudget, 6000, ok);
    if (!ok) begin
      stranded++;
      if (stranded <= 10) begin
        check(1'b0, $sformatf("race kind %0d offset %0d delay %0d flow %0d: first grant at %0d, backlog %0d stranded, window %0d, outstanding %0d",
                              kind, offset, delay, flow, g1, model.backlog(flow),
                              model.flows[flow].window[0],
                              model.flows[flow].granted[0] - model.flows[flow].completed[0]));
      end
    end else begin
      wait_cycles(12);
      fb_send(make_ack(flow, 1500));
    end
    wait_cycles(60);
    fabric.flight.delete();
  endtask

  task automatic test_race_db();
    int unsigned ids[$], stranded, rounds;
    int unsigned delays[5] = '{0, 1, 3, 6, 10};
    race_setup(2000, 32 + 5 * 64, ids);
    stranded = 0;
    rounds = 0;
    for (int unsigned k = 0; k < 32; k++) race_round(ids[rounds++], 0, k, 0, stranded);
    foreach (delays[d]) begin
      for (int unsigned k = 0; k < 64; k++) race_round(ids[rounds++], 2, k, delays[d], stranded);
    end
    $display("race_db: %0d rounds, %0d with stranded backlog", rounds, stranded);
    check(stranded == 0, $sformatf("%0d of %0d rounds left backlog stranded", stranded, rounds));
    wait_cycles(200);
    compare_counters();
  endtask

  task automatic test_race_ack();
    int unsigned ids[$], stranded, rounds, flow;
    bit ok;
    race_setup(2000, 72 + 60, ids);
    stranded = 0;
    rounds = 0;
    for (int unsigned k = 8; k < 80; k++) race_round(ids[rounds++], 1, k, 0, stranded);

    // ACK-clocked: each ACK from the fabric reopens the window near a blocked decision
    fabric.link_bytes_per_ns[0] = 400.0;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.flight.delete();
    fabric_on = 1'b1;
    for (int unsigned delay = 20; delay < 200; delay += 3) begin
      flow = ids[rounds++];
      fabric.delay_ns = 64'(delay);
      ring(flow, 20 * RaceBudget);
      wait_granted(flow, 20 * RaceBudget, 40000, ok);
      if (!ok) begin
        stranded++;
        if (stranded <= 10) begin
          check(1'b0, $sformatf("ACK delay %0d ns flow %0d: backlog %0d stranded", delay, flow,
                                model.backlog(flow)));
        end
      end
      wait_cycles(400);
    end
    $display("race_ack: %0d rounds, %0d with stranded backlog", rounds, stranded);
    check(stranded == 0, $sformatf("%0d of %0d rounds left backlog stranded", stranded, rounds));
    drain(100000, 1'b0);
    compare_counters(1'b1);
  endtask

  // DESTROY AND RECREATE UNDER TRAFFIC
  task automatic test_churn();
    int unsigned ids[$];
    profile_t p;
    bit ok;
    p = make_profile(Rate100M, 10 * 32'h0020_0000, 12);
    p.wnd_init = 24'd65536;
    p.wnd_ceil = 24'hFF_FFFF;
    load_profile(1, p);
    void'(rand_ids(16, ids));
    create_flows(ids, 1, 1);
    fabric.link_bytes_per_ns[0] = 100.0;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.delay_ns = 2000;
    fabric_on = 1'b1;
    foreach (ids[i]) ring(ids[i], 32'h1000_0000);
    wait_cycles(20000);
    for (int round = 0; round < 8; round++) begin
      int unsigned x, old_gen, gen_rejects, db_rejects, noflow_rejects;
      fb_desc_t d;
      x = ids[round];
      old_gen = 32'(flow_gen[x]);

      // quiet the flow's feedback, then destroy it while it waits in the wheel
      fabric.mute[x] = 1'b1;
      while (fb_queued(x)) @(negedge clk);
      wait_cycles(30);
      check(model.backlog(x) > 0, $sformatf("flow %0d has backlog at its destroy", x));
      run_command(make_cmd(CmdDestroy, x, old_gen, 1));
      noflow_rejects = int'(model.counter[32'(RejNoFlow)]);
      db_rejects = int'(model.counter[CntDoorbellGen]);
      d = '0;
      d.kind = FbCnp;
      d.flow = 16'(x);
      d.gen = 8'(old_gen);
      d.seq = fabric.next_seq(x);
      fb.queue.push_back(d);
      ring(x, 32'h2000_0000);
      wait_cycles(64'(50 + $urandom_range(400)));
      check(int'(model.counter[32'(RejNoFlow)]) == noflow_rejects + 1,
            "event for a destroyed flow rejected");
      check(int'(model.counter[CntDoorbellGen]) == db_rejects + 1,
            "doorbell for a destroyed flow rejected");

      // recreate under the next generation, which starts from zero counts
      create_flows('{x}, 1, (old_gen + 1) % 256);
      for (int k = 0; k < 8; k++) fabric.position.delete(fabric.key(x, k));
      check(model.flows[x].granted_flow == 0 && model.flows[x].prod == 0,
            "recreated flow starts at zero");
      gen_rejects = int'(model.counter[32'(RejGen)]);
      d.gen = 8'(old_gen);
      d.seq = fabric.next_seq(x);
      fb.queue.push_back(d);
      fabric.mute.delete(x);
      ring(x, 3 * 4096 + 1000);
      wait_granted(x, 3 * 4096 + 1000, 20000, ok);
      check(ok, $sformatf("recreated flow %0d granted %0d of %0d bytes", x,
                          model.flows[x].granted_flow, 3 * 4096 + 1000));
      check(int'(model.counter[32'(RejGen)]) >= gen_rejects + 1,
            "event with the old generation rejected");
      ring(x, 32'h1000_0000);
      wait_cycles(3000);
    end
    check(sb.write_errors == 0 && sb.grant_errors == 0,
          $sformatf("%0d PARAM writes and %0d grants differ from the model", sb.write_errors,
                    sb.grant_errors));
    drain(400000, 1'b0);
    compare_counters(1'b1);
  endtask

  function automatic bit fb_queued(int unsigned flow);
    foreach (fb.queue[i]) if (int'(fb.queue[i].flow) == int'(flow)) return 1'b1;
    return 1'b0;
  endfunction

  // LATE AND DUPLICATED DOORBELLS
  task automatic test_doorbell_dup();
    int unsigned ids[$];
    int unsigned counts[int unsigned][$];
    db_desc_t stream[$];
    profile_t p;
    longint unsigned start;
    int unsigned late, dup;
    p = make_profile(100 * 32'h0020_0000, 100 * 32'h0020_0000, 12);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    load_profile(2, p);
    void'(rand_ids(8, ids));
    create_flows(ids, 2, 5);
    wait_cycles(2000);
    fabric.link_bytes_per_ns[0] = 400.0;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.delay_ns = 1000;
    fabric_on = 1'b1;
    late = 0;
    dup = 0;
    foreach (ids[i]) begin
      int unsigned c;
      c = 0;
      for (int s = 0; s < 16; s++) begin
        c += 1 + $urandom_range(30000);
        counts[ids[i]].push_back(c);
      end
    end

    // each count in order, with duplicates and late copies of older counts mixed in
    for (int s = 0; s < 16; s++) begin
      foreach (ids[i]) begin
        db_desc_t d;
        d = '0;
        d.flow = 16'(ids[i]);
        d.gen = 8'd5;
        d.count = counts[ids[i]][s];
        stream.push_back(d);
        if ($urandom_range(99) < 40) begin
          stream.push_back(d);
          dup++;
        end
        if (s > 0 && $urandom_range(99) < 40) begin
          d.count = counts[ids[i]][$urandom_range(s - 1)];
          stream.push_back(d);
          late++;
        end
      end
    end
    db.idle_percent = 97;
    foreach (stream[i]) db.queue.push_back(stream[i]);
    start = cycle;
    while (db.queue.size() > 0 && cycle - start < 2_000_000) @(negedge clk);
    foreach (ids[i]) begin
      bit ok;
      wait_granted(ids[i], counts[ids[i]][15], 100000, ok);
      check(ok, $sformatf("flow %0d granted %0d, last count %0d", ids[i],
                          model.flows[ids[i]].granted_flow, counts[ids[i]][15]));
    end
    db.idle_percent = 0;
    wait_cycles(5000);
    foreach (ids[i]) begin
      check(model.flows[ids[i]].granted_flow == counts[ids[i]][15],
            $sformatf("flow %0d: granted %0d after its last count %0d", ids[i],
                      model.flows[ids[i]].granted_flow, counts[ids[i]][15]));
    end
    $display("doorbell_dup: %0d doorbells, %0d duplicated, %0d late, %0d ignored", stream.size(),
             dup, late, model.counter[CntDoorbellStale]);
    check(model.counter[CntDoorbellStale] >= 64'(dup + late), "every duplicate and late doorbell ignored");
    drain(100000);
    compare_counters();
  endtask

  // PROFILE COMMIT AND COMMANDS BESIDE FEEDBACK
  bit background_on = 1'b0;
  int unsigned background_flows[$];

  // ACKs and CNPs of other flows in every cycle, none for the flows under test.
  task automatic background();
    forever begin
      @(negedge clk);
      #(SampleDelay + 2);
      if (background_on && fb.queue.size() < 2 && background_flows.size() > 0) begin
        fb_desc_t d;
        int unsigned f;
        f = background_flows[$urandom_range(background_flows.size() - 1)];
        d = '0;
        d.kind = ($urandom_range(3) == 0) ? FbCnp : FbAck;
        d.ecn = 1'($urandom_range(1));
        d.flow = 16'(f);
        d.gen = flow_gen[f];
        d.seq = fabric.next_seq(f);
        d.pos = model.flows[f].completed[0];
        d.ts_echo = bus.time_ns[31:0] - 32'(200 + $urandom_range(3000));
        fb.queue.push_back(d);
      end
    end
  endtask

  function automatic fb_desc_t profile_event(int unsigned flow);
    fb_desc_t d;
    d = '0;
    d.kind = ($urandom_range(2) == 0) ? FbCnp : FbAck;
    d.ecn = 1'($urandom_range(1));
    d.flow = 16'(flow);
    d.gen = flow_gen[flow];
    d.seq = fabric.next_seq(flow);
    d.ts_echo = bus.time_ns[31:0] - 32'(500 + $urandom_range(5000));
    return d;
  endfunction

  task automatic test_profile();
    int unsigned others[$], flow, cmd_flow;
    profile_t a, b, set[4];
    bit live;
    int unsigned cmd_gen, before_aw, between, after_b;
    a = make_profile(Rate100M, Rate800G, 12);
    a.min_window_ns = 32'd2000;
    set[0] = a;
    set[1] = a;
    set[1].ai = 16'd1024;
    set[1].beta = 8'd255;
    set[1].target_ns = 24'd100;
    set[1].rate_max = 32'h0800_0000;
    set[2] = a;
    set[2].wnd_floor = 24'd8192;
    set[2].clamp_shift = 3'd1;
    set[2].srtt_shift = 3'd1;
    set[2].alpha_shift = 4'd1;
    set[3] = a;
    set[3].rate_min = 32'h0100_0000;
    set[3].mtu_log2 = 4'd10;
    set[3].init_rtt_ns = 24'd100;
    load_profile(8, a);
    load_profile(9, a);
    flow = 40;
    cmd_flow = 44;
    create_flows('{flow}, 8, 1);
    void'(rand_ids(24, others));
    foreach (others[i]) begin
      if (others[i] == flow || others[i] % 64 == cmd_flow % 64) continue;
      background_flows.push_back(others[i]);
    end
    create_flows(background_flows, 9, 2);
    wait_cycles(2000);
    fork
      background();
    join_none
    background_on = 1'b1;
    live = 1'b0;
    cmd_gen = 1;
    before_aw = 0;
    between = 0;
    after_b = 0;
    for (int round = 0; round < 24; round++) begin
      longint unsigned early, late, aw, resp_cycle;
      bit committed;
      // shadow written ahead, so the commit is one write
      load_profile(8, set[(round + 1) % 4], 1'b0);

      // strictly before the window
      for (int k = 0; k < 3; k++) begin
        fb_send(profile_event(flow));
        wait_cycles(64'(k));
      end
      while (fb_queued(flow) || (bus.fb_valid && int'(bus.fb_data[23:8]) == int'(flow)))
        @(negedge clk);
      early = sb.fb_cycle[flow];
      wait_cycles(4);

      // through the window, either set
      // Events are spaced by more than half the publish latency, so few histories are open at
      // once. Back-to-back events would double them with every event until the writes catch up.
      sb.profile_window_open(flow, model.active[8], model.shadow[8]);
      committed = 1'b0;
      fork
        begin
          wait_cycles(64'(28 + $urandom_range(4)));
          reg_write(RegProfileCommit, 32'h100);
          committed = 1'b1;
        end
        begin
          while (!committed || cycle + 12 < axil.b_cycle + 32) begin
            fb_send(profile_event(flow));
            wait_cycles(64'(6 + $urandom_range(10)));
          end
        end
      join
      while (fb_queued(flow) || (bus.fb_valid && int'(bus.fb_data[23:8]) == int'(flow)))
        @(negedge clk);
      aw = axil.aw_cycle;
      resp_cycle = axil.b_cycle;
      check(early + 32 < aw, $sformatf("event at %0d more than 32 cycles before the commit address at %0d",
                                       early, aw));
      check(sb.window_cycles.size() > 0 && sb.window_cycles[0] + 32 >= aw &&
            sb.window_cycles[$] <= resp_cycle + 32,
            $sformatf("round %0d: window events from %0d to %0d, address %0d, response %0d",
                      round, sb.window_cycles[0], sb.window_cycles[$], aw, resp_cycle));
      foreach (sb.window_cycles[i]) begin
        if (sb.window_cycles[i] < aw) before_aw++;
        else if (sb.window_cycles[i] <= resp_cycle) between++;
        else after_b++;
      end

      // strictly after the window
      while (sb.now_cycle <= resp_cycle + 32) @(negedge clk);
      sb.profile_window_close(flow);
      fb_send(profile_event(flow));
      while (fb_queued(flow)) @(negedge clk);
      wait_cycles(2);
      late = sb.fb_cycle[flow];
      check(late > resp_cycle + 32, $sformatf("event at %0d, commit response at %0d", late,
                                               resp_cycle));
      if (round == 0) begin
        $display("profile: last event %0d cycles before the commit address, first after %0d cycles after the response",
                 aw - early, late - resp_cycle);
      end

      // a command on a quiet flow while the other flows stream
      if (!live) begin
        cmd_gen = (cmd_gen + 1) % 256;
        create_flows('{cmd_flow}, 9, 32'(cmd_gen));
        live = 1'b1;
      end else if (round % 3 == 1) begin
        run_command(make_cmd(CmdModify, cmd_flow, cmd_gen, 8));
      end else begin
        run_command(make_cmd(CmdDestroy, cmd_flow, cmd_gen, 9));
        live = 1'b0;
      end
      for (int k = 0; k < 20; k++) begin
        fb_send(profile_event(flow));
        wait_cycles(64'($urandom_range(3)));
      end
    end
    background_on = 1'b0;
    wait_cycles(200);
    $display("profile: %0d window events (%0d before the address, %0d up to the response, %0d after), resolved old %0d, new %0d, either %0d, old after new %0d, most histories %0d",
             sb.window_events, before_aw, between, after_b, sb.window_old_used,
             sb.window_new_used, sb.window_either, sb.window_back, sb.branch_max);
    check(sb.branches.size() == 0 && sb.window_old_used + sb.window_new_used +
          sb.window_either == sb.window_events, "every window event resolved to one set");
    check(before_aw > 0 && between + after_b > 0, "window events on both sides of the address");
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model",
                                          sb.write_errors));
    compare_counters();
  endtask

  // EVENT LANE PIPELINE CASES
  task automatic test_event_lane();
    int unsigned a, bank[$], other[$];
    fb_desc_t d;
    profile_t p;
    p = make_profile(Rate100M, Rate800G, 12);
    p.init_rtt_ns = 24'd1;
    p.target_ns = 24'd2;
    p.min_window_ns = 32'd200;
    p.wnd_floor = 24'd64;
    p.wnd_ceil = 24'd200000;
    load_profile(11, p);
    a = 1000;
    for (int k = 0; k < 10; k++) bank.push_back(1028 + 4 * k);
    other.push_back(1001);
    other.push_back(1006);
    create_flows('{a}, 11, 3);
    create_flows(bank, 11, 3);
    create_flows(other, 11, 3);

    // two events of one flow with 0 to 15 idle cycles between; every ACK is an epoch op
    for (int gap = 0; gap < 16; gap++) begin
      for (int r = 0; r < 6; r++) begin
        fb_send(lane_event(a));
        wait_cycles(64'(gap));
        fb_send(lane_event(a));
        wait_cycles(40);
      end
    end

    // runs of three on one flow, the first an epoch op
    for (int r = 0; r < 16; r++) begin
      repeat (3) fb_send(lane_event(a));
      wait_cycles(40);
    end

    // three and more new rows of one bank back to back, then more new rows of that bank
    for (int n = 3; n <= 10; n++) begin
      for (int r = 0; r < 4; r++) begin
        for (int k = 0; k < n; k++) fb_send(lane_event(bank[k]));
        for (int k = 0; k < n; k++) fb_send(lane_event(bank[n-1-k]));
        wait_cycles(40);
      end
    end

    // random mix over one bank and two flows of others
    for (int i = 0; i < 3000; i++) begin
      int unsigned f;
      case ($urandom_range(5))
        0: f = a;
        1: f = other[$urandom_range(1)];
        default: f = bank[$urandom_range(bank.size() - 1)];
      endcase
      fb_send(lane_event(f));
      if ($urandom_range(3) == 0) wait_cycles(64'($urandom_range(2)));
    end
    wait_cycles(300);
    check(model.counter[CntEvents] == sb.events, $sformatf("%0d of %0d events accepted",
                                                           model.counter[CntEvents], sb.events));
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model",
                                          sb.write_errors));
    compare_counters();
  endtask

  // ACK with a sample of 1 to 40 ns, CNP or NACK; pos never moves because nothing is granted.
  function automatic fb_desc_t lane_event(int unsigned flow);
    fb_desc_t d;
    d = '0;
    case ($urandom_range(7))
      0: d.kind = FbCnp;
      1: d.kind = FbNack;
      default: d.kind = FbAck;
    endcase
    d.ecn = (d.kind == FbAck) && ($urandom_range(3) == 0);
    d.flow = 16'(flow);
    d.gen = flow_gen[flow];
    d.seq = fabric.next_seq(flow);
    d.ts_echo = bus.time_ns[31:0] - 32'(1 + $urandom_range(39));
    return d;
  endfunction

  // RESET IN MID-TRAFFIC, FIRST-CYCLE ACCESS
  // After each reset a write and a read, a feedback beat and a doorbell are offered in the
  // same cycle, offset cycles after rst_ni rises, with the grant sink ready.
  task automatic reset_round(int unsigned ids[$], int unsigned low_cycles, int unsigned offset,
                             bit in_sweep, bit timers = 1'b0);
    bit [31:0] value, scale;
    bit [1:0] wresp, rresp;
    fb_desc_t d;
    profile_t p;
    p = make_profile(Rate100M, Rate800G, 12);
    if (timers) p = timer_profile(20000, 20000);
    if (!in_sweep) begin
      load_profile(1, p);
      create_flows(ids, 1, 1, timers ? ((Paths >= 4) ? 4 : 1) : 1);
      for (int k = 0; k < 8; k++) fabric.link_bytes_per_ns[k] = 50.0;
      fabric.delay_ns = 2000;
      fabric_on = 1'b1;
      sink.stall_percent = 30;
      foreach (ids[i]) ring(ids[i], 32'h1000_0000);
      if (timers) begin
        // half the flows lose their feedback and one path drops everything, so timers fire
        // and paths fail under traffic
        for (int i = 0; i < ids.size(); i += 2) fabric.mute[ids[i]] = 1'b1;
        fabric.down[1] = 1'b1;
        wait_cycles(64'(60000 + $urandom_range(3000)));
        $display("reset_timers: %0d timeouts and %0d probe requests before the reset",
                 sb.timeout_ops, sb.probe_ops);
        check(sb.timeout_ops > 0, "timeouts before the reset");
      end else begin
        wait_cycles(64'(6000 + $urandom_range(3000)));
      end
      check(sink.grants > 0, "grants before the reset");
      // commands left in the queue by the reset
      for (int i = 0; i < 4; i++) begin
        bit [1:0] r;
        push_command(make_cmd(CmdModify, ids[i], 1, 1), r);
      end
    end

    apply_reset_hold(low_cycles);
    repeat (offset) @(negedge clk);
    #(SampleDelay + 2);
    d = '0;
    d.kind = FbCnp;
    d.flow = 16'(ids[0]);
    d.gen = 8'd1;
    fb.queue.push_back(d);
    ring(ids[1], 1000);
    scale = 32'h0050_0000 + offset;
    fork
      axil.write(RegClockScale, scale, wresp);
      begin
        @(negedge clk);
        axil.read(RegClockScale, value, rresp, 1'b1);
      end
    join
    void'(model.reg_write(RegClockScale, scale, 4'hF));
    check(wresp == 2'b00 && rresp == 2'b00 && value == scale,
          $sformatf("offset %0d: write %0d and read %0d (%h) in the first cycles", offset, wresp,
                    rresp, value));
    if (in_sweep) begin
      // a second reset while the init sweep runs
      wait_cycles(64'(50 + $urandom_range(Flows)));
      apply_reset_hold(2);
      fb.queue.push_back(d);
      ring(ids[1], 1000);
      axil.read(RegStatus, value, rresp, 1'b1);
      check(rresp == 2'b00 && !value[0], "STATUS.init_done 0 after a reset in the sweep");
    end
    begin
      bit [1:0] r;
      push_command(make_cmd(CmdCreate, ids[2], 1, 0), r);
      check(r == 2'b00, "create pushed during the sweep");
    end
    wait_init();
    collect(1);
    wait_cycles(100);
    check(model.counter[32'(RejNoFlow)] == 1 && model.counter[CntDoorbellGen] == 1,
          $sformatf("offset %0d: beats offered in the first cycle are taken after the sweep and rejected", offset));
    check(sink.grants == grants_at_reset, "no grant after the reset");
    if (timers) begin
      longint unsigned timeouts;
      timeouts = sb.timeout_ops;
      wait_cycles(64'(2 * 20000 * 48 / 125 + TimerSlack));
      check(sb.timeout_ops == timeouts, "no timer op of a flow from before the reset");
    end
    compare_counters();
    check(reset_violations == 0, $sformatf("%0d outputs active in reset or the sweep",
                                           reset_violations));
  endtask

  longint unsigned grants_at_reset = 0;

  task automatic apply_reset_hold(int unsigned low_cycles);
    @(negedge clk);
    bus.rst_n = 1'b0;
    #(SampleDelay + 2);
    bus.fb_valid = 1'b0;
    bus.db_valid = 1'b0;
    fb.flush();
    db.queue.delete();
    fabric.reset();
    fabric_on = 1'b0;
    cmd_pending.delete();
    flow_gen.delete();
    sink.stall_percent = 0;
    repeat (low_cycles) @(negedge clk);
    model.reset();
    sb.reset();
    first_fb_ready = 0;
    first_db_ready = 0;
    grants_at_reset = sink.grants;
    bus.rst_n = 1'b1;
    reset_release_cycle = cycle;
    sb.release_cycle = cycle;
  endtask

  task automatic test_reset_first();
    int unsigned ids[$];
    void'(rand_ids(32, ids));
    for (int offset = 0; offset < 4; offset++) reset_round(ids, 1 + 3 * offset, offset, 1'b0);
    reset_round(ids, 1, 0, 1'b1);
    reset_round(ids, 5, 1, 1'b0);
  endtask

  // TIMERS AND PATHS
  // Every 256 cycles the model is asked for a path whose timeout or probe request is more than
  // TimerSlack cycles past its deadline. The margin covers the sampling period and the publish.
  bit check_timers = 1'b0;
  int unsigned timers_late = 0;

  always @(negedge clk) if (area == AreaTop) begin
    if (check_timers && bus.rst_n && model != null && cycle % 256 == 0) begin
      string err;
      err = model.timer_overdue(bus.time_ns, cycles_to_ns(64'(TimerSlack) + 512));
      if (err != "") begin
        timers_late++;
        if (timers_late <= 3) check(1'b0, $sformatf("cycle %0d: %s", cycle, err));
      end
    end
  end

  function automatic profile_t timer_profile(int unsigned rto_ns, int unsigned probe_ns);
    profile_t p;
    p = make_profile(Rate100M, Rate800G, 12);
    p.rto_ns = rto_ns;
    p.probe_ns = probe_ns;
    return p;
  endfunction

  task automatic create_paths(int unsigned flow, int unsigned gen, int unsigned profile,
                              int unsigned npaths, bit [MaxPaths-1:0][WeightWidth-1:0] weight);
    cmd_t c;
    c = make_cmd(CmdCreate, flow, gen, profile, npaths);
    c.weight = weight;
    run_command(c);
  endtask

  task automatic wait_until(longint unsigned t_ns);
    while (bus.time_ns < t_ns) @(negedge clk);
  endtask

  // Data and probe grants of one flow on one path in [from, to) from the sink's log.
  function automatic int unsigned grants_on(int unsigned flow, int unsigned path, bit probe,
                                            longint unsigned from, longint unsigned to);
    int unsigned n;
    n = 0;
    foreach (sink.log[i]) begin
      if (int'(sink.log[i].g.flow) == flow && int'(sink.log[i].g.path) == path &&
          sink.log[i].g.probe == probe && sink.log[i].cycle >= from && sink.log[i].cycle < to)
        n++;
    end
    return n;
  endfunction

  task automatic wait_health(int unsigned flow, int unsigned path, health_e h,
                             longint unsigned limit, output bit ok);
    longint unsigned start;
    start = cycle;
    while (model.flows[flow].health[path] != h && cycle - start < limit) @(negedge clk);
    ok = model.flows[flow].health[path] == h;
  endtask

  // The fabric stops and its queued feedback drains before the destroy, because events
  // between the push and the completion may take effect on either side of it.
  task automatic destroy_and_compare(int unsigned flow, int unsigned gen);
    longint unsigned start;
    fabric_on = 1'b0;
    start = cycle;
    while (fb.queue.size() > 0 && cycle - start < 10000) @(negedge clk);
    wait_cycles(64);
    run_command(make_cmd(CmdDestroy, flow, gen, 0));
    wait_cycles(3000);
    check(timers_late == 0, $sformatf("%0d timer deadlines missed by more than TimerSlack",
                                      timers_late));
    check_timers = 1'b0;
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model",
                                          sb.write_errors));
    compare_counters();
  endtask

  // The probe requests of a failed path follow the failure and each other by more than
  // probe_ns and at most TimerSlack later, with the sampling margin of the timer check. Every
  // request is followed by its probe grant before the next one.
  task automatic probe_intervals(int unsigned flow, int unsigned path, profile_t p,
                                 longint unsigned t_fail, longint unsigned c_from,
                                 longint unsigned c_to);
    longint unsigned prev, gap, late, grant_cycle, req_cycle, next_cycle, probe_ns;
    int unsigned key, bad_gap, bad_grant;
    probe_ns = 64'((p.probe_ns == 0) ? p.rto_ns : p.probe_ns);
    late = cycles_to_ns(64'(TimerSlack) + 512);
    key = flow * 8 + path;
    prev = t_fail;
    bad_gap = 0;
    bad_grant = 0;
    foreach (sb.probe_req_ns[key][i]) begin
      gap = sb.probe_req_ns[key][i] - prev;
      req_cycle = (sb.probe_req_ns[key][i] - time_base) * 48 / 125;
      next_cycle = (i + 1 < sb.probe_req_ns[key].size()) ?
          (sb.probe_req_ns[key][i+1] - time_base) * 48 / 125 : c_to;
      grant_cycle = 0;
      foreach (sink.log[j]) begin
        if (grant_cycle == 0 && int'(sink.log[j].g.flow) == flow &&
            int'(sink.log[j].g.path) == path && sink.log[j].g.probe &&
            sink.log[j].cycle >= req_cycle && sink.log[j].cycle < next_cycle)
          grant_cycle = sink.log[j].cycle;
      end
      $display("probe interval: request %0d at %0d ns, %0d ns after the %s, %s",
               i + 1, sb.probe_req_ns[key][i], gap,
               (i == 0) ? string'("failure") : string'("previous request"),
               (grant_cycle != 0) ? $sformatf("probe grant %0d cycles later",
                                              grant_cycle - req_cycle) : "no probe grant");
      if (gap <= probe_ns || gap > probe_ns + late) bad_gap++;
      if (grant_cycle == 0 && next_cycle < c_to) bad_grant++;
      prev = sb.probe_req_ns[key][i];
    end
    check(bad_gap == 0, $sformatf("%0d probe requests of flow %0d path %0d outside (%0d, %0d] ns after the previous one",
                                  bad_gap, flow, path, probe_ns, probe_ns + late));
    check(bad_grant == 0, $sformatf("%0d probe requests of flow %0d path %0d with no probe grant before the next",
                                    bad_grant, flow, path));
  endtask

  // Use case 4: one path of a four-path flow drops everything, then heals.
  task automatic test_paths_fail();
    profile_t p;
    int unsigned flow, dead, quarantine, data_failed, probes_failed, probe_reqs, resumed;
    longint unsigned t_fail, c_fail, c_heal, c_active, c_probe, t_probe, t_active, t_heal;
    bit ok;
    p = timer_profile(20000, 20000);
    load_profile(2, p);
    flow = 16 + $urandom_range(Flows - 17);
    dead = 2;
    create_paths(flow, 5, 2, 4, '0);
    for (int k = 0; k < 4; k++) fabric.link_bytes_per_ns[k] = 25.0;
    fabric.delay_ns = 3000;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.down[dead] = 1'b1;
    fabric_on = 1'b1;
    check_timers = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, 32'h4000_0000);

    // quarantine
    wait_health(flow, dead, HealthFailed, 400000, ok);
    check(ok, $sformatf("path %0d of flow %0d never failed", dead, flow));
    c_fail = cycle;
    t_fail = model.flows[flow].health_ns[dead];
    quarantine = sb.timeout_ns[flow*8+dead].size();
    $display("paths_fail: flow %0d path %0d failed at %0d ns after %0d timeouts (limit 3)", flow,
             dead, t_fail, quarantine);
    foreach (sb.timeout_ns[flow*8+dead][i]) begin
      $display("paths_fail: timeout %0d at %0d ns", i + 1, sb.timeout_ns[flow*8+dead][i]);
    end
    check(ok && quarantine <= 3, $sformatf("path quarantined after %0d timeouts", quarantine));

    // probes go unanswered while the path is down
    wait_cycles(64'(3 * 20000 * 48 / 125 + 2 * TimerSlack));
    c_heal = cycle;
    data_failed = grants_on(flow, dead, 1'b0, c_fail + 64, c_heal);
    probes_failed = grants_on(flow, dead, 1'b1, c_fail, c_heal);
    probe_reqs = sb.probe_req_ns[flow*8+dead].size();
    $display("paths_fail: while down, %0d probe requests, %0d probe grants, %0d data grants on the path",
             probe_reqs, probes_failed, data_failed);
    check(data_failed == 0, $sformatf("%0d data grants on the failed path", data_failed));
    check(probes_failed >= 2 && probe_reqs >= 2,
          $sformatf("%0d probe requests and %0d probe grants on the failed path", probe_reqs,
                    probes_failed));
    check(probes_failed == probe_reqs || probes_failed + 1 == probe_reqs,
          $sformatf("%0d probe grants for %0d probe requests", probes_failed, probe_reqs));
    probe_intervals(flow, dead, p, t_fail, c_fail, c_heal);

    // the fabric heals and the next probe brings the path back
    t_heal = bus.time_ns;
    fabric.down[dead] = 1'b0;
    wait_health(flow, dead, HealthActive, 200000, ok);
    c_active = cycle;
    t_active = bus.time_ns;
    check(ok, "the path came back after the fabric healed");
    c_probe = 0;
    t_probe = 0;
    foreach (sink.log[i]) begin
      if (int'(sink.log[i].g.flow) == flow && int'(sink.log[i].g.path) == dead &&
          sink.log[i].g.probe && sink.log[i].cycle < c_active)
        c_probe = sink.log[i].cycle;
    end
    if (ok && c_probe != 0) begin
      $display("paths_fail: probe to active %0d cycles (%0d ns), fabric heal to active %0d ns",
               c_active - c_probe, cycles_to_ns(c_active - c_probe), t_active - t_heal);
    end
    check(grants_on(flow, dead, 1'b0, c_heal, c_active) == 0,
          "no data grant on the path before its probe reply");
    wait_cycles(40000);
    resumed = grants_on(flow, dead, 1'b0, c_active, cycle);
    $display("paths_fail: %0d data grants on the path in 40,000 cycles after recovery", resumed);
    check(resumed > 0, "data grants resume on the recovered path");
    sink.record = 1'b0;
    destroy_and_compare(flow, 5);
  endtask

  // Every path of an eight-path flow drops everything, then path 5 heals.
  task automatic test_paths_all_fail();
    profile_t p;
    int unsigned flow, data_all, probes_all, healed;
    longint unsigned c_all, c_end, c_active, c_heal;
    bit ok, all;
    p = timer_profile(20000, 20000);
    load_profile(2, p);
    flow = 16 + $urandom_range(Flows - 17);
    healed = 5;
    create_paths(flow, 6, 2, Paths, '0);
    for (int k = 0; k < 8; k++) begin
      fabric.link_bytes_per_ns[k] = 25.0;
      fabric.down[k] = 1'b1;
    end
    fabric.delay_ns = 3000;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric_on = 1'b1;
    check_timers = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, 32'h4000_0000);

    all = 1'b0;
    for (longint unsigned n = 0; n < 600000 && !all; n += 64) begin
      wait_cycles(64);
      all = 1'b1;
      for (int k = 0; k < int'(Paths); k++) begin
        if (!model.path_failed(model.flows[flow], k)) all = 1'b0;
      end
    end
    check(all, "every path failed");
    c_all = cycle;
    $display("paths_all_fail: every path failed %0d, at cycle %0d, after %0d timeouts", all,
             c_all, model.counter[CntTimeouts]);

    // probe grants only, and no hang
    wait_cycles(64'(4 * 20000 * 48 / 125 + 2 * TimerSlack));
    c_end = cycle;
    data_all = 0;
    probes_all = 0;
    for (int k = 0; k < int'(Paths); k++) begin
      data_all += grants_on(flow, k, 1'b0, c_all + 64, c_end);
      probes_all += grants_on(flow, k, 1'b1, c_all, c_end);
    end
    $display("paths_all_fail: %0d probe grants and %0d data grants in %0d cycles with every path failed",
             probes_all, data_all, c_end - c_all);
    check(data_all == 0, $sformatf("%0d data grants with every path failed", data_all));
    check(probes_all >= 2 * Paths, $sformatf("%0d probe grants over %0d paths", probes_all,
                                             Paths));
    for (int k = 0; k < int'(Paths); k++) begin
      check(grants_on(flow, k, 1'b1, c_all, c_end) >= 2,
            $sformatf("%0d probe grants on path %0d with every path failed",
                      grants_on(flow, k, 1'b1, c_all, c_end), k));
    end

    fabric.down[healed] = 1'b0;
    c_heal = cycle;
    wait_health(flow, healed, HealthActive, 200000, ok);
    c_active = cycle;
    check(ok, "the healed path came back");
    if (ok) begin
      $display("paths_all_fail: path %0d active %0d cycles after the fabric healed", healed,
               c_active - c_heal);
    end
    wait_cycles(40000);
    data_all = 0;
    for (int k = 0; k < int'(Paths); k++) begin
      if (k != int'(healed)) data_all += grants_on(flow, k, 1'b0, c_active, cycle);
    end
    $display("paths_all_fail: %0d data grants on path %0d and %0d on the failed paths in %0d cycles after recovery",
             grants_on(flow, healed, 1'b0, c_active, cycle), healed, data_all, cycle - c_active);
    check(grants_on(flow, healed, 1'b0, c_active, cycle) > 0, "data resumes on the healed path");
    check(data_all == 0, $sformatf("%0d data grants on paths still failed", data_all));
    sink.record = 1'b0;
    destroy_and_compare(flow, 6);
  endtask

  // An ECN-marked ACK and a NACK of one flow on every cycle around the moment its path times
  // out, so the timer op lands between them in the event lane.
  task automatic test_triple();
    profile_t p;
    int unsigned flow, sent;
    longint unsigned timeouts0, rewinds0, deadline, c_start, c_seen, limit;
    fb_desc_t d;
    bit ok;
    p = timer_profile(20000, 20000);
    load_profile(2, p);
    flow = 16 + $urandom_range(Flows - 17);
    create_paths(flow, 7, 2, 1, '0);
    ring(flow, 8192);
    wait_granted(flow, 8192, 20000, ok);
    check(ok, "two grants before the stream");
    deadline = bus.time_ns - 64'(bus.time_ns[31:0] - model.flows[flow].start_hi[0]) +
        64'(p.rto_ns);
    wait_until(deadline - 200);
    timeouts0 = sb.timeout_ops;
    rewinds0 = sb.timer_rewinds;
    c_start = cycle;
    limit = 64'(TimerSlack) + 2000;
    sent = 0;
    while (sb.timeout_ops == timeouts0 && cycle - c_start < limit) begin
      if (fb.queue.size() < 2) begin
        d = '0;
        d.kind = (sent % 2 == 0) ? FbAck : FbNack;
        d.ecn = (sent % 2 == 0);
        d.aux = 16'd1500;
        d.flow = 16'(flow);
        d.gen = 8'd7;
        d.seq = fabric.next_seq(flow);
        d.pos = model.flows[flow].completed[0];
        d.ts_echo = bus.time_ns[31:0] - 32'd1000;
        fb.queue.push_back(d);
        sent++;
      end
      @(negedge clk);
    end
    c_seen = cycle;
    wait_cycles(64);
    fb.flush();
    wait_cycles(200);
    $display("triple: %0d ECN ACKs and NACKs from 200 ns before the deadline, timeout written %0d cycles after the stream began, %0d timer ops placed ahead of events in flight",
             sent, c_seen - c_start, sb.timer_rewinds - rewinds0);
    check(sb.timeout_ops == timeouts0 + 1, $sformatf("%0d timeouts during the stream",
                                                     sb.timeout_ops - timeouts0));
    check(sb.timer_rewinds > rewinds0, "the timer op met events of the flow in the lane");
    destroy_and_compare(flow, 7);
  endtask

  // Review R2-3: path 3 is quiet from the create on, path 0 holds the timer armed from 1 ms,
  // and path 3 is granted at 1,995 us. Times count from the create.
  task automatic test_quiet_path();
    profile_t p;
    int unsigned flow, n0, n3;
    longint unsigned t0, t_g3, t_ack, t_to;
    bit ok;
    p = timer_profile(1_000_000, 0);
    p.init_rtt_ns = 24'd20000;
    p.wnd_init = 24'd65536;
    load_profile(2, p);
    flow = 16 + $urandom_range(Flows - 17);
    for (int k = 0; k < 8; k++) fabric.link_bytes_per_ns[k] = 100.0;
    fabric.delay_ns = 15000;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.down[0] = 1'b1;
    fabric_on = 1'b1;
    check_timers = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    // weights 15, 0, 0, 15: the first grant takes path 0 and the second path 3
    create_paths(flow, 8, 2, 4, 32'h0000_F00F);
    t0 = bus.time_ns;
    wait_until(t0 + 1_000_000);
    ring(flow, 4096);
    wait_granted(flow, 4096, 2000, ok);
    check(ok && sink.log.size() == 1 && sink.log[0].g.path == 0, "first grant on path 0");
    wait_until(t0 + 1_995_000 - 100);
    ring(flow, 8192);
    wait_granted(flow, 8192, 2000, ok);
    check(ok && sink.log.size() == 2 && sink.log[$].g.path == 3, "second grant on path 3");
    t_g3 = bus.time_ns;
    wait_until(t0 + 2_000_000 + cycles_to_ns(64'(TimerSlack)) + 20000);
    n0 = sb.timeout_ns[flow*8+0].size();
    n3 = sb.timeout_ns.exists(flow * 8 + 3) ? sb.timeout_ns[flow*8+3].size() : 0;
    t_to = (n0 > 0) ? sb.timeout_ns[flow*8+0][0] - t0 : 0;
    t_ack = sb.fb_cycle.exists(flow) ? time_base + cycles_to_ns(sb.fb_cycle[flow]) - t0 : 0;
    $display("quiet_path: path 3 granted at %0d ns, path 0 timed out at %0d ns, last ACK at %0d ns, path 3 C %0d, %0d path 3 timeouts",
             t_g3 - t0, t_to, t_ack, model.flows[flow].completed[3], n3);
    check(n0 == 1, $sformatf("%0d timeouts of path 0", n0));
    check(n3 == 0, $sformatf("%0d timeouts of path 3", n3));
    check(model.flows[flow].completed[3] == 4096 && model.counter[32'(RejBytes)] == 0,
          "the ACK of path 3 accepted");
    sink.record = 1'b0;
    destroy_and_compare(flow, 8);
  endtask

  // Smooth weighted round robin over four open paths of equal rate. The flow's feedback is
  // dropped, so rates and scores stay as the create set them, and the window never closes.
  task automatic test_swrr();
    profile_t p;
    int unsigned flow, grants, total;
    int unsigned count[8];
    int unsigned e[8];
    bit [MaxPaths-1:0][WeightWidth-1:0] w;
    real ideal, worst;
    longint unsigned start;
    if (!$value$plusargs("GRANTS=%d", grants)) grants = 10000;
    p = make_profile(32'h3200_0000, 32'h3200_0000, 12);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.rto_ns = 0;
    load_profile(2, p);
    flow = 16 + $urandom_range(Flows - 17);
    w = '0;
    w[0] = 4'd0;
    w[1] = 4'd2;
    w[2] = 4'd5;
    w[3] = 4'd11;
    fabric.mute[flow] = 1'b1;
    fabric_on = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    create_paths(flow, 9, 2, 4, w);
    ring(flow, (grants + 16) * 4096);
    start = cycle;
    while (sink.log.size() < grants && cycle - start < 64'(grants) * 64 + 20000) wait_cycles(64);
    check(sink.log.size() >= grants, $sformatf("%0d of %0d grants", sink.log.size(), grants));
    for (int k = 0; k < 8; k++) count[k] = 0;
    for (int i = 0; i < int'(grants) && i < sink.log.size(); i++) count[sink.log[i].g.path]++;
    total = 0;
    for (int k = 0; k < 4; k++) begin
      e[k] = (int'(w[k]) + 1) << model.flows[flow].score[k];
      total += e[k];
    end
    worst = 0.0;
    for (int k = 0; k < 4; k++) begin
      ideal = real'(grants) * real'(e[k]) / real'(total);
      $display("swrr: path %0d weight %0d score %0d: %0d grants, share %0.2f expected", k, w[k],
               model.flows[flow].score[k], count[k], ideal);
      if (real'(count[k]) - ideal > worst) worst = real'(count[k]) - ideal;
      if (ideal - real'(count[k]) > worst) worst = ideal - real'(count[k]);
    end
    $display("swrr: %0d grants checked one by one against the model, largest share error %0.2f grants",
             model.choice_checked, worst);
    check(worst < 1.0, $sformatf("share error %0.2f grants", worst));
    check(model.choice_checked >= 64'(grants), $sformatf("%0d path choices checked",
                                                    model.choice_checked));
    sink.record = 1'b0;
    destroy_and_compare(flow, 9);
  endtask

  task automatic test_reset_timers();
    int unsigned ids[$];
    void'(rand_ids(32, ids));
    reset_round(ids, 3, 0, 1'b0, 1'b1);
    reset_round(ids, 1, 1, 1'b0, 1'b1);
  endtask

  // SPILL
  localparam longint unsigned SpillBase = 64'h0000_0020_0000_0000;
  localparam int unsigned SpillBacklog = 128 * 1024;

  task automatic spill_read(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] value;
    bit [1:0] resp;
    axil.read(addr, value, resp);
    check(resp == 2'b00 && value == want, $sformatf("%s: %h response %0d, expected %h", what,
                                                    value, resp, want));
  endtask

  task automatic spill_counter(int unsigned i, output bit [31:0] value);
    axil.read_value(16'(32'(RegCounterBase2) + 4 * (i - 32)), value);
  endtask

  // Reset values, fields and refused writes of the spill registers, with no flow live.
  task automatic spill_regs();
    bit [1:0] resp;
    spill_read(RegSpillBaseLo, 0, "SPILL_BASE_LO after reset");
    spill_read(RegSpillBaseHi, 0, "SPILL_BASE_HI after reset");
    spill_read(RegSpillRetry, SpillRetryReset, "SPILL_RETRY after reset");
    spill_read(RegSpillStatus, 0, "SPILL_STATUS after reset");
    spill_read(RegSpillRecorded, 0, "SPILL_RECORDED after reset");
    spill_read(RegSpillError, 0, "SPILL_ERROR after reset");
    for (int i = CntMissFetches; i <= CntDbHeld; i++) begin
      spill_read(16'(32'(RegCounterBase2) + 4 * (i - 32)), 0, $sformatf("COUNTER[%0d] after reset", i));
    end
    axil.write_ok(RegSpillBaseLo, 32'hDEAD_BEEF);
    axil.write_ok(RegSpillBaseHi, 32'h1234_5678);
    axil.write_ok(RegSpillRetry, 32'hFFFF_FFF5);
    spill_read(RegSpillBaseLo, 32'hDEAD_BE00, "SPILL_BASE_LO keeps [31:9]");
    spill_read(RegSpillBaseHi, 32'h1234_5678, "SPILL_BASE_HI");
    spill_read(RegSpillRetry, 32'h5, "SPILL_RETRY keeps [3:0]");
    axil.write(RegSpillStatus, 32'hFFFF_FFFF, resp);
    check(resp == 2'b10, $sformatf("write of SPILL_STATUS: response %0d", resp));
    axil.write(RegSpillRecorded, 32'hFFFF_FFFF, resp);
    check(resp == 2'b10, $sformatf("write of SPILL_RECORDED: response %0d", resp));
    axil.write(RegSpillError, 32'hFFFF_FFFF, resp);
    check(resp == 2'b10, $sformatf("write of SPILL_ERROR: response %0d", resp));
    for (int a = 'h398; a <= 'h3BC; a += 4) begin
      bit [31:0] value;
      axil.read(16'(a), value, resp);
      check(resp == 2'b10 && value == 0, $sformatf("unmapped read %h: %h response %0d", a,
                                                   value, resp));
      axil.write(16'(a), 32'hFFFF_FFFF, resp);
      check(resp == 2'b10, $sformatf("unmapped write %h: response %0d", a, resp));
    end
    spill_read(RegSpillError, 0, "SPILL_ERROR after a refused write");
    axil.write_ok(RegSpillBaseLo, 0);
    axil.write_ok(RegSpillBaseHi, 0);
    axil.write_ok(RegSpillRetry, SpillRetryReset);
  endtask

  // Rings a flow and waits until it is granted and every granted byte is acknowledged, so it
  // has no work left when the next phase evicts it. The fabric stays on until then.
  task automatic spill_phase(int unsigned flow, int unsigned bytes, string what);
    bit ok;
    longint unsigned start;
    ring(flow, bytes);
    wait_granted(flow, bytes, 400000, ok);
    check(ok, $sformatf("%s: flow %0d granted %0d of %0d bytes", what, flow,
                        model.is_live(flow) ? model.flows[flow].granted_flow : 0, bytes));
    start = cycle;
    while (ok && !acked(flow) && cycle - start < 400000) @(negedge clk);
    check(!ok || acked(flow), $sformatf("%s: flow %0d has bytes unacknowledged", what, flow));
    drain(100000);
  endtask

  function automatic bit acked(int unsigned flow);
    if (!model.is_live(flow)) return 1'b1;
    for (int p = 0; p < model.flows[flow].npaths; p++) begin
      if (model.flows[flow].completed[p] != model.flows[flow].granted[p]) return 1'b0;
    end
    return fb.queue.size() == 0;
  endfunction

  // Record region, profiles 3 and 4 and the fabric of the spill tests.
  task automatic spill_setup();
    profile_t p, q;
    sink.record = 1'b1;
    spill_read(RegSpillRetry, SpillRetryReset, "SPILL_RETRY after reset");
    spill_read(RegSpillStatus, 0, "SPILL_STATUS after reset");
    spill_read(RegSpillRecorded, 0, "SPILL_RECORDED after reset");
    spill_read(RegSpillError, 0, "SPILL_ERROR after reset");
    axil.write_ok(RegSpillBaseLo, SpillBase[31:0] | 32'h1FF);
    axil.write_ok(RegSpillBaseHi, SpillBase[63:32]);
    spill_read(RegSpillBaseLo, SpillBase[31:0], "SPILL_BASE_LO, bits 8:0 read 0");
    spill_read(RegSpillBaseHi, SpillBase[63:32], "SPILL_BASE_HI");
    spill.base = SpillBase;
    spill_host.set_spill_region(SpillBase, 64'(SpillRecordBytes) << FlowSpaceLog2);

    p = make_profile(Rate100M, Rate800G, 12);
    p.rto_ns = 0;
    load_profile(3, p);
    q = p;
    q.ai = 16'd512;
    q.rate_max = 32'h3200_0000;
    load_profile(4, q);
    for (int k = 0; k < 8; k++) fabric.link_bytes_per_ns[k] = 25.0;
    fabric.delay_ns = 2000;
    fabric.ecn_threshold_bytes = 32000.0;
    fabric_on = 1'b1;
  endtask

  // A flow above 4,095 lives its whole life in the slot of a low flow, which stays live. The two
  // take turns: only one has work at a time, so an evicted flow is never recorded and the
  // fetch-back scanner stays out, and each turn starts with a held doorbell, a parked event or
  // a command of the flow that is off chip.
  task automatic test_spill_alias();
    int unsigned low, high, low_bytes, high_bytes, low_wb, high_wb;
    bit [MaxPaths-1:0][WeightWidth-1:0] w;
    bit [31:0] value, miss_fetches, scan_fetches, write_backs;
    bit [1:0] resp;
    cmd_t c;
    fb_desc_t d;

    check(SpillEn && spill_host != null, "spill_alias runs on the default build");
    if (!SpillEn || spill_host == null) return;
    spill_setup();
    low = 16 + $urandom_range(Flows - 17);
    high = low + Flows * $urandom_range(1, (1 << FlowSpaceLog2) / Flows - 1);
    $display("spill_alias: flow %0d and flow %0d share slot %0d", low, high, low % Flows);

    // the low flow alone
    w = '0;
    w[0] = 4'd3;
    w[1] = 4'd7;
    w[2] = 4'd1;
    w[3] = 4'd15;
    create_paths(low, 1, 3, 4, w);
    low_bytes = SpillBacklog;
    spill_phase(low, low_bytes, "low flow alone");
    check(spill_host.spill_writes == 0 && spill_host.spill_reads == 0,
          "no spill transfer while every flow has its own slot");

    // the create of the high flow evicts the low one
    w[0] = 4'd15;
    w[1] = 4'd0;
    w[2] = 4'd8;
    w[3] = 4'd4;
    fabric_on = 1'b1;
    create_paths(high, 2, 3, 4, w);
    if (!model.is_live(high)) begin
      check(1'b0, $sformatf("flow %0d not created in the slot of flow %0d: %0d write-backs and %0d reads at the host port",
                            high, low, spill_host.spill_writes, spill_host.spill_reads));
      return;
    end
    run_command(make_cmd(CmdCreate, high, 3, 3, 4));  // EXISTS: the ID is live
    high_bytes = SpillBacklog;
    fabric_on = 1'b1;
    spill_phase(high, high_bytes, "high flow after its create");

    // a modify on chip, then one off chip, which fetches the low flow back
    c = make_cmd(CmdModify, high, 2, 4, 4);
    c.class_id = 3'd5;
    c.weight = 32'h0000_1F2F;
    run_command(c);
    c = make_cmd(CmdModify, high, 7, 3, 4);
    run_command(c);  // NO_FLOW: generation differs
    c = make_cmd(CmdModify, low, 1, 4, 4);
    c.weight = 32'h0000_3ABC;
    run_command(c);
    low_bytes += SpillBacklog;
    fabric_on = 1'b1;
    spill_phase(low, low_bytes, "low flow after a modify off chip");

    // a held doorbell fetches the high flow back
    high_bytes += SpillBacklog;
    fabric_on = 1'b1;
    spill_phase(high, high_bytes, "high flow after a held doorbell");

    // a parked event fetches the low flow back, then its doorbell
    d = '0;
    d.kind = FbCnp;
    d.flow = 16'(low);
    d.gen = flow_gen[low];
    d.seq = fabric.next_seq(low);
    fb.queue.push_back(d);
    wait_cycles(2000);
    low_bytes += SpillBacklog;
    fabric_on = 1'b1;
    spill_phase(low, low_bytes, "low flow after a parked event");

    // evicts and fetches seen at the host port
    low_wb = spill.get(low).write_backs;
    high_wb = spill.get(high).write_backs;
    spill_counter(CntMissFetches, miss_fetches);
    spill_counter(CntScanFetches, scan_fetches);
    spill_counter(CntWriteBacks, write_backs);
    $display("spill_alias: %0d write-backs of the low flow and %0d of the high flow, %0d reads, COUNTER[40] %0d, COUNTER[41] %0d, COUNTER[42] %0d, %0d owner changes of the slot, %0d republished writes",
             low_wb, high_wb, spill_host.spill_reads, miss_fetches, scan_fetches, write_backs,
             sb.owner_switches, sb.republished);
    check(low_wb == 2 && high_wb == 2, "each flow evicted twice");
    check(64'(write_backs) == spill.counter_value(CntWriteBacks),
          $sformatf("COUNTER[42] %0d, %0d write-backs at the host port", write_backs,
                    spill.counter_value(CntWriteBacks)));
    // the doorbell and the event are misses, the modify's fetch counts in neither counter
    check(miss_fetches == 2 && scan_fetches == 0 && spill_host.spill_reads == 3,
          $sformatf("COUNTER[40] %0d and COUNTER[41] %0d for %0d reads, expected 2, 0 and 3",
                    miss_fetches, scan_fetches, spill_host.spill_reads));
    check(installs.size() == 3, $sformatf("%0d installs, expected 3", installs.size()));
    check_install_grants("spill_alias");
    spill_read(RegSpillRecorded, 0, "SPILL_RECORDED with no flow evicted with work");
    for (int i = CntHostErrors; i <= CntParkedDropped; i++) begin
      spill_counter(i, value);
      check(value == 0, $sformatf("COUNTER[%0d] = %0d with no host error", i, value));
    end

    // the base is refused while a flow is live
    axil.write(RegSpillBaseLo, 32'h0000_4000, resp);
    check(resp == 2'b10, $sformatf("SPILL_BASE_LO write with live flows: response %0d", resp));
    spill_read(RegSpillBaseLo, SpillBase[31:0], "SPILL_BASE_LO after a refused write");

    // destroy both, wherever each is
    run_command(make_cmd(CmdDestroy, high, 2, 0));
    run_command(make_cmd(CmdDestroy, high, 2, 0));  // NO_FLOW: absent
    run_command(make_cmd(CmdDestroy, low, 1, 0));
    wait_cycles(3000);
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model",
                                          sb.write_errors));
    compare_counters();
    spill_read(RegSpillStatus, 0, "SPILL_STATUS with every flow destroyed");
    spill_read(RegSpillRecorded, 0, "SPILL_RECORDED with every flow destroyed");
    axil.write(RegSpillBaseLo, 32'h0000_4000, resp);
    check(resp == 2'b00, $sformatf("SPILL_BASE_LO write with no flow live: response %0d", resp));
    check(spill.errors.size() == 0, $sformatf("%0d spill rule violations, first: %s",
                                              spill.errors.size(),
                                              spill.errors.size() > 0 ? spill.errors[0] : ""));
    check(spill_host.violations == 0, $sformatf("%0d host protocol violations",
                                                spill_host.violations));
  endtask

  // An install that finds its slot still scheduled. The low flow, paced at 100 Mb/s, takes one
  // quantum and its node waits about 126,000 cycles for the next pop. A doorbell of the high
  // flow, which is off chip, evicts it there, and the high flow's install keeps the node and
  // sets attention, which must bring the high flow's grants long before that pop.
  task automatic test_spill_scheduled();
    profile_t slow;
    int unsigned low, high, high_bytes;
    bit [MaxPaths-1:0][WeightWidth-1:0] w;
    bit [31:0] value, miss_fetches, scan_fetches, write_backs;
    longint unsigned start, rung, first_cycle;
    bit ok;

    check(SpillEn && spill_host != null, "spill_scheduled runs on the default build");
    if (!SpillEn || spill_host == null) return;
    spill_setup();
    slow = make_profile(Rate100M, Rate100M, 12);
    slow.rto_ns = 0;
    load_profile(5, slow);
    low = 16 + $urandom_range(Flows - 17);
    high = low + Flows * $urandom_range(1, (1 << FlowSpaceLog2) / Flows - 1);
    $display("spill_scheduled: flow %0d and flow %0d share slot %0d", low, high, low % Flows);

    // the high flow first, then evicted by the create of the low one
    w = '0;
    w[0] = 4'd3;
    w[1] = 4'd9;
    create_paths(high, 2, 3, 2, w);
    high_bytes = SpillBacklog;
    spill_phase(high, high_bytes, "high flow alone");
    w[0] = 4'd11;
    w[1] = 4'd5;
    fabric_on = 1'b1;
    create_paths(low, 1, 5, 2, w);
    check(model.is_live(low), $sformatf("flow %0d created in the slot of flow %0d", low, high));
    if (!model.is_live(low)) return;

    // one quantum of the low flow, acknowledged, with its node left in the wheel
    ring(low, 4096);
    wait_granted(low, 4096, 100000, ok);
    check(ok, $sformatf("low flow granted %0d of 4096 bytes", model.flows[low].granted_flow));
    start = cycle;
    while (!acked(low) && cycle - start < 100000) @(negedge clk);
    check(acked(low), "low flow acknowledged");

    // the high flow's doorbell evicts the low flow while its node waits
    high_bytes += SpillBacklog;
    rung = cycle;
    ring(high, high_bytes);
    wait_granted(high, high_bytes, 400000, ok);
    check(ok, $sformatf("high flow after its install: granted %0d of %0d bytes",
                        model.flows[high].granted_flow, high_bytes));
    check(installs.size() == 1 && installs[0].flow == high && installs[0].scheduled,
          $sformatf("%0d installs, the first of flow %0d on a %s slot", installs.size(),
                    installs.size() > 0 ? installs[0].flow : 0,
                    installs.size() > 0 && installs[0].scheduled ? "scheduled" : "idle"));
    first_cycle = 0;
    foreach (sink.log[k]) begin
      if (int'(sink.log[k].g.flow) == high && sink.log[k].cycle > rung && first_cycle == 0) begin
        first_cycle = sink.log[k].cycle;
      end
    end
    $display("spill_scheduled: first grant of the high flow %0d cycles after its doorbell",
             first_cycle - rung);
    check(first_cycle != 0 && first_cycle - rung < 40000,
          $sformatf("high flow granted %0d cycles after its doorbell, before the low flow's node pops",
                    first_cycle - rung));
    start = cycle;
    while (!acked(high) && cycle - start < 400000) @(negedge clk);
    drain(100000);
    check_install_grants("spill_scheduled");

    spill_counter(CntMissFetches, miss_fetches);
    spill_counter(CntScanFetches, scan_fetches);
    spill_counter(CntWriteBacks, write_backs);
    check(miss_fetches == 1 && scan_fetches == 0 && write_backs == 2 &&
          spill_host.spill_reads == 1,
          $sformatf("COUNTER[40] %0d, COUNTER[41] %0d, COUNTER[42] %0d and %0d reads, expected 1, 0, 2 and 1",
                    miss_fetches, scan_fetches, write_backs, spill_host.spill_reads));
    for (int i = CntHostErrors; i <= CntParkedDropped; i++) begin
      spill_counter(i, value);
      check(value == 0, $sformatf("COUNTER[%0d] = %0d with no host error", i, value));
    end

    // destroy both, wherever each is
    run_command(make_cmd(CmdDestroy, high, 2, 0));
    run_command(make_cmd(CmdDestroy, low, 1, 0));
    wait_cycles(3000);
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model",
                                          sb.write_errors));
    compare_counters();
    spill_read(RegSpillStatus, 0, "SPILL_STATUS with every flow destroyed");
    check(spill.errors.size() == 0, $sformatf("%0d spill rule violations, first: %s",
                                              spill.errors.size(),
                                              spill.errors.size() > 0 ? spill.errors[0] : ""));
    check(spill_host.violations == 0, $sformatf("%0d host protocol violations",
                                                spill_host.violations));
  endtask
  `include "top/tb_atr_top_timing.svh"
  `include "top/tests_spec.svh"
  `include "top/tests_spec_sanitize.svh"
  `include "top/tests_spec_ring.svh"
  `include "top/tests_cover.svh"
  `include "top/tests_spec_review.svh"
  `include "top/tests_spec_grant.svh"

  // MAIN
  initial if (area == AreaTop) begin
    string test;
    power_up();
    host = new(bus);
    host.silent = 1'b1;
    if (!$value$plusargs("TEST=%s", test)) test = "regs";
    if (SpillEn) sb.slots = Flows;
    if (test == "spill_alias" || test == "spill_scheduled") begin
      spill = new(model);
      spill_host = new(bus, spill);
    end
    if (test == "spec_ring") spec_host = new(bus);
    void'($value$plusargs("TRACE_FLOW=%d", sb.trace_flow));
    void'($value$plusargs("INSERT_BOUND=%d", sb.rule_cycles));
    void'($value$plusargs("CREDIT_STATES=%d", model.credit_states));
    void'($value$plusargs("PUBLISH_GRACE=%d", model.publish_grace_ns));
    fork
      fb.run();
      db.run();
      sink.run();
      if (spill_host != null) spill_host.run();
      else if (spec_host != null) spec_host.run();
      else host.run();
    join_none
    repeat (4) @(negedge clk);
    apply_reset(4);
    wait_init();
    case (test)
      "throughput": test_throughput();
      "pacing": test_pacing();
      "incast": test_incast();
      "corner": test_corner();
      "badfb": test_badfb();
      "doorbell": test_doorbell();
      "reset": test_reset();
      "regs": test_regs();
      "race_db": test_race_db();
      "race_ack": test_race_ack();
      "churn": test_churn();
      "doorbell_dup": test_doorbell_dup();
      "profile": test_profile();
      "event_lane": test_event_lane();
      "reset_first": test_reset_first();
      "paths_fail": test_paths_fail();
      "paths_all_fail": test_paths_all_fail();
      "triple": test_triple();
      "quiet_path": test_quiet_path();
      "swrr": test_swrr();
      "reset_timers": test_reset_timers();
      "spill_alias": test_spill_alias();
      "spill_scheduled": test_spill_scheduled();
      "attn_latency": test_attn_latency();
      "gap_fall": test_gap_fall();
      "insert_latency": test_insert_latency();
      "probe_offsets": test_probe_offsets();
      "grant_bound": test_grant_bound();
      "timer_load": test_timer_load();
      "first_probe": test_first_probe();
      "spec_refused": test_spec_refused();
      "spec_reject": test_spec_reject();
      "spec_doorbell": test_spec_doorbell();
      "spec_ring": test_spec_ring();
      "pool_refused": test_pool_refused();
      "spec_kept_drain": test_spec_kept_drain();
      "spec_coarse_edge": test_spec_coarse_edge();
      "spec_wake": test_spec_wake();
      "spec_open": test_spec_open();
      "spec_destroy_stall": test_spec_destroy_stall();
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase
    finish_test();
  end

  end
`endif

  if (1) begin : host_area
  `include "host/tb_atr_host.svh"
  end

  // The spill area exists in the builds with spill only, because it reads the spill block's
  // state by name.
`ifndef ATR_HOST_AREA_ONLY
  if (SpillEn) begin : spill_area
  `include "spill/tb_atr_spill.svh"
  end
`endif

endmodule
