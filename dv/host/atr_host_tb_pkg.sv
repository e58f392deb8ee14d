// Host memory slave and ring consumer of the host-side tests.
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

  class atr_host_bfm;
    virtual atr_top_if vif;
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

    function new(virtual atr_top_if vif);
      string name;
      this.vif = vif;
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
    virtual function void write_beat(write_beat_t w);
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

    // Accepts one write burst address, one data beat and offers one response per cycle.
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
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          reset();
          b_moved = 1'b0;
          vif.m_awready = 1'b0;
          vif.m_wready = 1'b0;
          vif.m_bvalid = 1'b0;
          continue;
        end
        set_readies();
        if (b_moved) vif.m_bvalid = 1'b0;
        if (!vif.m_bvalid) offer_response();
        #(SampleDelay);
        // A reset asserted at this edge clears the master's valids at once, which AXI allows.
        if (!vif.rst_n) begin
          reset();
          continue;
        end
        sample();
        check_channels();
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

    function void sample();
      if (vif.m_arvalid === 1'b1) fail("read request, though no flow shares a slot");
      if (vif.m_awvalid === 1'b1 && vif.m_awready) begin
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
      end
      if (vif.m_wvalid === 1'b1 && vif.m_wready) take_write_beat();
      pair_write_beats();
      if (vif.m_bvalid && vif.m_bready === 1'b1) begin
        foreach (pending[i]) begin
          if (pending[i].id == vif.m_bid) begin
            response_t r;
            r = pending[i];
            pending.delete(i);
            take_ring_response(r);
            break;
          end
        end
      end
      b_moved = vif.m_bvalid && vif.m_bready === 1'b1;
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
    atr_host_bfm bfm;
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

    function new(virtual atr_top_if vif, atr_axil_master axil, atr_host_bfm bfm,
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
