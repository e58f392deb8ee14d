// Ring part of the reference model: trace records matched to sampled events.

  // RING REFERENCE MODEL
  // A trace record is matched by content to a sampled event of its flow, so the order across
  // flows stays free. Records of one flow follow the order of its events, and a matched event
  // retires every earlier event of the flow. Sampling choices of a spell: bit 0 the spell's own
  // value with the count restarted, bit 1 the previous value with its count carried on, bit 2
  // the previous value restarted. Bits 1 and 2 apply only to a spell ended within a few tens of
  // cycles by the next TEL_SAMPLE write.
  typedef struct {
    bit [7:0]        gen;
    bit [2:0]        path;
    longint unsigned t_ns;  // beat transfer
    longint unsigned index;  // accepted events of the spell up to this one
    int unsigned     spell;
    bit [2:0]        choices;  // sampling choices that sample this event
    bit [31:0]       payload[4];
    bit [31:0]       payload_mask[4];
  } trace_event_t;

  class atr_ring_model;
    trace_event_t events[int unsigned][$];  // sampled events per flow, under any choice
    bit [2:0] spell_allowed[int unsigned];  // choices the specification leaves open
    bit [2:0] spell_fit[int unsigned];  // choices every matched record agrees with
    longint unsigned spell_due[int unsigned][3];  // samples of each spell under each choice
    string spell_first[int unsigned];  // first record that narrowed the spell's choices
    longint unsigned received = 0;
    longint unsigned traces = 0;
    longint unsigned mismatches = 0;
    bit [255:0] path_log[$];  // path and coalesced records in ring order
    longint unsigned sampled[$];  // event index of each trace record in ring order
    longint unsigned last_ns = 0;
    bit last_trace = 1'b0;  // the records read so far with time last_ns
    bit last_notice = 1'b0;
    bit quiet = 1'b0;

    function void fail(string what);
      mismatches++;
      if (mismatches <= 10 && !quiet) atr_tb_pkg::check(1'b0, $sformatf("ring record %0d: %s", received - 1, what));
    endfunction

    function void open_spell(int unsigned spell);
      spell_allowed[spell] = 3'b111;
      spell_fit[spell] = 3'b111;
      for (int c = 0; c < 3; c++) spell_due[spell][c] = 0;
    endfunction

    function void add_event(int unsigned flow, trace_event_t e);
      if (!spell_allowed.exists(e.spell)) open_spell(e.spell);
      for (int c = 0; c < 3; c++) if (e.choices[c]) spell_due[e.spell][c]++;
      events[flow].push_back(e);
    endfunction

    function bit [2:0] choices_left(int unsigned spell);
      return spell_allowed.exists(spell) ? spell_allowed[spell] & spell_fit[spell] : 3'b001;
    endfunction

    // Checks that each spell's records agree with one allowed choice and returns the range of
    // samples due over the choices left.
    function void samples_due(output longint unsigned low, output longint unsigned high);
      low = 0;
      high = 0;
      foreach (spell_allowed[s]) begin
        bit [2:0] left;
        longint unsigned l, h;
        left = choices_left(s);
        if (left == 0) begin
          fail($sformatf("spell %0d: records fit no sampling choice the specification allows (choices %b, allowed %b, first narrowed by %s)",
                         s, spell_fit[s], spell_allowed[s], spell_first[s]));
          left = 3'b001;
        end
        l = 64'hFFFF_FFFF_FFFF_FFFF;
        h = 0;
        for (int c = 0; c < 3; c++) begin
          if (left[c] && spell_due[s][c] < l) l = spell_due[s][c];
          if (left[c] && spell_due[s][c] > h) h = spell_due[s][c];
        end
        low += l;
        high += h;
      end
    endfunction

    function bit fits(trace_event_t e, bit [255:0] rec);
      bit [31:0] w[8];
      for (int i = 0; i < 8; i++) w[i] = rec[32*i+:32];
      if (w[1][7:0] != e.gen || w[1][10:8] != e.path || {w[3], w[2]} < e.t_ns) return 0;
      for (int i = 0; i < 4; i++) begin
        if ((w[4+i] & e.payload_mask[i]) != (e.payload[i] & e.payload_mask[i])) return 0;
      end
      return 1;
    endfunction

    function string show(bit [255:0] rec);
      return $sformatf("type %0d flag %0d flow %0d gen %0d path %0d time %0d payload %h %h %h %h",
                       rec[7:0], rec[8], rec[31:16], rec[39:32], rec[42:40], rec[127:64],
                       rec[159:128], rec[191:160], rec[223:192], rec[255:224]);
    endfunction

    // Takes one record read from the ring, with the time of its last write to host memory.
    function void take(bit [255:0] rec, longint unsigned write_ns);
      longint unsigned t;
      int unsigned flow, k;
      bit found;
      received++;
      t = rec[127:64];
      flow = int'(rec[31:16]);

      // time order
      if (received > 1 && t < last_ns) fail($sformatf("%s made before the record ahead of it (time %0d)", show(rec), last_ns));
      if (t > write_ns) fail($sformatf("%s has a time after its write at %0d ns", show(rec), write_ns));
      if (received == 1 || t != last_ns) begin
        last_trace = 1'b0;
        last_notice = 1'b0;
      end
      last_ns = t;

      if (rec[7:0] != 8'd5) begin
        path_log.push_back(rec);
        if (!rec[8] && rec[7:0] inside {8'd1, 8'd2, 8'd3}) begin
          if (last_trace) fail($sformatf("%s shares its time with a trace record", show(rec)));
          last_notice = 1'b1;
        end
        return;
      end

      // trace record
      traces++;
      if (last_trace) fail($sformatf("%s shares its time with another trace record", show(rec)));
      if (last_notice) fail($sformatf("%s shares its time with a notification record", show(rec)));
      last_trace = 1'b1;
      found = 1'b0;
      k = 0;
      if (!rec[8] && events.exists(flow)) begin
        foreach (events[flow][i]) begin
          if ((events[flow][i].choices & choices_left(events[flow][i].spell)) != 0 &&
              fits(events[flow][i], rec)) begin
            found = 1'b1;
            k = i;
            break;
          end
        end
      end
      if (!found) begin
        fail($sformatf("%s matches no sampled event of its flow after its last matched one (%0d left, next %s)",
                       show(rec), events.exists(flow) ? events[flow].size() : 0,
                       (events.exists(flow) && events[flow].size() > 0) ?
                       $sformatf("path %0d time %0d payload %h %h %h %h", events[flow][0].path,
                                 events[flow][0].t_ns, events[flow][0].payload[0],
                                 events[flow][0].payload[1], events[flow][0].payload[2],
                                 events[flow][0].payload[3]) : "none"));
        return;
      end
      sampled.push_back(events[flow][k].index);
      begin
        int unsigned spell;
        spell = events[flow][k].spell;
        if (spell_allowed.exists(spell)) begin
          if ((spell_fit[spell] & ~events[flow][k].choices) != 0 && spell_first[spell] == "") begin
            spell_first[spell] = show(rec);
          end
          spell_fit[spell] &= events[flow][k].choices;
        end
      end
      for (int i = 0; i <= int'(k); i++) void'(events[flow].pop_front());
    endfunction
  endclass
