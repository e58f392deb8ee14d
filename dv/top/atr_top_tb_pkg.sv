// Bus-functional models, fabric and scoreboard of the top-level testbench.
package atr_top_tb_pkg;

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;

  // Every model drives its inputs at the falling edge and samples handshakes one time unit
  // later, so each sampled valid and ready pair is the one the engine sees at the next rising
  // edge.
  localparam int unsigned SampleDelay = 1;

  typedef class atr_scoreboard;
  typedef class atr_fabric;

  // CYCLE AND TIME
  function automatic longint unsigned cycles_to_ns(longint unsigned cycles);
    return (cycles * 125) / 48;
  endfunction

  // AXI4-LITE MASTER
  class atr_axil_master;
    virtual atr_top_if vif;
    int unsigned max_wait = 2000;
    longint unsigned aw_cycle = 0;  // cycle of the last write's address handshake
    longint unsigned b_cycle = 0;  // cycle of the last write response
    longint unsigned w_cycle = 0;  // cycle of the last split write's data handshake
    longint unsigned aw_count = 0;  // address handshakes of split writes

    function new(virtual atr_top_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.awvalid = 1'b0;
      vif.awaddr = '0;
      vif.awprot = '0;
      vif.wvalid = 1'b0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.bready = 1'b0;
      vif.arvalid = 1'b0;
      vif.araddr = '0;
      vif.arprot = '0;
      vif.rready = 1'b0;
    endfunction

    task automatic write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp,
                         input bit [3:0] strb = 4'hF);
      bit aw_done, w_done;
      int unsigned waited;
      aw_done = 1'b0;
      w_done = 1'b0;
      waited = 0;
      resp = 2'b11;
      @(negedge vif.clk);
      vif.awvalid = 1'b1;
      vif.awaddr = addr;
      vif.awprot = 3'($urandom());
      vif.wvalid = 1'b1;
      vif.wdata = data;
      vif.wstrb = strb;
      while (!(aw_done && w_done)) begin
        #(SampleDelay);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          aw_cycle = vif.cycle;
        end
        if (vif.wvalid && vif.wready) w_done = 1'b1;
        @(negedge vif.clk);
        if (aw_done) vif.awvalid = 1'b0;
        if (w_done) vif.wvalid = 1'b0;
        if (++waited > max_wait) begin
          check(1'b0, $sformatf("AXI4-Lite write %h: no address or data handshake", addr));
          idle();
          return;
        end
      end
      vif.bready = 1'b1;
      waited = 0;
      forever begin
        #(SampleDelay);
        if (vif.bvalid) begin
          resp = vif.bresp;
          b_cycle = vif.cycle;
          @(negedge vif.clk);
          vif.bready = 1'b0;
          return;
        end
        @(negedge vif.clk);
        if (++waited > max_wait) begin
          check(1'b0, $sformatf("AXI4-Lite write %h: no response", addr));
          idle();
          return;
        end
      end
    endtask

    // The data goes out w_delay cycles after the address and bready b_delay cycles after
    // bvalid, so the slave sees the address alone and holds its response.
    task automatic write_split(bit [15:0] addr, bit [31:0] data, int unsigned w_delay,
                               int unsigned b_delay, output bit [1:0] resp);
      bit aw_done, w_done;
      int unsigned n, waited;
      aw_done = 1'b0;
      w_done = 1'b0;
      resp = 2'b11;
      n = 0;
      @(negedge vif.clk);
      vif.awvalid = 1'b1;
      vif.awaddr = addr;
      vif.awprot = 3'($urandom());
      vif.wdata = data;
      vif.wstrb = 4'hF;
      vif.wvalid = w_delay == 0;
      while (!(aw_done && w_done)) begin
        #(SampleDelay);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          aw_cycle = vif.cycle;
          aw_count++;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          w_cycle = vif.cycle;
        end
        @(negedge vif.clk);
        if (aw_done) vif.awvalid = 1'b0;
        if (w_done) vif.wvalid = 1'b0;
        if (++n == w_delay) vif.wvalid = 1'b1;
        if (n > max_wait) begin
          check(1'b0, $sformatf("AXI4-Lite write %h: no address or data handshake", addr));
          idle();
          return;
        end
      end

      // hold the response
      waited = 0;
      forever begin
        #(SampleDelay);
        if (vif.bvalid) break;
        @(negedge vif.clk);
        if (++waited > max_wait) begin
          check(1'b0, $sformatf("AXI4-Lite write %h: no response", addr));
          idle();
          return;
        end
      end
      repeat (b_delay) @(negedge vif.clk);
      vif.bready = 1'b1;
      #(SampleDelay);
      check(vif.bvalid, $sformatf("AXI4-Lite write %h: bvalid dropped before bready", addr));
      resp = vif.bresp;
      b_cycle = vif.cycle;
      @(negedge vif.clk);
      vif.bready = 1'b0;
    endtask

    // With immediate set the address goes out in the current cycle, for an access in the
    // first cycle after reset.
    task automatic read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp,
                        input bit immediate = 1'b0);
      int unsigned waited;
      waited = 0;
      data = '0;
      resp = 2'b11;
      if (!immediate) @(negedge vif.clk);
      vif.arvalid = 1'b1;
      vif.araddr = addr;
      vif.arprot = 3'($urandom());
      forever begin
        #(SampleDelay);
        if (vif.arready) break;
        @(negedge vif.clk);
        if (++waited > max_wait) begin
          check(1'b0, $sformatf("AXI4-Lite read %h: no address handshake", addr));
          idle();
          return;
        end
      end
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      vif.rready = 1'b1;
      waited = 0;
      forever begin
        #(SampleDelay);
        if (vif.rvalid) begin
          data = vif.rdata;
          resp = vif.rresp;
          @(negedge vif.clk);
          vif.rready = 1'b0;
          return;
        end
        @(negedge vif.clk);
        if (++waited > max_wait) begin
          check(1'b0, $sformatf("AXI4-Lite read %h: no data", addr));
          idle();
          return;
        end
      end
    endtask

    task automatic write_ok(bit [15:0] addr, bit [31:0] data);
      bit [1:0] resp;
      write(addr, data, resp);
      check(resp == 2'b00, $sformatf("write %h = %h: response %0d", addr, data, resp));
    endtask

    task automatic read_value(bit [15:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
      check(resp == 2'b00, $sformatf("read %h: response %0d", addr, resp));
    endtask
  endclass

  // TRANSFER LISTENER
  // Each driver hands its transfers to the scoreboard, or to a listener where a test area
  // checks them against a model of its own.
  virtual class atr_stream_listener;
    virtual function void on_feedback(fb_desc_t d, longint unsigned time_ns,
                                      longint unsigned cycle);
    endfunction
    virtual function void on_doorbell(db_desc_t d, longint unsigned cycle);
    endfunction
    virtual function void on_grant(grant_desc_t g, longint unsigned time_ns,
                                   longint unsigned cycle, longint unsigned offer_ns);
    endfunction
  endclass

  // FEEDBACK STREAM (RECEIVE PARSER)
  class atr_fb_driver;
    virtual atr_top_if vif;
    fb_desc_t queue[$];
    int unsigned idle_percent = 0;  // random idle cycles between beats
    bit enabled = 1'b1;
    bit drop_in_reset = 1'b0;  // valid low and the queued beat dropped while reset is low
    longint unsigned beats = 0;
    longint unsigned ready_cycles = 0;
    longint unsigned ready_low_cycles = 0;  // out of reset
    longint unsigned offered_cycles = 0;
    // transfer callback target, set by the environment
    atr_scoreboard sb;
    atr_stream_listener listener;

    function new(virtual atr_top_if vif);
      this.vif = vif;
    endfunction

    task automatic run();
      bit moved;
      moved = 1'b0;
      vif.fb_valid = 1'b0;
      vif.fb_data = '0;
      forever begin
        @(negedge vif.clk);
        if (drop_in_reset && !vif.rst_n) begin
          vif.fb_valid = 1'b0;
          moved = 1'b0;
          continue;
        end
        if (moved) vif.fb_valid = 1'b0;
        if (!vif.fb_valid && enabled && queue.size() > 0 && $urandom_range(99) >= idle_percent)
        begin
          vif.fb_valid = 1'b1;
          vif.fb_data = queue.pop_front();
        end
        #(SampleDelay);
        if (vif.fb_valid) offered_cycles++;
        if (vif.fb_ready) ready_cycles++;
        if (vif.rst_n && !vif.fb_ready) ready_low_cycles++;
        moved = vif.fb_valid && vif.fb_ready;
        if (moved) begin
          beats++;
          if (listener != null) listener.on_feedback(fb_desc_t'(vif.fb_data), vif.time_ns, vif.cycle);
          else sb.on_feedback(fb_desc_t'(vif.fb_data), vif.time_ns, vif.cycle);
        end
      end
    endtask

    function void flush();
      queue.delete();
    endfunction
  endclass

  // DOORBELLS (TRANSPORT)
  class atr_db_driver;
    virtual atr_top_if vif;
    db_desc_t queue[$];
    int unsigned idle_percent = 0;
    bit drop_in_reset = 1'b0;
    longint unsigned beats = 0;
    atr_scoreboard sb;
    atr_stream_listener listener;

    function new(virtual atr_top_if vif);
      this.vif = vif;
    endfunction

    task automatic run();
      bit moved;
      moved = 1'b0;
      vif.db_valid = 1'b0;
      vif.db_data = '0;
      forever begin
        @(negedge vif.clk);
        if (drop_in_reset && !vif.rst_n) begin
          vif.db_valid = 1'b0;
          moved = 1'b0;
          continue;
        end
        if (moved) vif.db_valid = 1'b0;
        if (!vif.db_valid && queue.size() > 0 && $urandom_range(99) >= idle_percent) begin
          vif.db_valid = 1'b1;
          vif.db_data = queue.pop_front();
        end
        #(SampleDelay);
        moved = vif.db_valid && vif.db_ready;
        if (moved) begin
          beats++;
          if (listener != null) listener.on_doorbell(db_desc_t'(vif.db_data), vif.cycle);
          else sb.on_doorbell(db_desc_t'(vif.db_data), vif.cycle);
        end
      end
    endtask
  endclass

  // GRANT SINK (TRANSPORT)
  typedef struct {
    longint unsigned cycle;
    grant_desc_t g;
  } grant_rec_t;

  class atr_grant_sink;
    virtual atr_top_if vif;
    int unsigned stall_percent = 0;  // random backpressure
    longint unsigned stall_from = 0;  // forced stall, cycles [from, to)
    longint unsigned stall_to = 0;
    longint unsigned grants = 0;
    longint unsigned bytes = 0;
    bit record = 1'b0;
    grant_rec_t log[$];
    bit held = 1'b0;
    logic [63:0] held_data;
    longint unsigned offer_ns = 0;  // time the beat was first presented
    bit drop_in_reset = 1'b0;  // ready low while reset is low
    atr_scoreboard sb;
    atr_stream_listener listener;
    atr_fabric fabric;

    function new(virtual atr_top_if vif);
      this.vif = vif;
    endfunction

    task automatic run();
      vif.gnt_ready = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (drop_in_reset && !vif.rst_n) vif.gnt_ready = 1'b0;
        else begin
          vif.gnt_ready = !(vif.cycle >= stall_from && vif.cycle < stall_to) &&
              ($urandom_range(99) >= stall_percent);
        end
        #(SampleDelay);
        if (held) begin
          check(vif.gnt_valid, "grant valid dropped before the transfer");
          check(vif.gnt_data == held_data, "grant data changed before the transfer");
        end
        if (vif.gnt_valid && !held) offer_ns = vif.time_ns;
        held = vif.rst_n && vif.gnt_valid && !vif.gnt_ready;
        held_data = vif.gnt_data;
        if (vif.gnt_valid && vif.gnt_ready) begin
          grant_desc_t g;
          g = grant_desc_t'(vif.gnt_data);
          grants++;
          bytes += 64'(g.budget);
          if (record) log.push_back('{cycle: vif.cycle, g: g});
          if (listener != null) listener.on_grant(g, vif.time_ns, vif.cycle, offer_ns);
          else sb.on_grant(g, vif.time_ns, vif.cycle, offer_ns);
          if (fabric != null) fabric.on_grant(g, vif.time_ns);
        end
      end
    endtask
  endclass

  // FABRIC
  // One bottleneck link per path with a FIFO queue, ECN marking above a threshold and random
  // loss. The receiver returns one ACK per packet (a NACK when lost) with the cumulative
  // position and the echoed send time.
  typedef struct {
    int unsigned     flow;
    int unsigned     gen;
    int unsigned     path;
    int unsigned     end_pos;
    int unsigned     send_t32;
    longint unsigned arrive_ns;
    bit              marked;
    bit              lost;
    bit              dropped;  // the path is down: no ACK and no NACK
    bit              probe;
  } packet_t;

  class atr_fabric;
    real link_bytes_per_ns[8];
    real link_free_ns[8];
    longint unsigned delay_ns = 2000;  // propagation there and back
    real ecn_threshold_bytes = 64000.0;
    int unsigned loss_per_mille = 0;
    int unsigned cnp_every = 0;  // one CNP per this many marked packets, 0 for none
    bit down[8];  // the path drops every packet and probe
    longint unsigned path_delay_ns[8];  // added to delay_ns on the path
    longint unsigned probes = 0;
    longint unsigned probes_answered = 0;
    longint unsigned path_packets[8];
    packet_t flight[$];
    int unsigned position[int unsigned];  // sender byte position per flow * 8 + path
    int unsigned acked[int unsigned];  // receiver in-order position per flow * 8 + path
    bit [15:0] seq[int unsigned];  // receiver event sequence per flow
    int unsigned marks = 0;
    bit mute[int unsigned];  // flows whose feedback is dropped at the receiver
    longint unsigned packets = 0;
    longint unsigned marked_packets = 0;
    longint unsigned lost_packets = 0;

    // bad feedback
    int unsigned drop_percent = 0;
    int unsigned inflate_per_mille = 0;
    int unsigned junk_percent = 0;
    bit junk_replace = 1'b0;  // a bad event takes the place of the good one
    bit junk_acks = 1'b0;  // only ACKs are replaced, by a kind 0, old sequence or repeat
    int unsigned max_rtt_ns = 1_000_000;
    fb_desc_t recent[$];
    fb_desc_t last_ack[int unsigned];  // per flow
    bit spared[int unsigned];  // flows whose feedback is never made bad
    int unsigned link_of[int unsigned];  // bottleneck of a flow, in place of its path
    longint unsigned dropped = 0;
    longint unsigned inflated = 0;
    longint unsigned inflated_stale = 0;  // inflated past MAX_RTT, so rejected as stale
    longint unsigned junk = 0;

    atr_fb_driver fb;

    function new(atr_fb_driver fb);
      this.fb = fb;
      for (int p = 0; p < 8; p++) begin
        link_bytes_per_ns[p] = 100.0;
        link_free_ns[p] = 0.0;
        down[p] = 1'b0;
        path_delay_ns[p] = 0;
        path_packets[p] = 0;
      end
    endfunction

    function void reset();
      flight.delete();
      position.delete();
      acked.delete();
      seq.delete();
      recent.delete();
      last_ack.delete();
      spared.delete();
      link_of.delete();
      mute.delete();
      for (int p = 0; p < 8; p++) begin
        link_free_ns[p] = 0.0;
        down[p] = 1'b0;
      end
    endfunction

    function int unsigned key(int unsigned flow, int unsigned path);
      return flow * 8 + path;
    endfunction

    // Bytes of the flow's path delivered in order at the receiver, whether or not their ACK
    // reached the engine.
    function int unsigned receiver_position(int unsigned flow, int unsigned path);
      int unsigned k;
      k = key(flow, path);
      return acked.exists(k) ? acked[k] : 0;
    endfunction

    function void on_grant(grant_desc_t g, longint unsigned t);
      packet_t pk;
      real start, backlog_bytes;
      int unsigned k, p, l;
      p = int'(g.path);
      k = key(int'(g.flow), p);
      l = link_of.exists(int'(g.flow)) ? link_of[int'(g.flow)] : p;
      if (g.probe) begin
        probes++;
        if (down[p]) return;
        pk = '{flow: int'(g.flow), gen: int'(g.gen), path: p, end_pos: 0, send_t32: t[31:0],
               arrive_ns: t + delay_ns + path_delay_ns[p], marked: 1'b0, lost: 1'b0,
               dropped: 1'b0, probe: 1'b1};
        enqueue(pk);
        return;
      end
      if (!position.exists(k)) position[k] = 0;
      position[k] += 32'(g.budget);
      start = (real'(t) > link_free_ns[l]) ? real'(t) : link_free_ns[l];
      backlog_bytes = (link_free_ns[l] - real'(t)) * link_bytes_per_ns[l];
      link_free_ns[l] = start + real'(g.budget) / link_bytes_per_ns[l];
      pk.flow = int'(g.flow);
      pk.gen = int'(g.gen);
      pk.path = p;
      pk.end_pos = position[k];
      pk.send_t32 = t[31:0];
      pk.arrive_ns = longint'(link_free_ns[l]) + delay_ns + path_delay_ns[p];
      pk.marked = backlog_bytes > ecn_threshold_bytes;
      pk.lost = $urandom_range(999) < loss_per_mille;
      pk.dropped = down[p];
      pk.probe = 1'b0;
      packets++;
      path_packets[p]++;
      if (pk.marked) marked_packets++;
      if (pk.lost) lost_packets++;
      enqueue(pk);
    endfunction

    // Links, path delays and probes each arrive in their own order, so flight is kept sorted by
    // arrival (ties in grant order) and no ACK waits behind one that is due later.
    function void enqueue(packet_t pk);
      int i;
      i = flight.size();
      while (i > 0 && flight[i - 1].arrive_ns > pk.arrive_ns) i--;
      flight.insert(i, pk);
    endfunction

    function bit [15:0] next_seq(int unsigned flow);
      if (!seq.exists(flow)) seq[flow] = 16'($urandom());
      seq[flow]++;
      return seq[flow];
    endfunction

    function fb_desc_t junk_event(fb_desc_t d, longint unsigned now);
      fb_desc_t j;
      j = d;
      case ($urandom_range(3))
        0: j.kind = 3'($urandom_range(1) == 0 ? 0 : $urandom_range(7, 5));
        1: j.ts_echo = now[31:0] - 32'(max_rtt_ns) - 1 - $urandom_range(100000);
        // Before the first good event of a phase there is nothing to repeat, and a copy of this
        // event would be accepted, so a bad kind is sent instead.
        2: begin
          if (recent.size() > 0) j = recent[$urandom_range(recent.size() - 1)];
          else j.kind = 3'd0;
        end
        // The lead covers the queueing before the beat transfers, so the stamp is still ahead
        // of the engine's time when it is checked.
        default: j.ts_echo = now[31:0] + 100 + $urandom_range(1000);
      endcase
      return j;
    endfunction

    // The ACK forms of a bad beat: a malformed kind, the same ACK with a sequence number out of
    // the window behind, or the flow's last ACK again. Before the flow's first good ACK the
    // sequence window is not set, so an old number would pass, and a bad kind is sent instead.
    function fb_desc_t junk_ack(fb_desc_t d);
      fb_desc_t j;
      int unsigned form;
      j = d;
      form = $urandom_range(2);
      if (!last_ack.exists(int'(d.flow))) form = 0;
      case (form)
        0: j.kind = 3'd0;
        1: j.seq = d.seq - 16'($urandom_range(900, 40));
        default: j = last_ack[int'(d.flow)];
      endcase
      return j;
    endfunction

    // Delivers every packet whose ACK is due by time now.
    function void step(longint unsigned now);
      while (flight.size() > 0 && flight[0].arrive_ns <= now) begin
        packet_t pk;
        fb_desc_t d;
        int unsigned k;
        bit stale, bad;
        pk = flight.pop_front();
        k = key(pk.flow, pk.path);
        if (pk.dropped || (pk.probe && mute.exists(pk.flow))) continue;
        if (pk.probe) begin
          d = '0;
          d.kind = FbProbeReply;
          d.path = 3'(pk.path);
          d.flow = 16'(pk.flow);
          d.gen = 8'(pk.gen);
          d.seq = next_seq(pk.flow);
          d.ts_echo = pk.send_t32;
          fb.queue.push_back(d);
          probes_answered++;
          continue;
        end
        acked[k] = pk.end_pos;
        if (mute.exists(pk.flow)) continue;
        d = '0;
        d.kind = pk.lost ? FbNack : FbAck;
        d.ecn = pk.marked && !pk.lost;
        d.path = 3'(pk.path);
        d.flow = 16'(pk.flow);
        d.gen = 8'(pk.gen);
        d.seq = next_seq(pk.flow);
        d.pos = pk.end_pos;
        d.ts_echo = pk.send_t32;
        stale = 1'b0;
        bad = !spared.exists(pk.flow);
        if (bad && inflate_per_mille > 0 && d.kind == FbAck &&
            $urandom_range(999) < inflate_per_mille) begin
          d.ts_echo = now[31:0] - (now[31:0] - pk.send_t32) * $urandom_range(100, 2);
          inflated++;
          stale = now[31:0] - d.ts_echo > 32'(max_rtt_ns);
        end
        if (bad && drop_percent > 0 && d.kind == FbAck && $urandom_range(99) < drop_percent) begin
          dropped++;
        end else if (bad && junk_replace && junk_percent > 0 && (!junk_acks || d.kind == FbAck) &&
                     $urandom_range(99) < junk_percent) begin
          fb.queue.push_back(junk_acks ? junk_ack(d) : junk_event(d, now));
          junk++;
        end else begin
          if (stale) inflated_stale++;
          fb.queue.push_back(d);
          recent.push_back(d);
          if (recent.size() > 64) void'(recent.pop_front());
          if (d.kind == FbAck) last_ack[pk.flow] = d;
        end
        if (bad && !junk_replace && junk_percent > 0 && $urandom_range(99) < junk_percent) begin
          fb.queue.push_back(junk_event(d, now));
          junk++;
        end
        if (pk.marked && cnp_every != 0 && ++marks % cnp_every == 0) begin
          d.kind = FbCnp;
          d.ecn = 1'b0;
          d.seq = next_seq(pk.flow);
          fb.queue.push_back(d);
        end
      end
    endfunction
  endclass

  // GROUP SAMPLES
  // Sums over 100-cycle samples of two groups of 16 flows. Windows are in packets. The stall,
  // window split and ACK debt sums cover group 1 only.
  class atr_groups_tally;
    real window[2] = '{0.0, 0.0};
    longint unsigned samples = 0;
    longint unsigned stalled = 0;  // flow samples
    real stalled_window = 0.0;
    real active_window = 0.0;
    real debt = 0.0;  // receiver position less completed count, packets
    real delivered[2] = '{0.0, 0.0};  // completed bytes over the sampled cycles
    real link_bytes = 0.0;  // what one group's link carries over the same cycles
    longint unsigned timeouts = 0;
    longint unsigned window_timeouts = 0;  // over the sampled cycles
    longint unsigned path_failures = 0;

    function void add(atr_groups_tally t);
      window[0] += t.window[0];
      window[1] += t.window[1];
      samples += t.samples;
      stalled += t.stalled;
      stalled_window += t.stalled_window;
      active_window += t.active_window;
      debt += t.debt;
      delivered[0] += t.delivered[0];
      delivered[1] += t.delivered[1];
      link_bytes += t.link_bytes;
      timeouts += t.timeouts;
      window_timeouts += t.window_timeouts;
      path_failures += t.path_failures;
    endfunction

    function real mean(int unsigned group);
      return (samples == 0) ? 0.0 : window[group] / real'(samples * 16);
    endfunction

    function real above();
      return (mean(0) == 0.0) ? 0.0 : 100.0 * (mean(1) / mean(0) - 1.0);
    endfunction

    function void print(string label);
      real flow_samples;
      flow_samples = real'(samples * 16);
      $display("%s: clean group %0.3f packets, group 1 %0.3f (%0.1f%% %s)", label, mean(0),
               mean(1), (above() < 0.0) ? -above() : above(), (above() < 0.0) ? "below" : "above");
      $display("%s: group 1 stalled in %0.1f%% of samples, window %0.3f stalled and %0.3f active, ACK debt %0.3f packets per flow",
               label, (samples == 0) ? 0.0 : 100.0 * real'(stalled) / flow_samples,
               (stalled == 0) ? 0.0 : stalled_window / real'(stalled),
               (flow_samples == real'(stalled)) ? 0.0 :
                 active_window / (flow_samples - real'(stalled)),
               (samples == 0) ? 0.0 : debt / flow_samples);
      $display("%s: %0d timeouts, %0d of them in the sampled cycles, %0d path failures", label,
               timeouts, window_timeouts, path_failures);
      $display("%s: completed bytes %0.1f%% of the link in the clean group, %0.1f%% in group 1",
               label, (link_bytes == 0.0) ? 0.0 : 100.0 * delivered[0] / link_bytes,
               (link_bytes == 0.0) ? 0.0 : 100.0 * delivered[1] / link_bytes);
    endfunction
  endclass

  // SCOREBOARD
  typedef struct {
    param_flow_t pf;
    bit          skip_weight;  // a destroy publishes no defined weight
  } pf_expect_t;

  typedef struct {
    param_path_t pp;
    bit          optional;
  } pp_expect_t;

  // One published gap of a flow. An insertion may use it from cycle avail on, and must use it
  // or a later one from cycle due + 24 on.
  typedef struct {
    longint unsigned avail;
    longint unsigned due;
    int unsigned     gap;
  } gap_rec_t;

  // One history of a flow across a profile commit: the state the model reaches when each event
  // in the commit window takes the old (o) or the new (n) set, and the writes it expects.
  class atr_profile_branch;
    atr_model_flow   state;
    pf_expect_t      pf_q[$];
    pp_expect_t      pp_q[8][$];
    longint unsigned epochs = 0;  // epoch ops not yet booked in the model counters
    string           choices = "";

    function atr_profile_branch copy();
      atr_profile_branch c;
      c = new this;
      c.state = state.copy();
      return c;
    endfunction

    function bit same(atr_profile_branch o);
      if (!state.same(o.state) || epochs != o.epochs || pf_q.size() != o.pf_q.size()) return 1'b0;
      foreach (pf_q[i]) begin
        if (pf_q[i].pf != o.pf_q[i].pf || pf_q[i].skip_weight != o.pf_q[i].skip_weight) return 1'b0;
      end
      for (int p = 0; p < 8; p++) begin
        if (pp_q[p].size() != o.pp_q[p].size()) return 1'b0;
        foreach (pp_q[p][i]) begin
          if (pp_q[p][i].pp != o.pp_q[p][i].pp || pp_q[p][i].optional != o.pp_q[p][i].optional)
            return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  // An accepted event whose table writes may still be ahead, with the flow state before it, so
  // that a timer op published ahead of it can be placed before it in the model.
  typedef struct {
    fb_desc_t        d;
    longint unsigned t;
    longint unsigned cycle;
    atr_model_flow   prior;
    bit              command;
  } pend_op_t;

  // What the last insertions of a flow tell about its virtual time. The integer part of v lies
  // in [due_lo, due_hi] when an insertion could have been either a cancel or a reschedule.
  typedef struct {
    longint signed due_lo;
    longint signed due_hi;
    longint signed start_lo;  // integer start of the last grant, bounds
    longint signed start_hi;
    int unsigned   budget;
    bit            reseed;  // the last insertion was made due at once by a late write
  } insert_state_t;

  class atr_scoreboard;
    atr_model m;
    int unsigned paths;
    pf_expect_t pf_q[int unsigned][$];
    pp_expect_t pp_q[int unsigned][$];
    param_flow_t pf_pend[int unsigned][$];
    param_path_t pp_pend[int unsigned][$];
    bit cmd_busy[int unsigned];
    longint unsigned wake_cycle[int unsigned];
    longint unsigned last_insert[int unsigned];
    longint unsigned insert_bound[int unsigned];  // cycle by which that insertion has come due
    longint unsigned last_grant[int unsigned];
    int unsigned latency_hist[4];  // up to 24, 100, 1,000 cycles, above

    longint unsigned events = 0;
    longint unsigned accepted = 0;
    longint unsigned accepted_cycles = 0;
    longint unsigned last_accept_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
    longint unsigned grant_cycles = 0;
    longint unsigned pf_writes = 0;
    longint unsigned pp_writes = 0;
    longint unsigned write_errors = 0;
    longint unsigned grant_errors = 0;
    longint unsigned doorbells = 0;
    int unsigned latency[$];
    int unsigned latency_max = 0;
    bit check_latency = 1'b0;
    int trace_flow = -1;  // prints every transaction of this flow

    // insertion against the 24-cycle rule
    bit check_insert = 1'b0;
    longint unsigned now_cycle = 0;  // testbench cycle, kept by the monitor
    longint unsigned release_cycle = 0;  // cycle in which rst_ni rose
    int unsigned now_slack = 2;  // uncertainty of the engine's now against the cycle count
    int unsigned rule_cycles = 24;  // an insertion reflects every event this old
    bit pops_only = 1'b0;  // no flow is ever idle, blocked or rescheduled
    longint unsigned insert_oldest_miss = 0;  // age of the oldest event an insertion missed
    gap_rec_t gap_hist[int unsigned][$];
    insert_state_t ins_state[int unsigned];
    longint unsigned cmd_push_cycle[int unsigned];
    longint unsigned insert_checks = 0;
    longint unsigned insert_telling = 0;  // checks the superseded gap would have failed
    longint unsigned insert_fresh = 0;  // checks only a gap younger than 24 cycles fits
    longint unsigned insert_skipped = 0;
    longint unsigned insert_errors = 0;

    // profile commit windows
    atr_profile_branch branches[int unsigned][$];
    bit window_open[int unsigned];
    profile_t window_old[int unsigned];
    profile_t window_new[int unsigned];
    longint unsigned window_cycles[$];  // transfer cycles of the events in the last window
    longint unsigned window_events = 0;
    longint unsigned window_old_used = 0;
    longint unsigned window_new_used = 0;
    longint unsigned window_either = 0;  // both sets lead to the same state
    longint unsigned window_back = 0;  // old set after the new one in one history
    int unsigned branch_max = 0;
    int unsigned branch_limit = 4096;

    // timer ops
    pend_op_t pend[int unsigned][$];
    longint unsigned timer_ops = 0;
    longint unsigned timeout_ops = 0;
    longint unsigned probe_ops = 0;
    longint unsigned timer_rewinds = 0;
    longint unsigned timer_errors = 0;
    int unsigned g_lag_ns = 64;  // the event lane's view of G may trail the grant lane this long
    longint unsigned timeout_ns[int unsigned][$];  // per flow * 8 + path, times of timeouts
    longint unsigned probe_req_ns[int unsigned][$];

    // flows sharing a slot (spill)
    localparam int unsigned RepublishedWrite = 32'hFFFF_FFFF;
    int unsigned slots = 0;  // on-chip slots with spill, 0 when every flow is its own slot
    int unsigned slot_ids[int unsigned][$];  // flows ever created on each slot
    int unsigned slot_owner[int unsigned];  // flow of the last writes to each slot
    int unsigned install_left[int unsigned];  // writes of the install under way in each slot
    longint unsigned owner_switches = 0;
    longint unsigned republished = 0;  // writes of an installed flow's published values

    function new(atr_model m, int unsigned paths);
      this.m = m;
      this.paths = paths;
    endfunction

    function void reset();
      pf_q.delete();
      pp_q.delete();
      pf_pend.delete();
      pp_pend.delete();
      cmd_busy.delete();
      wake_cycle.delete();
      last_insert.delete();
      insert_bound.delete();
      last_grant.delete();
      gap_hist.delete();
      ins_state.delete();
      cmd_push_cycle.delete();
      branches.delete();
      window_open.delete();
      window_cycles.delete();
      pend.delete();
      timeout_ns.delete();
      probe_req_ns.delete();
      slot_ids.delete();
      slot_owner.delete();
      install_left.delete();
    endfunction

    // SLOTS
    // The tables are written by slot, and with spill the flow on chip changes at evicts and
    // installs that the tables do not show. The writes of one flow come as a run, because an
    // evict waits for every earlier op of the occupant and parked events replay only after the
    // install. A write goes to the flow whose due writes it matches, the current owner first,
    // then to a flow with a command in flight, whose writes are compared at its completion.
    function int unsigned slot_of(int unsigned flow);
      return (slots == 0) ? flow : flow % slots;
    endfunction

    function void add_slot_id(int unsigned flow);
      int unsigned s;
      s = slot_of(flow);
      foreach (slot_ids[s][i]) if (slot_ids[s][i] == flow) return;
      slot_ids[s].push_back(flow);
      if (!slot_owner.exists(s)) slot_owner[s] = flow;
    endfunction

    function bit pf_due(int unsigned flow, param_flow_t got);
      pf_expect_t e;
      if (branches.exists(flow)) begin
        foreach (branches[flow][i]) begin
          if (branches[flow][i].pf_q.size() == 0) continue;
          e = branches[flow][i].pf_q[0];
          if (e.skip_weight ? got.eligible == e.pf.eligible && got.gap == e.pf.gap : got == e.pf)
            return 1'b1;
        end
        return 1'b0;
      end
      if (!pf_q.exists(flow) || pf_q[flow].size() == 0) return 1'b0;
      e = pf_q[flow][0];
      return e.skip_weight ? got.eligible == e.pf.eligible && got.gap == e.pf.gap : got == e.pf;
    endfunction

    function bit writes_due(int unsigned flow, bit pf_we, param_flow_t pf_data, bit [7:0] pp_we,
                            param_path_t pp_data[8]);
      if (pf_we && !pf_due(flow, pf_data)) return 1'b0;
      for (int p = 0; p < int'(paths); p++) begin
        if (pp_we[p] && !branches.exists(flow) && !pp_explained(flow * 8 + p, pp_data[p]))
          return 1'b0;
      end
      return pf_we || pp_we != '0;
    endfunction

    // An install may publish the flow's values again as the record holds them, which are the
    // values before its oldest event whose writes are still due.
    function bit republish(int unsigned flow, bit pf_we, param_flow_t pf_data, bit [7:0] pp_we,
                           param_path_t pp_data[8]);
      atr_model_flow f;
      int unsigned n;
      if (!m.is_live(flow) || branches.exists(flow)) return 1'b0;
      f = m.flows[flow];
      n = pf_q.exists(flow) ? pf_q[flow].size() : 0;
      if (n > 0) begin
        if (!pend.exists(flow) || pend[flow].size() < n || pend[flow][pend[flow].size()-n].prior == null)
          return 1'b0;
        f = pend[flow][pend[flow].size()-n].prior;
      end
      if (pf_we && m.flow_params(f) != pf_data) return 1'b0;
      for (int p = 0; p < int'(paths); p++) begin
        if (pp_we[p] && m.path_params(f, p) != pp_data[p]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function int unsigned slot_writer(int unsigned slot, bit pf_we, param_flow_t pf_data,
                                      bit [7:0] pp_we, param_path_t pp_data[8]);
      int unsigned owner, pick;
      int unsigned matched[$], busy[$];
      bit same;
      if (slots == 0 || !slot_ids.exists(slot)) return slot;
      owner = slot_owner[slot];
      if (slot_ids[slot].size() == 1) return owner;

      // An install writes every path of the build in order, PARAM_FLOW with the last, and no
      // other op of the slot writes in between. Its writes can equal the due writes of a parked
      // event, so a lone path 0 write that republishes a flow other than the owner starts one.
      if (install_left.exists(slot) && install_left[slot] > 0) begin
        install_left[slot]--;
        republished++;
        same = republish(owner, pf_we, pf_data, pp_we, pp_data) &&
            pp_we == 8'(1 << (paths - 1 - install_left[slot])) &&
            pf_we == (install_left[slot] == 0);
        if (!same) write_errors++;
        check(same, $sformatf("install of flow %0d: write of slot %0d (PARAM_FLOW %0d, paths %b) out of order or against the values before its due writes",
                              owner, slot, pf_we, pp_we));
        return RepublishedWrite;
      end
      if (!pf_we && pp_we == 8'h01 && paths > 1) begin
        foreach (slot_ids[slot][i]) begin
          if (slot_ids[slot][i] != owner &&
              republish(slot_ids[slot][i], pf_we, pf_data, pp_we, pp_data)) begin
            install_left[slot] = paths - 1;
            republished++;
            owner_switches++;
            slot_owner[slot] = slot_ids[slot][i];
            return RepublishedWrite;
          end
        end
      end

      foreach (slot_ids[slot][i]) begin
        int unsigned f;
        f = slot_ids[slot][i];
        if (writes_due(f, pf_we, pf_data, pp_we, pp_data)) matched.push_back(f);
        else if (cmd_busy.exists(f)) busy.push_back(f);
      end
      pick = owner;
      if (matched.size() > 0) begin
        pick = matched[0];
        foreach (matched[i]) if (matched[i] == owner) pick = owner;
      end else if (busy.size() > 0) begin
        pick = busy[0];
        foreach (busy[i]) if (busy[i] == owner) pick = owner;
      end else begin
        foreach (slot_ids[slot][i]) begin
          if (republish(slot_ids[slot][i], pf_we, pf_data, pp_we, pp_data)) begin
            republished++;
            if (slot_ids[slot][i] != owner) owner_switches++;
            slot_owner[slot] = slot_ids[slot][i];
            return RepublishedWrite;
          end
        end
      end
      if (pick != owner) owner_switches++;
      slot_owner[slot] = pick;
      return pick;
    endfunction

    function void record_gap(int unsigned flow, longint unsigned avail, longint unsigned due,
                             int unsigned gap);
      gap_hist[flow].push_back('{avail: avail, due: due, gap: gap});
    endfunction

    // The flow waits for its window in the grant lane, not in the wheel: its last insertion
    // has come due and no grant has followed for a while.
    function bit parked(int unsigned flow, longint unsigned cycle);
      if (!last_insert.exists(flow) || !last_grant.exists(flow)) return 1'b0;
      return cycle > insert_bound[flow] + 48 && cycle > last_grant[flow] + 48;
    endfunction

    // A flow is blocked when it has backlog and no open path.
    function bit blocked(int unsigned flow);
      atr_model_flow f;
      if (!m.is_live(flow)) return 1'b0;
      f = m.flows[flow];
      if (f.prod - f.granted_flow == 0) return 1'b0;
      for (int p = 0; p < f.npaths; p++) begin
        if (f.eligible[p] &&
            f.granted[p] - f.completed[p] < m_open_limit(f.window[p], m.active[f.profile]))
          return 1'b0;
      end
      return 1'b1;
    endfunction

    longint unsigned fb_cycle[int unsigned];  // last transfer per flow

    function void on_feedback(fb_desc_t d, longint unsigned t, longint unsigned cycle);
      fb_result_t r;
      bit was_blocked;
      int unsigned flow;
      atr_model_flow prior;
      flow = int'(d.flow);
      fb_cycle[flow] = cycle;
      events++;
      if (branches.exists(flow)) begin
        branch_feedback(d, t, cycle);
        return;
      end
      was_blocked = blocked(flow);
      prior = m.is_live(flow) ? m.flows[flow].copy() : null;
      r = m.feedback(d, t);
      if (int'(flow) == trace_flow) begin
        $display("trace %0d: event kind %0d seq %0d pos %0d: accepted %0d cause %0d gap %0d W %0d",
                 cycle, d.kind, d.seq, d.pos, r.accepted, r.cause, r.pf.gap, r.pp.window);
      end
      if (r.ambiguous) begin
        check(1'b0, $sformatf("flow %0d: event at %0d too close to its create for the model",
                              flow, t));
      end
      if (!r.accepted) return;
      pend[flow].push_back('{d: d, t: t, cycle: cycle, prior: prior, command: 1'b0});
      if (pend[flow].size() > 64) void'(pend[flow].pop_front());
      accepted++;
      if (cycle != last_accept_cycle) accepted_cycles++;
      last_accept_cycle = cycle;
      pf_q[flow].push_back('{pf: r.pf, skip_weight: 1'b0});
      pp_q[flow*8+int'(d.path)].push_back('{pp: r.pp, optional: 1'b0});
      record_gap(flow, cycle, cycle, r.pf.gap);
      if (check_latency && was_blocked && !blocked(flow) && parked(flow, cycle) &&
          !wake_cycle.exists(flow)) begin
        wake_cycle[flow] = cycle;
        if (int'(flow) == trace_flow) $display("trace %0d: window opened", cycle);
      end
    endfunction

    function void on_doorbell(db_desc_t d, longint unsigned cycle);
      bit was_idle;
      doorbells++;
      if (int'(d.flow) == trace_flow) begin
        $display("trace %0d: doorbell count %0d: counter %0d", cycle, d.count, m.doorbell(d));
      end else begin
        void'(m.doorbell(d));
      end
    endfunction

    function void on_grant(grant_desc_t g, longint unsigned t, longint unsigned cycle,
                           longint unsigned t_offer);
      string err;
      longint unsigned choice_errors;
      grant_cycles++;
      last_grant[int'(g.flow)] = cycle;
      if (int'(g.flow) == trace_flow) begin
        $display("trace %0d: grant gen %0d path %0d budget %0d", cycle, g.gen, g.path, g.budget);
      end
      choice_errors = m.choice_errors;
      err = m.grant(g, t, t_offer);

      // Path choice mismatches are counted and judged in final_check, so that the checks
      // behind them still print.
      if (err != "" && m.choice_errors != choice_errors) begin
        if (m.choice_errors <= 5) begin
          $display("choice mismatch %0d: cycle %0d grant flow %0d: %s", m.choice_errors, cycle,
                   g.flow, err);
        end
        return;
      end
      if (err != "") begin
        grant_errors++;
        check(1'b0, $sformatf("cycle %0d grant flow %0d budget %0d: %s", cycle, g.flow, g.budget,
                              err));
      end
    endfunction

    function void compare_pf(int unsigned flow, param_flow_t got);
      pf_expect_t e;
      bit ok;
      pf_writes++;
      if (pf_q[flow].size() == 0) begin
        write_errors++;
        check(1'b0, $sformatf("PARAM_FLOW write to flow %0d with no op due", flow));
        return;
      end
      e = pf_q[flow].pop_front();
      if (e.skip_weight) ok = got.eligible == e.pf.eligible && got.gap == e.pf.gap;
      else ok = got == e.pf;
      if (!ok) write_errors++;
      check(ok, $sformatf("PARAM_FLOW flow %0d: gap %0d eligible %h weight %h score %h, model gap %0d eligible %h weight %h score %h",
                          flow, got.gap, got.eligible, got.weight, got.score, e.pf.gap,
                          e.pf.eligible, e.pf.weight, e.pf.score));
    endfunction

    function void compare_pp(int unsigned key, param_path_t got);
      pp_expect_t e;
      pp_writes++;
      while (pp_q[key].size() > 0) begin
        e = pp_q[key].pop_front();
        if (got == e.pp) begin
          check(1'b1, "PARAM_PATH write");
          return;
        end
        if (!e.optional) begin
          write_errors++;
          check(1'b0, $sformatf("PARAM_PATH flow %0d path %0d: C %0d W %0d entropy %h probing %0d probe_seq %0d, model C %0d W %0d entropy %h probing %0d probe_seq %0d",
                                key / 8, key % 8, got.completed, got.window, got.entropy,
                                got.probing, got.probe_seq, e.pp.completed, e.pp.window,
                                e.pp.entropy, e.pp.probing, e.pp.probe_seq));
          return;
        end
      end
      write_errors++;
      check(1'b0, $sformatf("PARAM_PATH write to flow %0d path %0d with no op due", key / 8,
                            key % 8));
    endfunction

    function void on_pf_write(int unsigned slot, param_flow_t data);
      if (int'(slot) == trace_flow) $display("trace: PARAM_FLOW write gap %0d", data.gap);
      if (branches.exists(slot)) branch_pf(slot, data);
      else if (cmd_busy.exists(slot)) pf_pend[slot].push_back(data);
      else compare_pf(slot, data);
    endfunction

    function void on_pp_write(int unsigned path, int unsigned slot, param_path_t data);
      if (int'(slot) == trace_flow) begin
        $display("trace: PARAM_PATH write path %0d C %0d W %0d entropy %h", path, data.completed,
                 data.window, data.entropy);
      end
      if (branches.exists(slot)) branch_pp(path, slot, data);
      else if (cmd_busy.exists(slot)) pp_pend[slot*8+path].push_back(data);
      else compare_pp(slot * 8 + path, data);
    endfunction

    // PROFILE COMMIT WINDOW
    // From the open until the close, every event of the flow is run once with each set and
    // both outcomes are kept. Table writes drop the histories they do not fit. Events after the
    // close take the active set on every history left. Commands on the flow are not allowed
    // while histories are kept.
    function void profile_window_open(int unsigned flow, profile_t old_set, profile_t new_set);
      atr_profile_branch b;
      if (!branches.exists(flow)) begin
        b = new();
        b.state = m.flows[flow];
        if (pf_q.exists(flow)) begin
          b.pf_q = pf_q[flow];
          pf_q.delete(flow);
        end
        for (int p = 0; p < int'(paths); p++) begin
          if (pp_q.exists(flow * 8 + p)) begin
            b.pp_q[p] = pp_q[flow*8+p];
            pp_q.delete(flow * 8 + p);
          end
        end
        branches[flow].push_back(b);
      end
      window_open[flow] = 1'b1;
      window_old[flow] = old_set;
      window_new[flow] = new_set;
      window_cycles.delete();
    endfunction

    function void profile_window_close(int unsigned flow);
      window_open[flow] = 1'b0;
      collapse(flow);
    endfunction

    // Returns the flow to the single model state once one history is left.
    function void collapse(int unsigned flow);
      atr_profile_branch b;
      bit seen_new;
      if (!branches.exists(flow) || branches[flow].size() != 1) return;
      if (window_open.exists(flow) && window_open[flow]) return;
      b = branches[flow][0];
      m.flows[flow] = b.state;
      if (b.pf_q.size() > 0) pf_q[flow] = b.pf_q;
      for (int p = 0; p < int'(paths); p++) begin
        if (b.pp_q[p].size() > 0) pp_q[flow*8+p] = b.pp_q[p];
      end
      m.counter[CntEpochs] += b.epochs;
      if (m.counter[CntEpochs] > 64'hFFFF_FFFF) m.counter[CntEpochs] = 64'hFFFF_FFFF;
      seen_new = 1'b0;
      for (int i = 0; i < b.choices.len(); i++) begin
        case (b.choices[i])
          "o": begin
            window_old_used++;
            if (seen_new) window_back++;
          end
          "n": begin
            window_new_used++;
            seen_new = 1'b1;
          end
          default: window_either++;
        endcase
      end
      branches.delete(flow);
    endfunction

    function void branch_feedback(fb_desc_t d, longint unsigned t, longint unsigned cycle);
      atr_profile_branch next[$], b;
      longint unsigned saved[NumCounters];
      fb_result_t r, first;
      int unsigned flow, path, ways, last;
      string choices;
      bit open, dup, differs;
      flow = int'(d.flow);
      path = int'(d.path);
      open = window_open.exists(flow) && window_open[flow];
      ways = open ? 2 : 1;
      if (open) begin
        window_events++;
        window_cycles.push_back(cycle);
      end
      saved = m.counter;
      differs = 1'b0;
      first = '0;
      foreach (branches[flow][i]) begin
        for (int k = 0; k < int'(ways); k++) begin
          b = branches[flow][i].copy();
          m.flows[flow] = b.state;
          m.profile_forced = 1'b1;
          if (!open) m.forced_profile = m.active[b.state.profile];
          else if (k == 0) m.forced_profile = window_old[flow];
          else m.forced_profile = window_new[flow];
          m.counter = saved;
          r = m.feedback(d, t);
          b.epochs += m.counter[CntEpochs] - saved[CntEpochs];
          if (r.ambiguous) begin
            check(1'b0, $sformatf("flow %0d: event at %0d too close to its create for the model",
                                  flow, t));
          end
          if (i == 0 && k == 0) first = r;
          else if (r.accepted != first.accepted || r.cause != first.cause) differs = 1'b1;
          if (r.accepted) begin
            b.pf_q.push_back('{pf: r.pf, skip_weight: 1'b0});
            b.pp_q[path].push_back('{pp: r.pp, optional: 1'b0});
          end
          if (open) b.choices = {b.choices, (k == 0) ? "o" : "n"};
          dup = 1'b0;
          foreach (next[j]) begin
            if (!dup && next[j].same(b)) begin
              dup = 1'b1;
              choices = next[j].choices;
              last = choices.len() - 1;
              if (open && choices[last] != b.choices[last]) begin
                choices.putc(last, "*");
                next[j].choices = choices;
              end
            end
          end
          if (!dup) next.push_back(b);
        end
      end
      m.profile_forced = 1'b0;
      m.counter = saved;
      check(!differs, $sformatf("flow %0d: the verdict of an event at %0d depends on the profile set",
                                flow, cycle));
      if (first.accepted) begin
        m.count(CntEvents);
        accepted++;
        if (cycle != last_accept_cycle) accepted_cycles++;
        last_accept_cycle = cycle;
      end else begin
        m.count_index(32'(first.cause));
      end
      if (next.size() > branch_limit) begin
        check(1'b0, $sformatf("flow %0d: more than %0d profile histories", flow, branch_limit));
        next = next[0:branch_limit-1];
      end
      if (next.size() > branch_max) branch_max = next.size();
      if (int'(flow) == trace_flow) begin
        $display("trace %0d: event kind %0d seq %0d in %s: accepted %0d, %0d histories", cycle,
                 d.kind, d.seq, open ? "the window" : "a history", first.accepted, next.size());
      end
      branches[flow] = next;
      m.flows[flow] = next[0].state;
    endfunction

    function void branch_pf(int unsigned flow, param_flow_t got);
      atr_profile_branch keep[$];
      pf_expect_t e;
      bit ok;
      pf_writes++;
      foreach (branches[flow][i]) begin
        if (branches[flow][i].pf_q.size() == 0) continue;
        e = branches[flow][i].pf_q[0];
        if (e.skip_weight) ok = got.eligible == e.pf.eligible && got.gap == e.pf.gap;
        else ok = got == e.pf;
        if (ok) begin
          void'(branches[flow][i].pf_q.pop_front());
          keep.push_back(branches[flow][i]);
        end
      end
      if (keep.size() == 0) begin
        // every history consumes the write, so later writes are still compared
        write_errors++;
        e = '{pf: '0, skip_weight: 1'b0};
        foreach (branches[flow][i]) begin
          if (branches[flow][i].pf_q.size() > 0) e = branches[flow][i].pf_q.pop_front();
        end
        check(1'b0, $sformatf("PARAM_FLOW flow %0d: gap %0d eligible %h weight %h fits none of %0d profile histories (last gap %0d eligible %h weight %h)",
                              flow, got.gap, got.eligible, got.weight, branches[flow].size(),
                              e.pf.gap, e.pf.eligible, e.pf.weight));
        return;
      end
      check(1'b1, "PARAM_FLOW write");
      if (int'(flow) == trace_flow) $display("trace: %0d histories fit the PARAM_FLOW write", keep.size());
      branches[flow] = keep;
      m.flows[flow] = keep[0].state;
      collapse(flow);
    endfunction

    function void branch_pp(int unsigned path, int unsigned flow, param_path_t got);
      atr_profile_branch keep[$];
      pp_expect_t e;
      bit matched;
      pp_writes++;
      e = '{pp: '0, optional: 1'b0};
      foreach (branches[flow][i]) begin
        matched = 1'b0;
        while (branches[flow][i].pp_q[path].size() > 0) begin
          e = branches[flow][i].pp_q[path].pop_front();
          if (got == e.pp) begin
            matched = 1'b1;
            break;
          end
          if (!e.optional) break;
        end
        if (matched) keep.push_back(branches[flow][i]);
      end
      if (keep.size() == 0) begin
        write_errors++;
        check(1'b0, $sformatf("PARAM_PATH flow %0d path %0d: C %0d W %0d entropy %h fits none of %0d profile histories (last C %0d W %0d)",
                              flow, path, got.completed, got.window, got.entropy,
                              branches[flow].size(), e.pp.completed, e.pp.window));
        return;
      end
      check(1'b1, "PARAM_PATH write");
      if (int'(flow) == trace_flow) begin
        $display("trace: PARAM_PATH write C %0d W %0d, %0d histories fit", got.completed,
                 got.window, keep.size());
      end
      branches[flow] = keep;
      m.flows[flow] = keep[0].state;
      collapse(flow);
    endfunction

    // Checks one insertion of a flow that holds more than a quantum of backlog. The due time
    // of a grant's insertion is (start + budget x gap) >> 24, and the start lies between the
    // last v and the engine's now, so budget x gap is bounded by the two dues. Some gap
    // published no later than 24 cycles before the insertion, or a younger one, must fit.
    function void check_insert_gap(int unsigned flow, longint unsigned cycle,
                                   longint unsigned due_cycle);
      insert_state_t st;
      profile_t prof;
      longint signed now, due, lo, hi, burst, start_lo, start_hi;
      int unsigned quantum, required, budget;
      bit fits, stale_fits, fresh_only, alt, alt_only;
      longint signed alt_lo, alt_hi;
      real product;
      string gaps;

      if (!m.is_live(flow) || !gap_hist.exists(flow) || gap_hist[flow].size() == 0) return;
      prof = m.active[m.flows[flow].profile];
      quantum = 32'd1 << m_quantum_log2_eff(prof);
      burst = longint'(prof.burst_cycles);
      now = longint'(cycle) - longint'(release_cycle) - 3;
      due = longint'(due_cycle);

      // kind of insertion
      if (!ins_state.exists(flow)) begin
        if (due > now + 3) ins_state[flow] = '{due_lo: due, due_hi: due, start_lo: now - 10,
                                               start_hi: now + 2, budget: quantum,
                                               reseed: 1'b0};
        insert_skipped++;
        return;
      end
      st = ins_state[flow];

      // A PARAM_FLOW write after a decision's read makes its queued insertion due at once, and
      // the decision's own due is lost. Accept that only with a write of the flow in the last 64
      // cycles, and take v again from the next insertion, which the pop of that node makes.
      if (pops_only && due <= now + 3 && !st.reseed) begin
        bit recent;
        recent = 1'b0;
        foreach (gap_hist[flow][i]) if (gap_hist[flow][i].avail + 64 >= cycle) recent = 1'b1;
        if (recent) begin
          ins_state[flow].reseed = 1'b1;
          insert_skipped++;
          return;
        end
      end
      if (st.reseed) begin
        ins_state[flow].due_lo = due;
        ins_state[flow].due_hi = due;
        ins_state[flow].reseed = 1'b0;
        insert_skipped++;
        return;
      end
      if (due == st.due_hi || m.backlog(flow) < 2 * quantum) begin
        insert_skipped++;
        return;
      end
      if (!pops_only && due <= now + 3) begin
        // a cancel at now keeps v, a reschedule into the past lowers it
        if (due < st.due_lo) ins_state[flow].due_lo = due;
        insert_skipped++;
        return;
      end
      if (!pops_only && due < st.due_hi) begin
        if (st.due_lo != st.due_hi) begin
          insert_skipped++;
          ins_state[flow].due_lo = due;
          ins_state[flow].due_hi = due;
          return;
        end
        // reschedule from the last grant's start and budget
        budget = st.budget;
        start_lo = st.start_lo;
        start_hi = st.start_hi;
      end else begin
        budget = quantum;
        start_lo = (st.due_lo > now - 10 - burst) ? st.due_lo : now - 10 - burst;
        if (pops_only) start_hi = now + longint'(now_slack) - burst;
        else start_hi = now + longint'(now_slack);
        if (st.due_hi + 1 > start_hi) start_hi = st.due_hi + 1;
      end
      lo = due - start_hi - 1;
      hi = due + 1 - start_lo;

      // After an insertion due at once, a later due may also come from the early pop of that
      // node, which takes the last grant's start and budget with the gap it reads.
      alt = !pops_only && st.due_lo != st.due_hi && due > st.due_hi;
      alt_lo = due - st.start_hi - 1;
      alt_hi = due + 1 - st.start_lo;
      alt_only = 1'b0;

      // gaps the insertion may use
      required = 0;
      foreach (gap_hist[flow][i]) begin
        if (gap_hist[flow][i].due + longint'(rule_cycles) <= cycle) required = i;
      end
      fits = 1'b0;
      fresh_only = 1'b1;
      gaps = "";
      foreach (gap_hist[flow][i]) begin
        if (i < required || gap_hist[flow][i].avail > cycle) continue;
        product = real'(budget) * real'(gap_hist[flow][i].gap) / 16777216.0;
        gaps = {gaps, $sformatf(" %0d@%0d%s", gap_hist[flow][i].gap, gap_hist[flow][i].due,
                                i == required ? "*" : "")};
        if (product >= real'(lo) && product <= real'(hi)) begin
          fits = 1'b1;
          if (i == required) fresh_only = 1'b0;
        end else if (alt) begin
          product = real'(st.budget) * real'(gap_hist[flow][i].gap) / 16777216.0;
          if (product >= real'(alt_lo) && product <= real'(alt_hi)) begin
            if (!fits) alt_only = 1'b1;
            fits = 1'b1;
            if (i == required) fresh_only = 1'b0;
          end
        end
      end
      if (alt_only) begin
        ins_state[flow] = '{due_lo: due, due_hi: due, start_lo: st.start_lo,
                            start_hi: st.start_hi, budget: st.budget, reseed: 1'b0};
      end else begin
        ins_state[flow] = '{due_lo: due, due_hi: due, start_lo: start_lo, start_hi: start_hi,
                            budget: budget, reseed: 1'b0};
      end
      stale_fits = 1'b1;
      if (required > 0) begin
        product = real'(budget) * real'(gap_hist[flow][required-1].gap) / 16777216.0;
        stale_fits = product >= real'(lo) && product <= real'(hi);
        if (alt && !stale_fits) begin
          product = real'(st.budget) * real'(gap_hist[flow][required-1].gap) / 16777216.0;
          stale_fits = product >= real'(alt_lo) && product <= real'(alt_hi);
        end
      end
      insert_checks++;
      if (fits && !stale_fits) insert_telling++;
      if (fits && fresh_only) insert_fresh++;
      if (!fits) begin
        insert_errors++;
        if (cycle - gap_hist[flow][required].due > insert_oldest_miss) begin
          insert_oldest_miss = cycle - gap_hist[flow][required].due;
        end
        if (insert_errors <= 40) begin
          check(1'b0, $sformatf(
                "cycle %0d flow %0d: insertion due %0d (now about %0d, last due %0d, last grant %0d) needs budget x gap in [%0d, %0d] for budget %0d; allowed gaps%s, superseded %0d",
                cycle, flow, due, now, st.due_hi, last_grant.exists(flow) ? last_grant[flow] : 0,
                lo, hi, budget, gaps, required > 0 ? gap_hist[flow][required-1].gap : 0));
        end
      end
      if (required > 1) gap_hist[flow] = gap_hist[flow][required-1:$];
    endfunction

    function void on_insert(int unsigned slot, longint unsigned cycle, longint unsigned due);
      int unsigned l;
      real spacing;
      if (slots != 0 && slot_owner.exists(slot)) slot = slot_owner[slot];
      if (check_insert) check_insert_gap(slot, cycle, due);
      last_insert[slot] = cycle;
      if (int'(slot) == trace_flow) $display("trace %0d: insert due %0d", cycle, due);
      spacing = 0.0;
      if (m.flows.exists(slot)) begin
        spacing = real'(m.flows[slot].gap) / 16777216.0 *
            real'(32'd1 << m_quantum_log2_eff(m.active[m.flows[slot].profile]));
      end
      insert_bound[slot] = cycle + longint'(spacing) + 16;
      if (!wake_cycle.exists(slot)) return;
      l = int'(cycle - wake_cycle[slot]);
      if (int'(slot) == trace_flow) $display("trace %0d: wake-up latency %0d", cycle, l);
      latency.push_back(l);
      if (l > latency_max) latency_max = l;
      latency_hist[l <= 24 ? 0 : l <= 100 ? 1 : l <= 1000 ? 2 : 3]++;
      wake_cycle.delete(slot);
    endfunction

    // COMMANDS
    function void command_start(int unsigned flow);
      if (slots != 0) add_slot_id(flow);
      cmd_busy[flow] = 1'b1;
      cmd_push_cycle[flow] = now_cycle;
    endfunction

    function cmd_result_t command_end(cmd_t c, longint unsigned t_lo, longint unsigned t_hi);
      cmd_result_t r;
      int unsigned flow;
      atr_model_flow f;
      atr_model_flow prior;
      flow = int'(c.flow);
      prior = (slots != 0 && c.op != CmdCreate && m.is_live(flow)) ? m.flows[flow].copy() : null;
      r = m.command(c, t_lo, t_hi);
      if (int'(flow) == trace_flow) begin
        $display("trace %0d: command %0d gen %0d: status %0d gap %0d", now_cycle, c.op, c.gen,
                 r.cpl.status, r.pf.gap);
      end

      // Drop the optional writes of earlier commands that never came. A create publishes the
      // same path values as a modify or destroy before it, and would otherwise be taken for one.
      for (int p = 0; p < int'(paths); p++) begin
        while (pp_q.exists(flow * 8 + p) && pp_q[flow*8+p].size() > 0 &&
               pp_q[flow*8+p][0].optional) begin
          void'(pp_q[flow*8+p].pop_front());
        end
      end

      if (r.writes) begin
        if (c.op == CmdCreate) begin
          gap_hist.delete(flow);
          ins_state.delete(flow);
        end
        if (c.op != CmdDestroy) begin
          record_gap(flow, cmd_push_cycle.exists(flow) ? cmd_push_cycle[flow] : now_cycle,
                     now_cycle, r.pf.gap);
        end
        pf_q[flow].push_back('{pf: r.pf, skip_weight: c.op == CmdDestroy});
        pend[flow].push_back('{d: '0, t: t_hi, cycle: now_cycle, prior: null, command: 1'b1});
        f = m.flows[flow];
        for (int p = 0; p < int'(paths); p++) begin
          if (c.op == CmdCreate && r.pp_valid[p]) begin
            pp_q[flow*8+p].push_back('{pp: r.pp[p], optional: 1'b0});
          end else begin
            pp_q[flow*8+p].push_back('{pp: m.path_params(f, p), optional: 1'b1});
          end
        end
      end
      cmd_busy.delete(flow);

      // A modify or destroy of a flow in host memory runs after its install, which publishes the
      // values the record holds ahead of the command's own writes.
      if (prior != null) begin
        if (pf_pend.exists(flow) && pf_pend[flow].size() > 1 &&
            pf_pend[flow][0] == m.flow_params(prior)) begin
          void'(pf_pend[flow].pop_front());
          republished++;
        end
        for (int p = 0; p < int'(paths); p++) begin
          if (pp_pend.exists(flow * 8 + p) && pp_pend[flow*8+p].size() > 1 &&
              pp_pend[flow*8+p][0] == m.path_params(prior, p)) begin
            void'(pp_pend[flow*8+p].pop_front());
          end
        end
      end
      if (pf_pend.exists(flow)) begin
        foreach (pf_pend[flow][i]) compare_pf(flow, pf_pend[flow][i]);
        pf_pend.delete(flow);
      end
      for (int p = 0; p < int'(paths); p++) begin
        if (pp_pend.exists(flow * 8 + p)) begin
          foreach (pp_pend[flow*8+p][i]) compare_pp(flow * 8 + p, pp_pend[flow*8+p][i]);
          pp_pend.delete(flow * 8 + p);
        end
      end
      return r;
    endfunction

    // TIMER OPS
    // A timer op publishes like an event but has no beat, so it shows up as table writes that
    // no queued op explains. The writes of one op land in one cycle. The op is placed before
    // every event of the flow whose writes are still due, which the lane issued after it.
    function bit pp_explained(int unsigned key, param_path_t got);
      atr_model_flow f;
      param_path_t e;
      if (!pp_q.exists(key)) return 1'b0;
      foreach (pp_q[key][i]) begin
        e = pp_q[key][i].pp;
        if (m.flows.exists(key / 8)) begin
          f = m.flows[key/8];
          if (f.entropy_open[key%8]) e.entropy = got.entropy;
        end
        if (e == got) return 1'b1;
        if (!pp_q[key][i].optional) return 1'b0;
      end
      return 1'b0;
    endfunction

    function void on_table_writes(bit pf_we, int unsigned pf_slot, param_flow_t pf_data,
                                  bit [7:0] pp_we, int unsigned pp_slot,
                                  param_path_t pp_data[8], longint unsigned t);
      bit [7:0] timer_paths;
      bit pf_taken;
      // Without the path unit probe_seq has no defined value, and the model publishes 0.
      if (!m.path_unit) begin
        for (int p = 0; p < 8; p++) pp_data[p].probe_seq = '0;
      end
      if (slots != 0) begin
        if (!pf_we && pp_we == '0) return;
        // writes of two slots in one cycle belong to two ops
        if (pf_we && pp_we != '0 && pf_slot != pp_slot) begin
          on_table_writes(pf_we, pf_slot, pf_data, '0, pp_slot, pp_data, t);
          on_table_writes(1'b0, pf_slot, pf_data, pp_we, pp_slot, pp_data, t);
          return;
        end
        pf_slot = slot_writer(pf_we ? pf_slot : pp_slot, pf_we, pf_data, pp_we, pp_data);
        pp_slot = pf_slot;
        if (pf_slot == RepublishedWrite) return;
      end
      timer_paths = '0;
      for (int p = 0; p < int'(paths); p++) begin
        if (pp_we[p] && !branches.exists(pp_slot) && !cmd_busy.exists(pp_slot) &&
            m.is_live(pp_slot) && !pp_explained(pp_slot * 8 + p, pp_data[p]) &&
            timer_candidate(pp_slot, p, pp_data[p], t)) begin
          timer_paths[p] = 1'b1;
        end
      end
      pf_taken = 1'b0;
      if (timer_paths != '0) timer_op(pp_slot, timer_paths, pf_we && pf_slot == pp_slot, pf_data,
                                      pp_data, t, pf_taken);
      if (pf_we && !pf_taken) on_pf_write(pf_slot, pf_data);
      for (int p = 0; p < int'(paths); p++) begin
        if (pp_we[p] && !timer_paths[p]) begin
          if (m.flows.exists(pp_slot) && m.flows[pp_slot].entropy_open[p]) begin
            string err;
            err = m.take_entropy(m.flows[pp_slot], p, pp_data[p].entropy);
            check(err == "", $sformatf("flow %0d: %s", pp_slot, err));
          end
          on_pp_write(p, pp_slot, pp_data[p]);
        end
      end
    endfunction

    // Whether the write can be a timer op of the path at t, in the state before the flow's
    // events whose writes are still due: a probe request publishes the next probe_seq, and a
    // timeout a C at the granted count of the last g_lag_ns.
    function bit timer_candidate(int unsigned flow, int unsigned p, param_path_t got,
                                 longint unsigned t);
      bit g_fits;
      atr_model_flow f;
      int unsigned n;
      f = m.flows[flow];
      n = pf_q.exists(flow) ? pf_q[flow].size() : 0;
      if (n > 0 && pend.exists(flow) && pend[flow].size() >= n &&
          pend[flow][pend[flow].size()-n].prior != null) begin
        f = f.copy();
        restore_lane(f, pend[flow][pend[flow].size()-n].prior);
      end
      if (m.probe_possible(f, p, t[31:0]))
        return got.probing && got.probe_seq == f.probe_seq[p] + 1'b1;
      if (!m.timeout_possible(f, p, t[31:0])) return 1'b0;
      g_fits = got.completed == f.granted[p];
      foreach (f.granted_hist[p][i]) begin
        if (t - f.granted_hist_ns[p][i] < 64'(g_lag_ns) && got.completed == f.granted_hist[p][i])
          g_fits = 1'b1;
      end
      return g_fits;
    endfunction

    function void timer_op(int unsigned flow, bit [7:0] written, bit pf_we, param_flow_t pf_data,
                           param_path_t pp_data[8], longint unsigned t, output bit pf_taken);
      atr_model_flow f;
      pend_op_t replay[$];
      int unsigned n, per_path[8], g;
      longint unsigned saved[NumCounters];
      param_flow_t pf_op;
      param_path_t pp_op;
      string what, err;
      pf_taken = 1'b0;
      f = m.flows[flow];

      // rewind to the oldest event whose writes are still due
      n = pf_q.exists(flow) ? pf_q[flow].size() : 0;
      while (pend.exists(flow) && pend[flow].size() > n) void'(pend[flow].pop_front());
      if (pend.exists(flow)) replay = pend[flow];
      if (replay.size() != n) begin
        timer_errors++;
        check(1'b0, $sformatf("flow %0d: timer op behind %0d queued writes that the model cannot place",
                              flow, n));
        return;
      end
      foreach (replay[i]) begin
        if (replay[i].command) begin
          timer_errors++;
          check(1'b0, $sformatf("flow %0d: timer op while a command's writes are due", flow));
          return;
        end
      end
      if (replay.size() > 0) begin
        timer_rewinds++;
        restore_lane(f, replay[0].prior);
      end

      // the op itself
      for (int p = 0; p < int'(paths); p++) begin
        if (!written[p]) continue;
        if (m.probe_possible(f, p, t[31:0])) begin
          m.probe_request_op(f, p, t);
          probe_ops++;
          probe_req_ns[flow*8+p].push_back(t);
          what = "probe request";
        end else if (m.timeout_possible(f, p, t[31:0])) begin
          g = f.granted[p];
          for (int i = f.granted_hist[p].size() - 1; i >= 0; i--) begin
            if (t - f.granted_hist_ns[p][i] < 64'(g_lag_ns) &&
                pp_data[p].completed == f.granted_hist[p][i]) begin
              g = f.granted_hist[p][i];
            end
          end
          m.timeout_op(f, p, t, g);
          timeout_ops++;
          timeout_ns[flow*8+p].push_back(t);
          what = "timeout";
          err = m.take_entropy(f, p, pp_data[p].entropy);
          check(err == "", $sformatf("flow %0d: %s", flow, err));
        end else begin
          timer_errors++;
          write_errors++;
          check(1'b0, $sformatf("flow %0d path %0d: PARAM_PATH write C %0d W %0d health probing %0d probe_seq %0d entropy %h with no op due (model C %0d G %0d W %0d, health %0d, timeouts %0d, progress %0d, start %0d..%0d, t32 %0d)",
                                flow, p, pp_data[p].completed, pp_data[p].window,
                                pp_data[p].probing, pp_data[p].probe_seq, pp_data[p].entropy,
                                f.completed[p], f.granted[p], f.window[p], f.health[p],
                                f.timeouts[p], f.progress[p], f.start_lo[p], f.start_hi[p],
                                t[31:0]));
          continue;
        end
        timer_ops++;
        pp_op = m.path_params(f, p);
        pp_writes++;
        if (pp_op != pp_data[p]) write_errors++;
        check(pp_op == pp_data[p],
              $sformatf("flow %0d path %0d %s: PARAM_PATH C %0d W %0d entropy %h probing %0d probe_seq %0d, model C %0d W %0d entropy %h probing %0d probe_seq %0d",
                        flow, p, what, pp_data[p].completed, pp_data[p].window,
                        pp_data[p].entropy, pp_data[p].probing, pp_data[p].probe_seq,
                        pp_op.completed, pp_op.window, pp_op.entropy, pp_op.probing,
                        pp_op.probe_seq));
      end
      if (pf_we) begin
        pf_op = m.flow_params(f);
        pf_taken = 1'b1;
        pf_writes++;
        if (pf_op != pf_data) write_errors++;
        check(pf_op == pf_data,
              $sformatf("flow %0d timer op: PARAM_FLOW gap %0d eligible %h score %h, model gap %0d eligible %h score %h",
                        flow, pf_data.gap, pf_data.eligible, pf_data.score, pf_op.gap,
                        pf_op.eligible, pf_op.score));
        record_gap(flow, now_cycle, now_cycle, pf_op.gap);
      end

      // replay the later events, whose counters are already booked
      if (replay.size() == 0) return;
      saved = m.counter;
      pend[flow].delete();
      for (int p = 0; p < 8; p++) per_path[p] = 0;
      foreach (replay[i]) per_path[replay[i].d.path]++;
      repeat (n) void'(pf_q[flow].pop_back());
      for (int p = 0; p < 8; p++) repeat (per_path[p]) void'(pp_q[flow*8+p].pop_back());
      foreach (replay[i]) begin
        fb_result_t r;
        atr_model_flow prior;
        prior = f.copy();
        r = m.feedback(replay[i].d, replay[i].t);
        check(r.accepted, $sformatf("flow %0d: event replayed after a timer op is rejected", flow));
        pend[flow].push_back('{d: replay[i].d, t: replay[i].t, cycle: replay[i].cycle,
                               prior: prior, command: 1'b0});
        pf_q[flow].push_back('{pf: r.pf, skip_weight: 1'b0});
        pp_q[flow*8+int'(replay[i].d.path)].push_back('{pp: r.pp, optional: 1'b0});
        record_gap(flow, replay[i].cycle, replay[i].cycle, r.pf.gap);
      end
      m.counter = saved;
    endfunction

    // Puts back the event-lane state of a flow and keeps its grant-lane state.
    function void restore_lane(atr_model_flow f, atr_model_flow b);
      f.seq_valid = b.seq_valid;
      f.seq_hi = b.seq_hi;
      f.seq_map = b.seq_map;
      f.tokens = b.tokens;
      f.tb_stamp_lo = b.tb_stamp_lo;
      f.tb_stamp_hi = b.tb_stamp_hi;
      f.eligible = b.eligible;
      f.flow_rate = b.flow_rate;
      f.gap = b.gap;
      f.cwnd = b.cwnd;
      f.rtt = b.rtt;
      f.epoch_lo = b.epoch_lo;
      f.inv = b.inv;
      f.rate = b.rate;
      f.completed = b.completed;
      f.completed_prev = b.completed_prev;
      f.completed_ns = b.completed_ns;
      f.window = b.window;
      f.window_prev = b.window_prev;
      f.window_ns = b.window_ns;
      f.progress = b.progress;
      f.timeouts = b.timeouts;
      f.health = b.health;
      f.health_ns = b.health_ns;
      f.probe_seq = b.probe_seq;
      f.score = b.score;
      f.score_prev = b.score_prev;
      f.eligible_pub = b.eligible_pub;
      f.eligible_prev = b.eligible_prev;
      f.publish_ns = b.publish_ns;
      f.views = b.views;
    endfunction

    // Every op's writes must have been seen once the engine is quiet.
    function void final_check();
      int unsigned missing_pf, missing_pp, pf_key, pp_key;
      missing_pf = 0;
      missing_pp = 0;
      pf_key = 0;
      pp_key = 0;
      foreach (pf_q[k]) begin
        if (pf_q[k].size() > 0) pf_key = k;
        missing_pf += pf_q[k].size();
      end
      foreach (pp_q[k]) begin
        foreach (pp_q[k][i]) begin
          if (!pp_q[k][i].optional) begin
            missing_pp++;
            pp_key = k;
          end
        end
      end
      check(missing_pf == 0, $sformatf("%0d PARAM_FLOW writes never seen (flow %0d among them)",
                                       missing_pf, pf_key));
      check(missing_pp == 0, $sformatf("%0d PARAM_PATH writes never seen (flow %0d path %0d among them)",
                                       missing_pp, pp_key / 8, pp_key % 8));
      if (m.choice_checked > 0) begin
        $display("path choice: %0d data grants checked, %0d against an uncertain view, %0d with one possible path, up to %0d credit states fit one grant (%0d kept), %0d grants dropped states, %0d mismatches",
                 m.choice_checked, m.choice_uncertain, m.choice_determined,
                 m.choice_hypotheses_max, m.credit_states, m.choice_truncated,
                 m.choice_errors);
      end
      check(m.choice_errors == 0, $sformatf("%0d of %0d data grants took another path than smooth weighted round robin",
                                            m.choice_errors, m.choice_checked));
      check(cmd_busy.size() == 0, "commands left without completion");
      check(branches.size() == 0, $sformatf("%0d flows left with more than one profile history",
                                            branches.size()));
    endfunction
  endclass

endpackage
