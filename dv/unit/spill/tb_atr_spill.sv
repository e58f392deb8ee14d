// Spill unit against a lane stand-in, a host memory model and a reference of the spill rules.
module tb_atr_spill;
  timeunit 1ns; timeprecision 100ps;

  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_spill_pkg::*;
  import atr_tb_pkg::*;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [1:0] Decerr = 2'b11;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned Ids = 65536;
  localparam int unsigned Slots = 4096;
  localparam longint unsigned Base = 64'h0000_0040_0000_0000;

  // SPECIFICATION VALUES
  localparam logic [15:0] ABaseLo = 16'h0380;
  localparam logic [15:0] ABaseHi = 16'h0384;
  localparam logic [15:0] ARetry = 16'h0388;
  localparam logic [15:0] AStatus = 16'h038C;
  localparam logic [15:0] ARecorded = 16'h0390;
  localparam logic [15:0] AError = 16'h0394;
  localparam int unsigned InitBound = 2 * 4096 + 64;

  // The miss, command and fetch-back bounds and the residency minimum are checked with every
  // spill job, its waits on the lanes included, within JobCycles, which is tighter than the
  // bounds stated.
  localparam int unsigned FetchBackBound = 149248;  // 2R + P(1,024)
  localparam int unsigned ResidencyCycles = 4096;
  localparam int unsigned MissCycles = 56864;  // miss beat to its install
  localparam int unsigned CommandCycles = 34656;  // modify or destroy to its completion
  localparam int unsigned JobCycles = 64;
  localparam int unsigned ReadCycles = 448;
  localparam int unsigned RingCycles = 256;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                init_done;
  logic                ev_valid = 1'b0;
  logic                ev_ready;
  spill_event_t        ev = '0;
  logic                ev_out_valid;
  logic                ev_out_ready = 1'b0;
  spill_ev_out_t       ev_out;
  logic                db_valid = 1'b0;
  logic                db_ready;
  db_desc_t            db = '0;
  logic                db_out_valid;
  logic                db_out_ready = 1'b0;
  spill_db_out_t       db_out;
  logic                cmd_valid = 1'b0;
  logic                cmd_ready;
  spill_cmd_t          cmd = '0;
  spill_cmd_e          cmd_verdict;
  logic                cmd_cpl = 1'b0;
  logic                ev_decided;
  logic                db_decided;
  logic                evict_valid;
  logic                evict_ready = 1'b0;
  spill_evict_t        evict;
  logic                evict_beat_valid = 1'b0;
  spill_evict_beat_t   evict_beat = '0;
  logic                install_valid;
  logic                install_ready = 1'b0;
  spill_install_beat_t install;
  logic                attn_valid;
  logic [11:0]         attn_slot;
  logic                rd_req_valid;
  logic                rd_req_ready = 1'b0;
  host_req_t           rd_req;
  logic                rd_data_valid = 1'b0;
  logic                rd_data_ready;
  host_rbeat_t         rd_data = '0;
  logic                wr_req_valid;
  logic                wr_req_ready = 1'b0;
  host_req_t           wr_req;
  logic                wr_data_valid;
  logic                wr_data_ready = 1'b0;
  host_wbeat_t         wr_data;
  logic                wr_resp_valid = 1'b0;
  logic                wr_resp_ready;
  logic [1:0]          wr_resp = '0;
  logic                reg_write = 1'b0;
  logic [15:0]         reg_write_addr = '0;
  logic [31:0]         reg_wdata = '0;
  logic                reg_write_hit;
  logic [15:0]         reg_read_addr = '0;
  logic                reg_read_hit;
  logic [31:0]         reg_rdata;
  logic                note_valid;
  logic                note_ready = 1'b1;
  note_t               note;
  logic                irq_error;
  logic [63:0]         cnt_inc;

  atr_spill u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (init_done),
      .ev_valid_i        (ev_valid),
      .ev_ready_o        (ev_ready),
      .ev_i              (ev),
      .ev_out_valid_o    (ev_out_valid),
      .ev_out_ready_i    (ev_out_ready),
      .ev_out_o          (ev_out),
      .db_valid_i        (db_valid),
      .db_ready_o        (db_ready),
      .db_i              (db),
      .db_out_valid_o    (db_out_valid),
      .db_out_ready_i    (db_out_ready),
      .db_out_o          (db_out),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .cmd_verdict_o     (cmd_verdict),
      .cmd_cpl_i         (cmd_cpl),
      .ev_decided_o      (ev_decided),
      .db_decided_o      (db_decided),
      .evict_valid_o     (evict_valid),
      .evict_ready_i     (evict_ready),
      .evict_o           (evict),
      .evict_beat_valid_i(evict_beat_valid),
      .evict_beat_i      (evict_beat),
      .install_valid_o   (install_valid),
      .install_ready_i   (install_ready),
      .install_o         (install),
      .attn_valid_o      (attn_valid),
      .attn_slot_o       (attn_slot),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_data_valid_i   (rd_data_valid),
      .rd_data_ready_o   (rd_data_ready),
      .rd_data_i         (rd_data),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_data_valid_o   (wr_data_valid),
      .wr_data_ready_i   (wr_data_ready),
      .wr_data_o         (wr_data),
      .wr_resp_valid_i   (wr_resp_valid),
      .wr_resp_ready_o   (wr_resp_ready),
      .wr_resp_i         (wr_resp),
      .reg_write_i       (reg_write),
      .reg_write_addr_i  (reg_write_addr),
      .reg_wdata_i       (reg_wdata),
      .reg_write_hit_o   (reg_write_hit),
      .reg_read_addr_i   (reg_read_addr),
      .reg_read_hit_o    (reg_read_hit),
      .reg_rdata_o       (reg_rdata),
      .note_valid_o      (note_valid),
      .note_ready_i      (note_ready),
      .note_o            (note),
      .irq_error_o       (irq_error),
      .cnt_inc_o         (cnt_inc)
  );

  // KNOBS
  int unsigned src_pct = 85;  // valid of the event and doorbell sources
  int unsigned out_pct = 90;  // ready of the lane ports
  bit          db_out_stop = 1'b0;  // doorbell output held off
  int unsigned host_pct = 80;  // ready of the host request and data ports
  int unsigned read_lat_max = 40;
  int unsigned write_lat_max = 40;
  int unsigned read_err_pct = 0;
  int unsigned write_err_pct = 0;
  int unsigned evict_lat_max = 8;
  int unsigned evict_lat_min = 1;
  int unsigned settled_checks = 0;  // installs checked against records still in the lanes
  int unsigned grant_period = 8;
  bit          hold_writes = 1'b0;  // write responses wait while set
  bit          hold_reads = 1'b0;  // read data waits while set
  bit          grant_stop = 1'b0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // REFERENCE STATE BY ID
  // Written from the spill rules: an ID is absent, live or failed, a live flow's events are
  // applied in arrival order, and its producer count is the latest of its doorbells.
  typedef enum int {
    RAbsent,
    RLive,
    RFailed
  } ref_state_e;

  ref_state_e       rstate      [Ids];
  int unsigned      life        [Ids];  // lifetimes begun, a record names its own
  logic [15:0]      next_seq    [Ids];  // sequence of the next event sent
  logic [15:0]      live_seqs   [Ids][$];  // events sent while live, not yet applied
  int unsigned      applied     [Ids];
  int unsigned      live_sent   [Ids];
  int unsigned      late_reject [Ids];  // sent while live, rejected once the ID failed
  logic [31:0]      db_latest   [Ids];
  bit               db_any      [Ids];
  int unsigned      notlive_sent[Ids];
  int unsigned      notlive_seen[Ids];
  int unsigned      writebacks  [Ids];  // write-backs since create
  int unsigned      evicted_version[Ids];
  bit               failed_seen [Ids];
  bit               failing     [Ids];  // failed, no reject of the flow seen since
  int unsigned      notlive_maybe[Ids];  // doorbells taken while failing, merged or rejected
  logic [7:0]       gen_of      [Ids];
  int unsigned      evicted_at  [Ids];
  int unsigned      back_latency[Ids];  // eviction to the next install
  int unsigned      install_at  [Ids];

  // MISSES
  // A beat of a live flow that is off chip opens a miss, and the flow's install closes it.
  // Misses that met a host error are left out of the bound, as a retry adds a try.
  int unsigned      miss_at[int unsigned];
  bit               miss_error[int unsigned];
  int unsigned      miss_worst = 0;
  int unsigned      misses_checked = 0;
  int unsigned      misses_with_error = 0;

  // LANE STAND-IN BY SLOT
  bit          occupied[Slots];
  logic [15:0] occ_flow[Slots];
  logic [7:0]  occ_gen[Slots];
  logic [31:0] occ_count[Slots];
  logic [31:0] occ_granted[Slots];
  int unsigned occ_version[Slots];
  int unsigned occ_life[Slots];

  function automatic logic [255:0] pattern(logic [15:0] flow, int unsigned lifetime, int beat);
    logic [255:0] value;
    for (int k = 0; k < 8; k++) begin
      value[32*k+:32] = {flow, 16'(lifetime)} ^ (32'h9E37_79B9 * (beat * 8 + k + 1));
    end
    return value;
  endfunction

  function automatic logic [63:0] record_addr(logic [15:0] flow);
    return Base + 64'(flow) * 64'd512;
  endfunction

  // COUNTERS
  int unsigned cnt[64];
  int unsigned evicts_seen = 0;
  int unsigned installs_seen = 0;
  int unsigned reads_first = 0;
  int unsigned read_errors = 0;
  int unsigned write_errors = 0;
  int unsigned notes_seen = 0;
  int unsigned fetches_failed = 0;
  int unsigned writebacks_failed = 0;  // each may cancel a waiting fetch
  int unsigned dropped_base = 0;  // parked events lost to failures already accounted
  int unsigned reset_cycle = 0;
  note_t       last_note;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 64; i++) begin
        if (cnt_inc[i]) cnt[i] <= cnt[i] + 1;
      end
    end
  end

  // EVENT AND DOORBELL SOURCES
  // Each source holds a queue of beats, and a beat's reference outcome is taken in the cycle it
  // transfers.
  fb_desc_t ev_queue[$];
  db_desc_t db_queue[$];
  bit       ev_every_cycle = 1'b0;
  bit       db_every_cycle = 1'b0;
  int unsigned ev_taken_before_init = 0;
  int unsigned ev_taken = 0;
  int unsigned db_taken = 0;
  int unsigned db_taken_before_init = 0;
  int unsigned ev_taken_at[logic [31:0]];  // by flow and sequence
  int unsigned ev_latency_max = 0;  // beat to lane, events passed as new

  function automatic void open_miss(logic [15:0] flow);
    if (!(occupied[flow[11:0]] && occ_flow[flow[11:0]] == flow) && !miss_at.exists(flow)) begin
      miss_at[flow] = cycle;
      miss_error[flow] = 1'b0;
    end
  endfunction

  function automatic void close_miss(logic [15:0] flow);
    if (!miss_at.exists(flow)) return;
    if (miss_error[flow]) begin
      misses_with_error++;
    end else begin
      misses_checked++;
      if (cycle - miss_at[flow] > miss_worst) miss_worst = cycle - miss_at[flow];
      check(cycle - miss_at[flow] <= MissCycles,
            $sformatf("miss of flow %0d at %0d installed after %0d cycles, bound %0d", flow,
                      miss_at[flow], cycle - miss_at[flow], MissCycles));
    end
    miss_at.delete(flow);
    miss_error.delete(flow);
  endfunction

  task automatic send_event(logic [15:0] flow);
    fb_desc_t desc;
    desc      = '0;
    desc.kind = 3'(FbAck);
    desc.flow = flow;
    desc.gen  = gen_of[flow];
    desc.seq  = next_seq[flow];
    next_seq[flow] = next_seq[flow] + 1'b1;
    ev_queue.push_back(desc);
  endtask

  task automatic send_doorbell(logic [15:0] flow, logic [31:0] count, int gen = -1);
    db_desc_t desc;
    desc       = '0;
    desc.flow  = flow;
    desc.gen   = (gen < 0) ? gen_of[flow] : 8'(gen);
    desc.count = count;
    db_queue.push_back(desc);
  endtask

  // BEAT ORDER
  // Each event taken carries the next number, and every item that leaves must carry the
  // number of an event of its flow and sequence number not yet seen, parked or not.
  logic [OrderWidth-1:0] ev_order = '0;
  logic [OrderWidth-1:0] orders_of[logic [31:0]][$];
  longint unsigned order_checks = 0;

  function automatic void check_order(logic [15:0] flow, logic [15:0] seq, logic [OrderWidth-1:0] order);
    bit found;
    found = 1'b0;
    if (orders_of.exists({flow, seq})) begin
      foreach (orders_of[{flow, seq}][i]) begin
        if (orders_of[{flow, seq}][i] == order) begin
          orders_of[{flow, seq}].delete(i);
          found = 1'b1;
          break;
        end
      end
    end
    check(found, $sformatf("event %0d of flow %0d left with beat number %0d, not one it was taken with",
                           seq, flow, order));
    order_checks++;
  endfunction

  always @(posedge clk) begin
    if (ev_valid && ev_ready) begin
      logic [15:0] flow;
      flow = ev.desc.flow;
      if (!init_done) ev_taken_before_init++;
      ev_taken++;
      orders_of[{flow, ev.desc.seq}].push_back(ev.order);
      if (!ev_every_cycle) ev_order++;
      ev_taken_at[{flow, ev.desc.seq}] = cycle;
      // An event taken between the flow-failed record and the unit's ID write is parked and
      // dropped, and one taken later is rejected, so both wait in the same list.
      case (rstate[flow])
        RLive: begin
          live_seqs[flow].push_back(ev.desc.seq);
          live_sent[flow]++;
          open_miss(flow);
        end
        RFailed: if (failing[flow]) live_seqs[flow].push_back(ev.desc.seq);
        default: ;
      endcase
      if (!ev_every_cycle) void'(ev_queue.pop_front());
    end
    if (db_valid && db_ready) begin
      logic [15:0] flow;
      flow = db.flow;
      if (!init_done) db_taken_before_init++;
      db_taken++;
      if (rstate[flow] == RLive) begin
        if (db.gen == gen_of[flow] && (!db_any[flow] || $signed(db.count - db_latest[flow]) > 0)) begin
          db_latest[flow] = db.count;
          db_any[flow] = 1'b1;
        end
        open_miss(flow);
      end else if (rstate[flow] == RFailed && failing[flow]) begin
        notlive_maybe[flow]++;
      end else begin
        notlive_sent[flow]++;
      end
      if (!db_every_cycle) void'(db_queue.pop_front());
    end
  end

  always @(negedge clk) begin
    if (!ev_every_cycle) begin
      ev_valid = ev_queue.size() != 0 && ($urandom_range(99) < src_pct);
      if (ev_valid) ev = '{desc: ev_queue[0], t32: cycle, early_reject: 1'b0, early_cause: reject_e'(0),
                           order: ev_order};
    end
    if (!db_every_cycle) begin
      db_valid = db_queue.size() != 0 && ($urandom_range(99) < src_pct);
      if (db_valid) db = db_queue[0];
    end
  end

  // LANE STAND-IN
  // The lane applies events and doorbells to the slot's copy and grants backlog a while
  // after it appears.
  logic [11:0] grant_queue[$];
  int unsigned grant_wait = 0;

  always @(negedge clk) begin
    ev_out_ready  = ($urandom_range(99) < out_pct);
    db_out_ready  = ($urandom_range(99) < out_pct) && !db_out_stop;
    evict_ready   = ($urandom_range(99) < out_pct);
    install_ready = ($urandom_range(99) < out_pct);
  end

  bit trace = 1'b0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (ev_valid && ev_ready) $display("%0d ev in flow %0d seq %0d", cycle, ev.desc.flow, ev.desc.seq);
      if (ev_out_valid && ev_out_ready) $display("%0d ev out flow %0d seq %0d kind %0d", cycle, ev_out.item.desc.flow, ev_out.item.desc.seq, ev_out.kind);
      if (db_valid && db_ready) $display("%0d db in flow %0d count %0d", cycle, db.flow, db.count);
      if (db_out_valid && db_out_ready) $display("%0d db out flow %0d count %0d not live %0d", cycle, db_out.desc.flow, db_out.desc.count, db_out.not_live);
      if (evict_valid && evict_ready) $display("%0d evict flow %0d entry %0d", cycle, evict.flow, evict.entry);
      if (install_valid && install_ready) $display("%0d install flow %0d beat %0d", cycle, install.flow, install.beat);
      if (rd_req_valid && rd_req_ready) $display("%0d read id %0d addr %h", cycle, rd_req.id, rd_req.addr);
      if (wr_req_valid && wr_req_ready) $display("%0d write addr %h", cycle, wr_req.addr);
      if (wr_resp_valid && wr_resp_ready) $display("%0d write resp %0d", cycle, wr_resp);
      if (cmd_valid && cmd_ready) $display("%0d cmd %0d flow %0d verdict %0d", cycle, cmd.op, cmd.flow, cmd_verdict);
      if (attn_valid) $display("%0d attention slot %0d", cycle, attn_slot);
      if (u_dut.u_park.append_valid_i) $display("%0d park append entry %0d index %0d flow %0d count %0d", cycle, u_dut.u_park.append_entry_i, u_dut.u_park.alloc_index, u_dut.u_park.append_item_i.desc.flow, u_dut.u_park.count_q[u_dut.u_park.append_entry_i]);
      if (u_dut.u_park.issue) $display("%0d park issue entry %0d index %0d", cycle, u_dut.u_park.entry_q, u_dut.u_park.cur);
      if (u_dut.u_park.serve_start_i) $display("%0d park start entry %0d drop %0d", cycle, u_dut.u_park.serve_entry_i, u_dut.u_park.serve_drop_i);
      if (u_dut.u_park.done) $display("%0d park done entry %0d", cycle, u_dut.u_park.entry_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && ev_out_valid && ev_out_ready) begin
      logic [15:0] flow;
      logic [11:0] slot;
      flow = ev_out.item.desc.flow;
      slot = flow[11:0];
      check_order(flow, ev_out.item.desc.seq, ev_out.item.order);
      case (ev_out.kind)
        EvNew, EvReplay: begin
          if (ev_out.kind == EvNew && ev_taken_at.exists({flow, ev_out.item.desc.seq}) &&
              cycle - ev_taken_at[{flow, ev_out.item.desc.seq}] > ev_latency_max) begin
            ev_latency_max = cycle - ev_taken_at[{flow, ev_out.item.desc.seq}];
          end
          check(occupied[slot] && occ_flow[slot] == flow,
                $sformatf("event of flow %0d applied while its slot holds %0d (occupied %0d)", flow,
                          occ_flow[slot], occupied[slot]));
          check(rstate[flow] == RLive, $sformatf("event applied to flow %0d not live", flow));
          if (live_seqs[flow].size() == 0) begin
            check(1'b0, $sformatf("event %0d of flow %0d applied but not expected", ev_out.item.desc.seq, flow));
          end else begin
            check(live_seqs[flow][0] == ev_out.item.desc.seq,
                  $sformatf("flow %0d applied event %0d, expected %0d (arrival order)", flow,
                            ev_out.item.desc.seq, live_seqs[flow][0]));
            void'(live_seqs[flow].pop_front());
          end
          applied[flow]++;
          occ_version[slot]++;
        end
        EvAbsent: begin
          check(rstate[flow] == RAbsent, $sformatf("flow %0d rejected as absent", flow));
          check(live_seqs[flow].size() == 0 || live_seqs[flow][0] != ev_out.item.desc.seq,
                $sformatf("flow %0d live event rejected as absent", flow));
        end
        default: begin
          check(rstate[flow] == RFailed, $sformatf("flow %0d rejected as failed", flow));
          failing[flow] = 1'b0;
          if (live_seqs[flow].size() != 0 && live_seqs[flow][0] == ev_out.item.desc.seq) begin
            void'(live_seqs[flow].pop_front());
            late_reject[flow]++;
          end
        end
      endcase
    end

    if (rst_n && db_out_valid && db_out_ready) begin
      logic [15:0] flow;
      logic [11:0] slot;
      flow = db_out.desc.flow;
      slot = flow[11:0];
      if (db_out.not_live) begin
        notlive_seen[flow]++;
        failing[flow] = 1'b0;
      end else begin
        check(occupied[slot] && occ_flow[slot] == flow,
              $sformatf("doorbell of flow %0d passed while its slot holds %0d", flow, occ_flow[slot]));
        // the doorbell path rejects a doorbell of another generation
        if (db_out.desc.gen == occ_gen[slot] && $signed(db_out.desc.count - occ_count[slot]) > 0) begin
          occ_count[slot] = db_out.desc.count;
          grant_queue.push_back(slot);
        end
      end
    end

    if (rst_n && attn_valid) begin
      grant_queue.push_back(attn_slot);
    end

    // grant the backlog of one slot every few cycles
    if (grant_wait != 0) begin
      grant_wait--;
    end else if (!grant_stop && grant_queue.size() != 0) begin
      logic [11:0] slot;
      slot = grant_queue.pop_front();
      if (occupied[slot]) occ_granted[slot] = occ_count[slot];
      grant_wait = grant_period;
    end
  end

  // RESIDENCY WATCH
  // While set, every evict of a watched flow must come ResidencyCycles or more after its
  // install, and the time on chip is added up per flow.
  bit          residency_watch = 1'b0;
  bit          watched[int unsigned];
  int unsigned on_chip_cycles[int unsigned];
  int unsigned watch_from = 0;
  int unsigned swaps = 0;
  int unsigned swap_gap_min = '1;
  logic [15:0] install_order[$];

  function automatic void residency_evict(logic [15:0] flow);
    int unsigned from;
    if (!watched.exists(flow)) return;
    from = (install_at[flow] > watch_from) ? install_at[flow] : watch_from;
    on_chip_cycles[flow] += cycle - from;
    if (install_at[flow] >= watch_from) begin
      swaps++;
      if (cycle - install_at[flow] < swap_gap_min) swap_gap_min = cycle - install_at[flow];
      check(cycle - install_at[flow] >= ResidencyCycles,
            $sformatf("flow %0d evicted %0d cycles after its install, residency %0d", flow,
                      cycle - install_at[flow], ResidencyCycles));
    end
  endfunction

  // EVICT AND INSTALL
  typedef struct {
    int unsigned due;
    logic [11:0] slot;
    logic [2:0] entry;
    logic [4095:0] beats;
    bit work;
  } evict_job_t;

  evict_job_t evict_jobs[$];

  // The lanes have taken an evict once they have returned its last beat.
  function automatic bit evict_in_lanes(logic [11:0] slot);
    foreach (evict_jobs[i]) begin
      if (evict_jobs[i].slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction
  int unsigned evict_beat_index = 0;
  logic [255:0] install_beats[16];

  always @(posedge clk) begin
    if (rst_n && evict_valid && evict_ready) begin
      evict_job_t job;
      logic [11:0] slot;
      logic [15:0] flow;
      spill_head_t head;
      slot = evict.flow[11:0];
      flow = evict.flow;
      check(occupied[slot] && occ_flow[slot] == flow,
            $sformatf("evict of flow %0d, slot holds %0d (occupied %0d)", flow, occ_flow[slot], occupied[slot]));
      head = '0;
      head.flow = 16'hDEAD;
      head.gen = occ_gen[slot];
      head.count = occ_count[slot];
      head.granted = occ_granted[slot];
      job.beats = '0;
      job.beats[127:0] = head;
      job.beats[255:128] = 128'(pattern(flow, occ_life[slot], 0) >> 128);
      job.beats[511:256] = pattern(flow, occ_life[slot], 1);
      job.beats[287:256] = occ_version[slot];
      job.beats[303:288] = flow;
      job.beats[319:304] = 16'(occ_life[slot]);
      for (int b = 2; b < 16; b++) job.beats[256*b+:256] = pattern(flow, occ_life[slot], b);
      job.work = occ_count[slot] != occ_granted[slot];
      job.entry = evict.entry;
      job.slot = slot;
      job.due = cycle + $urandom_range(evict_lat_min, evict_lat_max);
      evicted_version[flow] = occ_version[slot];
      evicted_at[flow] = cycle;
      if (residency_watch) residency_evict(flow);
      writebacks[flow]++;
      evict_jobs.push_back(job);
      occupied[slot] = 1'b0;
      evicts_seen++;
    end

    if (rst_n && install_valid && install_ready) begin
      if (install.beat == 0) begin
        check(!evict_in_lanes(install.flow[11:0]), $sformatf(
              "install of flow %0d started while an evicted record of its slot is still in the lanes",
              install.flow));
        settled_checks++;
      end
      install_beats[install.beat] = install.data;
      if (install.last) begin
        spill_head_t head;
        logic [15:0] flow;
        logic [11:0] slot;
        flow = install.flow;
        slot = flow[11:0];
        head = install_beats[0][127:0];
        check(!occupied[slot], $sformatf("install of flow %0d into slot held by %0d", flow, occ_flow[slot]));
        check(rstate[flow] == RLive, $sformatf("install of flow %0d not live", flow));
        check(head.flow == flow && head.written, $sformatf("install of flow %0d: header names %0d, written %0d", flow, head.flow, head.written));
        check(head.writebacks == writebacks[flow],
              $sformatf("install of flow %0d: %0d write-backs in the header, %0d made", flow, head.writebacks, writebacks[flow]));
        check(install_beats[1][47:32] == flow && install_beats[1][63:48] == 16'(life[flow]),
              $sformatf("install of flow %0d: record of flow %0d lifetime %0d, expected lifetime %0d", flow,
                        install_beats[1][47:32], install_beats[1][63:48], life[flow]));
        check(install_beats[1][31:0] == evicted_version[flow],
              $sformatf("install of flow %0d: version %0d, last written back %0d", flow, install_beats[1][31:0], evicted_version[flow]));
        for (int b = 2; b < 16; b++) begin
          check(install_beats[b] == pattern(flow, life[flow], b), $sformatf("install of flow %0d beat %0d differs", flow, b));
        end
        back_latency[flow] = cycle - evicted_at[flow];
        install_at[flow] = cycle;
        if (residency_watch && watched.exists(flow)) install_order.push_back(flow);
        close_miss(flow);
        occupied[slot]    = 1'b1;
        occ_flow[slot]    = flow;
        occ_gen[slot]     = head.gen;
        occ_count[slot]   = head.count;
        occ_granted[slot] = head.granted;
        occ_version[slot] = install_beats[1][31:0];
        occ_life[slot]    = life[flow];
        if (install.held_valid && install.held_gen == head.gen &&
            $signed(install.held_count - occ_count[slot]) > 0) begin
          occ_count[slot] = install.held_count;
        end
        installs_seen++;
      end
    end
  end

  always @(negedge clk) begin
    evict_beat_valid = 1'b0;
    if (evict_jobs.size() != 0 && cycle >= evict_jobs[0].due) begin
      evict_beat_valid = 1'b1;
      evict_beat.entry = evict_jobs[0].entry;
      evict_beat.beat = 4'(evict_beat_index);
      evict_beat.data = evict_jobs[0].beats[256*evict_beat_index+:256];
      evict_beat.work = evict_jobs[0].work && evict_beat_index == 15;
    end
  end

  always @(posedge clk) begin
    if (evict_beat_valid) begin
      if (evict_beat_index == 15) begin
        evict_beat_index = 0;
        void'(evict_jobs.pop_front());
      end else begin
        evict_beat_index++;
      end
    end
  end

  // HOST MEMORY
  // Records live by address. Reads of different IDs return interleaved and out of order, write
  // responses return in order, and either may carry SLVERR or DECERR.
  logic [4095:0] memory[longint unsigned];
  int unsigned  mem_life[longint unsigned];
  int unsigned  writes_open[longint unsigned];  // addresses sent without their response

  typedef struct {
    int unsigned due;
    logic [3:0] id;
    longint unsigned addr;
    int beat;
    logic [1:0] resp;
  } read_t;

  typedef struct {
    longint unsigned addr;
    logic [4095:0] beats;
    int count;
  } write_t;

  typedef struct {
    int unsigned due;
    longint unsigned addr;
    logic [1:0] resp;
    logic [4095:0] beats;
  } bresp_t;

  read_t  reads[$];
  write_t write_open[$];
  bresp_t bresps[$];
  int     forced_read_errors[longint unsigned];
  int     forced_write_errors[longint unsigned];
  logic [4095:0] last_try[longint unsigned];
  bit     retry_due[longint unsigned];
  int unsigned read_issued_at[longint unsigned];

  function automatic logic [1:0] pick_error(int pct, inout int forced);
    if (forced > 0) begin
      forced--;
      return ($urandom_range(1) != 0) ? Slverr : Decerr;
    end
    if ($urandom_range(99) < pct) return ($urandom_range(1) != 0) ? Slverr : Decerr;
    return Okay;
  endfunction

  always @(negedge clk) begin
    rd_req_ready  = ($urandom_range(99) < host_pct);
    wr_req_ready  = ($urandom_range(99) < host_pct);
    wr_data_ready = ($urandom_range(99) < host_pct);
  end

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      read_t r;
      longint unsigned addr;
      int forced;
      logic [15:0] flow;
      addr = rd_req.addr;
      flow = 16'((addr - Base) / 512);
      check(rd_req.len == 8'd15 && addr[8:0] == 0, "read burst shape");
      check(!writes_open.exists(addr) || writes_open[addr] == 0,
            $sformatf("read of flow %0d issued with its write-back unanswered", flow));
      check(rstate[flow] == RLive, $sformatf("read of flow %0d, which is not live", flow));
      check(mem_life.exists(addr) && mem_life[addr] == life[flow],
            $sformatf("read of flow %0d whose record was not written in this lifetime", flow));
      forced = forced_read_errors.exists(addr) ? forced_read_errors[addr] : 0;
      r.resp = pick_error(read_err_pct, forced);
      if (forced_read_errors.exists(addr)) forced_read_errors[addr] = forced;
      if (r.resp != Okay) read_errors++;
      if (r.resp != Okay && miss_at.exists(flow)) miss_error[flow] = 1'b1;
      r.due = cycle + $urandom_range(1, read_lat_max);
      r.id = rd_req.id;
      r.addr = addr;
      r.beat = 0;
      reads.push_back(r);
      read_issued_at[addr] = cycle;
    end
  end

  int read_pick = -1;

  always @(negedge clk) begin
    rd_data_valid = 1'b0;
    read_pick = -1;
    if (!hold_reads && reads.size() != 0 && $urandom_range(99) < host_pct) begin
      int start;
      start = $urandom_range(reads.size() - 1);
      for (int k = 0; k < reads.size(); k++) begin
        int i;
        bit older_same_id;
        i = (start + k) % reads.size();
        older_same_id = 1'b0;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older_same_id = 1'b1;
        if (read_pick < 0 && cycle >= reads[i].due && !older_same_id) read_pick = i;
      end
      if (read_pick >= 0) begin
        read_t r;
        r = reads[read_pick];
        rd_data_valid = 1'b1;
        rd_data.id = r.id;
        rd_data.data = memory.exists(r.addr) ? memory[r.addr][256*r.beat+:256] : '0;
        rd_data.resp = (r.beat == 15) ? r.resp : ((r.resp != Okay && $urandom_range(1) != 0) ? r.resp : Okay);
        rd_data.last = r.beat == 15;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_data_valid && rd_data_ready && read_pick >= 0) begin
      if (reads[read_pick].beat == 15) begin
        reads.delete(read_pick);
      end else begin
        reads[read_pick].beat++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) begin
      write_t w;
      longint unsigned addr;
      addr = wr_req.addr;
      check(wr_req.len == 8'd15 && addr[8:0] == 0 && wr_req.id == 4'd0, "write burst shape");
      w.addr = addr;
      w.count = 0;
      write_open.push_back(w);
      writes_open[addr] = (writes_open.exists(addr) ? writes_open[addr] : 0) + 1;
    end
    if (rst_n && wr_data_valid && wr_data_ready) begin
      check(write_open.size() != 0, "write beat without an address");
      if (write_open.size() != 0) begin
        check(wr_data.strb == '1, "write strobes");
        write_open[0].beats[256*write_open[0].count+:256] = wr_data.data;
        check(wr_data.last == (write_open[0].count == 15), "write last beat");
        write_open[0].count++;
        if (write_open[0].count == 16) begin
          bresp_t b;
          int forced;
          spill_head_t head;
          logic [15:0] flow;
          b.addr = write_open[0].addr;
          b.beats = write_open[0].beats;
          flow = 16'((b.addr - Base) / 512);
          head = b.beats[127:0];
          check(head.flow == flow && head.written && head.zero == 0,
                $sformatf("write-back header of flow %0d names %0d", flow, head.flow));
          if (retry_due.exists(b.addr) && retry_due[b.addr]) begin
            check(b.beats == last_try[b.addr], $sformatf("retry of flow %0d wrote other data", flow));
          end
          last_try[b.addr] = b.beats;
          forced = forced_write_errors.exists(b.addr) ? forced_write_errors[b.addr] : 0;
          b.resp = pick_error(write_err_pct, forced);
          if (forced_write_errors.exists(b.addr)) forced_write_errors[b.addr] = forced;
          retry_due[b.addr] = (b.resp != Okay);
          if (b.resp != Okay) write_errors++;
          if (b.resp != Okay && miss_at.exists(flow)) miss_error[flow] = 1'b1;
          b.due = cycle + $urandom_range(1, write_lat_max);
          bresps.push_back(b);
          void'(write_open.pop_front());
        end
      end
    end
  end

  always @(negedge clk) begin
    wr_resp_valid = !hold_writes && bresps.size() != 0 && cycle >= bresps[0].due &&
                    ($urandom_range(99) < host_pct);
    if (wr_resp_valid) wr_resp = bresps[0].resp;
  end

  always @(posedge clk) begin
    if (wr_resp_valid && wr_resp_ready) begin
      bresp_t b;
      b = bresps.pop_front();
      writes_open[b.addr]--;
      // a failed write leaves the record as it was
      if (b.resp == Okay) begin
        memory[b.addr] = b.beats;
        mem_life[b.addr] = b.beats[319:304];
      end
    end
  end

  // NOTES
  always @(posedge clk) begin
    if (rst_n && note_valid && note_ready) begin
      logic [15:0] flow;
      flow = note.flow;
      notes_seen++;
      last_note = note;
      check(note.kind == RecFlowFailed, "note type");
      check(rstate[flow] == RLive, $sformatf("flow %0d failed while not live", flow));
      rstate[flow] = RFailed;
      failed_seen[flow] = 1'b1;
      failing[flow] = 1'b1;
      miss_at.delete(flow);
      miss_error.delete(flow);
      if (note.word4 == 32'd1) fetches_failed++;
      if (note.word4 == 32'd2) begin
        writebacks_failed++;
        retry_due[record_addr(flow)] = 1'b0;
      end
    end
  end

  // COMMANDS
  // Modify and destroy of a live flow check the generation once the flow is on chip, after
  // its parked events have replayed. A destroy of a failed ID completes OK whatever its
  // generation, without the lanes.
  int unsigned cmd_offchip = 0;  // commands of live flows found off chip, each may fetch
  bit          cmd_concurrent = 1'b0;  // events of the flow may still be on their way to the lane
  int unsigned cmd_wait_max = 0;

  task automatic command(cmd_op_e op, logic [15:0] flow, logic [7:0] gen, output spill_cmd_e verdict,
                         input bit wait_cpl = 1'b1);
    int unsigned start;
    int unsigned answer;
    @(negedge clk);
    start = cycle;
    cmd_valid = 1'b1;
    cmd.op = op;
    cmd.flow = flow;
    cmd.gen = gen;
    answer = answers;
    do @(posedge clk); while (!cmd_ready);
    verdict = cmd_verdict;
    @(negedge clk);
    cmd_valid = 1'b0;
    if (wait_cpl) begin
      while (completions <= answer) @(posedge clk);
      if (cycle - start > cmd_wait_max) cmd_wait_max = cycle - start;
    end
  endtask

  // COMPLETIONS OF THE LANES
  // Each answered command completes in the lanes some cycles later, in answer order, and the
  // unit keeps its slot held until then.
  int unsigned cpl_lat_min = 1;
  int unsigned cpl_lat_max = 40;
  int unsigned cpl_due[$];
  int unsigned cpl_last_due = 0;
  int unsigned answers = 0;  // commands answered and completed since reset
  int unsigned completions = 0;
  int unsigned ev_looked = 0;
  int unsigned ev_decisions = 0;
  int unsigned db_looked = 0;
  int unsigned db_decisions = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_due.delete();
      cpl_last_due = 0;
      answers = 0;
      completions = 0;
      cmd_cpl <= 1'b0;
      ev_looked = 0;
      ev_decisions = 0;
      db_looked = 0;
      db_decisions = 0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        int unsigned due;
        due = cycle + $urandom_range(cpl_lat_min, cpl_lat_max);
        if (due <= cpl_last_due) due = cpl_last_due + 1;
        cpl_due.push_back(due);
        cpl_last_due = due;
        answers++;
      end
      if (cpl_due.size() != 0 && cpl_due[0] <= cycle) begin
        void'(cpl_due.pop_front());
        cmd_cpl <= 1'b1;
        completions++;
      end else begin
        cmd_cpl <= 1'b0;
      end
      if (ev_valid && ev_ready) ev_looked++;
      if (db_valid && db_ready) db_looked++;
      if (ev_decided) ev_decisions++;
      if (db_decided) db_decisions++;
    end
  end

  function automatic bit on_chip(logic [15:0] flow);
    return occupied[flow[11:0]] && occ_flow[flow[11:0]] == flow;
  endfunction

  task automatic create(logic [15:0] flow, logic [7:0] gen);
    spill_cmd_e verdict;
    ref_state_e prior;
    prior = rstate[flow];
    command(CmdCreate, flow, gen, verdict);
    if (prior != RAbsent) begin
      check(verdict == SpillCmdExists, $sformatf("create of flow %0d: verdict %0d, expected EXISTS", flow, verdict));
      return;
    end
    check(verdict == SpillCmdGo, $sformatf("create of flow %0d: verdict %0d, expected go", flow, verdict));
    check(!occupied[flow[11:0]], $sformatf("create of flow %0d into a slot held by %0d", flow, occ_flow[flow[11:0]]));
    rstate[flow] = RLive;
    failing[flow] = 1'b0;
    install_at[flow] = cycle;
    life[flow]++;
    gen_of[flow] = gen;
    db_any[flow] = 1'b0;
    db_latest[flow] = '0;
    writebacks[flow] = 0;
    occupied[flow[11:0]] = 1'b1;
    occ_flow[flow[11:0]] = flow;
    occ_gen[flow[11:0]] = gen;
    occ_count[flow[11:0]] = '0;
    occ_granted[flow[11:0]] = '0;
    occ_version[flow[11:0]] = 0;
    occ_life[flow[11:0]] = life[flow];
  endtask

  // The generation of the command is the flow's own unless one is given.
  task automatic destroy(logic [15:0] flow, int gen = -1);
    spill_cmd_e verdict;
    ref_state_e prior;
    logic [7:0] cmd_gen;
    bit match;
    prior = rstate[flow];
    cmd_gen = (gen < 0) ? gen_of[flow] : 8'(gen);
    match = cmd_gen == gen_of[flow];
    if (prior == RLive && !on_chip(flow)) cmd_offchip++;
    command(CmdDestroy, flow, cmd_gen, verdict);
    // a failure during the command's fetch makes the ID failed
    if (prior == RLive && rstate[flow] == RFailed) prior = RFailed;
    case (prior)
      RAbsent: begin
        check(verdict == SpillCmdNoFlow, $sformatf("destroy of absent flow %0d: verdict %0d", flow, verdict));
      end
      RFailed: begin
        check(verdict == SpillCmdOffChip, $sformatf("destroy of failed flow %0d: verdict %0d", flow, verdict));
        rstate[flow] = RAbsent;
      end
      default: begin
        check(on_chip(flow), $sformatf("destroy of live flow %0d answered while it is off chip", flow));
        check(live_seqs[flow].size() == 0,
              $sformatf("destroy of flow %0d completed with %0d events not applied", flow, live_seqs[flow].size()));
        check(verdict == (match ? SpillCmdGo : SpillCmdNoFlow),
              $sformatf("destroy of flow %0d generation %0d (flow's %0d): verdict %0d", flow, cmd_gen,
                        gen_of[flow], verdict));
        if (verdict == SpillCmdGo) begin
          occupied[flow[11:0]] = 1'b0;
          rstate[flow] = RAbsent;
        end
      end
    endcase
  endtask

  task automatic modify(logic [15:0] flow, int gen = -1);
    spill_cmd_e verdict;
    ref_state_e prior;
    logic [7:0] cmd_gen;
    prior = rstate[flow];
    cmd_gen = (gen < 0) ? gen_of[flow] : 8'(gen);
    if (prior == RLive && !on_chip(flow)) cmd_offchip++;
    command(CmdModify, flow, cmd_gen, verdict);
    if (prior != RLive || rstate[flow] != RLive) begin
      check(verdict == SpillCmdNoFlow, $sformatf("modify of flow %0d not live: verdict %0d", flow, verdict));
      return;
    end
    check(verdict == (cmd_gen == gen_of[flow] ? SpillCmdGo : SpillCmdNoFlow),
          $sformatf("modify of flow %0d generation %0d (flow's %0d): verdict %0d", flow, cmd_gen,
                    gen_of[flow], verdict));
    check(on_chip(flow), $sformatf("modify of flow %0d answered while the flow is off chip", flow));
    check(cmd_concurrent || live_seqs[flow].size() == 0,
          $sformatf("modify of flow %0d completed with %0d events not applied", flow, live_seqs[flow].size()));
  endtask

  // REGISTERS
  task automatic reg_write_word(logic [15:0] addr, logic [31:0] data, output bit hit);
    @(negedge clk);
    reg_write_addr = addr;
    reg_wdata = data;
    #1;
    hit = reg_write_hit;
    reg_write = hit;
    @(negedge clk);
    reg_write = 1'b0;
  endtask

  function automatic logic [31:0] reg_read_word(logic [15:0] addr);
    reg_read_addr = addr;
    return reg_rdata;
  endfunction

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    reg_read_addr = addr;
    #1;
    check(reg_read_hit, $sformatf("register %h not mapped", addr));
    data = reg_rdata;
  endtask

  // QUIESCENCE
  task automatic settle(int unsigned limit = 200_000);
    int unsigned start;
    logic [31:0] status;
    start = cycle;
    forever begin
      repeat (64) @(posedge clk);
      read_reg(AStatus, status);
      if (ev_queue.size() == 0 && db_queue.size() == 0 && status == 0 && evict_jobs.size() == 0 &&
          bresps.size() == 0 && reads.size() == 0 && grant_queue.size() == 0 && !ev_out_valid &&
          !db_out_valid && !note_valid) begin
        logic [31:0] recorded;
        read_reg(ARecorded, recorded);
        if (recorded == 0) begin
          // A beat may still wait in a lookup stage for its slot's entry. Decisions are
          // reported a cycle late, so the counts are compared once both stages have been
          // empty for three cycles.
          int unsigned empty_for;
          empty_for = 0;
          repeat (4) begin
            @(posedge clk);
            empty_for = (!u_dut.u_ev.evb_valid_q && !u_dut.u_db.dbb_valid_q) ? empty_for + 1 : 0;
          end
          if (empty_for >= 3) begin
            check(ev_decisions == ev_looked && db_decisions == db_looked, $sformatf(
                  "lookup decisions: %0d of %0d events and %0d of %0d doorbells reported",
                  ev_decisions, ev_looked, db_decisions, db_looked));
          end
          break;
        end
      end
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("not settled after %0d cycles (status %h)", limit, status));
        break;
      end
    end
  endtask

  // Every live flow holds its latest data wherever it is, with its backlog granted exactly.
  task automatic check_flows(string phase);
    for (int f = 0; f < Ids; f++) begin
      if (rstate[f] == RLive && life[f] != 0) begin
        logic [11:0] slot;
        logic [31:0] count;
        logic [31:0] granted;
        int unsigned version;
        slot = 12'(f);
        if (occupied[slot] && occ_flow[slot] == 16'(f)) begin
          count = occ_count[slot];
          granted = occ_granted[slot];
          version = occ_version[slot];
        end else begin
          spill_head_t head;
          longint unsigned addr;
          addr = record_addr(16'(f));
          check(memory.exists(addr) && mem_life[addr] == life[f],
                $sformatf("%s: flow %0d is neither on chip nor written back", phase, f));
          head = memory[addr][127:0];
          count = head.count;
          granted = head.granted;
          version = memory[addr][287:256];
        end
        check(count == (db_any[f] ? db_latest[f] : 32'd0),
              $sformatf("%s: flow %0d producer count %0d, expected %0d", phase, f, count, db_latest[f]));
        check(granted == count, $sformatf("%s: flow %0d granted %0d of %0d", phase, f, granted, count));
        check(live_seqs[f].size() == 0,
              $sformatf("%s: flow %0d has %0d events not applied", phase, f, live_seqs[f].size()));
      end
      check(notlive_seen[f] >= notlive_sent[f] && notlive_seen[f] <= notlive_sent[f] + notlive_maybe[f],
            $sformatf("%s: flow %0d doorbells not live %0d, sent %0d and %0d while failing", phase, f,
                      notlive_seen[f], notlive_sent[f], notlive_maybe[f]));
    end
  endtask

  task automatic check_misses(string phase);
    foreach (miss_at[f]) begin
      check(rstate[f] != RLive, $sformatf("%s: miss of flow %0d at %0d never installed", phase, f, miss_at[f]));
    end
    miss_at.delete();
    miss_error.delete();
    $display("%s: %0d misses within %0d cycles, worst %0d cycles to the install, %0d with host errors left out",
             phase, misses_checked, MissCycles, miss_worst, misses_with_error);
    misses_checked = 0;
    misses_with_error = 0;
    miss_worst = 0;
  endtask

  task automatic check_counters(string phase);
    int unsigned dropped;
    dropped = dropped_base;
    for (int f = 0; f < Ids; f++) begin
      if (failed_seen[f]) begin
        dropped += live_seqs[f].size();
      end
    end
    check(cnt[42] == evicts_seen, $sformatf("%s: COUNTER[42] %0d, evicts %0d", phase, cnt[42], evicts_seen));
    check(cnt[43] == read_errors + write_errors,
          $sformatf("%s: COUNTER[43] %0d, errors %0d", phase, cnt[43], read_errors + write_errors));
    check(cnt[44] == notes_seen, $sformatf("%s: COUNTER[44] %0d, failures %0d", phase, cnt[44], notes_seen));
    check(cnt[40] + cnt[41] + cmd_offchip >= installs_seen + fetches_failed &&
          cnt[40] + cnt[41] <= installs_seen + fetches_failed + writebacks_failed,
          $sformatf("%s: COUNTER[40]+[41] %0d, installs %0d, failed fetches %0d, write-backs %0d",
                    phase, cnt[40] + cnt[41], installs_seen, fetches_failed, writebacks_failed));
    check(cnt[45] == dropped, $sformatf("%s: COUNTER[45] %0d, parked events lost %0d", phase, cnt[45], dropped));
  endtask

  // Parked events dropped by a failure leave the expectation once counted.
  task automatic forget_dropped();
    for (int f = 0; f < Ids; f++) begin
      if (failed_seen[f]) begin
        dropped_base += live_seqs[f].size();
        live_seqs[f].delete();
      end
    end
  endtask

  // RESET
  task automatic reset_all();
    rst_n = 1'b0;
    reset_cycle = cycle;
    dropped_base = 0;
    ev_queue.delete();
    db_queue.delete();
    reads.delete();
    write_open.delete();
    bresps.delete();
    evict_jobs.delete();
    evict_beat_index = 0;
    grant_queue.delete();
    writes_open.delete();
    retry_due.delete();
    for (int f = 0; f < Ids; f++) begin
      rstate[f] = RAbsent;
      live_seqs[f].delete();
      db_any[f] = 1'b0;
      notlive_sent[f] = 0;
      notlive_seen[f] = 0;
      notlive_maybe[f] = 0;
      failed_seen[f] = 1'b0;
      failing[f] = 1'b0;
    end
    for (int s = 0; s < Slots; s++) occupied[s] = 1'b0;
    for (int i = 0; i < 64; i++) cnt[i] = 0;
    evicts_seen = 0;
    installs_seen = 0;
    read_errors = 0;
    write_errors = 0;
    notes_seen = 0;
    fetches_failed = 0;
    writebacks_failed = 0;
    cmd_offchip = 0;
    miss_at.delete();
    miss_error.delete();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int unsigned start;
    start = cycle;
    while (!init_done) begin
      @(negedge clk);
      if (!init_done) begin
        check(!rd_req_valid && !wr_req_valid && !ev_ready && !db_ready,
              "port open during the init sweep");
      end
    end
    check(cycle - start <= InitBound, $sformatf("init sweep took %0d cycles", cycle - start));
  endtask

  task automatic setup_base();
    bit hit;
    reg_write_word(ABaseLo, 32'(Base), hit);
    check(hit, "SPILL_BASE_LO write refused with no flow");
    reg_write_word(ABaseHi, 32'(Base >> 32), hit);
    check(hit, "SPILL_BASE_HI write refused with no flow");
  endtask

  task automatic set_retry(int unsigned limit);
    bit hit;
    reg_write_word(ARetry, limit, hit);
    check(hit, "SPILL_RETRY write refused");
  endtask

  // PHASES
  localparam logic [15:0] FlowA = 16'd5;
  localparam logic [15:0] FlowB = 16'd4101;  // shares slot 5 with FlowA
  localparam logic [15:0] FlowC = 16'd8197;  // slot 5 as well

  task automatic wait_until(ref bit flag);
    while (!flag) @(posedge clk);
  endtask

  // S1: the read of an evicted flow waits for the write response of its write-back.
  task automatic case_s1();
    create(FlowA, 8'd1);
    send_event(FlowA);
    settle();
    hold_writes = 1'b1;
    create(FlowB, 8'd2);  // evicts A
    send_event(FlowA);  // misses, must not read A until the response
    repeat (2000) @(posedge clk);
    check(!read_issued_at.exists(record_addr(FlowA)) || read_issued_at[record_addr(FlowA)] < cycle - 2000,
          "S1: read of flow 5 issued while its write-back was unanswered");
    hold_writes = 1'b0;
    settle();
    check_flows("S1");
  endtask

  // S2: events offered around the install keep their arrival order.
  task automatic case_s2();
    send_event(FlowB);  // B was evicted by A's fetch in S1
    for (int k = 0; k < 9; k++) send_event(FlowB);
    settle();
    check_flows("S2");
  endtask

  // S3 and S4: held doorbells are applied after the restore, the latest one kept.
  task automatic case_s3_s4();
    send_doorbell(FlowA, 32'd4096);
    settle();
    send_event(FlowB);  // evicts A
    settle();
    send_doorbell(FlowA, 32'd8192);
    send_event(FlowA);
    settle();
    check_flows("S3");
    send_event(FlowB);
    settle();
    send_doorbell(FlowA, 32'd12288);
    send_doorbell(FlowA, 32'd8192);
    send_event(FlowA);
    settle();
    check_flows("S4");
  endtask

  // S5: a write-back error is retried with the same record.
  task automatic case_s5();
    set_retry(3);
    send_event(FlowA);
    settle();
    forced_write_errors[record_addr(FlowA)] = 1;
    send_event(FlowB);  // evicts A, the write-back fails once
    settle();
    send_event(FlowA);
    settle();
    check_flows("S5");
  endtask

  // S6: every try of A's write-back fails while an ACK for A waits on it.
  task automatic case_s6();
    set_retry(1);
    send_event(FlowA);
    settle();
    forced_write_errors[record_addr(FlowA)] = 2;
    hold_writes = 1'b1;
    send_event(FlowB);  // evicts A
    repeat (200) @(posedge clk);
    send_event(FlowA);  // parks behind the failing write-back
    repeat (200) @(posedge clk);
    hold_writes = 1'b0;
    settle();
    check(rstate[FlowA] == RFailed, "S6: flow 5 did not fail");
    check(last_note.flow == FlowA && last_note.word4 == 32'd2 && last_note.word5 == db_latest[FlowA],
          $sformatf("S6: error record flow %0d cause %0d count %0d", last_note.flow,
                    last_note.word4, last_note.word5));
    check_counters("S6");
    begin
      logic [31:0] value;
      bit hit;
      read_reg(AError, value);
      check(value == {1'b1, 14'd0, 1'b1, FlowA}, $sformatf("S6: SPILL_ERROR %h", value));
      reg_write_word(ABaseLo, 32'h0000_1000, hit);
      check(!hit, "S6: SPILL_BASE_LO written while flows are live");
      read_reg(ABaseLo, value);
      check(value == 32'(Base), $sformatf("S6: SPILL_BASE_LO %h", value));
      read_reg(ARetry, value);
      check(value == 32'd1, $sformatf("S6: SPILL_RETRY %h", value));
    end
    forget_dropped();
    send_event(FlowA);
    settle();
    destroy(FlowA);
    settle();
  endtask

  // S7: both tries of a fetch fail, the parked events are dropped and counted.
  task automatic case_s7();
    create(FlowA, 8'd3);  // evicts B
    settle();
    send_event(FlowB);  // evicts A again
    settle();
    forced_read_errors[record_addr(FlowA)] = 2;
    send_event(FlowA);
    send_event(FlowA);
    settle();
    check(rstate[FlowA] == RFailed, "S7: flow 5 did not fail");
    check_counters("S7");
    begin
      logic [31:0] value;
      read_reg(AError, value);
      check(value == {1'b1, 14'd0, 1'b0, FlowA}, $sformatf("S7: SPILL_ERROR %h", value));
      read_reg(AStatus, value);
      check(value == 0, $sformatf("S7: SPILL_STATUS %h", value));
    end
    forget_dropped();
    destroy(FlowA);
    settle();
  endtask

  // Fetch retries: two failed tries of a fetch are within a limit of 3, so the flow comes back.
  task automatic case_fetch_retry();
    set_retry(3);
    send_event(FlowB);  // evicts A
    settle();
    forced_read_errors[record_addr(FlowA)] = 2;
    send_event(FlowA);
    settle();
    check(rstate[FlowA] == RLive, "fetch retry: flow 5 failed within the retry limit");
    check(forced_read_errors[record_addr(FlowA)] == 0, "fetch retry: fewer than two failed tries");
    check_flows("fetch retry");
    check_counters("fetch retry");
  endtask

  // S8: a flow evicted with backlog comes back on its own.
  task automatic case_s8();
    create(FlowA, 8'd4);  // evicts B
    settle();
    grant_stop = 1'b1;
    send_doorbell(FlowA, 32'd65536);
    repeat (50) @(posedge clk);
    send_event(FlowB);  // evicts A with backlog
    repeat (200) @(posedge clk);
    grant_stop = 1'b0;
    settle(FetchBackBound + 10_000);
    $display("S8: flow 5 fetched back %0d cycles after its eviction", back_latency[FlowA]);
    check(back_latency[FlowA] <= FetchBackBound,
          $sformatf("S8: fetch-back after %0d cycles", back_latency[FlowA]));
    check(cnt[41] != 0, "S8: no fetch-back");
    check_flows("S8");
  endtask

  // S9: a destroy waits for the fetch and its replays.
  task automatic case_s9();
    send_event(FlowB);
    settle();
    hold_reads = 1'b1;
    send_event(FlowA);
    repeat (100) @(posedge clk);
    fork
      destroy(FlowA);
      begin
        repeat (500) @(posedge clk);
        hold_reads = 1'b0;
      end
    join
    send_event(FlowA);
    settle();
    check_flows("S9");
  endtask

  // S10: a create waits for the write response of its ID's write-back, and so does the fetch
  // of a destroy.
  task automatic case_s10();
    int unsigned released;
    create(FlowA, 8'd5);  // evicts B
    send_event(FlowA);
    settle();
    hold_writes = 1'b1;
    send_event(FlowB);  // evicts A, response held
    repeat (100) @(posedge clk);
    fork
      create(FlowA, 8'd6);  // EXISTS, once the response is in
      begin
        repeat (300) @(posedge clk);
        released = cycle;
        hold_writes = 1'b0;
      end
    join
    check(cycle > released, "S10: create completed prior the write response");
    send_event(FlowB);
    settle();
    hold_writes = 1'b1;
    send_event(FlowB);
    create(FlowC, 8'd1);  // evicts B, response held
    repeat (100) @(posedge clk);
    fork
      destroy(FlowB);  // fetches B back first
      begin
        repeat (300) @(posedge clk);
        released = cycle;
        hold_writes = 1'b0;
      end
    join
    check(cycle > released, "S10: destroy of an evicted flow completed prior its write response");
    destroy(FlowA);
    create(FlowA, 8'd6);
    destroy(FlowC);
    create(FlowB, 8'd2);
    send_event(FlowA);
    settle();
    send_event(FlowB);
    settle();
    send_event(FlowA);
    settle();
    check_flows("S10");
  endtask

  // Commands of flows in host memory: the flow is fetched back, its parked events replay, and
  // the generation is checked on chip. The fetch counts in neither COUNTER[40] nor COUNTER[41].
  task automatic case_commands();
    int unsigned miss_before;
    int unsigned back_before;
    int unsigned installs_before;
    int unsigned released;
    create(FlowA, 8'd11);
    send_event(FlowA);
    settle();
    send_event(FlowB);  // evicts A
    settle();

    // modify with a wrong generation, then the right one
    miss_before = cnt[40];
    back_before = cnt[41];
    installs_before = installs_seen;
    modify(FlowA, 8'd12);
    check(cnt[40] == miss_before && cnt[41] == back_before && installs_seen == installs_before + 1,
          $sformatf("commands: fetch of a modify counted (COUNTER[40] %0d to %0d, [41] %0d to %0d, installs %0d to %0d)",
                    miss_before, cnt[40], back_before, cnt[41], installs_before, installs_seen));
    send_event(FlowB);  // evicts A
    settle();
    modify(FlowA);
    send_event(FlowB);
    settle();

    // destroy with a wrong generation while events of the flow are parked
    hold_reads = 1'b1;
    for (int k = 0; k < 4; k++) send_event(FlowA);
    while (ev_queue.size() != 0) @(posedge clk);
    fork
      destroy(FlowA, 8'd200);
      begin
        repeat (300) @(posedge clk);
        released = cycle;
        hold_reads = 1'b0;
      end
    join
    check(cycle > released, "commands: destroy answered before the flow's fetch");
    check(rstate[FlowA] == RLive, "commands: flow 5 destroyed with a wrong generation");

    // destroy with the right generation of a flow in host memory
    send_event(FlowB);  // evicts A
    settle();
    miss_before = cnt[40];
    back_before = cnt[41];
    destroy(FlowA);
    check(cnt[40] == miss_before && cnt[41] == back_before,
          "commands: fetch of a destroy counted in COUNTER[40] or COUNTER[41]");
    modify(FlowA);
    send_event(FlowA);
    settle();

    // a create waits for the fetch entry of its slot and its replays, then evicts
    create(FlowA, 8'd13);  // evicts B
    settle();
    send_event(FlowB);  // evicts A
    settle();
    hold_reads = 1'b1;
    send_event(FlowA);
    send_event(FlowA);
    while (ev_queue.size() != 0) @(posedge clk);
    fork
      create(FlowC, 8'd1);
      begin
        repeat (300) @(posedge clk);
        released = cycle;
        hold_reads = 1'b0;
      end
    join
    check(cycle > released, "commands: create completed while its slot was being fetched");
    check(live_seqs[FlowA].size() == 0, "commands: create completed before the slot's replays");
    settle();
    check_flows("commands");

    // a destroy of a failed ID with any generation makes it absent
    set_retry(1);
    forced_read_errors[record_addr(FlowA)] = 2;
    send_event(FlowA);  // evicts C, the fetch of A fails
    settle();
    check(rstate[FlowA] == RFailed, "commands: flow 5 did not fail");
    forget_dropped();
    modify(FlowA);
    create(FlowA, 8'd14);
    destroy(FlowA, 8'd99);
    create(FlowA, 8'd14);
    send_event(FlowA);
    settle();

    // a failure during the fetch of a destroy
    send_event(FlowC);  // evicts A
    settle();
    forced_read_errors[record_addr(FlowA)] = 2;
    destroy(FlowA);
    check(rstate[FlowA] == RAbsent, "commands: flow 5 not absent after its fetch failed");
    forget_dropped();

    // a destroy whose fetch waits for a write-back that then fails
    create(FlowA, 8'd15);
    send_event(FlowA);
    settle();
    forced_write_errors[record_addr(FlowA)] = 2;
    hold_writes = 1'b1;
    send_event(FlowC);  // evicts A
    while (on_chip(FlowA)) @(posedge clk);
    fork
      destroy(FlowA);
      begin
        repeat (200) @(posedge clk);
        hold_writes = 1'b0;
      end
    join
    check(rstate[FlowA] == RAbsent && last_note.flow == FlowA && last_note.word4 == 32'd2,
          $sformatf("commands: flow 5 state %0d, last failure of flow %0d cause %0d", rstate[FlowA],
                    last_note.flow, last_note.word4));
    forget_dropped();
    set_retry(3);
    settle();
    check_flows("commands, failures");
    check_counters("commands");
    destroy(FlowC);
    settle();
  endtask

  // S11 and S12: reset with transfers in flight, streams offered from the first cycle.
  task automatic case_s11_s12();
    create(16'd7, 8'd1);
    send_event(16'd7);
    settle();
    hold_writes = 1'b1;
    hold_reads = 1'b1;
    create(16'd4103, 8'd1);  // evicts 7
    send_event(16'd7);
    repeat (50) @(posedge clk);
    hold_writes = 1'b0;
    hold_reads = 1'b0;
    reset_all();
    ev_every_cycle = 1'b1;
    db_every_cycle = 1'b1;
    ev_valid = 1'b1;
    ev = '0;
    ev.desc.kind = 3'(FbAck);
    ev.desc.flow = 16'd7;
    db_valid = 1'b1;
    db = '0;
    db.flow = 16'd7;
    db.count = 32'd100;
    wait_init();
    check(ev_taken_before_init == 0 && db_taken_before_init == 0, "S12: beat taken during the sweep");
    repeat (100) @(posedge clk);
    @(negedge clk);
    ev_every_cycle = 1'b0;
    db_every_cycle = 1'b0;
    ev_valid = 1'b0;
    db_valid = 1'b0;
    setup_base();
    settle();
    check(!read_issued_at.exists(record_addr(16'd7)) ||
          read_issued_at[record_addr(16'd7)] < reset_cycle, "S12: read after reset");
    check_flows("S12");
    create(FlowA, 8'd9);
    send_event(FlowA);
    create(FlowB, 8'd9);
    send_event(FlowA);
    settle();
    check_flows("S11");
  endtask

  // S13: a destroyed ID starts no fetch.
  task automatic case_s13();
    send_event(FlowB);  // evicts A
    settle();
    modify(FlowB);
    modify(FlowA);  // fetched back first
    modify(16'd12);
    send_event(FlowB);  // evicts A again
    settle();
    destroy(FlowA);
    send_event(FlowA);
    send_doorbell(FlowA, 32'd1);
    settle();
    check_flows("S13");
  endtask

  // Beats of a flow offered in every cycle around its evict and its install.
  task automatic case_races();
    create(16'd9, 8'd1);
    create(16'd10, 8'd1);
    settle();
    out_pct = 50;
    src_pct = 100;
    for (int round = 0; round < 8; round++) begin
      // events of the occupant stream on while a miss evicts it
      for (int n = 0; n < 60; n++) begin
        send_event(16'd9);
        if (n == 20) send_event(16'd4105);
        if (n == 2) send_event(16'd4106);
        if (n == 40) send_event(16'd10);
      end
      // doorbells of a flow stream on while it is evicted, fetched and installed
      for (int n = 0; n < 300; n++) begin
        send_doorbell(16'd10, 32'(1000 * round + n));
      end
      hold_reads = (round % 2) == 1;
      repeat (30) @(posedge clk);
      hold_reads = 1'b0;
      while (ev_queue.size() != 0 || db_queue.size() != 0) @(posedge clk);
      if (round == 3) begin
        create(16'd4105, 8'd1);
        create(16'd4106, 8'd1);
      end
    end
    out_pct = 90;
    src_pct = 85;
    settle();
    check_flows("races");
  endtask

  // A flow evicted with work whose rows return late is fetched or destroyed at once.
  task automatic case_late_rows();
    create(16'd20, 8'd1);
    settle();
    evict_lat_max = 300;
    grant_stop = 1'b1;
    send_doorbell(16'd20, 32'd5000);
    repeat (50) @(posedge clk);
    create(16'd4116, 8'd1);  // evicts 20 with backlog
    send_event(16'd20);
    repeat (20) @(posedge clk);
    grant_stop = 1'b0;
    settle();
    check_flows("late rows, fetch");
    grant_stop = 1'b1;
    send_doorbell(16'd20, 32'd6000);
    repeat (50) @(posedge clk);
    send_event(16'd4116);  // evicts 20 with backlog
    repeat (30) @(posedge clk);
    destroy(16'd20);
    grant_stop = 1'b0;
    settle();
    check_flows("late rows, destroy");
    evict_lat_max = 8;
    destroy(16'd4116);
  endtask

  // The grant lane can hold an evict behind a stalled grant port. The install of the slot's
  // next flow waits until the lanes have returned the whole evicted record, however soon the
  // read data arrives.
  task automatic case_slow_lanes();
    localparam int unsigned Stall = 1500;
    logic [15:0] slow_a;
    logic [15:0] slow_b;
    slow_a = 16'd40;
    slow_b = 16'd4136;  // slot 40
    create(slow_a, 8'd1);
    send_event(slow_a);
    settle();
    create(slow_b, 8'd2);  // evicts A
    send_event(slow_b);
    settle();
    evict_lat_min = Stall;
    evict_lat_max = Stall;
    send_event(slow_a);  // misses and evicts B
    settle();
    check(install_at[slow_a] >= evicted_at[slow_b] + Stall, $sformatf(
          "slow lanes: install of flow %0d %0d cycles after the evict of flow %0d, its record took %0d",
          slow_a, install_at[slow_a] - evicted_at[slow_b], slow_b, Stall));
    $display("slow lanes: install %0d cycles after the evict, record returned after %0d",
             install_at[slow_a] - evicted_at[slow_b], Stall);
    evict_lat_min = 1;
    evict_lat_max = 8;
    send_event(slow_b);
    settle();
    check_flows("slow lanes");
  endtask

  // Resident flows take one event and one doorbell per cycle.
  task automatic case_hits();
    int unsigned start;
    int unsigned ev_before;
    int unsigned db_before;
    localparam int unsigned Beats = 4000;
    for (int i = 0; i < 64; i++) create(16'(1000 + i), 8'd1);
    src_pct = 100;
    out_pct = 100;
    @(negedge clk);
    for (int n = 0; n < Beats; n++) begin
      send_event(16'(1000 + n % 64));
      send_doorbell(16'(1000 + n % 64), 32'(n));
    end
    ev_before = ev_taken;
    db_before = db_taken;
    ev_latency_max = 0;
    start = cycle;
    while (ev_queue.size() != 0 || db_queue.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    $display("hits: %0d events and %0d doorbells in %0d cycles, events leave %0d cycles after their beat",
             ev_taken - ev_before, db_taken - db_before, cycle - start - 4, ev_latency_max);
    check(ev_latency_max == 1, $sformatf("hits: events left %0d cycles after their beat", ev_latency_max));
    check(cycle - start - 4 <= Beats + 4, $sformatf("hits: %0d beats took %0d cycles", Beats, cycle - start - 4));
    src_pct = 85;
    out_pct = 90;
    settle();
    check_flows("hits");
    for (int i = 0; i < 64; i++) destroy(16'(1000 + i));
  endtask

  // A late doorbell of an older generation for a flow in host memory with a held count: the
  // held count of the flow's own generation must be applied at the install.
  localparam logic [15:0] Late = 16'd4406;  // slot 310
  localparam logic [15:0] Other = 16'd310;

  // MISS TURN
  // Modifies of an on-chip flow are offered back to back, with no idle cycle between them,
  // while an event of another flow of the same slot misses. At most one of them may complete
  // between the miss's beat and its install.
  localparam logic [15:0] TurnWaiting = 16'd4437;  // slot 341, in host memory
  localparam logic [15:0] TurnBusy = 16'd341;
  localparam int unsigned TurnCommands = 200;

  task automatic case_turn();
    int unsigned completed = 0;
    int unsigned during_miss = 0;
    bit miss_seen = 1'b0;
    create(TurnWaiting, 8'd31);
    create(TurnBusy, 8'd32);  // evicts the waiting flow, which has no work
    settle();
    check(!on_chip(TurnWaiting) && on_chip(TurnBusy), "turn: flows placed");

    fork
      begin
        @(negedge clk);
        cmd_valid = 1'b1;
        cmd.op = CmdModify;
        cmd.flow = TurnBusy;
        cmd.gen = gen_of[TurnBusy];
        while (completed < TurnCommands) begin
          @(posedge clk);
          if (install_valid && install_ready && install.last && install.flow == TurnBusy) begin
            cmd_offchip++;
          end
          if (cmd_valid && cmd_ready) begin
            check(cmd_verdict == SpillCmdGo && on_chip(TurnBusy), $sformatf(
                  "turn: modify %0d of flow %0d verdict %0d, on chip %0d", completed, TurnBusy,
                  cmd_verdict, on_chip(TurnBusy)));
            completed++;
          end
          if (cmd_cpl && miss_at.exists(TurnWaiting)) during_miss++;
        end
        @(negedge clk);
        cmd_valid = 1'b0;
      end
      begin
        while (completed < 4) @(posedge clk);
        send_event(TurnWaiting);
        while (!miss_seen) begin
          @(posedge clk);
          miss_seen = on_chip(TurnWaiting);
        end
      end
    join
    settle();
    $display("turn: %0d of %0d back to back modifies of slot %0d completed during the miss",
             during_miss, TurnCommands, TurnBusy);
    check(during_miss <= 1, $sformatf(
          "turn: %0d modifies of the miss's slot completed while it waited, at most 1 allowed",
          during_miss));
    check(completed == TurnCommands, "turn: every modify completed");
    case_turn_both();
  endtask

  // Both stream heads wait on the slot when a modify completes, an event of one flow in host
  // memory and a doorbell of another. Both take the turn, so the next modify is held until the
  // second has its entry. Each miss sees at most one modify of its slot complete, the held
  // modify completes within T_cmd + 2 T_turn of being offered, the first beat to take its entry
  // is installed within the miss bound and the second within one T_turn more.
  localparam logic [15:0] TurnOther = 16'd8533;  // slot 341, in host memory
  localparam int unsigned TurnCycles = 11360;
  localparam int unsigned HeldCommandCycles = CommandCycles + 2 * TurnCycles;
  localparam int unsigned SecondMissCycles = MissCycles + TurnCycles;

  bit          turn_watch = 1'b0;
  bit          both_turns_seen = 1'b0;
  int unsigned turn_beat_at[logic [15:0]];
  int unsigned turn_install_at[logic [15:0]];
  logic [15:0] turn_installs[$];

  always @(posedge clk) begin
    if (rst_n && turn_watch) begin
      if (u_dut.ev_turn_q && u_dut.db_turn_q) both_turns_seen = 1'b1;
      if (ev_valid && ev_ready && ev.desc.flow == TurnWaiting && !turn_beat_at.exists(TurnWaiting)) begin
        turn_beat_at[TurnWaiting] = cycle;
      end
      if (db_valid && db_ready && db.flow == TurnOther && !turn_beat_at.exists(TurnOther)) begin
        turn_beat_at[TurnOther] = cycle;
      end
      if (install_valid && install_ready && install.last &&
          (install.flow == TurnWaiting || install.flow == TurnOther) &&
          !turn_install_at.exists(install.flow)) begin
        turn_install_at[install.flow] = cycle;
        turn_installs.push_back(install.flow);
      end
    end
  end

  task automatic case_turn_both();
    int unsigned completed = 0;
    int unsigned during_event = 0;
    int unsigned during_doorbell = 0;
    int unsigned offered_at = 0;
    int unsigned held_worst = 0;
    bit both_installed = 1'b0;
    create(TurnOther, 8'd33);  // evicts the busy flow
    send_event(TurnBusy);  // fetches it back and evicts the other flow
    settle();
    check(!on_chip(TurnWaiting) && !on_chip(TurnOther) && on_chip(TurnBusy), "turn, both heads: flows placed");
    turn_watch = 1'b1;

    fork
      begin
        @(negedge clk);
        cmd_valid = 1'b1;
        cmd.op = CmdModify;
        cmd.flow = TurnBusy;
        cmd.gen = gen_of[TurnBusy];
        offered_at = cycle;
        while (completed < TurnCommands) begin
          @(posedge clk);
          if (install_valid && install_ready && install.last && install.flow == TurnBusy) begin
            cmd_offchip++;
          end
          if (cmd_valid && cmd_ready) begin
            check(cmd_verdict == SpillCmdGo && on_chip(TurnBusy), $sformatf(
                  "turn, both heads: modify %0d of flow %0d verdict %0d, on chip %0d", completed,
                  TurnBusy, cmd_verdict, on_chip(TurnBusy)));
            if (cycle - offered_at > held_worst) held_worst = cycle - offered_at;
            check(cycle - offered_at <= HeldCommandCycles, $sformatf(
                  "turn, both heads: modify %0d completed %0d cycles after it was offered, bound %0d",
                  completed, cycle - offered_at, HeldCommandCycles));
            completed++;
            offered_at = cycle + 1;
          end
          if (cmd_cpl && miss_at.exists(TurnWaiting)) during_event++;
          if (cmd_cpl && miss_at.exists(TurnOther)) during_doorbell++;
        end
        @(negedge clk);
        cmd_valid = 1'b0;
      end
      begin
        while (completed < 4) @(posedge clk);
        send_event(TurnWaiting);
        send_doorbell(TurnOther, 32'd4096);
        while (!both_installed) begin
          @(posedge clk);
          both_installed = turn_install_at.exists(TurnWaiting) && turn_install_at.exists(TurnOther);
        end
      end
    join
    turn_watch = 1'b0;
    settle();

    $display("turn, both heads: %0d and %0d of %0d modifies completed during the event's and the doorbell's miss, held modify worst %0d cycles (bound %0d)",
             during_event, during_doorbell, TurnCommands, held_worst, HeldCommandCycles);
    check(both_turns_seen, "turn, both heads: the two heads never held the turn together");
    check(during_event <= 1 && during_doorbell <= 1, $sformatf(
          "turn, both heads: %0d and %0d modifies of the slot completed during the misses, at most 1 each",
          during_event, during_doorbell));
    check(completed == TurnCommands, "turn, both heads: every modify completed");
    if (turn_installs.size() == 2) begin
      logic [15:0] first;
      logic [15:0] second;
      first = turn_installs[0];
      second = turn_installs[1];
      $display("turn, both heads: flow %0d installed %0d cycles after its beat (bound %0d), flow %0d %0d cycles (bound %0d)",
               first, turn_install_at[first] - turn_beat_at[first], MissCycles, second,
               turn_install_at[second] - turn_beat_at[second], SecondMissCycles);
      check(turn_install_at[first] - turn_beat_at[first] <= MissCycles,
            $sformatf("turn, both heads: first miss installed after %0d cycles", turn_install_at[first] - turn_beat_at[first]));
      check(turn_install_at[second] - turn_beat_at[second] <= SecondMissCycles,
            $sformatf("turn, both heads: second miss installed after %0d cycles", turn_install_at[second] - turn_beat_at[second]));
    end else begin
      check(1'b0, $sformatf("turn, both heads: %0d of the two misses installed", turn_installs.size()));
    end
    check_flows("turn, both heads");
  endtask

  // EVICT ORDER
  // One doorbell of the occupant is offered at every offset around the beat of a miss on its
  // slot, so that its lookup falls in each cycle around the evict job's residency read. It is
  // the flow's last doorbell, so its count must reach the evicted record or the flow after its
  // fetch-back.
  localparam logic [15:0] OrderFirst = 16'd350;
  localparam logic [15:0] OrderSecond = 16'd4446;  // slot 350
  localparam int OrderEarliest = -6;
  localparam int OrderLatest = 40;

  int unsigned order_found_at_read = 0;  // occupant's doorbell found on chip at the read
  int unsigned order_held = 0;  // and held by the drain until its evict
  bit          order_watch = 1'b0;
  bit          order_pending = 1'b0;

  always @(posedge clk) begin
    if (rst_n && order_watch) begin
      if (u_dut.u_db.dbb_valid_q && u_dut.u_db.dbb_pass && !u_dut.u_db.dbb_not_live &&
          u_dut.u_ctl.ctl_q == u_dut.u_ctl.CtlRead && u_dut.u_ctl.job_q == u_dut.u_ctl.JobEvict &&
          !u_dut.u_ctl.job_cmd_q && u_dut.u_db.dbb_item_q.flow[11:0] == OrderFirst[11:0]) begin
        order_found_at_read++;
      end
      if (u_dut.u_db.dbb_valid_q && u_dut.u_db.dbb_pass && u_dut.hold_streams &&
          u_dut.u_db.dbb_item_q.flow == u_dut.u_ctl.occupant) begin
        order_pending = 1'b1;
      end
      if (order_pending && evict_valid && evict_ready) begin
        order_held++;
        order_pending = 1'b0;
      end
    end
  end

  function automatic logic [31:0] flow_count(logic [15:0] flow);
    spill_head_t head;
    if (on_chip(flow)) return occ_count[flow[11:0]];
    head = memory[record_addr(flow)][127:0];
    return head.count;
  endfunction

  // COMMAND HOLD
  // A modify of an on-chip flow is answered and then completes in the lanes 500 cycles later.
  // An event and then a doorbell of another flow of the slot, in host memory, arrive just
  // after the answer. Neither may take a fetch entry on the slot, which evicts the modified
  // flow, before the modify's completion.
  localparam logic [15:0] HoldBusy = 16'd600;
  localparam logic [15:0] HoldWaiting = 16'd4696;  // slot 600, in host memory
  localparam int unsigned HoldCplCycles = 500;

  int unsigned hold_cpl_at = 0;
  int unsigned hold_evict_at = 0;
  bit          hold_watch = 1'b0;

  always @(posedge clk) begin
    if (rst_n && hold_watch) begin
      if (cmd_cpl && hold_cpl_at == 0) hold_cpl_at = cycle;
      if (evict_valid && evict_ready && evict.flow == HoldBusy && hold_evict_at == 0) begin
        hold_evict_at = cycle;
      end
    end
  end

  task automatic case_hold_one(bit doorbell);
    spill_cmd_e verdict;
    string      kind;
    kind = doorbell ? "doorbell" : "event";
    if (!on_chip(HoldBusy)) begin
      send_event(HoldBusy);  // fetches it back and evicts the waiting flow
      settle();
    end
    check(!on_chip(HoldWaiting) && on_chip(HoldBusy), $sformatf("hold, %s: flows placed", kind));
    while (completions != answers) @(posedge clk);
    repeat (2) @(posedge clk);  // the last completion's pulse
    cpl_lat_min = HoldCplCycles;
    cpl_lat_max = HoldCplCycles;
    hold_cpl_at = 0;
    hold_evict_at = 0;
    hold_watch = 1'b1;
    command(CmdModify, HoldBusy, gen_of[HoldBusy], verdict, 1'b0);
    check(verdict == SpillCmdGo, $sformatf("hold, %s: modify of flow %0d verdict %0d", kind, HoldBusy,
                                          verdict));
    check(hold_cpl_at == 0, $sformatf("hold, %s: modify completed before the miss was sent", kind));
    if (doorbell) begin
      send_doorbell(HoldWaiting, 32'd4096);
    end else begin
      send_event(HoldWaiting);
    end
    while (hold_evict_at == 0) @(posedge clk);
    hold_watch = 1'b0;
    cpl_lat_min = 1;
    cpl_lat_max = 40;
    $display("hold, %s: modify completed at %0d, flow %0d evicted at %0d", kind, hold_cpl_at,
             HoldBusy, hold_evict_at);
    check(hold_cpl_at != 0 && hold_evict_at > hold_cpl_at, $sformatf(
          "hold, %s: flow %0d evicted at %0d for a miss on its slot before its modify completed (%0d)",
          kind, HoldBusy, hold_evict_at, hold_cpl_at));
    settle();
  endtask

  task automatic case_hold();
    create(HoldWaiting, 8'd41);
    create(HoldBusy, 8'd42);  // evicts the waiting flow, which has no work
    settle();
    case_hold_one(1'b0);
    case_hold_one(1'b1);
    check_flows("hold");
  endtask

  task automatic case_evict_order();
    logic [15:0] occupant;
    logic [15:0] missing;
    logic [31:0] count = 32'd0;
    int unsigned lost = 0;
    logic [31:0] status;
    create(OrderSecond, 8'd5);
    create(OrderFirst, 8'd6);  // evicts the second flow
    settle();
    src_pct = 100;
    order_watch = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      out_pct = (pass == 0) ? 100 : 60;
      for (int offset = OrderEarliest; offset <= OrderLatest; offset++) begin
        occupant = on_chip(OrderFirst) ? OrderFirst : OrderSecond;
        missing = (occupant == OrderFirst) ? OrderSecond : OrderFirst;
        count += 32'd4096;
        @(negedge clk);
        if (offset < 0) begin
          send_doorbell(occupant, count);
          repeat (-offset) @(negedge clk);
          send_event(missing);
        end else begin
          send_event(missing);
          repeat (offset) @(negedge clk);
          send_doorbell(occupant, count);
        end
        // A doorbell waiting in the lookup stage for the slot's fetch entry is not in
        // SPILL_STATUS and may take its own entry just after the settle, so the settle is
        // repeated until the stage and the status stay empty.
        do begin
          settle();
          repeat (200) @(posedge clk);
          read_reg(AStatus, status);
        end while (status != 0 || u_dut.u_db.dbb_valid_q || u_dut.u_ev.evb_valid_q);
        if (flow_count(occupant) != count) lost++;
        check(flow_count(occupant) == count, $sformatf(
              "evict order: doorbell %0d of flow %0d at offset %0d (out %0d%%) not kept, flow holds %0d",
              count, occupant, offset, out_pct, flow_count(occupant)));
      end
    end
    order_watch = 1'b0;
    src_pct = 85;
    out_pct = 90;
    $display("evict order: %0d offsets, %0d doorbells found on chip at the evict's residency read, %0d held until the evict, %0d lost",
             2 * (OrderLatest - OrderEarliest + 1), order_found_at_read, order_held, lost);
    check(order_found_at_read != 0, "evict order: no doorbell found on chip at the evict's residency read");
    check(order_held != 0, "evict order: no doorbell of the occupant held across its evict");
    check_flows("evict order");
    destroy(OrderFirst);
    destroy(OrderSecond);
    settle();
  endtask

  task automatic case_held_gen();
    create(Late, 8'd2);
    destroy(Late);
    create(Late, 8'd3);
    create(Other, 8'd1);  // evicts Late
    settle();
    hold_reads = 1'b1;
    send_doorbell(Late, 32'd8192);
    send_doorbell(Late, 32'd12288, 2);
    repeat (300) @(posedge clk);
    hold_reads = 1'b0;
    settle();
    check(on_chip(Late) && occ_count[Late[11:0]] == 32'd8192,
          $sformatf("held generation: flow %0d on chip %0d with count %0d, expected 8192", Late,
                    on_chip(Late), occ_count[Late[11:0]]));
    check_flows("held generation");
    destroy(Late);
    settle();
  endtask

  // A late doorbell of another generation for a flow in host memory whose read is held. It goes
  // into the entry's second pair, so a doorbell of an on-chip flow behind it passes before the
  // install, and it is rejected by generation once the flow is back. A doorbell of a third
  // generation then waits in the lookup until the install, and is rejected as well.
  localparam logic [15:0] LateTwo = 16'd4476;  // slot 380
  localparam logic [15:0] OtherTwo = 16'd380;
  localparam logic [15:0] Bystander = 16'd381;

  task automatic case_other_gen();
    int unsigned waited;
    create(LateTwo, 8'd2);
    destroy(LateTwo);
    create(LateTwo, 8'd3);
    create(OtherTwo, 8'd1);  // evicts LateTwo
    create(Bystander, 8'd1);
    settle();
    hold_reads = 1'b1;
    send_doorbell(LateTwo, 32'd8192);
    send_doorbell(LateTwo, 32'd12288, 2);
    send_doorbell(LateTwo, 32'd16384, 2);
    send_doorbell(Bystander, 32'd4096);
    waited = 0;
    while (occ_count[Bystander[11:0]] != 32'd4096 && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    check(occ_count[Bystander[11:0]] == 32'd4096,
          $sformatf("doorbell of on-chip flow %0d behind a late doorbell of another generation not passed within 300 cycles (install held)",
                    Bystander));
    check(!on_chip(LateTwo), "second pair: flow still in host memory while its read is held");

    // a third generation waits for the install
    send_doorbell(LateTwo, 32'd20480, 1);
    send_doorbell(Bystander, 32'd8192);
    repeat (300) @(posedge clk);
    check(occ_count[Bystander[11:0]] == 32'd4096,
          $sformatf("doorbell of flow %0d passed a doorbell of a third generation before the install",
                    Bystander));
    hold_reads = 1'b0;
    settle();
    check(on_chip(LateTwo) && occ_count[LateTwo[11:0]] == 32'd8192,
          $sformatf("second pair: flow %0d on chip %0d with count %0d, expected 8192", LateTwo,
                    on_chip(LateTwo), occ_count[LateTwo[11:0]]));
    check(occ_count[Bystander[11:0]] == 32'd8192,
          $sformatf("doorbell of flow %0d after the install: count %0d, expected 8192", Bystander,
                    occ_count[Bystander[11:0]]));
    check_flows("second pair");
    destroy(LateTwo);
    destroy(OtherTwo);
    destroy(Bystander);
    settle();
  endtask

  // A late first count and a live second count for a flow in host memory whose read is held.
  // The fetch evicts the slot's occupant, whose own doorbell then waits at the head of s_db for
  // the slot's entry, and no event is parked. The doorbell output is held off with two doorbells
  // of another flow in it, so the second count cannot leave when the install ends. The entry
  // must stay until it has left, so that the evict the waiting doorbell starts writes 8,192
  // into the record.
  localparam logic [15:0] SecondLive = 16'd4488;  // slot 392
  localparam logic [15:0] SecondTaker = 16'd8584;  // slot 392
  localparam logic [15:0] SecondFiller = 16'd393;

  function automatic int spill_entry_of(logic [15:0] flow);
    for (int e = 0; e < FetchEntries; e++) begin
      if (u_dut.fe_valid[e] && u_dut.fe_flow[e] == flow) return e;
    end
    return -1;
  endfunction

  task automatic case_second_evict();
    int unsigned waited;
    int entry;
    bit waiting;
    create(SecondLive, 8'd2);
    destroy(SecondLive);
    create(SecondLive, 8'd3);
    create(SecondFiller, 8'd1);
    send_doorbell(SecondLive, 32'd4096);
    settle();
    create(SecondTaker, 8'd1);  // evicts SecondLive
    settle();
    hold_reads = 1'b1;
    send_doorbell(SecondLive, 32'd12288, 2);
    send_doorbell(SecondLive, 32'd8192);
    waited = 0;
    while (on_chip(SecondTaker) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(!on_chip(SecondTaker), "second count: occupant evicted by the held fetch");

    // fill the doorbell output, then the waiting doorbell
    db_out_stop = 1'b1;
    send_doorbell(SecondFiller, 32'd4096);
    send_doorbell(SecondFiller, 32'd8192);
    send_doorbell(SecondTaker, 32'd4096);
    repeat (200) @(posedge clk);
    waiting = u_dut.u_db.dbb_valid_q && u_dut.u_db.dbb_stall &&
              u_dut.u_db.dbb_item_q.flow == SecondTaker;
    check(waiting, $sformatf("second count: doorbell of flow %0d not waiting in the lookup before the install",
                             SecondTaker));
    check(db_out_valid && u_dut.db_out_count == 2, "second count: doorbell output full before the install");

    // install with the output full
    hold_reads = 1'b0;
    entry = spill_entry_of(SecondLive);
    waited = 0;
    while (entry >= 0 && u_dut.fe_phase[entry] != FeReplay && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (300) @(posedge clk);
    entry = spill_entry_of(SecondLive);
    check(entry >= 0 && u_dut.fe_other_held[entry],
          "second count: entry freed with its second count not passed on");
    db_out_stop = 1'b0;
    settle();
    check(flow_count(SecondLive) == 32'd8192,
          $sformatf("second count: flow %0d holds count %0d, expected 8192", SecondLive,
                    flow_count(SecondLive)));
    check(flow_count(SecondTaker) == 32'd4096,
          $sformatf("second count: flow %0d holds count %0d, expected 4096", SecondTaker,
                    flow_count(SecondTaker)));
    check_flows("second count before an evict");
    destroy(SecondLive);
    destroy(SecondTaker);
    destroy(SecondFiller);
    settle();
  endtask

  // An install whose residency mark is made in the first cycle of a period, beside a recorded
  // flow of the same slot. The mark is kept over the bank's clear in that cycle and lasts 2R
  // cycles, so the recorded flow is not fetched back until the first cycle of the period after
  // next has passed.
  int unsigned mark_cycle = 0;
  int unsigned mark_count = 0;
  bit          mark_seen = 1'b0;
  logic [11:0] mark_slot = '0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_scan.res_valid_i && u_dut.u_scan.res_set_i &&
        u_dut.u_scan.res_slot_i == mark_slot && !mark_seen) begin
      mark_seen = 1'b1;
      mark_cycle = cycle;
      mark_count = int'(u_dut.u_scan.period_count_q);
    end
  end

  // A fetch of 'fetched' whose read is held and released so that its install's mark falls
  // 'offset' cycles after the release, at period count 'target'.
  task automatic fetch_at_phase(logic [15:0] fetched, int unsigned offset, int unsigned target);
    hold_reads = 1'b1;
    mark_slot = fetched[11:0];
    mark_seen = 1'b0;
    send_event(fetched);
    while (reads.size() == 0) @(posedge clk);
    repeat (200) @(posedge clk);
    @(negedge clk);
    while ((int'(u_dut.u_scan.period_count_q) + offset) % ResidencyCycles != target) @(negedge clk);
    hold_reads = 1'b0;
  endtask

  localparam logic [15:0] Held = 16'd302;  // in host memory with backlog
  localparam logic [15:0] Fresh = 16'd4398;  // installed at the period edge

  task automatic case_residency_edge();
    int unsigned release_at;
    int unsigned offset;
    int unsigned evict_seen_at;
    bit young_end;
    bit young_after;
    host_pct = 100;
    out_pct = 100;
    create(Fresh, 8'd1);
    create(Held, 8'd1);  // evicts Fresh
    settle();

    // calibrate: release at any count and measure the release to the mark
    fetch_at_phase(Fresh, 0, 100);
    release_at = cycle;
    while (!mark_seen) @(posedge clk);
    offset = mark_cycle - release_at;
    settle();
    send_event(Held);  // evicts Fresh, no work
    settle();

    // Held gets backlog, then the fetch of Fresh evicts it and records it
    grant_stop = 1'b1;
    send_doorbell(Held, 32'd65536);
    repeat (200) @(posedge clk);
    fetch_at_phase(Fresh, offset, 0);
    while (!mark_seen) @(posedge clk);
    check(mark_count == 0, $sformatf("residency edge: mark made at period count %0d, expected 0 (offset %0d)",
                                     mark_count, offset));
    evict_seen_at = 0;
    fork
      begin
        // the slot's mark is seen through cycle mark + 2R and cleared after it
        while (cycle < mark_cycle + 2 * ResidencyCycles) @(posedge clk);
        young_end = u_dut.u_scan.young_q[0][Fresh[11:8]][Fresh[7:0]] ||
                    u_dut.u_scan.young_q[1][Fresh[11:8]][Fresh[7:0]];
        @(posedge clk);
        young_after = u_dut.u_scan.young_q[0][Fresh[11:8]][Fresh[7:0]] ||
                      u_dut.u_scan.young_q[1][Fresh[11:8]][Fresh[7:0]];
      end
      begin
        while (!on_chip(Fresh) && cycle < mark_cycle + 1000) @(posedge clk);
        while (on_chip(Fresh) && cycle < mark_cycle + 4 * ResidencyCycles) @(posedge clk);
        evict_seen_at = cycle;
      end
    join
    check(young_end, "residency edge: mark gone before the end of its second period");
    check(!young_after, "residency edge: mark still set after the first cycle of the period after next");
    check(!on_chip(Fresh), "residency edge: recorded flow never fetched back");
    check(evict_seen_at > mark_cycle + 2 * ResidencyCycles,
          $sformatf("residency edge: installed flow evicted %0d cycles after its mark, residency %0d",
                    evict_seen_at - mark_cycle, 2 * ResidencyCycles));
    $display("residency edge: mark at period count %0d, evicted by the fetch-back %0d cycles after it",
             mark_count, evict_seen_at - mark_cycle);
    grant_stop = 1'b0;
    host_pct = 80;
    out_pct = 90;
    settle();
    check_flows("residency edge");
    destroy(Held);
    destroy(Fresh);
    settle();
  endtask

  // Scanner pass over m recorded flows with nothing competing, the lanes' part inside JobCycles
  function automatic int unsigned scan_pass(int unsigned m);
    return (2 * JobCycles + 8) * m + 2 * ReadCycles + 2 * JobCycles + RingCycles + 512;
  endfunction

  // Backlogged flows of one slot with the lane granting nothing, so each keeps its work and only
  // the fetch-back scanner swaps them. Each flow must be on chip for at least the minimum over
  // the run with the lanes' part inside J, floor((T - D) / C) residencies of D = R + 1 - J
  // cycles, where C = n (2R + P(n - 1)) bounds the time between two installs of one flow.
  task automatic case_residency(logic [11:0] slot, int unsigned n, int unsigned run);
    logic [15:0] ids[$];
    real bound_share, share_min;
    int unsigned rotation, least, held_min;
    for (int k = 0; k < n; k++) ids.push_back(16'(slot) + 16'(4096 * k));
    foreach (ids[i]) create(ids[i], 8'(i + 1));
    settle();
    grant_stop = 1'b1;
    foreach (ids[i]) send_doorbell(ids[i], 32'd65536);
    repeat (20000) @(posedge clk);
    watched.delete();
    on_chip_cycles.delete();
    foreach (ids[i]) begin
      watched[ids[i]] = 1'b1;
      on_chip_cycles[ids[i]] = 0;
    end
    swaps = 0;
    swap_gap_min = '1;
    install_order.delete();
    watch_from = cycle;
    residency_watch = 1'b1;
    repeat (run) @(posedge clk);
    residency_watch = 1'b0;
    foreach (ids[i]) begin
      if (on_chip(ids[i])) begin
        on_chip_cycles[ids[i]] += cycle - ((install_at[ids[i]] > watch_from) ? install_at[ids[i]] : watch_from);
      end
    end
    rotation = n * (2 * ResidencyCycles + scan_pass(n - 1));
    held_min = ResidencyCycles + 1 - JobCycles;
    least = ((run - held_min) / rotation) * held_min;
    bound_share = real'(held_min) / real'(rotation);
    share_min = 1.0;
    foreach (ids[i]) begin
      real share;
      share = real'(on_chip_cycles[ids[i]]) / real'(run);
      if (share < share_min) share_min = share;
      check(on_chip_cycles[ids[i]] >= least,
            $sformatf("residency: flow %0d of %0d on chip %0d of %0d cycles, minimum %0d", ids[i], n,
                      on_chip_cycles[ids[i]], run, least));
    end
    check(least > 0, $sformatf("residency: run of %0d cycles too short for %0d flows", run, n));

    // flows of one slot are taken in cyclic ID order
    for (int i = 1; i < install_order.size(); i++) begin
      int unsigned earlier, later;
      earlier = install_order[i-1] / 4096;
      later = install_order[i] / 4096;
      check(later == (earlier + 1) % n, $sformatf("residency: flow %0d installed after flow %0d, not the next in ID order",
                                                 install_order[i], install_order[i-1]));
    end
    check(install_order.size() >= n, $sformatf("residency: %0d installs of %0d flows", install_order.size(), n));
    check(swaps >= n, $sformatf("residency: %0d swaps of %0d flows", swaps, n));
    $display("residency: %0d flows on slot %0d, %0d cycles: %0d swaps, shortest install to evict %0d cycles, smallest share on chip %0.2f%% (minimum over the run %0.2f%%, long-run %0.2f%%)",
             n, slot, run, swaps, swap_gap_min, 100.0 * share_min, 100.0 * real'(least) / real'(run),
             100.0 * bound_share);
    grant_stop = 1'b0;
    settle();
    check_flows("residency");
    foreach (ids[i]) destroy(ids[i]);
    settle();
  endtask

  // Random traffic on flows that share slots, with host errors and back-pressure, and modify
  // commands with the right or a wrong generation among it.
  task automatic case_random(int unsigned beats, int unsigned flows);
    logic [15:0] pool[$];
    int unsigned modifies;
    bit commands_done;
    for (int i = 0; i < flows; i++) begin
      logic [15:0] flow;
      flow = 16'((i % 48) + 4096 * (i / 48));
      pool.push_back(flow);
      create(flow, 8'(i));
    end
    modifies = 0;
    commands_done = 1'b0;
    fork
      begin
        repeat (200) @(posedge clk);
        cmd_concurrent = 1'b1;
        while (ev_queue.size() != 0 || db_queue.size() != 0) begin
          logic [15:0] flow;
          flow = pool[$urandom_range(pool.size() - 1)];
          modify(flow, ($urandom_range(3) == 0) ? int'(gen_of[flow] ^ 8'd1) : -1);
          modifies++;
          repeat ($urandom_range(20, 200)) @(posedge clk);
        end
        cmd_concurrent = 1'b0;
        commands_done = 1'b1;
      end
    join_none
    for (int n = 0; n < beats; n++) begin
      logic [15:0] flow;
      flow = pool[$urandom_range(pool.size() - 1)];
      if ($urandom_range(3) == 0) begin
        send_doorbell(flow, db_any[flow] ? db_latest[flow] + 32'($urandom_range(0, 4096)) - 32'd512
                                         : 32'($urandom_range(1, 4096)));
      end else begin
        send_event(flow);
      end
      if ($urandom_range(15) == 0) begin
        while (ev_queue.size() > 32) @(posedge clk);
      end
    end
    wait (commands_done);
    settle(400_000);
    $display("random: %0d modify commands, longest wait %0d cycles, bound %0d", modifies, cmd_wait_max,
             CommandCycles);
    check(modifies > 0, "random: no modify command issued");
    check(cmd_wait_max <= CommandCycles, $sformatf("random: a modify waited %0d cycles", cmd_wait_max));
    check_misses("random");
    check_flows("random");
    check_counters("random");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "cases";
    trace = $test$plusargs("trace");
    for (int f = 0; f < Ids; f++) begin
      life[f] = 0;
      next_seq[f] = '0;
      gen_of[f] = '0;
      writebacks[f] = 0;
    end
    reset_all();
    wait_init();
    setup_base();

    if (test == "cases") begin
      case_hits();
      case_races();
      case_late_rows();
      case_s1();
      case_s2();
      case_s3_s4();
      case_s5();
      case_s6();
      case_s7();
      case_s8();
      case_s9();
      case_s10();
      case_s13();
      case_commands();
      case_s11_s12();
      case_fetch_retry();
      case_held_gen();
      case_other_gen();
      case_second_evict();
      case_turn();
      case_hold();
      case_evict_order();
      case_slow_lanes();
      case_residency_edge();
      check_misses("cases");
      case_residency(12'd300, 2, 200_000);
      case_residency(12'd302, 3, 300_000);
      case_residency(12'd301, 8, 400_000);
      check_misses("residency");
    end else begin
      read_err_pct = 2;
      write_err_pct = 2;
      set_retry(2);
      case_random(20_000, 200);
    end
    check_counters("end");
    $display("counters 40 to 47: %0d %0d %0d %0d %0d %0d %0d %0d", cnt[40], cnt[41], cnt[42], cnt[43],
             cnt[44], cnt[45], cnt[46], cnt[47]);
    $display("beat numbers checked on %0d items leaving the unit", order_checks);
    $display("installs checked against evicted records in the lanes: %0d", settled_checks);
    check(settled_checks > 20, "installs checked against evicted records in the lanes");
    check(order_checks > 1000, "beat numbers checked");
    report();
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    watchdog_expired("tb_atr_spill", Watchdog);
  end

endmodule
