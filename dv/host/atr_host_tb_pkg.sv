// Host memory slave of every test area, and the ring consumer of the host tests.
package atr_host_tb_pkg;

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;
  import atr_top_tb_pkg::*;

  localparam int unsigned RecordBytes = 32;

  // HOST MEMORY SLAVE
  typedef struct {
    longint unsigned base;
    longint unsigned size;
  } region_t;

  typedef struct {
    bit [3:0]        id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     seen;
    longint unsigned aw_cycle;
  } burst_t;

  typedef struct {
    bit [3:0]        id;
    bit [1:0]        resp;
    longint unsigned addr;
    longint unsigned due;
    bit              index;  // the producer index write
    longint unsigned aw_cycle;
  } response_t;

  typedef struct {
    longint unsigned addr;
    bit [1:0]        resp;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
  } done_t;

  typedef struct packed {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } write_beat_t;

  typedef struct packed {
    bit [3:0]  id;
    bit [63:0] addr;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
  } address_t;

  typedef struct {
    bit [3:0]        id;
    longint unsigned addr;
    int unsigned     flow;
    int unsigned     sent;
    bit [1:0]        resp;
    longint unsigned due;
    longint unsigned ar_cycle;
    longint unsigned stalled;  // cycles the master or the test held the read channel
  } read_burst_t;

  // A write-back in flight: its data is committed to memory only on an OKAY response, so a
  // read after a failed write-back returns the record as it was before.
  typedef struct {
    int unsigned     flow;
    bit [RecordBeats-1:0][255:0] data;
    bit              retry;
    longint unsigned aw_cycle;
  } write_back_t;

  // Slave behaviours chosen by +HOST=<name>. Each keeps to AXI4 and to the latencies the
  // specification allows.
  typedef enum {
    HostPlain,  // random readies and latencies
    HostAwAfterW,  // awready only once the burst's wvalid is seen, wready only for an address
    HostWFirst,  // wready while no awvalid is pending, data held until its address arrives
    HostFast,  // every ready high, every answer in the next cycle
    HostSlow,  // every answer at the longest latency, 448 cycles
    HostReorder  // answers of different IDs returned youngest first
  } host_mode_e;

  localparam int unsigned SlowCycles = 448;  // longest read answer of "Fetch-back"
  localparam int unsigned ReorderHoldCycles = 256;  // longest wait for another ID to overtake
  localparam int unsigned StuckCycles = 1000;  // awvalid without the burst's data
  localparam int unsigned WriteAheadBeats = 64;  // data the slave buffers ahead of addresses

  // The ring and its index are write regions of their own, and the spill records a region
  // with a read channel. With silent set the slave takes every request at once and counts it
  // as an error, for tests whose engine must not touch host memory.
  class atr_host_memory;
    virtual atr_top_if vif;
    bit silent = 1'b0;
    region_t regions[$];
    bit [255:0] mem[longint unsigned];  // 32-byte lines by address / 32
    bit [255:0] staged[longint unsigned];  // lines of the burst being written
    longint unsigned mem_ns[longint unsigned];  // time of the last write of each line
    int unsigned ready_percent = 70;  // awready, wready and bvalid offers
    int unsigned latency_min = 2;
    int unsigned latency_max = 40;
    longint unsigned index_addr = 0;  // line address of the producer index
    longint unsigned ring_base = 0;
    longint unsigned ring_bytes = 0;

    // error injection, counted down per matching burst
    int unsigned fail_records = 0;
    int unsigned fail_index = 0;
    bit [1:0] fail_resp = 2'b10;

    burst_t bursts[$];
    response_t pending[$];
    done_t done_records[$];  // record writes since the last index write
    longint unsigned index_b_cycles[$];  // B handshakes of OKAY index writes
    bit [31:0] index_values[$];
    longint unsigned requests = 0;
    longint unsigned record_writes = 0;
    longint unsigned index_writes = 0;
    longint unsigned errors_sent = 0;
    longint unsigned reordered = 0;
    longint unsigned violations = 0;
    bit b_moved = 1'b0;
    bit quiet = 1'b0;  // counts violations without failing, for the self-test

    host_mode_e mode = HostPlain;
    write_beat_t write_ahead[$];  // beats taken before their address
    longint unsigned beats_ahead = 0;
    longint unsigned aw_waited = 0;  // cycles awvalid waited for its data
    bit stuck_reported = 1'b0;
    address_t aw_held, ar_held;  // payloads offered and not yet taken
    write_beat_t w_held;
    bit aw_waiting = 1'b0;
    bit w_waiting = 1'b0;
    bit ar_waiting = 1'b0;

    // SPILL RECORDS
    atr_spill_model spill;
    longint unsigned spill_base = 0;
    longint unsigned spill_bytes = 0;
    int unsigned read_latency_min = 8;
    int unsigned read_latency_max = 200;
    bit read_interleave = 1'b0;  // beats of different IDs may interleave

    // error injection and holds, per ID
    int unsigned fail_reads[int unsigned];  // error responses still to give
    int unsigned fail_writes[int unsigned];
    bit [1:0] spill_fail_resp = 2'b10;
    longint unsigned hold_reads_until = 0;  // no read data before this cycle
    longint unsigned hold_writes_until = 0;  // no write-back response before this cycle

    read_burst_t reads[$];
    write_back_t wb_data[$];  // in burst order, data still arriving
    write_back_t wb_wait[$];  // data complete, waiting for the response, in ID 0 order
    bit [RecordBeats-1:0][255:0] last_failed[int unsigned];
    int unsigned tries[int unsigned];  // tries of the current write-back of an ID
    int unsigned read_tries[int unsigned];
    longint unsigned spill_reads = 0;
    longint unsigned spill_writes = 0;
    longint unsigned spill_errors = 0;
    longint unsigned reads_reordered = 0;
    longint unsigned last_ar_cycle[int unsigned];
    longint unsigned last_r_cycle[int unsigned];
    longint unsigned last_wb_cycle[int unsigned];
    longint unsigned fetch_cycles_sum = 0;
    longint unsigned fetch_cycles_max = 0;

    // fetch latency from the miss, set by the testbench at the beat that misses
    longint unsigned miss_since[int unsigned];
    longint unsigned miss_ar_sum = 0;
    longint unsigned miss_ar_max = 0;
    longint unsigned miss_data_sum = 0;
    longint unsigned miss_data_max = 0;
    longint unsigned miss_fetches = 0;
    int unsigned miss_max_flow = 0;
    longint unsigned miss_max_cycle = 0;  // the read's last beat of that flow
    bit r_moved = 1'b0;
    int unsigned failures[$];  // IDs whose last try failed, with direction below
    bit failure_write[$];

    function new(virtual atr_top_if vif, atr_spill_model spill = null);
      string name;
      this.vif = vif;
      this.spill = spill;
      if ($value$plusargs("HOST=%s", name)) begin
        case (name)
          "plain": mode = HostPlain;
          "aw_after_w": mode = HostAwAfterW;
          "w_first": mode = HostWFirst;
          "fast": mode = HostFast;
          "slow": mode = HostSlow;
          "reorder": mode = HostReorder;
          default: check(1'b0, $sformatf("+HOST=%s names no host memory mode", name));
        endcase
        $display("host memory mode %s", mode.name());
      end
    endfunction

    function void reset();
      bursts.delete();
      pending.delete();
      done_records.delete();
      write_ahead.delete();
      staged.delete();
      aw_waiting = 1'b0;
      w_waiting = 1'b0;
      ar_waiting = 1'b0;
      aw_waited = 0;
      reads.delete();
      wb_data.delete();
      wb_wait.delete();
      tries.delete();
      read_tries.delete();
      miss_since.delete();
      r_moved = 1'b0;
    endfunction

    function void set_spill_region(longint unsigned b, longint unsigned bytes);
      spill_base = b;
      spill_bytes = bytes;
      regions.push_back('{base: b, size: bytes});
    endfunction

    function bit is_spill(longint unsigned addr);
      return spill_bytes != 0 && addr >= spill_base && addr < spill_base + spill_bytes;
    endfunction

    function int unsigned flow_of(longint unsigned addr);
      return int'((addr - spill_base) / SpillRecordBytes);
    endfunction

    // READIES AND LATENCIES BY MODE
    function bit offer(int unsigned percent);
      return $urandom_range(99) < percent;
    endfunction

    function void set_readies();
      case (mode)
        HostFast: begin
          vif.m_awready = 1'b1;
          vif.m_wready = 1'b1;
          vif.m_arready = 1'b1;
        end
        HostAwAfterW: begin
          // Ready may depend on valid: the master's wvalid of this cycle is already stable.
          vif.m_awready = offer(ready_percent) &&
              (write_ahead.size() > 0 || (bursts.size() == 0 && vif.m_wvalid === 1'b1));
          vif.m_wready = offer(ready_percent) && bursts.size() > 0;
          vif.m_arready = offer(ready_percent);
        end
        HostWFirst: begin
          // The first address waits until a data beat is taken ahead of it, so every run of
          // the mode has one.
          vif.m_awready = offer(30) && (beats_ahead > 0 || write_ahead.size() > 0);
          vif.m_wready = write_ahead.size() < WriteAheadBeats &&
              (vif.m_awvalid !== 1'b1 || offer(ready_percent));
          vif.m_arready = offer(ready_percent);
        end
        default: begin
          vif.m_awready = offer(ready_percent);
          vif.m_wready = offer(ready_percent);
          vif.m_arready = offer(ready_percent);
        end
      endcase
    endfunction

    function bit answers_at_once();
      return mode inside {HostFast, HostSlow};
    endfunction

    function longint unsigned write_due(int unsigned low, int unsigned high);
      case (mode)
        HostFast: return vif.cycle + 1;
        HostSlow: return vif.cycle + SlowCycles;
        default: return vif.cycle + longint'($urandom_range(high, low));
      endcase
    endfunction

    // The first beat of a read, except in HostSlow, where it is the cycle of the last beat at
    // the latest and the read channel schedules the beats back from it.
    function longint unsigned read_due(int unsigned low, int unsigned high, int unsigned beats);
      case (mode)
        HostFast: return vif.cycle + 1;
        HostSlow: return vif.cycle + SlowCycles;
        default: return vif.cycle + longint'($urandom_range(high, low));
      endcase
    endfunction

    // PROTOCOL CHECKS OF THE MASTER
    // Called after the handshakes of a cycle are sampled.
    function void check_channels();
      address_t aw, ar;
      write_beat_t w;
      aw = '{id: vif.m_awid, addr: vif.m_awaddr, len: vif.m_awlen, size: vif.m_awsize,
             burst: vif.m_awburst};
      ar = '{id: vif.m_arid, addr: vif.m_araddr, len: vif.m_arlen, size: vif.m_arsize,
             burst: vif.m_arburst};
      w = '{data: vif.m_wdata, strb: vif.m_wstrb, last: vif.m_wlast};

      // valid held and payload stable until ready
      if (aw_waiting && (vif.m_awvalid !== 1'b1 || aw != aw_held)) begin
        fail($sformatf("write address %h ID %0d withdrawn or changed before awready", aw_held.addr,
                       aw_held.id));
      end
      if (w_waiting && (vif.m_wvalid !== 1'b1 || w != w_held)) begin
        fail("write data withdrawn or changed before wready");
      end
      if (ar_waiting && (vif.m_arvalid !== 1'b1 || ar != ar_held)) begin
        fail($sformatf("read address %h ID %0d withdrawn or changed before arready", ar_held.addr,
                       ar_held.id));
      end
      aw_waiting = vif.m_awvalid === 1'b1 && !vif.m_awready;
      w_waiting = vif.m_wvalid === 1'b1 && !vif.m_wready;
      ar_waiting = vif.m_arvalid === 1'b1 && !vif.m_arready;
      aw_held = aw;
      w_held = w;
      ar_held = ar;

      // no burst crosses a 4 KB boundary
      if (vif.m_awvalid === 1'b1 && vif.m_awready &&
          (vif.m_awaddr % 4096) + (longint'(vif.m_awlen) + 1) * 32 > 4096) begin
        fail($sformatf("write burst at %h of %0d beats crosses 4 KB", vif.m_awaddr,
                       int'(vif.m_awlen) + 1));
      end
      if (vif.m_arvalid === 1'b1 && vif.m_arready &&
          (vif.m_araddr % 4096) + (longint'(vif.m_arlen) + 1) * 32 > 4096) begin
        fail($sformatf("read burst at %h of %0d beats crosses 4 KB", vif.m_araddr,
                       int'(vif.m_arlen) + 1));
      end

      // AXI4 forbids wvalid to wait for awready
      if (mode == HostAwAfterW && aw_waiting && vif.m_wvalid !== 1'b1 && write_ahead.size() == 0 &&
          bursts.size() == 0) begin
        aw_waited++;
        if (aw_waited == StuckCycles && !stuck_reported) begin
          stuck_reported = 1'b1;
          fail($sformatf("awvalid high for %0d cycles (address %h ID %0d) with no wvalid: the master holds its data for awready",
                         StuckCycles, aw_held.addr, aw_held.id));
        end
      end else begin
        aw_waited = 0;
      end
    endfunction

    // Takes the data beat of this cycle. A beat ahead of its address waits for it, which the
    // address of the burst must already be offering.
    function void take_write_beat();
      write_beat_t w;
      w = '{data: vif.m_wdata, strb: vif.m_wstrb, last: vif.m_wlast};
      if (bursts.size() == 0) begin
        beats_ahead++;
        if (vif.m_awvalid !== 1'b1) fail("write data before its burst's address is offered");
      end
      write_ahead.push_back(w);
    endfunction

    // Pairs data beats taken with the oldest address still short of data.
    function void pair_write_beats();
      while (bursts.size() > 0 && write_ahead.size() > 0) write_beat(write_ahead.pop_front());
    endfunction

    // Beats are staged and reach memory only with an OKAY response, because a slave that answers
    // DECERR or SLVERR has not stored them and the ring consumer must not read them.
    function void ring_write_beat(write_beat_t w);
      longint unsigned line;
      bit [255:0] old;
      line = (bursts[0].addr >> 5) + longint'(bursts[0].seen);
      if (staged.exists(line)) old = staged[line];
      else old = mem.exists(line) ? mem[line] : '0;
      for (int k = 0; k < 32; k++) begin
        if (w.strb[k]) old[8*k+:8] = w.data[8*k+:8];
      end
      staged[line] = old;
      bursts[0].seen++;
      if (w.last !== (bursts[0].seen == bursts[0].beats)) fail("wlast misplaced");
      if (bursts[0].seen == bursts[0].beats) finish_burst(bursts.pop_front());
    endfunction

    // Among the responses due, one per ID in order, takes a random one, or in HostReorder the
    // youngest, held back a while for another ID to overtake.
    function int pick_response(ref int unsigned candidates[$]);
      int pick;
      if (candidates.size() == 0) return -1;
      if (mode != HostReorder) return int'(candidates[$urandom_range(candidates.size() - 1)]);
      pick = int'(candidates[candidates.size() - 1]);
      if (candidates.size() == 1 && pending[pick].due + ReorderHoldCycles > vif.cycle) begin
        bit other;
        other = 1'b0;
        foreach (pending[i]) if (pending[i].id != pending[pick].id) other = 1'b1;
        foreach (bursts[i]) if (bursts[i].id != pending[pick].id) other = 1'b1;
        if (other) return -1;
      end
      return pick;
    endfunction

    function void fail(string what);
      violations++;
      if (quiet) return;
      if (violations <= 10) check(1'b0, $sformatf("cycle %0d: %s", vif.cycle, what));
    endfunction

    function bit in_region(longint unsigned addr, longint unsigned bytes);
      foreach (regions[i]) begin
        if (addr >= regions[i].base && addr + bytes <= regions[i].base + regions[i].size) return 1;
      end
      return 0;
    endfunction

    function bit is_record(longint unsigned addr);
      return ring_bytes != 0 && addr >= ring_base && addr < ring_base + ring_bytes;
    endfunction

    function bit [31:0] read_word(longint unsigned addr);
      bit [255:0] line;
      line = mem.exists(addr >> 5) ? mem[addr>>5] : '0;
      return line[32*((addr>>2)%8)+:32];
    endfunction

    // Accepts one write burst address and one data beat, and offers one write response and one
    // read beat per cycle.
    task automatic run();
      vif.m_awready = 1'b0;
      vif.m_wready = 1'b0;
      vif.m_bvalid = 1'b0;
      vif.m_bid = '0;
      vif.m_bresp = '0;
      vif.m_arready = 1'b0;
      vif.m_rvalid = 1'b0;
      vif.m_rid = '0;
      vif.m_rdata = '0;
      vif.m_rresp = '0;
      vif.m_rlast = 1'b0;
      if (silent) begin
        run_silent();
        return;
      end
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          reset();
          b_moved = 1'b0;
          vif.m_awready = 1'b0;
          vif.m_wready = 1'b0;
          vif.m_bvalid = 1'b0;
          vif.m_arready = 1'b0;
          vif.m_rvalid = 1'b0;
          continue;
        end
        set_readies();
        if (b_moved) vif.m_bvalid = 1'b0;
        if (!vif.m_bvalid) offer_write_response();
        if (r_moved) vif.m_rvalid = 1'b0;
        if (!vif.m_rvalid) offer_read_beat();
        #(SampleDelay);
        // A reset asserted at this edge clears the master's valids at once, which AXI allows.
        if (!vif.rst_n) begin
          reset();
          continue;
        end
        sample_read();
        sample_write();
        check_channels();
        r_moved = vif.m_rvalid && vif.m_rready === 1'b1;
        b_moved = vif.m_bvalid && vif.m_bready === 1'b1;
      end
    endtask

    // Every ready high and no response, so a request is counted and never completes.
    task automatic run_silent();
      vif.m_awready = 1'b1;
      vif.m_wready = 1'b1;
      vif.m_arready = 1'b1;
      forever begin
        @(negedge vif.clk);
        #(SampleDelay);
        if (vif.rst_n && (vif.m_awvalid === 1'b1 || vif.m_wvalid === 1'b1 ||
                          vif.m_arvalid === 1'b1)) begin
          requests++;
          if (requests <= 3) check(1'b0, "host memory request with the ring off and no flow to spill");
        end
      end
    endtask

    // Offers the oldest due response of a random ID, so IDs overtake each other.
    function void offer_response();
      int unsigned candidates[$];
      bit [15:0] blocked;
      blocked = '0;
      foreach (pending[i]) begin
        if (!blocked[pending[i].id] && pending[i].due <= vif.cycle) candidates.push_back(i);
        blocked[pending[i].id] = 1'b1;
      end
      if (candidates.size() == 0 || (!answers_at_once() && !offer(ready_percent))) return;
      begin
        int pick;
        pick = pick_response(candidates);
        if (pick < 0) return;
        if (pick != 0) reordered++;
        vif.m_bvalid = 1'b1;
        vif.m_bid = pending[pick].id;
        vif.m_bresp = pending[pick].resp;
      end
    endfunction

    // The producer index is written only after every record of its batch has its OKAY.
    function void check_index_write(longint unsigned addr);
      if ((addr >> 5) == index_addr >> 5 && !is_record(addr)) begin
        foreach (pending[i]) begin
          if (!pending[i].index && is_record(pending[i].addr)) begin
            fail($sformatf("index write at %h before the response of the record at %h",
                           addr, pending[i].addr));
          end
        end
        foreach (bursts[i]) begin
          if (is_record(bursts[i].addr)) fail("index write before a record's data");
        end
        foreach (done_records[i]) begin
          if (done_records[i].resp != 2'b00) begin
            fail($sformatf("index write after the error response of the record at %h",
                           done_records[i].addr));
          end
        end
        done_records.delete();
      end
    endfunction

    function void take_ring_response(response_t r);
      if (r.index) begin
        if (r.resp == 2'b00) begin
          index_b_cycles.push_back(vif.cycle);
          index_values.push_back(read_word(index_addr));
        end
      end else if (is_record(r.addr)) begin
        done_records.push_back('{addr: r.addr, resp: r.resp, aw_cycle: r.aw_cycle,
                                 b_cycle: vif.cycle});
      end
    endfunction

    function void finish_burst(burst_t b);
      response_t r;
      r.id = b.id;
      r.addr = b.addr;
      r.aw_cycle = b.aw_cycle;
      r.index = (b.addr >> 5) == (index_addr >> 5) && !is_record(b.addr);
      r.due = write_due(latency_min, latency_max);
      r.resp = 2'b00;
      if (r.index) begin
        index_writes++;
        if (fail_index > 0) begin
          fail_index--;
          r.resp = fail_resp;
          errors_sent++;
        end
      end else if (is_record(b.addr)) begin
        record_writes++;
        if (b.beats != 1 || b.id != 4'd1) fail($sformatf("record burst of %0d beats ID %0d", b.beats, b.id));
        if (fail_records > 0) begin
          fail_records--;
          r.resp = fail_resp;
          errors_sent++;
        end
      end
      pending.push_back(r);

      if (r.resp == 2'b00) begin
        foreach (staged[line]) begin
          mem[line] = staged[line];
          mem_ns[line] = vif.time_ns;
        end
      end
      staged.delete();
    endfunction

    // WRITE CHANNEL
    // Write-back responses wait for hold_writes_until; ring responses follow the base rule.
    function void offer_write_response();
      if (vif.cycle < hold_writes_until) begin
        response_t kept[$];
        foreach (pending[i]) begin
          if (is_spill(pending[i].addr)) begin
            kept.push_back(pending[i]);
            pending.delete(i);
          end
        end
        offer_response();
        foreach (kept[i]) pending.push_front(kept[kept.size() - 1 - i]);
        return;
      end
      offer_response();
    endfunction

    // READ CHANNEL
    // Offers one beat of a due burst. Bursts of different IDs overtake each other, and one ID
    // keeps its order.
    function void offer_read_beat();
      int unsigned candidates[$];
      bit [15:0] blocked;
      if (vif.cycle < hold_reads_until) return;
      if (mode == HostSlow) begin
        offer_slow_read_beat();
        return;
      end
      blocked = '0;
      foreach (reads[i]) begin
        if (!blocked[reads[i].id] && reads[i].due <= vif.cycle) begin
          // a burst already started goes on unless interleaving is allowed
          if (reads[i].sent != 0 && !read_interleave) begin
            candidates.delete();
            candidates.push_back(i);
            break;
          end
          candidates.push_back(i);
        end
        blocked[reads[i].id] = 1'b1;
      end
      if (candidates.size() == 0 || (!answers_at_once() && !offer(ready_percent))) return;
      begin
        int unsigned pick;
        longint unsigned line;
        pick = candidates[mode == HostReorder ? candidates.size() - 1 :
                                                $urandom_range(candidates.size() - 1)];
        if (pick != 0 && reads[pick].sent == 0) reads_reordered++;
        line = (reads[pick].addr >> 5) + longint'(reads[pick].sent);
        vif.m_rvalid = 1'b1;
        vif.m_rid = reads[pick].id;
        vif.m_rdata = mem.exists(line) ? mem[line] : '0;
        vif.m_rresp = reads[pick].resp;
        vif.m_rlast = reads[pick].sent == RecordBeats - 1;
      end
    endfunction

    // Sends the oldest read's next beat only once some read would otherwise miss its last-beat
    // deadline, so reads stay as late as the bound allows while queued reads still meet theirs.
    function void offer_slow_read_beat();
      longint unsigned beats_left;
      longint unsigned line;
      longint unsigned now;
      bit send;

      // The cycle count advances by a nonblocking update on this same edge, so the offer still
      // sees the previous count, and the handshake is sampled with the new one.
      now = vif.cycle + 1;
      beats_left = 0;
      send = 1'b0;
      foreach (reads[i]) begin
        beats_left += longint'(RecordBeats - reads[i].sent);
        if (now + beats_left > reads[i].due) send = 1'b1;
      end
      if (!send) return;
      line = (reads[0].addr >> 5) + longint'(reads[0].sent);
      vif.m_rvalid = 1'b1;
      vif.m_rid = reads[0].id;
      vif.m_rdata = mem.exists(line) ? mem[line] : '0;
      vif.m_rresp = reads[0].resp;
      vif.m_rlast = reads[0].sent == RecordBeats - 1;
    endfunction

    function void sample_read();
      if (spill_bytes == 0) begin
        if (vif.m_arvalid === 1'b1) fail("read request, though no flow shares a slot");
        return;
      end
      if (vif.m_arvalid === 1'b1 && vif.m_arready) begin
        read_burst_t r;
        r.id = vif.m_arid;
        r.addr = vif.m_araddr;
        r.flow = flow_of(r.addr);
        r.sent = 0;
        r.ar_cycle = vif.cycle;
        r.stalled = 0;
        r.due = read_due(read_latency_min, read_latency_max, int'(vif.m_arlen) + 1);
        r.resp = 2'b00;
        requests++;
        spill_reads++;
        if (vif.m_arlen != 8'(RecordBeats - 1) || vif.m_arsize != 3'd5 ||
            vif.m_arburst != 2'b01) begin
          fail($sformatf("read burst len %0d size %0d type %0d", vif.m_arlen, vif.m_arsize,
                         vif.m_arburst));
        end
        if (!is_spill(r.addr) || !in_region(r.addr, SpillRecordBytes)) begin
          fail($sformatf("read at %h outside the record region", r.addr));
        end else if ((r.addr - spill_base) % SpillRecordBytes != 0) begin
          fail($sformatf("read at %h not at a record boundary", r.addr));
        end else begin
          // read after write: no write-back of this record may be open
          foreach (wb_data[i]) begin
            if (wb_data[i].flow == r.flow) fail($sformatf("read of ID %0d during its write-back's data", r.flow));
          end
          foreach (wb_wait[i]) begin
            if (wb_wait[i].flow == r.flow) fail($sformatf("read of ID %0d before its write-back's response", r.flow));
          end
          foreach (reads[i]) begin
            if (reads[i].flow == r.flow) fail($sformatf("second read of ID %0d outstanding", r.flow));
            if (reads[i].id == r.id) fail($sformatf("second read with AXI ID %0d outstanding", r.id));
          end
          spill.fetch_issued(r.flow, read_tries.exists(r.flow));
          if (fail_reads.exists(r.flow) && fail_reads[r.flow] > 0) begin
            fail_reads[r.flow]--;
            r.resp = spill_fail_resp;
            spill_errors++;
          end
          last_ar_cycle[r.flow] = vif.cycle;
          if (miss_since.exists(r.flow) && !read_tries.exists(r.flow)) begin
            miss_ar_sum += vif.cycle - miss_since[r.flow];
            if (vif.cycle - miss_since[r.flow] > miss_ar_max) miss_ar_max = vif.cycle - miss_since[r.flow];
          end
        end
        reads.push_back(r);
      end

      if ((vif.m_rvalid && vif.m_rready !== 1'b1) || vif.cycle < hold_reads_until) begin
        foreach (reads[i]) reads[i].stalled++;
      end
      if (vif.m_rvalid && vif.m_rready === 1'b1) begin
        foreach (reads[i]) begin
          if (reads[i].id == vif.m_rid) begin
            reads[i].sent++;
            if (reads[i].sent == RecordBeats) finish_read(reads[i]);
            if (reads[i].sent == RecordBeats) reads.delete(i);
            break;
          end
        end
      end
    endfunction

    function void finish_read(read_burst_t r);
      longint unsigned line;
      if (mode == HostSlow && vif.cycle - r.ar_cycle > SlowCycles + r.stalled) begin
        fail($sformatf("read of ID %0d answered %0d cycles after its address, %0d of them held by the master",
                       r.flow, vif.cycle - r.ar_cycle, r.stalled));
      end
      if (!is_spill(r.addr)) return;
      line = r.addr >> 5;
      if (r.resp != 2'b00) begin
        if (!read_tries.exists(r.flow)) read_tries[r.flow] = 0;
        read_tries[r.flow] = read_tries[r.flow] + 1;
        if (read_tries[r.flow] > spill.retry_limit) begin
          failures.push_back(r.flow);
          failure_write.push_back(1'b0);
          read_tries.delete(r.flow);
        end
        return;
      end
      read_tries.delete(r.flow);
      last_r_cycle[r.flow] = vif.cycle;
      fetch_cycles_sum += vif.cycle - r.ar_cycle;
      if (vif.cycle - r.ar_cycle > fetch_cycles_max) fetch_cycles_max = vif.cycle - r.ar_cycle;
      if (miss_since.exists(r.flow)) begin
        miss_data_sum += vif.cycle - miss_since[r.flow];
        if (vif.cycle - miss_since[r.flow] > miss_data_max) begin
          miss_data_max = vif.cycle - miss_since[r.flow];
          miss_max_flow = r.flow;
          miss_max_cycle = vif.cycle;
        end
        miss_fetches++;
        miss_since.delete(r.flow);
      end
      spill.fetch_done(r.flow, header_of(mem.exists(line) ? mem[line] : '0));
    endfunction

    function void sample_write();
      if (vif.m_awvalid === 1'b1 && vif.m_awready && is_spill(vif.m_awaddr)) begin
        write_back_t w;
        requests++;
        spill_writes++;
        w.flow = flow_of(vif.m_awaddr);
        w.aw_cycle = vif.cycle;
        w.retry = tries.exists(w.flow);

        // two write-backs of one ID are never in flight together, and a retry follows an error
        foreach (wb_data[i]) begin
          if (wb_data[i].flow == w.flow) begin
            fail($sformatf("write-back of ID %0d while its previous one is still sending data", w.flow));
            w.retry = 1'b0;
          end
        end
        foreach (wb_wait[i]) begin
          if (wb_wait[i].flow == w.flow) begin
            fail($sformatf("write-back of ID %0d while its previous one waits for its response", w.flow));
            w.retry = 1'b0;
          end
        end
        if (vif.m_awid != 4'd0 || vif.m_awlen != 8'(RecordBeats - 1) || vif.m_awsize != 3'd5 ||
            vif.m_awburst != 2'b01) begin
          fail($sformatf("write-back ID %0d len %0d size %0d type %0d", vif.m_awid, vif.m_awlen,
                         vif.m_awsize, vif.m_awburst));
        end
        if ((vif.m_awaddr - spill_base) % SpillRecordBytes != 0 ||
            !in_region(vif.m_awaddr, SpillRecordBytes)) begin
          fail($sformatf("write-back at %h not one record of the region", vif.m_awaddr));
        end
        foreach (reads[i]) begin
          if (reads[i].flow == w.flow) fail($sformatf("write-back of ID %0d while its read is outstanding", w.flow));
        end
        wb_data.push_back(w);
        bursts.push_back('{id: vif.m_awid, addr: vif.m_awaddr, beats: int'(vif.m_awlen) + 1,
                           seen: 0, aw_cycle: vif.cycle});
      end else if (vif.m_awvalid === 1'b1 && vif.m_awready) begin
        base_aw();
      end

      if (vif.m_wvalid === 1'b1 && vif.m_wready) take_write_beat();
      pair_write_beats();

      if (vif.m_bvalid && vif.m_bready === 1'b1) begin
        foreach (pending[i]) begin
          if (pending[i].id == vif.m_bid) begin
            response_t r;
            r = pending[i];
            pending.delete(i);
            if (is_spill(r.addr)) spill_response(r);
            else take_ring_response(r);
            break;
          end
        end
      end
    endfunction

    function bit same_record(int unsigned flow, write_back_t w);
      return last_failed[flow] == w.data;
    endfunction

    // Write-backs share ID 0 and return in order, so the response belongs to the oldest.
    function void spill_response(response_t r);
      write_back_t w;
      longint unsigned line;
      if (wb_wait.size() == 0) begin
        fail("write-back response with no write-back waiting");
        return;
      end
      w = wb_wait.pop_front();
      if (r.resp == 2'b00) begin
        line = (spill_base + 64'(SpillRecordBytes) * 64'(w.flow)) >> 5;
        for (int k = 0; k < int'(RecordBeats); k++) mem[line+k] = w.data[k];
        tries.delete(w.flow);
        last_failed.delete(w.flow);
        spill.write_back_done(w.flow, 1'b1);
        return;
      end
      tries[w.flow] = tries[w.flow] + 1;
      last_failed[w.flow] = w.data;
      if (tries[w.flow] > spill.retry_limit) begin
        tries.delete(w.flow);
        failures.push_back(w.flow);
        failure_write.push_back(1'b1);
        spill.write_back_done(w.flow, 1'b0);
      end
    endfunction

    // RING AND INDEX WRITES
    function void base_aw();
      burst_t b;
      requests++;
      b.id = vif.m_awid;
      b.addr = vif.m_awaddr;
      b.beats = int'(vif.m_awlen) + 1;
      b.seen = 0;
      b.aw_cycle = vif.cycle;
      if (vif.m_awsize != 3'd5 || vif.m_awburst != 2'b01) begin
        fail($sformatf("burst size %0d type %0d", vif.m_awsize, vif.m_awburst));
      end
      if (!in_region(b.addr, longint'(b.beats) * RecordBytes)) begin
        fail($sformatf("write of %0d beats at %h outside every region", b.beats, b.addr));
      end
      if (b.addr % RecordBytes != 0) fail($sformatf("write at %h not 32-byte aligned", b.addr));
      check_index_write(b.addr);
      bursts.push_back(b);
    endfunction

    // Write-back beats fill the buffer of the oldest write-back, and ring beats are staged.
    function void write_beat(write_beat_t beat);
      int unsigned k;
      if (!is_spill(bursts[0].addr)) begin
        ring_write_beat(beat);
        return;
      end
      k = bursts[0].seen;
      if (beat.strb != '1) fail($sformatf("write-back beat %0d strobes %h", k, beat.strb));
      if (k < RecordBeats) wb_data[0].data[k] = beat.data;
      bursts[0].seen++;
      if (beat.last !== (bursts[0].seen == bursts[0].beats)) fail("wlast misplaced");
      if (bursts[0].seen == bursts[0].beats) begin
        write_back_t w;
        burst_t b;
        response_t r;
        b = bursts.pop_front();
        w = wb_data.pop_front();
        if (w.retry && last_failed.exists(w.flow) && !same_record(w.flow, w)) begin
          fail($sformatf("retry of ID %0d wrote another record than the failed try", w.flow));
        end
        if (!tries.exists(w.flow)) tries[w.flow] = 0;
        spill.write_back_issued(w.flow, header_of(w.data[0]), w.retry, w.aw_cycle);
        last_wb_cycle[w.flow] = vif.cycle;
        wb_wait.push_back(w);
        r.id = b.id;
        r.addr = b.addr;
        r.aw_cycle = b.aw_cycle;
        r.index = 1'b0;
        r.due = write_due(latency_min, latency_max);
        r.resp = 2'b00;
        if (fail_writes.exists(w.flow) && fail_writes[w.flow] > 0) begin
          fail_writes[w.flow]--;
          r.resp = spill_fail_resp;
          spill_errors++;
        end
        pending.push_back(r);
      end
    endfunction

    // Records of the ring that name a flow, as 8 words each
    function void ring_records(int unsigned count, ref bit [31:0] words[$][8]);
      words.delete();
      for (int unsigned i = 0; i < count; i++) begin
        bit [255:0] line;
        bit [31:0] w[8];
        longint unsigned a;
        a = ring_base + 32 * (64'(i) % (ring_bytes / 32));
        line = mem.exists(a >> 5) ? mem[a>>5] : '0;
        for (int k = 0; k < 8; k++) w[k] = line[32*k+:32];
        words.push_back(w);
      end
    endfunction

    // DATA AHEAD OF ADDRESSES
    // A w_first run that took no beat ahead of its address has not tested the mode.
    function void mode_report();
      if (mode != HostWFirst) return;
      $display("host memory: %0d data beats taken ahead of their address", beats_ahead);
      check(beats_ahead > 0, "w_first: no data beat was taken ahead of its address");
    endfunction
  endclass

  // RING CONSUMER
  // Behaves as a driver: waits for the interrupt, reads IRQ_STATUS, the producer index from
  // host memory and the records, returns them with RING_CONS and clears the status bit.
  class atr_ring_consumer;
    virtual atr_top_if vif;
    atr_axil_master axil;
    atr_host_memory bfm;
    atr_ring_model model;
    semaphore lock;  // shared with the test's own register accesses
    bit enabled = 1'b1;
    bit [31:0] cons = 0;
    int unsigned size_log2 = 4;
    longint unsigned interrupts = 0;
    longint unsigned empty_interrupts = 0;
    longint unsigned records = 0;
    longint unsigned stall_until = 0;
    longint unsigned index_reads = 0;  // consumption stops before this cycle

    function new(virtual atr_top_if vif, atr_axil_master axil, atr_host_memory bfm,
                 atr_ring_model model);
      this.vif = vif;
      this.axil = axil;
      this.bfm = bfm;
      this.model = model;
      lock = new(1);
    endfunction

    task automatic service();
      bit [31:0] status, prod;
      lock.get(1);
      interrupts++;
      index_reads++;
      axil.read_value(RegIrqStatus, status);
      check(status[2], $sformatf("interrupt with IRQ_STATUS %h", status));
      prod = bfm.read_word(bfm.index_addr);
      check(prod - cons <= (32'd1 << size_log2),
            $sformatf("producer index %0d, consumer %0d, ring of %0d", prod, cons,
                      1 << size_log2));
      if (prod == cons) empty_interrupts++;
      while (cons != prod) begin
        longint unsigned addr;
        addr = bfm.ring_base + RecordBytes * longint'(cons % (32'd1 << size_log2));
        model.take(bfm.mem.exists(addr >> 5) ? bfm.mem[addr>>5] : '0,
                   bfm.mem_ns.exists(addr >> 5) ? bfm.mem_ns[addr>>5] : 0);
        records++;
        cons++;
      end
      axil.write_ok(RegRingCons, cons);
      axil.write_ok(RegIrqStatus, 32'd1 << 2);
      lock.put(1);
    endtask

    task automatic run();
      forever begin
        @(negedge vif.clk);
        if (enabled && vif.rst_n && vif.irq === 1'b1 && vif.cycle >= stall_until) service();
      end
    endtask
  endclass

endpackage
