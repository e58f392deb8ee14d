// Event ring, host master and ring registers against a host memory model and a record scoreboard.
module tb_atr_evt #(
    parameter int unsigned Flows = 64
);
  timeunit 1ns; timeprecision 100ps;

  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned SlotWidth = $clog2(Flows);
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [1:0] Decerr = 2'b11;
  localparam int unsigned Watchdog = 3_000_000;

  // SPECIFICATION VALUES
  localparam logic [15:0] ARingBaseLo = 16'h0340;
  localparam logic [15:0] ARingBaseHi = 16'h0344;
  localparam logic [15:0] ARingSize = 16'h0348;
  localparam logic [15:0] ARingCtrl = 16'h034C;
  localparam logic [15:0] ARingProd = 16'h0350;
  localparam logic [15:0] ARingCons = 16'h0354;
  localparam logic [15:0] ARingIndexLo = 16'h0358;
  localparam logic [15:0] ARingIndexHi = 16'h035C;
  localparam logic [15:0] ACoalCount = 16'h0360;
  localparam logic [15:0] ACoalTime = 16'h0364;
  localparam logic [15:0] ACoalMin = 16'h0368;
  localparam logic [15:0] ARingStatus = 16'h036C;
  localparam logic [15:0] AIrqStatus = 16'h0080;
  localparam int unsigned IrqLatency = 4;  // cycles from the coalescing rule to the setting
  localparam longint unsigned SpillBase = 64'h0000_0007_0000_0000;
  localparam int unsigned SpillRecords = 256;

  function automatic logic [15:0] counter_addr(int i);
    return (i < 32) ? 16'(16'h0400 + 4 * i) : 16'(16'h0500 + 4 * (i - 32));
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] time_ns = 64'd1000;
  logic init_done = 1'b0;
  logic note_valid = 1'b0;
  note_t note = '0;

  logic awvalid_l = 1'b0;
  logic awready_l;
  logic [15:0] awaddr_l = '0;
  logic wvalid_l = 1'b0;
  logic wready_l;
  logic [31:0] wdata_l = '0;
  logic bvalid_l;
  logic bready_l = 1'b0;
  logic [1:0] bresp_l;
  logic arvalid_l = 1'b0;
  logic arready_l;
  logic [15:0] araddr_l = '0;
  logic rvalid_l;
  logic rready_l = 1'b0;
  logic [31:0] rdata_l;
  logic [1:0] rresp_l;
  logic irq;
  profile_t profile[NumProfiles];
  config_t config_value;
  logic cmd_valid;
  cmd_t cmd;
  logic cpl_ready;

  logic ext_write;
  logic [15:0] ext_write_addr;
  logic [31:0] ext_wdata;
  logic ext_write_hit;
  logic [15:0] ext_read_addr;
  logic ext_read_hit;
  logic [31:0] ext_rdata;
  logic irq_ring;
  logic irq_error;
  logic [NumCounters-1:0] cnt_inc;

  logic [WriteSources-1:0] src_req_valid;
  logic [WriteSources-1:0] src_req_ready;
  host_req_t src_req[WriteSources];
  logic [WriteSources-1:0] src_data_valid;
  logic [WriteSources-1:0] src_data_ready;
  host_wbeat_t src_data[WriteSources];
  logic [WriteSources-1:0] src_resp_valid;
  logic [WriteSources-1:0] src_resp_ready;
  logic [1:0] src_resp;
  logic rd_req_ready;
  logic rd_data_valid;
  host_rbeat_t rd_data;

  logic awvalid;
  logic awready = 1'b0;
  logic [3:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready = 1'b0;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic bvalid = 1'b0;
  logic bready;
  logic [3:0] bid = '0;
  logic [1:0] bresp = '0;
  logic arvalid;
  logic [3:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rready;

  always #5 clk = ~clk;

  atr_csr u_csr (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(awvalid_l),
      .s_axil_awready_o(awready_l),
      .s_axil_awaddr_i (awaddr_l),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (wvalid_l),
      .s_axil_wready_o (wready_l),
      .s_axil_wdata_i  (wdata_l),
      .s_axil_wstrb_i  (4'hF),
      .s_axil_bvalid_o (bvalid_l),
      .s_axil_bready_i (bready_l),
      .s_axil_bresp_o  (bresp_l),
      .s_axil_arvalid_i(arvalid_l),
      .s_axil_arready_o(arready_l),
      .s_axil_araddr_i (araddr_l),
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (rvalid_l),
      .s_axil_rready_i (rready_l),
      .s_axil_rdata_o  (rdata_l),
      .s_axil_rresp_o  (rresp_l),
      .init_done_i     (init_done),
      .profile_o       (profile),
      .config_o        (config_value),
      .cmd_valid_o     (cmd_valid),
      .cmd_ready_i     (1'b0),
      .cmd_o           (cmd),
      .fb_beat_i       (1'b0),
      .fb_decided_i    (1'b0),
      .db_beat_i       (1'b0),
      .db_decided_i    (1'b0),
      .cpl_valid_i     (1'b0),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           ('0),
      .cnt_inc_i       (cnt_inc),
      .grant_bytes_i   ('0),
      .nack_bytes_i    ('0),
      .timeout_bytes_i ('0),
      .irq_set_i       ({1'b0, irq_error, irq_ring, 2'b00}),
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
      .time_ns_i       (time_ns),
      .init_done_i     (init_done),
      .note_valid_i    (note_valid),
      .note_i          (note),
      .reg_write_i     (ext_write),
      .reg_write_addr_i(ext_write_addr),
      .reg_wdata_i     (ext_wdata),
      .reg_write_hit_o (ext_write_hit),
      .reg_read_addr_i (ext_read_addr),
      .reg_read_hit_o  (ext_read_hit),
      .reg_rdata_o     (ext_rdata),
      .req_valid_o     (src_req_valid[SourceRing]),
      .req_ready_i     (src_req_ready[SourceRing]),
      .req_o           (src_req[SourceRing]),
      .data_valid_o    (src_data_valid[SourceRing]),
      .data_ready_i    (src_data_ready[SourceRing]),
      .data_o          (src_data[SourceRing]),
      .resp_valid_i    (src_resp_valid[SourceRing]),
      .resp_ready_o    (src_resp_ready[SourceRing]),
      .resp_i          (src_resp),
      .irq_ring_o      (irq_ring),
      .irq_error_o     (irq_error),
      .cnt_inc_o       (cnt_inc)
  );

  atr_hmem u_hmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .wr_req_valid_i (src_req_valid),
      .wr_req_ready_o (src_req_ready),
      .wr_req_i       (src_req),
      .wr_data_valid_i(src_data_valid),
      .wr_data_ready_o(src_data_ready),
      .wr_data_i      (src_data),
      .wr_resp_valid_o(src_resp_valid),
      .wr_resp_ready_i(src_resp_ready),
      .wr_resp_o      (src_resp),
      .rd_req_valid_i (1'b0),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       ('0),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(1'b1),
      .rd_data_o      (rd_data),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(1'b0),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0)
  );

  // TIME
  // Time advances every cycle, so the time of a record names the cycle it was made in.
  always @(posedge clk) begin
    time_ns <= time_ns + 64'($urandom_range(1, 4));
  end

  // KNOBS
  int unsigned note_pct = 0;  // notification rate
  int unsigned trace_pct = 20;
  int unsigned flow_pool = 16;  // flow IDs drawn from 0..flow_pool-1 plus high bits
  int unsigned aw_pct = 100;
  int unsigned w_pct = 100;
  int unsigned b_lat_max = 4;
  int unsigned err_pct_ring = 0;
  int unsigned err_pct_spill = 0;
  int unsigned spill_pct = 0;
  bit host_frozen = 1'b0;  // holds every slave ready and response low

  // RING SETTINGS AS PROGRAMMED
  longint unsigned ring_base;
  int unsigned ring_size;  // effective log2
  longint unsigned index_addr;
  int unsigned ring_cons;
  int unsigned coal_count;
  int unsigned coal_time;
  int unsigned coal_min;

  // NOTES AND SCOREBOARD
  typedef struct {
    note_t           n;
    longint unsigned t;
    bit              done;
  } note_rec_t;

  note_rec_t notes[$];
  int note_by_time[longint unsigned];
  int slot_pending[Flows][$];  // indices of records of each slot not yet accounted for
  int trace_left[$];
  int unsigned last_single;  // note index of the last record delivered on its own
  bit last_single_valid;
  int unsigned folded = 0;
  int unsigned delivered_total = 0;
  int unsigned delivered_single = 0;
  int unsigned delivered_coalesced = 0;
  int unsigned traces_delivered = 0;

  function automatic logic [SlotWidth-1:0] slot_of(logic [15:0] flow);
    return flow[SlotWidth-1:0];
  endfunction

  // the record the specification makes from a notification
  function automatic logic [255:0] expected_beat(note_t n, longint unsigned t);
    logic [255:0] beat;
    beat = '0;
    beat[7:0] = n.kind;
    beat[31:16] = n.flow;
    beat[32+:8] = n.gen;
    beat[40+:3] = n.path;
    beat[64+:64] = t;
    beat[128+:32] = n.word4;
    beat[160+:32] = n.word5;
    beat[192+:32] = n.word6;
    beat[224+:32] = n.word7;
    return beat;
  endfunction

  task automatic score_record(logic [255:0] r);
    longint unsigned t;
    logic [15:0] flow;
    logic [SlotWidth-1:0] slot;
    int idx;

    t = r[64+:64];
    flow = r[31:16];
    slot = slot_of(flow);
    delivered_total++;
    check(r[15:9] == '0 && r[63:43] == '0, $sformatf("reserved record bits zero at time %0d", t));

    if (!r[8]) begin
      // a record on its own: exactly the notification of its time, once, in order
      if (!note_by_time.exists(t)) begin
        check(1'b0, $sformatf("record at time %0d matches no notification", t));
        return;
      end
      idx = note_by_time[t];
      check(!notes[idx].done, $sformatf("record of note %0d delivered twice", idx));
      check(r == expected_beat(notes[idx].n, t), $sformatf(
            "record of note %0d: got %h, expected %h", idx, r, expected_beat(notes[idx].n, t)));
      check(!last_single_valid || idx > int'(last_single), $sformatf(
            "record of note %0d after note %0d", idx, last_single));
      last_single = idx;
      last_single_valid = 1'b1;
      notes[idx].done = 1'b1;
      delivered_single++;
      if (notes[idx].n.kind == RecTrace) begin
        traces_delivered++;
        foreach (trace_left[i]) begin
          if (trace_left[i] == idx) begin
            trace_left.delete(i);
            break;
          end
        end
      end else begin
        check(slot_pending[slot].size() > 0 && slot_pending[slot][0] == idx, $sformatf(
              "note %0d overtakes an older record of slot %0d", idx, slot));
        if (slot_pending[slot].size() > 0 && slot_pending[slot][0] == idx) begin
          void'(slot_pending[slot].pop_front());
        end
      end
    end else begin
      // a coalesced record stands for every pending record of its slot made before it
      logic [7:0] failed;
      logic [7:0] recovered;
      logic flow_failed;
      logic host_error;
      int covered;
      note_t last;
      failed = '0;
      recovered = '0;
      flow_failed = 1'b0;
      host_error = 1'b0;
      covered = 0;
      last = '0;
      while (slot_pending[slot].size() > 0 && notes[slot_pending[slot][0]].t < t) begin
        idx = slot_pending[slot].pop_front();
        last = notes[idx].n;
        notes[idx].done = 1'b1;
        covered++;
        case (last.kind)
          RecPathFailed: begin
            failed[last.path] = 1'b1;
            recovered[last.path] = 1'b0;
          end
          RecPathRecovered: begin
            failed[last.path] = 1'b0;
            recovered[last.path] = 1'b1;
          end
          RecFlowFailed: flow_failed = 1'b1;
          RecHostError: host_error = 1'b1;
          default: ;
        endcase
      end
      folded += covered;
      delivered_coalesced++;
      check(covered > 0, $sformatf("coalesced record of slot %0d at time %0d stands for nothing",
                                   slot, t));
      check(r[7:0] == 8'd1 && r[42:32] == {3'd0, last.gen} && flow == last.flow, $sformatf(
            "coalesced record header %h, expected flow %h gen %h", r[63:0], last.flow, last.gen));
      check(r[128+:32] == {14'd0, host_error, flow_failed, recovered, failed} &&
            r[255:160] == '0, $sformatf(
            "coalesced payload %h, expected %h", r[255:128],
            {14'd0, host_error, flow_failed, recovered, failed}));
    end
  endtask

  // NOTIFICATION DRIVER
  // A note can be placed in one chosen cycle, for the first cycle after a reset.
  longint unsigned inject_at = '1;
  note_t inject_note;

  always @(posedge clk) begin
    note_t n;
    if (rst_n && note_valid) begin
      notes.push_back('{n: note, t: time_ns, done: 1'b0});
      note_by_time[time_ns] = notes.size() - 1;
      if (note.kind == RecTrace) begin
        trace_left.push_back(notes.size() - 1);
      end else begin
        slot_pending[slot_of(note.flow)].push_back(notes.size() - 1);
      end
    end
    if (cycle == inject_at) begin
      note_valid <= 1'b1;
      note <= inject_note;
    end else if ($urandom_range(1, 100) <= note_pct) begin
      n = '0;
      n.flow = 16'($urandom_range(0, flow_pool - 1)) ^ (16'($urandom_range(0, 3)) << 12);
      n.gen = 8'($urandom);
      n.path = 3'($urandom);
      if ($urandom_range(1, 100) <= trace_pct) begin
        n.kind = RecTrace;
      end else begin
        n.kind = record_e'($urandom_range(1, 4));
      end
      n.word4 = $urandom;
      n.word5 = $urandom;
      n.word6 = $urandom;
      n.word7 = $urandom;
      note_valid <= 1'b1;
      note <= n;
    end else begin
      note_valid <= 1'b0;
    end
  end

  // HOST MEMORY MODEL
  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beats;
    bit              index;
    longint unsigned seq;  // presentation order
  } burst_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned ready_at;
    bit              index;
    int unsigned     value;  // producer index written
    longint unsigned seq;
  } bresp_t;

  logic [255:0] mem[longint unsigned];
  burst_t bursts[$];
  bresp_t resp_q[2][$];
  logic [1:0] spill_expect[$];
  longint unsigned cycle = 0;
  int unsigned model_prod = 0;
  int unsigned next_index = 0;  // ring index of the next record write
  int unsigned record_b_pending = 0;
  bit ring_failed = 1'b0;
  int unsigned ring_errors = 0;
  int unsigned unsignaled = 0;
  longint unsigned oldest_t = 0;
  longint unsigned last_irq_t = 0;
  bit irq_seen = 1'b0;
  int unsigned irq_count = 0;
  int unsigned rule_held = 0;
  int unsigned timer_fires = 0;  // settings made by the timer alone
  int unsigned min_waits = 0;  // cycles in which only the minimum interval held a setting back
  int unsigned index_writes = 0;
  int unsigned spill_bursts = 0;
  int unsigned reorders = 0;
  // Beats may come from the cycle after their address is first presented, before its
  // handshake, so bursts are tracked from presentation and a response waits for both.
  bit aw_shown = 1'b0;
  longint unsigned aw_presented = 0;
  longint unsigned aw_accepted = 0;
  int unsigned early_beats = 0;  // beats taken before the handshake of their address

  // The coalescing rule over the records delivered up to the previous cycle. A new COAL_TIME_NS
  // applies from the next first delivery and a new COAL_MIN_NS from the next setting.
  int unsigned epoch_time = 10_000;
  int unsigned epoch_min = 0;

  task automatic check_coalescing();
    bit rule;
      rule = unsignaled > 0 && (unsignaled >= (coal_count == 0 ? 1 : coal_count) ||
                                time_ns - oldest_t >= epoch_time) &&
          (!irq_seen || time_ns - last_irq_t >= epoch_min);
      if (unsignaled >= (coal_count == 0 ? 1 : coal_count) && irq_seen &&
          time_ns - last_irq_t < epoch_min) begin
        min_waits++;
      end
      if (irq_ring) begin
        if (unsignaled < (coal_count == 0 ? 1 : coal_count)) begin
          timer_fires++;
        end
        check(rule, $sformatf("ring interrupt with %0d unsignaled, age %0d, since last %0d",
                              unsignaled, time_ns - oldest_t, time_ns - last_irq_t));
        unsignaled = 0;
        last_irq_t = time_ns;
        irq_seen = 1'b1;
        epoch_min = coal_min;
        irq_count++;
        rule_held = 0;
      end else if (rule) begin
        rule_held++;
        check(rule_held <= IrqLatency, $sformatf("ring interrupt late, %0d unsignaled",
                                                  unsignaled));
      end else begin
        rule_held = 0;
      end
  endtask

  function automatic bit in_ring(longint unsigned a);
    return a >= ring_base && a < ring_base + (64'd32 << ring_size);
  endfunction

  task automatic slave_data();
    if (wvalid && wready) begin
      if (bursts.size() == 0) begin
        check(1'b0, "data beat before its address was presented");
      end else begin
        burst_t b;
        longint unsigned a;
        bresp_t r;
        b = bursts[0];
        a = b.addr + 32 * b.beats;
        check(wlast == (b.beats == b.len), $sformatf("WLAST on beat %0d of %0d", b.beats,
                                                     b.len + 1));
        r.resp = Okay;
        if ($urandom_range(1, 100) <= (b.id == 1 ? err_pct_ring : err_pct_spill)) begin
          r.resp = $urandom_range(0, 1) ? Slverr : Decerr;
        end
        if (b.id == 0) begin
          check(wstrb == '1 && wdata == {8{32'(a) ^ 32'(b.beats)}}, $sformatf(
                "spill beat %0d at %h", b.beats, a));
        end else if (b.index) begin
          int unsigned lane;
          lane = int'(index_addr[4:2]);
          check(wstrb == (32'hF << (4 * lane)), $sformatf("index strobes %h", wstrb));
          r.value = wdata[32*lane+:32];
          check(r.value == next_index && r.value - model_prod >= 1 &&
                r.value - model_prod <= 16, $sformatf(
                "index %0d after %0d records from %0d", r.value, next_index, model_prod));
        end else begin
          int unsigned slot;
          slot = int'((a - ring_base) >> 5);
          check(slot == (next_index & ((1 << ring_size) - 1)), $sformatf(
                "record at slot %0d, expected index %0d", slot, next_index));
          check(next_index - ring_cons < (1 << ring_size), $sformatf(
                "record index %0d overwrites an unconsumed record (cons %0d)", next_index,
                ring_cons));
          check(next_index - model_prod < 16, "at most 16 records in a batch");
          check(wstrb == '1, "record strobes");
          next_index++;
        end
        if (r.resp == Okay && !(b.id == 1 && b.index)) begin
          mem[a] = wdata;
        end
        if (b.seq >= aw_accepted) begin
          early_beats++;
        end
        bursts[0].beats++;
        if (wlast) begin
          r.index = b.index;
          r.seq = b.seq;
          r.ready_at = cycle + $urandom_range(0, b_lat_max);
          resp_q[b.id == 1].push_back(r);
          if (b.id == 0) begin
            spill_expect.push_back(r.resp);
          end
          void'(bursts.pop_front());
        end
      end
    end
  endtask

  task automatic slave_reset();
    bursts.delete();
    aw_shown = 1'b0;
    aw_presented = 0;
    aw_accepted = 0;
    resp_q[0].delete();
    resp_q[1].delete();
    spill_expect.delete();
    record_b_pending = 0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      slave_reset();
    end else begin
      check_coalescing();

      // data of the bursts presented before this cycle
      slave_data();

      // address, checked when first presented
      if (awvalid && !aw_shown) begin
        burst_t b;
        b = '{id: awid, addr: awaddr, len: awlen, beats: 0, index: 1'b0, seq: aw_presented};
        aw_presented++;
        check(awsize == 3'd5 && awburst == 2'b01, "beat size 32 bytes and INCR bursts");
        check(init_done, "no address before the init sweep ends");
        if (awid == 4'd1) begin
          b.index = (awaddr == {index_addr[63:5], 5'd0});
          if (b.index) begin
            check(record_b_pending == 0, "index write only after every record response");
            check(!ring_failed, "no index write while the ring has an error");
          end else begin
            check(in_ring(awaddr) && awaddr[4:0] == 0 && awlen == 0, $sformatf(
                  "record write %h inside the ring as one beat", awaddr));
            record_b_pending++;
          end
        end else begin
          check(awid == 4'd0 && awaddr >= SpillBase && awaddr + 32 * (awlen + 1) <=
                SpillBase + 32 * (SpillRecords + 8), $sformatf("spill write %h in its region",
                                                               awaddr));
        end
        bursts.push_back(b);
      end
      aw_shown = awvalid && !awready;
      if (awvalid && awready) begin
        aw_accepted++;
      end

      // responses
      if (bvalid && bready) begin
        bresp_t r;
        r = resp_q[bid == 1].pop_front();
        if (bid == 1) begin
          if (!r.index) begin
            record_b_pending--;
          end
          if (bresp != Okay) begin
            ring_failed = 1'b1;
            ring_errors++;
          end else if (r.index) begin
            for (int unsigned i = model_prod; i != r.value; i++) begin
              longint unsigned a;
              a = ring_base + 32 * (i & ((1 << ring_size) - 1));
              score_record(mem[a]);
            end
            if (unsignaled == 0) begin
              oldest_t = time_ns;
              epoch_time = coal_time;
            end
            unsignaled += r.value - model_prod;
            model_prod = r.value;
            index_writes++;
          end
        end
      end
      if (!bvalid || bready) begin
        bit ready0;
        bit ready1;
        ready0 = resp_q[0].size() > 0 && resp_q[0][0].ready_at <= cycle &&
            resp_q[0][0].seq < aw_accepted;
        ready1 = resp_q[1].size() > 0 && resp_q[1][0].ready_at <= cycle &&
            resp_q[1][0].seq < aw_accepted;
        if (host_frozen || !(ready0 || ready1)) begin
          bvalid <= 1'b0;
        end else begin
          logic [3:0] pick;
          pick = (ready0 && ready1) ? 4'($urandom_range(0, 1)) : (ready1 ? 4'd1 : 4'd0);
          if (ready0 && ready1 && pick == 1 && resp_q[0][0].ready_at < resp_q[1][0].ready_at) begin
            reorders++;
          end
          bvalid <= 1'b1;
          bid <= pick;
          bresp <= resp_q[pick == 1][0].resp;
        end
      end
      awready <= !host_frozen && $urandom_range(1, 100) <= aw_pct;
      wready  <= !host_frozen && $urandom_range(1, 100) <= w_pct;
    end
  end

  // SPILL WRITE SOURCE
  // A second source of multi-beat bursts with ID 0 shares the master with the ring.
  int unsigned spill_beat = 0;
  logic sp_req_valid = 1'b0;
  host_req_t sp_req = '0;
  logic sp_data_valid = 1'b0;
  host_wbeat_t sp_data = '0;

  assign src_req_valid[SourceSpillWrite] = sp_req_valid;
  assign src_req[SourceSpillWrite] = sp_req;
  assign src_data_valid[SourceSpillWrite] = sp_data_valid;
  assign src_data[SourceSpillWrite] = sp_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      sp_req_valid <= 1'b0;
      sp_data_valid <= 1'b0;
      spill_beat = 0;
    end else begin
      if (src_resp_valid[SourceSpillWrite] && src_resp_ready[SourceSpillWrite]) begin
        check(spill_expect.size() > 0, "spill response expected");
        if (spill_expect.size() > 0) begin
          check(src_resp == spill_expect.pop_front(), "spill response routed by ID in order");
        end
      end
      if (sp_req_valid && src_req_ready[SourceSpillWrite]) begin
        sp_req_valid <= 1'b0;
        spill_bursts++;
      end
      if (sp_data_valid && src_data_ready[SourceSpillWrite]) begin
        if (sp_data.last) begin
          sp_data_valid <= 1'b0;
          spill_beat = 0;
        end else begin
          spill_beat++;
          sp_data.data <= {8{32'(sp_req.addr + 32 *
                                                spill_beat) ^ 32'(spill_beat)}};
          sp_data.last <= (spill_beat == int'(sp_req.len));
        end
      end else if (!sp_data_valid && !sp_req_valid &&
                   $urandom_range(1, 100) <= spill_pct) begin
        host_req_t q;
        q.id = 4'd0;
        q.addr = SpillBase + 32 * $urandom_range(0, SpillRecords - 1);
        q.len = 8'($urandom_range(0, 7));
        sp_req <= q;
        sp_req_valid <= 1'b1;
        sp_data_valid <= 1'b1;
        sp_data.data <= {8{32'(q.addr)}};
        sp_data.strb <= '1;
        sp_data.last <= (q.len == 0);
      end
    end
  end

  assign src_resp_ready[SourceSpillWrite] = 1'b1;

  // INTERRUPT AND COUNTER CHECKS
  int unsigned cnt_seen[NumCounters];
  logic ring_fire_q = 1'b0;
  logic error_fire_q = 1'b0;

  always @(posedge clk) begin
    ring_fire_q <= rst_n && irq_ring;
    error_fire_q <= rst_n && irq_error;
    if (!rst_n) begin
      for (int i = 0; i < NumCounters; i++) begin
        cnt_seen[i] = 0;
      end
      rule_held = 0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (cnt_inc[i]) begin
          cnt_seen[i]++;
        end
      end
      check(irq_error == (bvalid && bready && bid == 1 && bresp != Okay),
            "ring error interrupt exactly on an error response");
      if (ring_fire_q) begin
        check(u_csr.irq_status_q[2], "IRQ_STATUS[2] set after the ring interrupt");
      end
      if (error_fire_q) begin
        check(u_csr.irq_status_q[3], "IRQ_STATUS[3] set after a ring error");
      end

    end
  end

  // AXI4-LITE SOFTWARE
  task automatic axil_write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    awvalid_l <= 1'b1;
    awaddr_l  <= addr;
    wvalid_l  <= 1'b1;
    wdata_l   <= data;
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid_l && awready_l) begin
        aw_done = 1'b1;
        awvalid_l <= 1'b0;
      end
      if (wvalid_l && wready_l) begin
        w_done = 1'b1;
        wvalid_l <= 1'b0;
      end
    end
    bready_l <= 1'b1;
    do begin
      @(posedge clk);
    end while (!bvalid_l);
    resp = bresp_l;
    bready_l <= 1'b0;
  endtask

  task automatic axil_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    arvalid_l <= 1'b1;
    araddr_l  <= addr;
    do begin
      @(posedge clk);
    end while (!arready_l);
    arvalid_l <= 1'b0;
    rready_l  <= 1'b1;
    do begin
      @(posedge clk);
    end while (!rvalid_l);
    data = rdata_l;
    resp = rresp_l;
    rready_l <= 1'b0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [1:0] expect_resp = Okay);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check(resp == expect_resp, $sformatf("write %h: resp %b, expected %b", addr, resp,
                                         expect_resp));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == Okay, $sformatf("read %h: resp %b", addr, resp));
  endtask

  task automatic rd_check(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == expected, $sformatf("%s: read %h, expected %h", what, data, expected));
  endtask

  // RING PROGRAMMING
  task automatic program_ring(int unsigned size_log2, int unsigned count, int unsigned time_ns_limit,
                              int unsigned min_ns);
    logic [31:0] written_size;
    ring_base = 64'h0000_0004_0000_0000 + (64'($urandom_range(0, 255)) << 12) +
        (64'($urandom_range(0, 127)) << 5);
    index_addr = 64'h0000_0005_0000_0000 + (64'($urandom_range(0, 1023)) << 2);
    written_size = size_log2;
    // out-of-range sizes act as the nearest limit
    if (size_log2 == 4 && $urandom_range(0, 1)) begin
      written_size = $urandom_range(0, 3);
    end
    ring_size = size_log2;
    wr(ARingBaseLo, ring_base[31:0] | 32'($urandom_range(0, 31)));
    wr(ARingBaseHi, ring_base[63:32]);
    wr(ARingSize, written_size);
    wr(ARingIndexLo, index_addr[31:0] | 32'($urandom_range(0, 3)));
    wr(ARingIndexHi, index_addr[63:32]);
    rd_check(ARingBaseLo, ring_base[31:0], "RING_BASE_LO ignores bits 4:0");
    rd_check(ARingIndexLo, index_addr[31:0], "RING_INDEX_ADDR_LO ignores bits 1:0");
    set_coalescing(count, time_ns_limit, min_ns);
  endtask

  // Pending records are signaled first under a count of 1, so the new time and minimum start
  // from a clean state, as both are sampled when an epoch begins.
  task automatic set_coalescing(int unsigned count, int unsigned time_ns_limit, int unsigned min_ns);
    int unsigned waited;
    coal_count = 1;
    wr(ACoalCount, 32'd1);
    waited = 0;
    while (unsignaled != 0 && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    check(unsignaled == 0, "pending records signaled before the coalescing change");
    wr(ACoalTime, time_ns_limit);
    coal_time = time_ns_limit;
    wr(ACoalMin, min_ns);
    coal_min = min_ns;
    wr(ACoalCount, count);
    coal_count = count;
  endtask

  task automatic enable_ring();
    wr(ARingCtrl, 32'd1);
  endtask

  // SOFTWARE CONSUMER
  // Software reads the producer index from host memory and returns the space.
  bit consume = 1'b1;
  int unsigned cons_lag = 0;

  task automatic software_step();
    int unsigned prod_mem;
    logic [31:0] value;
    int unsigned prod_before;
    if (!consume) begin
      return;
    end
    prod_before = model_prod;
    prod_mem = model_prod;
    if (prod_mem != ring_cons && $urandom_range(0, 3) == 0) begin
      ring_cons = prod_mem;
      wr(ARingCons, ring_cons);
    end
    if ($urandom_range(0, 15) == 0) begin
      rd(ARingProd, value);
      check(value - prod_before <= model_prod - prod_before, $sformatf(
            "RING_PROD %0d between %0d and %0d", value, prod_before, model_prod));
    end
  endtask

  task automatic run(int unsigned cycles);
    longint unsigned stop_cycle;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      software_step();
      @(posedge clk);
    end
  endtask

  // Stops the notifications and runs stop_cycle every record is delivered and the flags are gone.
  task automatic quiesce(string phase);
    logic [31:0] status;
    int unsigned tries;
    note_pct = 0;
    consume  = 1'b1;
    tries = 0;
    do begin
      run(200);
      rd(ARingStatus, status);
      tries++;
    end while ((status[10:2] != 0 || notes_pending() != 0) && tries < 2000);
    check(status[10:2] == 0, $sformatf("%s: queue, flags and batch empty (status %h)", phase,
                                       status));
    run(50);
  endtask

  function automatic int unsigned notes_pending();
    int unsigned n;
    n = 0;
    for (int s = 0; s < int'(Flows); s++) begin
      n += slot_pending[s].size();
    end
    return n;
  endfunction

  // Every notification is accounted for and the counters agree.
  task automatic account(string phase);
    logic [31:0] value;
    check(notes_pending() == 0, $sformatf("%s: %0d records never delivered", phase,
                                          notes_pending()));
    rd(counter_addr(CntRingRecords), value);
    check(value == delivered_total, $sformatf("%s: COUNTER[34] %0d, delivered %0d", phase, value,
                                              delivered_total));
    rd(counter_addr(CntRingFlagged), value);
    check(value == folded, $sformatf("%s: COUNTER[36] %0d, folded %0d", phase, value, folded));
    rd(counter_addr(CntRingErrors), value);
    check(value == ring_errors, $sformatf("%s: COUNTER[37] %0d, errors %0d", phase, value,
                                          ring_errors));
    rd(counter_addr(CntRingIrqs), value);
    check(value == irq_count, $sformatf("%s: COUNTER[38] %0d, settings %0d", phase, value,
                                        irq_count));
    rd(counter_addr(CntTraceDropped), value);
    check(value == trace_left.size(), $sformatf("%s: COUNTER[39] %0d, traces lost %0d", phase,
                                                value, trace_left.size()));
    rd(ARingProd, value);
    check(value == model_prod, $sformatf("%s: RING_PROD %0d, model %0d", phase, value,
                                         model_prod));
    $display("%0t %s: %0d notes, %0d single, %0d coalesced for %0d, %0d traces lost, %0d irqs",
             $time, phase, notes.size(), delivered_single, delivered_coalesced, folded,
             trace_left.size(), irq_count);
  endtask

  // Clears the ring error and starts the failed batch again once it has no response pending.
  task automatic recover_errors();
    logic [31:0] status;
    logic [31:0] ctrl;
    if (!ring_failed) begin
      return;
    end
    do begin
      rd(ARingStatus, status);
    end while (status[10]);
    check(status[1] && !status[0], "RING_STATUS error set and ring disabled after an error");
    rd(ARingCtrl, ctrl);
    check(ctrl == 0, "RING_CTRL.enable reads 0 after an error");
    next_index = model_prod;
    ring_failed = 1'b0;
    wr(ARingCtrl, 32'd1);
  endtask

  task automatic run_with_errors(int unsigned cycles);
    longint unsigned stop_cycle;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      software_step();
      recover_errors();
      @(posedge clk);
    end
  endtask

  task automatic reset_model();
    notes.delete();
    note_by_time.delete();
    for (int s = 0; s < int'(Flows); s++) begin
      slot_pending[s].delete();
    end
    trace_left.delete();
    last_single_valid = 1'b0;
    folded = 0;
    delivered_total = 0;
    delivered_single = 0;
    delivered_coalesced = 0;
    traces_delivered = 0;
    model_prod = 0;
    next_index = 0;
    ring_cons = 0;
    ring_failed = 1'b0;
    ring_errors = 0;
    unsignaled = 0;
    irq_seen = 1'b0;
    irq_count = 0;
    epoch_min = 0;
    coal_count = 1;
    coal_time = 10_000;
    coal_min = 0;
  endtask

  // Reset, with a register write and a notification in the first cycle after it.
  task automatic do_reset(int unsigned init_cycles);
    note_t first;
    logic [31:0] value;
    rst_n <= 1'b0;
    init_done <= 1'b0;
    awvalid_l <= 1'b0;
    wvalid_l <= 1'b0;
    arvalid_l <= 1'b0;
    bready_l <= 1'b0;
    rready_l <= 1'b0;
    note_pct = 0;
    first = '0;
    first.kind = RecPathFailed;
    first.flow = 16'h0005;
    first.path = 3'd2;
    first.word4 = 32'h1234_5678;
    inject_note = first;
    repeat (2) @(posedge clk);
    inject_at = cycle + 1;
    @(posedge clk);
    reset_model();
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      begin
        repeat (init_cycles) begin
          @(posedge clk);
          check(!awvalid && !wvalid, "master idle prod_before the init sweep ends");
        end
        init_done <= 1'b1;
      end
      begin
        rd_check(ARingSize, 32'd4, "RING_SIZE reset value");
        rd_check(ACoalCount, 32'd1, "COAL_COUNT reset value");
        rd_check(ACoalTime, 32'd10_000, "COAL_TIME_NS reset value");
        rd_check(ARingProd, 32'd0, "RING_PROD reset value");
        rd_check(ARingCtrl, 32'd0, "RING_CTRL reset value");
        rd(ARingStatus, value);
        check(value[1:0] == 0 && value[8:2] == 1, $sformatf(
              "RING_STATUS after reset holds the first notification (%h)", value));
        wr(ARingProd, 32'd5, Slverr);
        wr(ARingStatus, 32'd5, Slverr);
        rd_check(ARingProd, 32'd0, "RING_PROD is read-only");
        wr(16'h0370, 32'd1, Slverr);
        wr(16'h033C, 32'd1, Slverr);
      end
    join
  endtask

  // MAIN
  initial begin
    logic [31:0] value;

    do_reset(20);

    // first cycle after reset: a register write in the first cycle
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    reset_model();
    awvalid_l <= 1'b1;
    awaddr_l <= ACoalMin;
    wvalid_l <= 1'b1;
    wdata_l <= 32'd77;
    do begin
      @(posedge clk);
    end while (!(awvalid_l && awready_l));
    awvalid_l <= 1'b0;
    wvalid_l <= 1'b0;
    bready_l <= 1'b1;
    do begin
      @(posedge clk);
    end while (!bvalid_l);
    bready_l <= 1'b0;
    check(bresp_l == Okay, "write accepted right after reset");
    rd_check(ACoalMin, 32'd77, "write in the first cycles after reset applied");
    init_done <= 1'b1;

    // BASIC DELIVERY
    $display("%0t phase basic", $time);
    program_ring(6, 1, 10_000, 0);
    enable_ring();
    note_pct = 10;
    aw_pct = 70;
    w_pct = 70;
    b_lat_max = 30;
    spill_pct = 30;
    run(20000);
    quiesce("basic");
    account("basic");

    // COUNT COALESCING
    $display("%0t phase count", $time);
    set_coalescing(8, 32'd1_000_000_000, 0);
    note_pct = 20;
    run(20000);
    quiesce("count");
    account("count");

    // TIMER COALESCING
    $display("%0t phase timer", $time);
    set_coalescing(1000, 2000, 0);
    note_pct = 3;
    run(20000);
    quiesce("timer");
    run(2000);
    account("timer");
    check(timer_fires > 10, $sformatf("%0d settings by the timer", timer_fires));

    // MINIMUM INTERVAL, with software clearing IRQ_STATUS while records arrive
    $display("%0t phase minimum interval", $time);
    set_coalescing(1, 500, 3000);
    note_pct = 15;
    for (int i = 0; i < 200; i++) begin
      run($urandom_range(20, 200));
      wr(AIrqStatus, 32'h4);
    end
    quiesce("minimum interval");
    account("minimum interval");
    check(min_waits > 1000, $sformatf("%0d cycles held back by the minimum interval", min_waits));

    // FULL RING FOR A LONG STRETCH
    $display("%0t phase full ring", $time);
    reset_and_start(4, 20);
    flow_pool = 24;
    trace_pct = 30;
    note_pct = 40;
    consume = 1'b1;
    run(3000);
    consume = 1'b0;
    run(100_000);
    rd(ARingStatus, value);
    check(value[9] && value[8:2] == 64, $sformatf("queue full and flags set (status %h)", value));
    note_pct = 10;
    consume = 1'b1;
    run(20000);
    quiesce("full ring");
    account("full ring");

    // HOST WRITE ERRORS
    $display("%0t phase errors", $time);
    reset_and_start(5, 30);
    flow_pool = 64;
    trace_pct = 10;
    note_pct = 15;
    err_pct_ring = 4;
    err_pct_spill = 10;
    run_with_errors(40000);
    err_pct_ring = 0;
    note_pct = 0;
    for (int i = 0; i < 40; i++) begin
      run_with_errors(200);
    end
    check(ring_errors > 3, $sformatf("%0d ring errors injected", ring_errors));
    quiesce("errors");
    account("errors");

    // RESET IN MID-BATCH
    $display("%0t phase reset in mid-batch", $time);
    note_pct = 30;
    run(3000);
    host_frozen = 1'b1;
    run(200);
    rd(ARingStatus, value);
    check(value[10], "a batch is in flight at the reset");
    do_reset(40);
    host_frozen = 1'b0;
    program_ring(5, 4, 3000, 0);
    enable_ring();
    note_pct = 20;
    run(10000);
    quiesce("after reset");
    account("after reset");

    check(index_writes > 100, $sformatf("%0d index writes", index_writes));
    check(spill_bursts > 100, $sformatf("%0d spill bursts", spill_bursts));
    check(reorders > 10, $sformatf("%0d responses reordered across IDs", reorders));
    check(early_beats > 10, $sformatf("%0d beats taken before the handshake of their address",
                                      early_beats));
    report();
  end

  task automatic reset_and_start(int unsigned size_log2, int unsigned init_cycles);
    do_reset(init_cycles);
    program_ring(size_log2, 1, 10_000, 0);
    enable_ring();
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk);
    watchdog_expired("tb_atr_evt", Watchdog);
  end

endmodule
