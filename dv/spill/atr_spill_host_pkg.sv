// Host memory with both channels of the AXI4 master, for the spill tests.
package atr_spill_host_pkg;

  import atr_pkg::*;
  import atr_tb_pkg::*;
  import atr_top_tb_pkg::*;
  import atr_host_tb_pkg::*;
  import atr_model_pkg::*;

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

  // Extends the write-only slave of the host tests with the read channel and the spill record
  // region. Ring and index writes keep the checks of the base class.
  class atr_spill_host extends atr_host_bfm;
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
    bit spill_b_pending = 1'b0;
    int unsigned failures[$];  // IDs whose last try failed, with direction below
    bit failure_write[$];

    function new(virtual atr_top_if vif, atr_spill_model spill);
      super.new(vif);
      this.spill = spill;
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

    // Drops every transfer in flight, as the reset of both sides does. Memory keeps its
    // contents.
    function void reset();
      super.reset();
      reads.delete();
      wb_data.delete();
      wb_wait.delete();
      tries.delete();
      read_tries.delete();
      miss_since.delete();
      r_moved = 1'b0;
    endfunction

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
        sample_all();
      end
    endtask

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

    function void sample_all();
      sample_read();
      sample_write();
      check_channels();
      r_moved = vif.m_rvalid && vif.m_rready === 1'b1;
      b_moved = vif.m_bvalid && vif.m_bready === 1'b1;
    endfunction

    function void sample_read();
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
      if (vif.m_arvalid === 1'b1 && !is_spill(vif.m_araddr)) begin
        // checked in sample_read
      end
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
            else base_b(r);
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

    // BASE CHECKS FOR RING AND INDEX WRITES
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
      if (!in_region(b.addr, longint'(b.beats) * atr_host_tb_pkg::RecordBytes)) begin
        fail($sformatf("write of %0d beats at %h outside every region", b.beats, b.addr));
      end
      check_index_write(b.addr);
      bursts.push_back(b);
    endfunction

    // Write-back beats fill the buffer of the oldest write-back; ring beats go to memory.
    virtual function void write_beat(write_beat_t beat);
      int unsigned k;
      if (!is_spill(bursts[0].addr)) begin
        super.write_beat(beat);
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

    function void base_b(response_t r);
      take_ring_response(r);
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
  endclass

endpackage
