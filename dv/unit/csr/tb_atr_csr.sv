// Register map, queues, counters and interrupt of atr_csr against the interface specification.
module tb_atr_csr #(
    parameter int unsigned Flows = 4096,
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned Paths = 1,
    parameter bit SpillEn = 0,
    parameter bit PathEn = 0,
    parameter bit TelEn = 0
);
  timeunit 1ns; timeprecision 100ps;

  import atr_pkg::*;
  import atr_tb_pkg::*;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam int unsigned WaitLimit = 200;
  localparam int unsigned Watchdog = 400000;

  // SPECIFICATION VALUES
  localparam logic [31:0] SpecId = 32'h4154_5243;
  localparam logic [31:0] SpecVersion = 32'h0001_0000;
  localparam logic [31:0] SpecClockScale = 32'h0062_4DD3;
  localparam logic [31:0] SpecMaxRtt = 32'd1_000_000;
  localparam logic [31:0] SpecSeqAhead = 32'd1024;
  localparam logic [31:0] SpecQuantum = 32'd65536;
  localparam logic [31:0] SpecBuild = 32'(Paths) | (32'(FlowSpaceLog2) << 4) | (32'($clog2(
      Flows
  )) << 9) | (32'(SpillEn) << 16) | (32'(PathEn) << 17) | (32'(TelEn) << 18);
  localparam int unsigned SpecProfileWords = 14;
  localparam logic [31:0] ProfileMask[SpecProfileWords] = '{
      32'h8007_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h0000_1FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  // COUNTERS
  // Counters 26, 30 and 33 add byte amounts and wrap, the others count and saturate.
  localparam int SpecCounters = 64;

  function automatic logic [15:0] counter_addr(int i);
    return (i < 32) ? 16'(16'h0400 + 4 * i) : 16'(16'h0500 + 4 * (i - 32));
  endfunction

  function automatic bit counter_wraps(int i);
    return i == 26 || i == 30 || i == 33;
  endfunction

  // amount one increment adds, from the byte inputs driven in that cycle
  function automatic logic [31:0] counter_step(int i, logic [31:0] unit_step);
    case (i)
      26: return 32'(grant_bytes);
      30: return 32'(nack_bytes);
      33: return timeout_bytes;
      default: return unit_step;
    endcase
  endfunction

  // DPI
  import "DPI-C" function int atr_regs_const(
    input string name,
    output int found
  );
  import "DPI-C" function int atr_regs_class_quantum(input int c);
  import "DPI-C" function int atr_regs_counter(input int i);
  import "DPI-C" function int atr_regs_shadow(
    input int p,
    input int w
  );
  import "DPI-C" function int atr_regs_active(
    input int p,
    input int w
  );
  import "DPI-C" function int atr_regs_weight_shift(input int p);
  import "DPI-C" function int atr_regs_weight_mask(input int p);
  import "DPI-C" function int atr_regs_cnt_reject(input int cause);
  import "DPI-C" function int atr_regs_ring(input int i);

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic init_done = 1'b0;
  profile_t profile[NumProfiles];
  config_t config_out;
  logic cmd_valid;
  logic cmd_ready = 1'b0;
  cmd_t cmd;
  logic cpl_valid = 1'b0;
  logic cpl_ready;
  cpl_t cpl = '0;
  logic [NumCounters-1:0] cnt_inc = '0;
  logic [BudgetWidth-1:0] grant_bytes = '0;
  logic [15:0] nack_bytes = '0;
  logic [31:0] timeout_bytes = '0;
  logic [4:0] irq_set = '0;
  logic irq;
  logic fb_beat = 1'b0;
  logic fb_decided = 1'b0;
  logic db_beat = 1'b0;
  logic db_decided = 1'b0;

  // EVENT RING
  // The ring is present in both builds and answers the ring registers through the hook.
  logic ext_write;
  logic [15:0] ext_write_addr;
  logic [31:0] ext_wdata;
  logic ext_write_hit;
  logic [15:0] ext_read_addr;
  logic ext_read_hit;
  logic [31:0] ext_rdata;
  logic ring_req_valid;
  atr_host_pkg::host_req_t ring_req;
  logic ring_data_valid;
  atr_host_pkg::host_wbeat_t ring_data;
  logic ring_resp_ready;
  logic ring_irq;
  logic ring_irq_error;
  logic [NumCounters-1:0] ring_cnt_inc;

  always #5 clk = ~clk;

  atr_csr #(
      .Flows(Flows),
      .FlowSpaceLog2(FlowSpaceLog2),
      .Paths(Paths),
      .SpillEn(SpillEn),
      .PathEn(PathEn),
      .TelEn(TelEn)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i (3'b010),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .init_done_i     (init_done),
      .profile_o       (profile),
      .config_o        (config_out),
      .cmd_valid_o     (cmd_valid),
      .cmd_ready_i     (cmd_ready),
      .cmd_o           (cmd),
      .fb_beat_i       (fb_beat),
      .fb_decided_i    (fb_decided),
      .db_beat_i       (db_beat),
      .db_decided_i    (db_decided),
      .cpl_valid_i     (cpl_valid),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl),
      .cnt_inc_i       (cnt_inc),
      .grant_bytes_i   (grant_bytes),
      .nack_bytes_i    (nack_bytes),
      .timeout_bytes_i (timeout_bytes),
      .irq_set_i       (irq_set),
      .irq_o           (irq),
      .ext_write_o     (ext_write),
      .ext_write_addr_o(ext_write_addr),
      .ext_wdata_o     (ext_wdata),
      .ext_write_hit_i (ext_write_hit),
      .ext_read_addr_o (ext_read_addr),
      .ext_read_hit_i  (ext_read_hit),
      .ext_rdata_i     (ext_rdata)
  );

  atr_evt #(
      .Flows(Flows)
  ) u_evt (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .time_ns_i       (64'd0),
      .init_done_i     (init_done),
      .note_valid_i    (1'b0),
      .note_i          ('0),
      .reg_write_i     (ext_write),
      .reg_write_addr_i(ext_write_addr),
      .reg_wdata_i     (ext_wdata),
      .reg_write_hit_o (ext_write_hit),
      .reg_read_addr_i (ext_read_addr),
      .reg_read_hit_o  (ext_read_hit),
      .reg_rdata_o     (ext_rdata),
      .req_valid_o     (ring_req_valid),
      .req_ready_i     (1'b0),
      .req_o           (ring_req),
      .data_valid_o    (ring_data_valid),
      .data_ready_i    (1'b0),
      .data_o          (ring_data),
      .resp_valid_i    (1'b0),
      .resp_ready_o    (ring_resp_ready),
      .resp_i          (2'b00),
      .irq_ring_o      (ring_irq),
      .irq_error_o     (ring_irq_error),
      .cnt_inc_o       (ring_cnt_inc)
  );

  // CLOCKING
  // The testbench drives 1 ns values_now a rising edge and samples at the falling edge, so a
  // handshake seen at the falling edge completes at the next rising edge.
  task automatic step(int unsigned n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic sample ();
    @(negedge clk);
  endtask

  // Drivers start with align(), so a drive that follows a sample still lands after an edge.
  task automatic align();
    if (!clk) step();
  endtask

  // AXI4-LITE MASTER
  task automatic send_aw(logic [15:0] addr, int unsigned delay);
    int unsigned waited = 0;
    align();
    if (delay > 0) step(delay);
    awvalid = 1'b1;
    awaddr  = addr;
    forever begin
      sample ();
      if (awready) break;
      if (++waited > WaitLimit) begin
        check(0, $sformatf("awready timeout at %h", addr));
        break;
      end
    end
    step();
    awvalid = 1'b0;
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb, int unsigned delay);
    int unsigned waited = 0;
    align();
    if (delay > 0) step(delay);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    forever begin
      sample ();
      if (wready) break;
      if (++waited > WaitLimit) begin
        check(0, $sformatf("wready timeout at %0t", $time));
        break;
      end
    end
    step();
    wvalid = 1'b0;
  endtask

  task automatic send_ar(logic [15:0] addr, int unsigned delay);
    int unsigned waited = 0;
    align();
    if (delay > 0) step(delay);
    arvalid = 1'b1;
    araddr  = addr;
    forever begin
      sample ();
      if (arready) break;
      if (++waited > WaitLimit) begin
        check(0, $sformatf("arready timeout at %h", addr));
        break;
      end
    end
    step();
    arvalid = 1'b0;
  endtask

  task automatic wait_b(output logic [1:0] resp);
    int unsigned waited = 0;
    resp = 2'bxx;
    align();
    step($urandom_range(0, 2));
    bready = 1'b1;
    forever begin
      sample ();
      if (bvalid) begin
        resp = bresp;
        break;
      end
      if (++waited > WaitLimit) begin
        check(0, "bvalid timeout");
        break;
      end
    end
    step();
    bready = 1'b0;
  endtask

  task automatic wait_r(output logic [31:0] data, output logic [1:0] resp);
    int unsigned waited = 0;
    data = 'x;
    resp = 2'bxx;
    align();
    step($urandom_range(0, 2));
    rready = 1'b1;
    forever begin
      sample ();
      if (rvalid) begin
        data = rdata;
        resp = rresp;
        break;
      end
      if (++waited > WaitLimit) begin
        check(0, "rvalid timeout");
        break;
      end
    end
    step();
    rready = 1'b0;
  endtask

  task automatic write_resp(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [1:0] resp);
    fork
      send_aw(addr, $urandom_range(0, 2));
      send_w(data, strb, $urandom_range(0, 2));
    join
    wait_b(resp);
  endtask

  task automatic read_resp(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    send_ar(addr, $urandom_range(0, 1));
    wait_r(data, resp);
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [1:0] expect_resp = Okay,
                    logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    write_resp(addr, data, strb, resp);
    check(resp == expect_resp, $sformatf(
          "write %h strb %h: resp %b, expected %b", addr, strb, resp, expect_resp));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data,
                    input logic [1:0] expect_resp = Okay);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    check(resp == expect_resp, $sformatf("read %h: resp %b, expected %b", addr, resp, expect_resp));
  endtask

  task automatic rd_check(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === expected, $sformatf("%s at %h: read %h, expected %h", what, addr, data, expected
          ));
  endtask

  // RESET
  task automatic do_reset();
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    cpl_valid = 1'b0;
    cnt_inc = '0;
    irq_set = '0;
    for (int i = 0; i < 3; i++) begin
      sample ();
      check(!awready && !wready && !arready && !bvalid && !rvalid && !cmd_valid && !irq,
            "ready and valid outputs low in reset");
    end
    step();
    rst_n = 1'b1;
  endtask

  // REGISTER LISTS
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } rw_reg_t;

  rw_reg_t rw_regs[$];

  function automatic void build_lists();
    rw_regs.push_back('{16'h0020, 32'hFFFF_FFFF, SpecClockScale});
    rw_regs.push_back('{16'h0024, 32'h00FF_FFFF, SpecMaxRtt});
    rw_regs.push_back('{16'h0028, 32'h0000_FFFF, SpecSeqAhead});
    for (int c = 0; c < 8; c++) begin
      rw_regs.push_back('{16'(16'h0040 + 4 * c), 32'h000F_FFFF, SpecQuantum});
    end
    rw_regs.push_back('{16'h0084, 32'h0000_001F, 32'h0});
    rw_regs.push_back('{16'h0100, 32'h7FFF_FFFF, 32'h0});
    rw_regs.push_back('{16'h0104, 32'hFFFF_FF0F, 32'h0});
    rw_regs.push_back('{16'h0108, 32'hFFFF_FFFF, 32'h0});
  endfunction

  function automatic logic [15:0] shadow_addr(int p, int w);
    return 16'(16'h1000 + 64 * p + 4 * w);
  endfunction

  function automatic logic [15:0] active_addr(int p, int w);
    return 16'(16'h2000 + 64 * p + 4 * w);
  endfunction

  // Profile words of a profile_t, by the word table of the specification.
  function automatic logic [31:0] profile_word(profile_t pr, int w);
    case (w)
      0:
      return {
        pr.valid, 12'd0, pr.alpha_shift, pr.clamp_shift, pr.srtt_shift, pr.quantum_log2, pr.mtu_log2
      };
      1: return {8'd0, pr.beta, pr.ai};
      2: return {8'd0, pr.target_ns};
      3: return {8'd0, pr.wnd_init};
      4: return {8'd0, pr.wnd_floor};
      5: return {8'd0, pr.wnd_ceil};
      6: return {8'd0, pr.init_rtt_ns};
      7: return pr.rate_min;
      8: return pr.rate_max;
      9: return pr.min_window_ns;
      10: return {8'd0, pr.burst_cycles};
      11: return {19'd0, pr.tb_shift, pr.tb_depth};
      12: return pr.rto_ns;
      13: return pr.probe_ns;
      default: return 'x;
    endcase
  endfunction

  // COMPLETION DRIVER
  task automatic push_cpl(cpl_t entry);
    int unsigned waited = 0;
    align();
    cpl_valid = 1'b1;
    cpl = entry;
    forever begin
      sample ();
      if (cpl_ready) break;
      if (++waited > WaitLimit) begin
        check(0, "cpl_ready timeout");
        break;
      end
    end
    step();
    cpl_valid = 1'b0;
  endtask

  function automatic cpl_t random_cpl();
    cpl_t c;
    c.status = cpl_status_e'($urandom_range(0, 4));
    c.op = cmd_op_e'($urandom_range(0, 3));
    c.tag = 8'($urandom);
    c.flow = 16'($urandom);
    return c;
  endfunction

  function automatic logic [31:0] cpl_word(cpl_t c);
    return {c.flow, c.tag, 2'b00, 2'(c.op), 3'(c.status), 1'b1};
  endfunction

  // COMMAND MONITOR
  cmd_t got_cmds[$];

  always @(negedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      got_cmds.push_back(cmd);
    end
  end

  // TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    rd_check(16'h0000, SpecId, "ID");
    rd_check(16'h0004, SpecVersion, "VERSION");
    rd_check(16'h0008, SpecBuild, "BUILD");
    rd_check(16'h0010, 32'd0, "STATUS before init");
    foreach (rw_regs[i]) rd_check(rw_regs[i].addr, rw_regs[i].reset, "reset value");
    rd_check(16'h0080, 32'd0, "IRQ_STATUS");
    rd_check(16'h0110, 32'd0, "CMD_STATUS");
    rd_check(16'h0120, 32'd0, "CPL_DATA");
    rd_check(16'h0124, 32'd0, "CPL_STATUS");
    for (int i = 0; i < 32; i++) rd_check(16'(16'h0400 + 4 * i), 32'd0, "COUNTER");
    for (int p = 0; p < 16; p++) begin
      for (int w = 0; w < int'(SpecProfileWords); w++) begin
        rd_check(shadow_addr(p, w), 32'd0, "SHADOW reset");
        rd_check(active_addr(p, w), 32'd0, "ACTIVE reset");
      end
      check(profile[p] == '0, "profile_o reset");
    end
    check(
        config_out.clock_scale == SpecClockScale && config_out.max_rtt_ns == 24'(SpecMaxRtt) &&
          config_out.seq_ahead == 16'(SpecSeqAhead),
        "config_o reset");
    for (int c = 0; c < 8; c++) begin
      check(config_out.class_quantum[c] == 20'(SpecQuantum), "config_o quantum reset");
    end
    init_done = 1'b1;
    rd_check(16'h0010, 32'd1, "STATUS after init");
    rd(16'h0000, data);
  endtask

  task automatic test_read_write();
    logic [31:0] values[$];
    foreach (rw_regs[i]) begin
      logic [31:0] value = $urandom;
      values.push_back(value);
      wr(rw_regs[i].addr, value);
    end
    foreach (rw_regs[i]) begin
      rd_check(rw_regs[i].addr, values[i] & rw_regs[i].mask, "read back");
    end
    check(config_out.clock_scale == values[0], "config_o clock_scale");
    check(config_out.max_rtt_ns == values[1][23:0], "config_o max_rtt");
    check(config_out.seq_ahead == values[2][15:0], "config_o seq_ahead");
    for (int c = 0; c < 8; c++) begin
      check(config_out.class_quantum[c] == values[3+c][19:0], "config_o quantum");
    end
  endtask

  task automatic snapshot(output logic [31:0] values[$]);
    logic [31:0] data;
    values.delete();
    foreach (rw_regs[i]) begin
      rd(rw_regs[i].addr, data);
      values.push_back(data);
    end
    rd(16'h0080, data);
    values.push_back(data);
  endtask

  task automatic test_read_only();
    logic [31:0] values_then[$];
    logic [31:0] values_now[$];
    logic [15:0] ro[$] = '{
        16'h0000,
        16'h0004,
        16'h0008,
        16'h0010,
        16'h0110,
        16'h0120,
        16'h0124,
        16'h0400,
        16'h0468,
        16'h047C,
        16'h2000,
        16'h2030,
        16'h23C4
    };
    push_cpl('{status: CplNoFlow, op: CmdDestroy, tag: 8'h5A, flow : 16'h1234});
    snapshot(values_then);
    foreach (ro[i]) wr(ro[i], 32'hFFFF_FFFF, Slverr);
    snapshot(values_now);
    check(values_then == values_now, "read-only writes change no register");
    rd_check(16'h0000, SpecId, "ID after write");
    rd_check(16'h0008, SpecBuild, "BUILD after write");
    rd_check(16'h0124, 32'd1, "CPL_DATA write does not pop");
    rd_check(16'h0120, {16'h1234, 8'h5A, 2'b00, 2'd3, 3'd2, 1'b1}, "CPL_DATA after write");
    rd_check(16'h0080, 32'h1, "completion interrupt");
    wr(16'h0080, 32'h1);
    // write-only registers read as 0 and a read has no effect
    push_cpl('{status: CplOk, op: CmdCreate, tag: 8'h01, flow : 16'h0001});
    rd_check(16'h010C, 32'd0, "CMD_PUSH reads 0");
    rd_check(16'h0200, 32'd0, "PROFILE_COMMIT reads 0");
    rd_check(16'h0480, 32'd0, "COUNTER_CLEAR reads 0");
    rd_check(16'h0110, 32'd0, "CMD_PUSH read pushes nothing");
    rd_check(16'h0120, {16'h0001, 8'h01, 2'b00, 2'd1, 3'd0, 1'b1}, "CPL_DATA pop");
    wr(16'h0080, 32'h1F);
  endtask

  task automatic test_unmapped();
    logic [31:0] values_then[$];
    logic [31:0] values_now[$];
    logic [31:0] data;
    logic [15:0] holes[$] = '{
        16'h000C,
        16'h0014,
        16'h001C,
        16'h002C,
        16'h003C,
        16'h0060,
        16'h007C,
        16'h0088,
        16'h00FC,
        16'h010E,
        16'h0114,
        16'h0128,
        16'h0204,
        16'h0300,
        16'h03FC,
        16'h0484,
        16'h0580,
        16'h0800,
        16'h0FFC,
        16'h1038,
        16'h103C,
        16'h13F8,
        16'h1400,
        16'h2038,
        16'h23FC,
        16'h2400,
        16'h3000,
        16'h8020,
        16'hFFFC,
        16'h0021,
        16'h0022,
        16'h1001,
        16'h0403
    };
    snapshot(values_then);
    foreach (holes[i]) begin
      rd(holes[i], data, Slverr);
      check(data == 0, $sformatf("unmapped read %h returns 0", holes[i]));
      wr(holes[i], 32'hFFFF_FFFF, Slverr);
    end
    snapshot(values_now);
    check(values_then == values_now, "unmapped writes change nothing");
    for (int p = 0; p < 16; p += 5) begin
      for (int w = 0; w < int'(SpecProfileWords); w++) rd_check(shadow_addr(p, w), 32'd0, "shadow untouched");
    end
  endtask

  task automatic test_strobes();
    logic [31:0] values_then[$];
    logic [31:0] values_now[$];
    logic [3:0] strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hE, 4'hB};
    cnt_inc[5] = 1'b1;
    step();
    cnt_inc[5] = 1'b0;
    irq_set[2] = 1'b1;
    step();
    irq_set[2] = 1'b0;
    wr(16'h1000, 32'h1234_5678);
    snapshot(values_then);
    foreach (strobes[i]) begin
      wr(16'h0020, 32'hDEAD_BEEF, Slverr, strobes[i]);
      wr(16'h0080, 32'hFFFF_FFFF, Slverr, strobes[i]);
      wr(16'h010C, 32'h1, Slverr, strobes[i]);
      wr(16'h0480, 32'h1, Slverr, strobes[i]);
      wr(16'h0200, 32'hFFFF, Slverr, strobes[i]);
      wr(16'h1000, 32'hFFFF_FFFF, Slverr, strobes[i]);
    end
    snapshot(values_now);
    check(values_then == values_now, "partial strobes change no register");
    rd_check(16'h0110, 32'd0, "no push with a partial strobe");
    rd_check(16'h0414, 32'd1, "no clear with a partial strobe");
    rd_check(16'h2000, 32'd0, "no commit with a partial strobe");
    rd_check(16'h1000, 32'h1234_5678 & ProfileMask[0], "shadow kept");
    check(profile[0] == '0, "profile_o kept");
    wr(16'h0480, 32'h0);
    wr(16'h0080, 32'h1F);
    wr(16'h1000, 32'h0);
  endtask

  task automatic test_profiles();
    logic [31:0] shadow[16][SpecProfileWords];
    logic [31:0] active[16][SpecProfileWords];
    logic [15:0] mask;
    int change_cycle[16];
    int cycle;
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < 16; p++) begin
        for (int w = 0; w < int'(SpecProfileWords); w++) begin
          if (round == 0) active[p][w] = 0;
          shadow[p][w] = $urandom;
          wr(shadow_addr(p, w), shadow[p][w]);
          shadow[p][w] &= ProfileMask[w];
        end
      end
      for (int p = 0; p < 16; p++) begin
        for (int w = 0; w < int'(SpecProfileWords); w++) begin
          rd_check(shadow_addr(p, w), shadow[p][w], "shadow read back");
          rd_check(active_addr(p, w), active[p][w], "active before commit");
        end
      end
      mask = (round == 2) ? 16'hFFFF : 16'($urandom);
      for (int p = 0; p < 16; p++) change_cycle[p] = -1;
      cycle = 0;
      fork
        wr(16'h0200, {16'hFFFF, mask});
        begin
          profile_t seen[16];
          for (int p = 0; p < 16; p++) seen[p] = profile[p];
          repeat (40) begin
            sample ();
            cycle++;
            for (int p = 0; p < 16; p++) begin
              if (profile[p] != seen[p] && change_cycle[p] < 0) change_cycle[p] = cycle;
            end
          end
          step();
        end
      join
      for (int p = 0; p < 16; p++) begin
        if (mask[p]) begin
          for (int w = 0; w < int'(SpecProfileWords); w++) active[p][w] = shadow[p][w];
        end
        for (int w = 0; w < int'(SpecProfileWords); w++) begin
          rd_check(active_addr(p, w), active[p][w], "active after commit");
          check(profile_word(profile[p], w) == active[p][w], $sformatf(
                "profile_o[%0d] word %0d", p, w));
        end
      end
      for (int p = 1; p < 16; p++) begin
        if (mask[p] && mask[p-1]) begin
          check(change_cycle[p] == change_cycle[p-1], "commit takes effect in one cycle");
        end
      end
    end
    for (int p = 0; p < 16; p++) begin
      for (int w = int'(SpecProfileWords); w < 16; w++) begin
        logic [31:0] data;
        rd(16'(16'h1000 + 64 * p + 4 * w), data, Slverr);
        rd(16'(16'h2000 + 64 * p + 4 * w), data, Slverr);
      end
    end
  endtask

  task automatic test_commands();
    cmd_t expected[$];
    logic [31:0] data;
    cmd_ready = 1'b0;
    got_cmds.delete();
    for (int i = 0; i < 16; i++) begin
      logic [31:0] arg0 = $urandom;
      logic [31:0] arg1 = $urandom;
      logic [31:0] arg2 = $urandom;
      logic [31:0] push = $urandom;
      cmd_t c;
      wr(16'h0100, arg0);
      wr(16'h0104, arg1);
      wr(16'h0108, arg2);
      wr(16'h010C, push);
      c.op = cmd_op_e'(push[1:0]);
      c.flow = arg0[15:0];
      c.gen = arg0[23:16];
      c.profile = arg0[27:24];
      c.class_id = arg0[30:28];
      c.npaths = arg1[3:0];
      c.tag = arg1[15:8];
      c.entropy = arg1[31:16];
      for (int p = 0; p < 8; p++) c.weight[p] = arg2[4*p+:4];
      expected.push_back(c);
      rd_check(16'h0110, (i == 15) ? 32'h110 : 32'(i + 1), "CMD_STATUS");
    end
    rd_check(16'h0080, 32'h0, "no overflow yet");
    wr(16'h010C, 32'h1, Slverr);
    rd_check(16'h0110, 32'h110, "CMD_STATUS after refused push");
    rd_check(16'h0080, 32'h2, "overflow interrupt");
    check(cmd_valid && cmd == expected[0], "queue head");
    fork
      begin
        repeat (200) begin
          cmd_ready = ($urandom_range(0, 1) == 1);
          step();
        end
        cmd_ready = 1'b0;
      end
    join
    check(got_cmds.size() == 16, $sformatf("%0d commands out", got_cmds.size()));
    foreach (got_cmds[i]) begin
      if (i < expected.size()) check(got_cmds[i] == expected[i], $sformatf("command %0d", i));
    end
    rd_check(16'h0110, 32'h0, "CMD_STATUS drained");
    wr(16'h0080, 32'h2);
    rd_check(16'h0080, 32'h0, "overflow cleared");
    rd(16'h0000, data);
  endtask

  // COMMANDS AFTER EARLIER BEATS (SpillEn)
  // "Ordering where requests meet": a command leaves the queue only once every event and
  // doorbell that transferred up to the address handshake of its push has been looked up. The
  // testbench plays the ports and the lookups with one-cycle pulses.
  typedef enum int {
    FbBeat,
    FbDecided,
    DbBeat,
    DbDecided
  } pulse_e;

  task automatic pulse(pulse_e which, int unsigned n);
    repeat (n) begin
      align();
      case (which)
        FbBeat:    fb_beat = 1'b1;
        FbDecided: fb_decided = 1'b1;
        DbBeat:    db_beat = 1'b1;
        default:   db_decided = 1'b1;
      endcase
      step();
      {fb_beat, fb_decided, db_beat, db_decided} = '0;
      step();
    end
  endtask

  task automatic push_order_command(logic [15:0] flow, int unsigned fb_after);
    logic [1:0] resp;
    wr(16'h0100, 32'(flow));
    fork
      send_aw(16'h010C, 0);
    join
    pulse(FbBeat, fb_after);  // after the address handshake, not waited for
    send_w(32'h2, 4'hF, 0);
    wait_b(resp);
    check(resp == Okay, "ordered push accepted");
  endtask

  task automatic expect_out(int unsigned count, string what);
    repeat (4) step();
    check(got_cmds.size() == count, $sformatf("%s: %0d commands out, %0d expected", what,
                                             got_cmds.size(), count));
  endtask

  task automatic test_push_order();
    cmd_ready = 1'b1;
    got_cmds.delete();
    pulse(FbBeat, 2);
    pulse(DbBeat, 1);
    push_order_command(16'd11, 2);
    expect_out(0, "two events and a doorbell open at the push");
    pulse(FbDecided, 2);
    expect_out(0, "a doorbell open at the push");
    pulse(DbDecided, 1);
    expect_out(1, "every beat before the push decided");
    check(got_cmds.size() == 1 && got_cmds[0].flow == 16'd11, "ordered command out");

    // the two events after the first push are before the second one
    push_order_command(16'd12, 0);
    expect_out(1, "two events open at the second push");
    pulse(FbDecided, 1);
    expect_out(1, "one event open at the second push");
    pulse(FbDecided, 1);
    expect_out(2, "every beat before the second push decided");

    // with nothing open the command goes at once
    push_order_command(16'd13, 0);
    expect_out(3, "nothing open at the push");
    cmd_ready = 1'b0;
  endtask

  task automatic test_completions();
    cpl_t sent[$];
    logic [31:0] data;
    for (int i = 0; i < 16; i++) begin
      cpl_t c = random_cpl();
      sent.push_back(c);
      push_cpl(c);
      rd_check(16'h0124, 32'(i + 1), "CPL_STATUS");
    end
    sample ();
    check(!cpl_ready, "cpl_ready low when full");
    rd_check(16'h0080, 32'h1, "completion interrupt");
    for (int i = 0; i < 16; i++) begin
      rd_check(16'h0120, cpl_word(sent[i]), $sformatf("completion %0d", i));
    end
    rd_check(16'h0120, 32'd0, "empty completion queue");
    rd_check(16'h0124, 32'd0, "CPL_STATUS empty");
    wr(16'h0080, 32'h1);
    // interleaved pushes and pops keep order
    sent.delete();
    for (int i = 0; i < 40; i++) begin
      if ($urandom_range(0, 2) != 0 && sent.size() < 16) begin
        cpl_t c = random_cpl();
        sent.push_back(c);
        push_cpl(c);
      end else begin
        rd(16'h0120, data);
        if (sent.size() > 0) begin
          check(data == cpl_word(sent.pop_front()), "interleaved completion");
        end else begin
          check(data == 0, "interleaved empty read");
        end
      end
    end
    while (sent.size() > 0) rd_check(16'h0120, cpl_word(sent.pop_front()), "drain");
    wr(16'h0080, 32'h1F);
  endtask

  // A completion pushed in the cycle of a CPL_DATA read is not returned by that read.
  // The read's execution cycle is internal, so the testbench watches the block's own read
  // strobe to place the push in that cycle.
  task automatic test_completion_race();
    cpl_t c = random_cpl();
    logic [31:0] data;
    logic pushed = 1'b0;
    fork
      rd(16'h0120, data);
      begin
        repeat (20) begin
          sample ();
          if (!pushed && u_dut.read_exec && u_dut.read_cpl_data) begin
            cpl_valid = 1'b1;
            cpl = c;
            check(cpl_ready, "queue has room");
            step();
            cpl_valid = 1'b0;
            pushed = 1'b1;
          end
        end
        step();
      end
    join
    check(pushed, "push placed in the read cycle");
    check(data == 0, "read in the push cycle returns nothing");
    rd_check(16'h0120, cpl_word(c), "completion returned by the next read");
    wr(16'h0080, 32'h1F);
  endtask

  task automatic test_counters();
    logic [31:0] model[SpecCounters];
    logic [31:0] data;
    for (int i = 0; i < SpecCounters; i++) model[i] = 0;
    wr(16'h0480, 32'h0);
    for (int cycle = 0; cycle < 500; cycle++) begin
      cnt_inc = NumCounters'({$urandom, $urandom} & {$urandom, $urandom});
      grant_bytes = BudgetWidth'($urandom);
      nack_bytes = 16'($urandom);
      timeout_bytes = $urandom;
      for (int i = 0; i < SpecCounters; i++) begin
        if (cnt_inc[i]) model[i] += counter_step(i, 32'd1);
      end
      step();
    end
    cnt_inc = '0;
    for (int i = 0; i < SpecCounters; i++) rd_check(counter_addr(i), model[i], "counter value");

    // Saturation cannot be reached by pulses in a short test, so the counters are deposited
    // near the top by a hierarchical write into the block and then pulsed past it.
    sample ();
    for (int i = 0; i < SpecCounters; i++) u_dut.counter_q[i] = 32'hFFFF_FFFC;
    step();
    for (int n = 0; n < 6; n++) begin
      cnt_inc = '1;
      grant_bytes = 20'h0000A;
      nack_bytes = 16'h000A;
      timeout_bytes = 32'h0000_000A;
      step();
    end
    cnt_inc = '0;
    for (int i = 0; i < SpecCounters; i++) begin
      rd_check(counter_addr(i), counter_wraps(i) ? 32'hFFFF_FFFC + 32'd60 : 32'hFFFF_FFFF,
               counter_wraps(i) ? "byte counter wraps" : "saturation");
    end
    wr(16'h0480, 32'hFFFF_FFFF);
    for (int i = 0; i < SpecCounters; i++) rd_check(counter_addr(i), 32'd0, "cleared");
  endtask

  // The clear's execution cycle is internal, so the testbench watches the block's clear strobe
  // and raises every increment in that cycle and, for odd counters, in the next one too.
  task automatic test_clear_race();
    logic seen = 1'b0;
    for (int i = 0; i < SpecCounters; i++) begin
      cnt_inc[i] = 1'b1;
      step();
      cnt_inc[i] = 1'b0;
    end
    fork
      wr(16'h0480, 32'h1);
      begin
        repeat (20) begin
          sample ();
          if (!seen && u_dut.counter_clear) begin
            seen = 1'b1;
            cnt_inc = '1;
            grant_bytes = 20'd100;
            nack_bytes = 16'd7;
            timeout_bytes = 32'd9;
            step();
            cnt_inc = {(SpecCounters / 2) {2'b10}};
            step();
            cnt_inc = '0;
          end
        end
        step();
      end
    join
    check(seen, "clear strobe observed");
    for (int i = 0; i < SpecCounters; i++) begin
      rd_check(counter_addr(i), (i % 2 == 0) ? 32'd0 : counter_step(i, 32'd1),
               "clear wins over a same-cycle increment");
    end
  endtask

  task automatic test_irq();
    logic [31:0] data;
    logic seen = 1'b0;
    wr(16'h0080, 32'h1F);
    wr(16'h0084, 32'h0);
    for (int b = 0; b < 5; b++) begin
      wr(16'h0084, 32'h0);
      irq_set = 5'(1 << b);
      step();
      irq_set = '0;
      sample ();
      check(!irq, $sformatf(
            "masked interrupt stays low, bit %0d status %h enable %h",
            b,
            u_dut.irq_status_q,
            u_dut.irq_enable_q
            ));
      rd_check(16'h0080, 32'(1 << b), "status bit set");
      wr(16'h0084, 32'(1 << b));
      sample ();
      check(irq, "enabled interrupt high");
      wr(16'h0084, 32'(~(1 << b)) & 32'h1F);
      sample ();
      check(!irq, "other bits enabled only");
      wr(16'h0084, 32'h1F);
      wr(16'h0080, 32'(~(1 << b)));
      rd_check(16'h0080, 32'(1 << b), "writing 0 leaves the bit");
      sample ();
      check(irq, "interrupt still high");
      wr(16'h0080, 32'(1 << b));
      rd_check(16'h0080, 32'd0, "W1C");
      sample ();
      check(!irq, "interrupt low after W1C");
    end
    // set and W1C of one bit in the same cycle leave it set
    irq_set = 5'b11100;
    step();
    irq_set = '0;
    fork
      wr(16'h0080, 32'h1C);
      begin
        repeat (20) begin
          sample ();
          if (!seen && u_dut.irq_clear != '0) begin
            seen = 1'b1;
            irq_set = 5'b00100;
            step();
            irq_set = '0;
          end
        end
        step();
      end
    join
    check(seen, "W1C strobe observed");
    rd_check(16'h0080, 32'h04, "set during W1C wins, other bits cleared");
    irq_set = '0;
    wr(16'h0080, 32'h1F);
    rd_check(16'h0080, 32'h0, "IRQ_STATUS cleared");
    rd(16'h0000, data);
  endtask

  task automatic test_write_first();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] bresp_seen;
    for (int i = 0; i < 8; i++) begin
      logic [31:0] value = $urandom;
      fork
        send_aw(16'h0020, 0);
        send_w(value, 4'hF, 0);
        send_ar(16'h0020, 0);
      join
      fork
        wait_b(bresp_seen);
        wait_r(data, resp);
      join
      check(bresp_seen == Okay && resp == Okay, "both complete");
      check(data == value, $sformatf("read after a same-cycle write sees %h, got %h", value, data));
    end
  endtask

  task automatic test_first_cycle();
    logic [31:0] data;
    logic [ 1:0] resp;
    rst_n = 1'b0;
    step(3);
    // The write is presented in the first cycle values_now reset ends.
    rst_n = 1'b1;
    fork
      send_aw(16'h0028, 0);
      send_w(32'h0000_0777, 4'hF, 0);
    join
    wait_b(resp);
    check(resp == Okay, "first-cycle write completes");
    rd_check(16'h0028, 32'h777, "first-cycle write applied");
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    send_ar(16'h0028, 0);
    wait_r(data, resp);
    check(resp == Okay && data == SpecSeqAhead, "first-cycle read sees the reset value");
  endtask

  task automatic test_reset_mid_access();
    logic [31:0] data;
    logic [ 1:0] resp;
    // address accepted, data never sent
    send_aw(16'h0020, 0);
    step(2);
    do_reset();
    sample ();
    check(!bvalid && !rvalid, "no response after reset");
    rd_check(16'h0020, SpecClockScale, "half write dropped");
    // response pending at reset
    fork
      send_aw(16'h0020, 0);
      send_w(32'h1111_1111, 4'hF, 0);
    join
    step(3);
    sample ();
    check(bvalid, "response pending");
    do_reset();
    sample ();
    check(!bvalid, "pending response dropped");
    rd_check(16'h0020, SpecClockScale, "register reset");
    // queued command, completion and counters dropped
    wr(16'h010C, 32'h1);
    push_cpl(random_cpl());
    cnt_inc[3] = 1'b1;
    step();
    cnt_inc[3] = 1'b0;
    fork
      begin
        send_ar(16'h0124, 0);
      end
    join
    do_reset();
    rd_check(16'h0110, 32'd0, "command queue empty after reset");
    rd_check(16'h0124, 32'd0, "completion queue empty after reset");
    rd_check(16'h040C, 32'd0, "counter cleared by reset");
    rd_check(16'h0080, 32'd0, "IRQ_STATUS cleared by reset");
    write_resp(16'h0024, 32'h55, 4'hF, resp);
    check(resp == Okay, "write after reset");
    rd(16'h0000, data);
  endtask

  // HEADER
  function automatic int unsigned hdr(string name);
    int found;
    int value;
    value = atr_regs_const(name, found);
    check(found != 0, $sformatf("header defines %s", name));
    return int'(value);
  endfunction

  function automatic logic [31:0] field(string name, logic [31:0] value);
    return (value << hdr({name, "_SHIFT"})) & hdr({name, "_MASK"});
  endfunction

  function automatic logic [31:0] get(string name, logic [31:0] reg_value);
    return (reg_value & hdr({name, "_MASK"})) >> hdr({name, "_SHIFT"});
  endfunction

  task automatic test_header();
    logic [31:0] data;
    cpl_t c;
    profile_t pr;
    cmd_t expected;
    logic [31:0] arg2;

    // offsets against the package map
    check(hdr("ATR_REG_ID") == RegId, "ID offset");
    check(hdr("ATR_REG_VERSION") == RegVersion, "VERSION offset");
    check(hdr("ATR_REG_BUILD") == RegBuild, "BUILD offset");
    check(hdr("ATR_REG_STATUS") == RegStatus, "STATUS offset");
    check(hdr("ATR_REG_CLOCK_SCALE") == RegClockScale, "CLOCK_SCALE offset");
    check(hdr("ATR_REG_MAX_RTT") == RegMaxRtt, "MAX_RTT offset");
    check(hdr("ATR_REG_SEQ_AHEAD") == RegSeqAhead, "SEQ_AHEAD offset");
    check(hdr("ATR_REG_IRQ_STATUS") == RegIrqStatus, "IRQ_STATUS offset");
    check(hdr("ATR_REG_IRQ_ENABLE") == RegIrqEnable, "IRQ_ENABLE offset");
    check(hdr("ATR_REG_CMD_ARG0") == RegCmdArg0, "CMD_ARG0 offset");
    check(hdr("ATR_REG_CMD_ARG1") == RegCmdArg1, "CMD_ARG1 offset");
    check(hdr("ATR_REG_CMD_ARG2") == RegCmdArg2, "CMD_ARG2 offset");
    check(hdr("ATR_REG_CMD_PUSH") == RegCmdPush, "CMD_PUSH offset");
    check(hdr("ATR_REG_CMD_STATUS") == RegCmdStatus, "CMD_STATUS offset");
    check(hdr("ATR_REG_CPL_DATA") == RegCplData, "CPL_DATA offset");
    check(hdr("ATR_REG_CPL_STATUS") == RegCplStatus, "CPL_STATUS offset");
    check(hdr("ATR_REG_PROFILE_COMMIT") == RegProfileCommit, "PROFILE_COMMIT offset");
    check(hdr("ATR_REG_COUNTER_CLEAR") == RegCounterClear, "COUNTER_CLEAR offset");
    check(hdr("ATR_ID_VALUE") == IdValue, "ID value");
    check(hdr("ATR_VERSION_VALUE") == VersionValue, "VERSION value");
    check(hdr("ATR_CLOCK_SCALE_RESET") == ClockScaleReset, "CLOCK_SCALE reset");
    check(hdr("ATR_NUM_CLASSES") == NumClasses, "classes");
    check(hdr("ATR_NUM_COUNTERS") == NumCounters, "counters");
    check(hdr("ATR_NUM_PROFILES") == NumProfiles, "profiles");
    for (int i = 0; i < 8; i++) begin
      check(atr_regs_class_quantum(i) == int'(RegClassQuantum) + 4 * i, "CLASS_QUANTUM offset");
    end
    for (int i = 0; i < SpecCounters; i++) begin
      check(atr_regs_counter(i) == int'(counter_addr(i)), "COUNTER offset");
    end
    for (int p = 0; p < 16; p++) begin
      check(atr_regs_shadow(p, 8) == int'(RegShadowBase) + 64 * p + 8, "SHADOW offset");
      check(atr_regs_active(p, 8) == int'(RegActiveBase) + 64 * p + 8, "ACTIVE offset");
    end
    check(hdr("ATR_IRQ_COMPLETION") == (1 << IrqCompletion), "IRQ completion bit");
    check(hdr("ATR_IRQ_CMD_OVERFLOW") == (1 << IrqCmdOverflow), "IRQ overflow bit");
    check(hdr("ATR_IRQ_RING") == (1 << IrqRing), "IRQ ring bit");
    check(hdr("ATR_IRQ_RING_ERROR") == (1 << IrqRingError), "IRQ ring error bit");
    check(hdr("ATR_IRQ_HOST_ERROR") == (1 << IrqHostError), "IRQ host error bit");
    check(hdr("ATR_CMD_CREATE") == CmdCreate && hdr("ATR_CMD_MODIFY") == CmdModify && hdr(
          "ATR_CMD_DESTROY") == CmdDestroy, "opcodes");
    check(hdr("ATR_CPL_OK") == CplOk && hdr("ATR_CPL_EXISTS") == CplExists && hdr("ATR_CPL_NO_FLOW"
          ) == CplNoFlow && hdr("ATR_CPL_BAD_PROFILE") == CplBadProfile && hdr("ATR_CPL_BAD_ARG"
          ) == CplBadArg, "completion codes");
    check(hdr("ATR_CNT_EVENTS") == CntEvents && hdr("ATR_CNT_DOORBELLS") == CntDoorbells && hdr(
          "ATR_CNT_DOORBELL_GEN") == CntDoorbellGen && hdr("ATR_CNT_DOORBELL_RANGE"
          ) == CntDoorbellRange && hdr("ATR_CNT_DOORBELL_STALE") == CntDoorbellStale && hdr(
          "ATR_CNT_GRANTS") == CntGrants && hdr("ATR_CNT_PROBE_GRANTS") == CntProbeGrants && hdr(
          "ATR_CNT_REPLAYS") == CntReplays && hdr("ATR_CNT_RESCHED_REFUSED"
          ) == CntReschedRefused && hdr("ATR_CNT_COMMANDS") == CntCommands && hdr(
          "ATR_CNT_GRANT_BYTES") == CntGrantBytesLow && hdr("ATR_CNT_EPOCHS") == CntEpochs,
          "counter indices");
    check(hdr("ATR_CNT_REJECT_FLOW_RANGE") == RejFlowRange && hdr("ATR_CNT_REJECT_KIND"
          ) == RejKind && hdr("ATR_CNT_REJECT_PATH") == RejPath && hdr("ATR_CNT_REJECT_TS_FUTURE"
          ) == RejTsFuture && hdr("ATR_CNT_REJECT_TS_STALE") == RejTsStale && hdr(
          "ATR_CNT_REJECT_NO_FLOW") == RejNoFlow && hdr("ATR_CNT_REJECT_GEN") == RejGen && hdr(
          "ATR_CNT_REJECT_SEQ_WINDOW") == RejSeqWindow && hdr("ATR_CNT_REJECT_DUPLICATE"
          ) == RejDuplicate && hdr("ATR_CNT_REJECT_BYTES") == RejBytes && hdr("ATR_CNT_REJECT_RATE"
          ) == RejRate && hdr("ATR_CNT_REJECT_SPILL_FAILED"
          ) == RejSpillFailed && atr_regs_cnt_reject(RejDuplicate) == RejDuplicate,
          "reject counter indices");
    // the specification lists 14 profile words, 0x00 to 0x34
    check(hdr("ATR_PROF_WORDS") == SpecProfileWords, "profile word count");
    check(hdr("ATR_PROF_PROBE_NS") == 32'h34, "probe interval word");
    check(hdr("ATR_CNT_TIMEOUTS") == CntTimeouts && hdr("ATR_CNT_PATH_RECOVERIES") == CntPathRecoveries
          && hdr("ATR_CNT_TIMEOUT_BYTES") == CntTimeoutBytes && hdr("ATR_CNT_TRACE_DROPPED")
          == CntTraceDropped, "timer and ring counter indices");
    check(hdr("ATR_PROF_RTO_NS") == 32'h30 && hdr("ATR_PROF_TOKEN_BUCKET") == 32'h2C && hdr(
          "ATR_PROF_RATE_MIN") == 32'h1C, "profile word offsets");

    // BUILD decoded through the header
    rd(16'(hdr("ATR_REG_BUILD")), data);
    check(get("ATR_BUILD_PATHS", data) == Paths, "BUILD paths");
    check(get("ATR_BUILD_FLOW_SPACE_LOG2", data) == FlowSpaceLog2, "BUILD flow space");
    check(get("ATR_BUILD_FLOWS_LOG2", data) == $clog2(Flows), "BUILD flows");
    check(((data & hdr("ATR_BUILD_SPILL")) != 0) == SpillEn, "BUILD spill");
    check(((data & hdr("ATR_BUILD_PATH_UNIT")) != 0) == PathEn, "BUILD path unit");
    check(((data & hdr("ATR_BUILD_TELEMETRY")) != 0) == TelEn, "BUILD telemetry");

    // a profile written through the header layout and read back through profile_t
    pr = '0;
    pr.valid = 1'b1;
    pr.mtu_log2 = 4'd12;
    pr.quantum_log2 = 5'd14;
    pr.srtt_shift = 3'd3;
    pr.clamp_shift = 3'd5;
    pr.alpha_shift = 4'd9;
    pr.ai = 16'h0180;
    pr.beta = 8'h66;
    pr.target_ns = 24'd5000;
    pr.wnd_init = 24'h001000;
    pr.wnd_floor = 24'h000080;
    pr.wnd_ceil = 24'h7FFFFF;
    pr.init_rtt_ns = 24'd12000;
    pr.rate_min = 32'h0003_3333;
    pr.rate_max = 32'h6400_0000;
    pr.min_window_ns = 32'd10_000_000;
    pr.burst_cycles = 24'd4096;
    pr.tb_depth = 8'd200;
    pr.tb_shift = 5'd17;
    pr.rto_ns = 32'd1_000_000;
    pr.probe_ns = 32'd250_000;
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_CONTROL"))), hdr("ATR_PROF_VALID") | field(
       "ATR_PROF_MTU_LOG2", 12) | field("ATR_PROF_QUANTUM_LOG2", 14) | field(
       "ATR_PROF_SRTT_SHIFT", 3) | field("ATR_PROF_CLAMP_SHIFT", 5) | field(
       "ATR_PROF_ALPHA_SHIFT", 9));
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_AI_BETA"))), field("ATR_PROF_AI", 32'h180) | field(
       "ATR_PROF_BETA", 32'h66));
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_TARGET_NS"))), 5000);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_WND_INIT"))), 32'h1000);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_WND_FLOOR"))), 32'h80);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_WND_CEIL"))), 32'h7FFFFF & hdr("ATR_PROF_FIELD24_MASK"
       ));
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_INIT_RTT_NS"))), 12000);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_RATE_MIN"))), 32'h0003_3333);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_RATE_MAX"))), 32'h6400_0000);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_MIN_WINDOW_NS"))), 10_000_000);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_BURST_CYCLES"))), 4096);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_TOKEN_BUCKET"))), field("ATR_PROF_TB_DEPTH", 200
       ) | field("ATR_PROF_TB_SHIFT", 17));
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_RTO_NS"))), 1_000_000);
    wr(16'(atr_regs_shadow(7, hdr("ATR_PROF_PROBE_NS"))), 250_000);
    wr(16'(hdr("ATR_REG_PROFILE_COMMIT")), 32'h80);
    check(profile[7] == pr, "profile written through the header layout");
    rd_check(16'(atr_regs_active(7, hdr("ATR_PROF_CONTROL"))), profile_word(pr, 0),
             "ACTIVE word 0");

    // a command built with the header fields
    expected = '0;
    expected.op = CmdModify;
    expected.flow = 16'hBEEF;
    expected.gen = 8'hA5;
    expected.profile = 4'd7;
    expected.class_id = 3'd6;
    expected.npaths = 4'd8;
    expected.tag = 8'h3C;
    expected.entropy = 16'h1357;
    arg2 = '0;
    for (int p = 0; p < 8; p++) begin
      expected.weight[p] = 4'(p + 7);
      arg2 |= (32'(p + 7) << atr_regs_weight_shift(p)) & atr_regs_weight_mask(p);
    end
    wr(16'(hdr("ATR_REG_CMD_ARG0")), field("ATR_CMD_ARG0_FLOW", 32'hBEEF) | field(
       "ATR_CMD_ARG0_GEN", 32'hA5) | field("ATR_CMD_ARG0_PROFILE", 7) | field(
       "ATR_CMD_ARG0_CLASS", 6));
    wr(16'(hdr("ATR_REG_CMD_ARG1")), field("ATR_CMD_ARG1_PATHS", 8) | field(
       "ATR_CMD_ARG1_TAG", 32'h3C) | field("ATR_CMD_ARG1_SEED", 32'h1357));
    wr(16'(hdr("ATR_REG_CMD_ARG2")), arg2);
    wr(16'(hdr("ATR_REG_CMD_PUSH")), hdr("ATR_CMD_MODIFY") & hdr("ATR_CMD_PUSH_OP_MASK"));
    rd(16'(hdr("ATR_REG_CMD_STATUS")), data);
    check((data & hdr("ATR_CMD_STATUS_COUNT_MASK")) == 1 && (data & hdr("ATR_CMD_STATUS_FULL"
          )) == 0, "CMD_STATUS through the header");
    check(cmd_valid && cmd == expected, "command built with the header fields");
    cmd_ready = 1'b1;
    step();
    cmd_ready = 1'b0;

    // a completion decoded with the header fields
    c = '{status: CplBadProfile, op: CmdCreate, tag: 8'hC3, flow : 16'h4321};
    push_cpl(c);
    rd(16'(hdr("ATR_REG_CPL_STATUS")), data);
    check((data & hdr("ATR_CPL_STATUS_COUNT_MASK")) == 1, "CPL_STATUS through the header");
    rd(16'(hdr("ATR_REG_CPL_DATA")), data);
    check((data & hdr("ATR_CPL_DATA_VALID")) != 0, "CPL_DATA valid");
    check(get("ATR_CPL_DATA_STATUS", data) == hdr("ATR_CPL_BAD_PROFILE"), "CPL_DATA status");
    check(get("ATR_CPL_DATA_OP", data) == hdr("ATR_CMD_CREATE"), "CPL_DATA opcode");
    check(get("ATR_CPL_DATA_TAG", data) == 32'hC3, "CPL_DATA tag");
    check(get("ATR_CPL_DATA_FLOW", data) == 32'h4321, "CPL_DATA flow");

    // counters and interrupt bits through the header
    cnt_inc[hdr("ATR_CNT_DOORBELL_STALE")] = 1'b1;
    step();
    cnt_inc = '0;
    rd_check(16'(atr_regs_counter(hdr("ATR_CNT_DOORBELL_STALE"))), 32'd1,
             "counter through the header");
    irq_set = 5'(hdr("ATR_IRQ_RING_ERROR"));
    step();
    irq_set = '0;
    wr(16'(hdr("ATR_REG_IRQ_ENABLE")), hdr("ATR_IRQ_RING_ERROR"));
    sample ();
    check(irq, "interrupt through the header");
    rd(16'(hdr("ATR_REG_IRQ_STATUS")), data);
    check(data == (hdr("ATR_IRQ_RING_ERROR") | hdr("ATR_IRQ_COMPLETION")), "IRQ_STATUS bits");
    check(hdr("ATR_MAX_RTT_MASK") == 32'h00FF_FFFF && hdr("ATR_SEQ_AHEAD_MASK") == 32'hFFFF && hdr(
          "ATR_CLASS_QUANTUM_MASK") == 32'hF_FFFF && hdr("ATR_STATUS_INIT_DONE") == 1,
          "register masks");
    wr(16'(hdr("ATR_REG_IRQ_STATUS")), 32'h1F);
    wr(16'(hdr("ATR_REG_COUNTER_CLEAR")), 0);
  endtask

  // RING REGISTERS
  // Offsets, reset values and writable bits as the specification gives them. The telemetry
  // registers are checked as unmapped only in a build without telemetry.
  task automatic test_ring_regs();
    logic [31:0] data;
    logic [15:0] ring_addr[12] = '{
        16'h0340,
        16'h0344,
        16'h0348,
        16'h034C,
        16'h0350,
        16'h0354,
        16'h0358,
        16'h035C,
        16'h0360,
        16'h0364,
        16'h0368,
        16'h036C
    };
    logic [31:0] ring_reset[12] = '{0, 0, 4, 0, 0, 0, 0, 0, 1, 10_000, 0, 0};
    logic [31:0] ring_mask[12] = '{
        32'hFFFF_FFE0,
        32'hFFFF_FFFF,
        32'h0000_001F,
        32'h0000_0001,
        32'h0,
        32'hFFFF_FFFF,
        32'hFFFF_FFFC,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0
    };
    logic [15:0] page_holes[$] = '{16'h0300, 16'h033C, 16'h0370, 16'h0380, 16'h03BC, 16'h03D8,
                                   16'h03FC, 16'h0342, 16'h034D};
    logic [15:0] tel_addr[6] = '{16'h03C0, 16'h03C4, 16'h03C8, 16'h03CC, 16'h03D0, 16'h03D4};

    foreach (ring_addr[i]) begin
      rd_check(ring_addr[i], ring_reset[i], "ring register reset value");
    end
    foreach (ring_addr[i]) begin
      if (ring_mask[i] == 0) begin
        wr(ring_addr[i], 32'hFFFF_FFFF, Slverr);
        rd_check(ring_addr[i], ring_reset[i], "read-only ring register unchanged");
      end else if (ring_addr[i] != 16'h034C) begin
        wr(ring_addr[i], 32'hFFFF_FFFF);
        rd_check(ring_addr[i], ring_mask[i], "ring register writable bits");
        wr(ring_addr[i], 32'hA5A5_5A5A);
        rd_check(ring_addr[i], 32'hA5A5_5A5A & ring_mask[i], "ring register pattern");
        wr(ring_addr[i], ring_reset[i]);
      end
    end

    // enable with an empty queue sends nothing
    wr(16'h034C, 32'hFFFF_FFFF);
    rd_check(16'h034C, 32'd1, "RING_CTRL.enable");
    rd(16'h036C, data);
    check(data[0] && !data[1] && data[10:2] == 0, $sformatf("RING_STATUS enabled, idle (%h)", data));
    wr(16'h034C, 32'd0);
    rd_check(16'h036C, 32'd0, "RING_STATUS disabled");
    check(!ring_req_valid && !ring_data_valid, "no host traffic without records");

    wr(16'h034E, 32'd1, Slverr);
    foreach (page_holes[i]) begin
      rd(page_holes[i], data, Slverr);
      check(data == 0, $sformatf("unmapped read %h returns 0", page_holes[i]));
      wr(page_holes[i], 32'hFFFF_FFFF, Slverr);
    end
    if (!TelEn) begin
      foreach (tel_addr[i]) begin
        rd(tel_addr[i], data, Slverr);
        wr(tel_addr[i], 32'd1, Slverr);
      end
    end

    // header against the specification's offsets and fields
    foreach (ring_addr[i]) begin
      check(atr_regs_ring(i) == int'(ring_addr[i]), $sformatf("header ring offset %h",
                                                               ring_addr[i]));
    end
    check(hdr("ATR_REG_TEL_MATCH") == 32'h03C0 && hdr("ATR_REG_TEL_MASK") == 32'h03C4 && hdr(
          "ATR_REG_TEL_SAMPLE") == 32'h03C8 && hdr("ATR_REG_TEL_HIST_SEL") == 32'h03CC && hdr(
          "ATR_REG_TEL_HIST_DATA") == 32'h03D0 && hdr("ATR_REG_TEL_CLEAR") == 32'h03D4,
          "telemetry offsets");
    check(hdr("ATR_RING_BASE_LO_MASK") == ring_mask[0] && hdr("ATR_RING_INDEX_LO_MASK"
          ) == ring_mask[6] && hdr("ATR_RING_SIZE_MASK") == ring_mask[2] && hdr(
          "ATR_COAL_COUNT_MASK") == ring_mask[8] && hdr("ATR_RING_SIZE_RESET") == 4 && hdr(
          "ATR_COAL_COUNT_RESET") == 1 && hdr("ATR_COAL_TIME_NS_RESET") == 10_000 && hdr(
          "ATR_RING_SIZE_MIN") == 4 && hdr("ATR_RING_SIZE_MAX") == 16, "ring register fields");
    check(hdr("ATR_RING_CTRL_ENABLE") == 1 && hdr("ATR_RING_STATUS_ENABLED") == 1 && hdr(
          "ATR_RING_STATUS_ERROR") == 2 && field("ATR_RING_STATUS_QUEUE", 64) == (64 << 2) && hdr(
          "ATR_RING_STATUS_FLAGGED") == (1 << 9) && hdr("ATR_RING_BATCH_MAX") == 16 && hdr(
          "ATR_RING_QUEUE_DEPTH") == 64, "ring status fields");
    check(hdr("ATR_REC_BYTES") == 32 && hdr("ATR_REC_PATH_FAILED") == 1 && hdr(
          "ATR_REC_PATH_RECOVERED") == 2 && hdr("ATR_REC_FLOW_FAILED") == 3 && hdr(
          "ATR_REC_HOST_ERROR") == 4 && hdr("ATR_REC_TRACE") == 5, "record types");
    check(field("ATR_REC_W0_FLOW", 16'hBEEF) == 32'hBEEF_0000 && hdr("ATR_REC_W0_TYPE_MASK"
          ) == 32'hFF && hdr("ATR_REC_W0_COALESCED") == 32'h100 && hdr("ATR_REC_W1_GEN_MASK"
          ) == 32'hFF && field("ATR_REC_W1_PATH", 7) == 32'h700 && hdr("ATR_REC_COAL_FAILED_MASK"
          ) == 32'hFF && field("ATR_REC_COAL_RECOVERED", 8'hFF) == 32'hFF00, "record fields");
  endtask

  // MAIN
  initial begin
    build_lists();
    do_reset();
    $display("%0t test_reset_values", $time);
    test_reset_values();
    $display("%0t test_read_write", $time);
    test_read_write();
    $display("%0t test_read_only", $time);
    test_read_only();
    $display("%0t test_unmapped", $time);
    test_unmapped();
    $display("%0t test_ring_regs", $time);
    test_ring_regs();
    $display("%0t test_strobes", $time);
    test_strobes();
    $display("%0t test_profiles", $time);
    test_profiles();
    $display("%0t test_commands", $time);
    test_commands();
    if (SpillEn) begin
      $display("%0t test_push_order", $time);
      test_push_order();
    end
    $display("%0t test_completions", $time);
    test_completions();
    $display("%0t test_completion_race", $time);
    test_completion_race();
    $display("%0t test_counters", $time);
    test_counters();
    $display("%0t test_clear_race", $time);
    test_clear_race();
    $display("%0t test_irq", $time);
    test_irq();
    $display("%0t test_write_first", $time);
    test_write_first();
    $display("%0t test_header", $time);
    test_header();
    $display("%0t test_first_cycle", $time);
    test_first_cycle();
    $display("%0t test_reset_mid_access", $time);
    test_reset_mid_access();
    report();
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    watchdog_expired("tb_atr_csr", Watchdog);
  end

endmodule
