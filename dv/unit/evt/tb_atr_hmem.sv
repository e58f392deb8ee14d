// AXI4 master against host memory slaves of several handshake orders and latencies.
module tb_atr_hmem;

  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned Sources = WriteSources;
  localparam int unsigned BurstsPerSource[Sources] = '{400, 2000};
  localparam int unsigned Reads = 400;
  localparam longint unsigned SpillBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned RingBase = 64'h0000_0080_0000_0000;
  localparam longint unsigned Watchdog = 3_000_000;

  typedef enum int unsigned {
    ModeAwAfterW,  // AWREADY only after WVALID of its burst, WREADY only after an AWVALID
    ModeWFirst,  // WREADY high from reset, AWREADY rare
    ModeSlow,  // long ready stalls and long response latencies
    ModeFast,  // every ready high, responses at once
    ModeRandom  // a bit of everything, with gaps in the sources' data
  } mode_e;

  mode_e mode = ModeRandom;
  string mode_name;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  logic        [Sources-1:0] wr_req_valid;
  logic        [Sources-1:0] wr_req_ready;
  host_req_t                 wr_req         [Sources];
  logic        [Sources-1:0] wr_data_valid;
  logic        [Sources-1:0] wr_data_ready;
  host_wbeat_t               wr_data        [Sources];
  logic        [Sources-1:0] wr_resp_valid;
  logic        [Sources-1:0] wr_resp_ready;
  logic        [        1:0] wr_resp;
  logic                      rd_req_valid;
  logic                      rd_req_ready;
  host_req_t                 rd_req;
  logic                      rd_data_valid;
  logic                      rd_data_ready;
  host_rbeat_t               rd_data;

  logic                      awvalid;
  logic                      awready = 1'b0;
  logic        [        3:0] awid;
  logic        [       63:0] awaddr;
  logic        [        7:0] awlen;
  logic        [        2:0] awsize;
  logic        [        1:0] awburst;
  logic                      wvalid;
  logic                      wready = 1'b0;
  logic        [      255:0] wdata;
  logic        [       31:0] wstrb;
  logic                      wlast;
  logic                      bvalid = 1'b0;
  logic                      bready;
  logic        [        3:0] bid = '0;
  logic        [        1:0] bresp = '0;
  logic                      arvalid;
  logic                      arready = 1'b0;
  logic        [        3:0] arid;
  logic        [       63:0] araddr;
  logic        [        7:0] arlen;
  logic        [        2:0] arsize;
  logic        [        1:0] arburst;
  logic                      rvalid = 1'b0;
  logic                      rready;
  logic        [        3:0] rid = '0;
  logic        [      255:0] rdata = '0;
  logic        [        1:0] rresp = '0;
  logic                      rlast = 1'b0;

  atr_hmem u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_ready_i(wr_resp_ready),
      .wr_resp_o      (wr_resp),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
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
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast)
  );

  // SETTINGS OF THE MODE
  int unsigned aw_pct;  // chance of a ready in a cycle
  int unsigned w_pct;
  int unsigned ar_pct;
  int unsigned r_pct;
  int unsigned stall_pct;  // chance per 1,000 cycles of a stretch with every ready low
  int unsigned stall_max;
  int unsigned lat_max;  // write response and read data latency, cycles
  int unsigned err_pct;
  int unsigned gap_pct;  // sources leave a data cycle empty
  int unsigned sink_pct;  // sources take a response or read beat
  bit strict;  // every source beat is offered at once, so WVALID is checked for waiting

  function automatic void set_mode();
    aw_pct = 100;
    w_pct = 100;
    ar_pct = 100;
    r_pct = 100;
    stall_pct = 0;
    stall_max = 0;
    lat_max = 0;
    err_pct = 0;
    gap_pct = 0;
    sink_pct = 100;
    strict = 1'b1;
    case (mode)
      ModeAwAfterW: begin
        aw_pct = 60;
        w_pct = 60;
        lat_max = 40;
        err_pct = 5;
      end
      ModeWFirst: begin
        aw_pct = 3;
        lat_max = 40;
      end
      ModeSlow: begin
        aw_pct = 5;
        w_pct = 5;
        ar_pct = 5;
        r_pct = 10;
        stall_pct = 2;
        stall_max = 2000;
        lat_max = 3000;
        err_pct = 5;
        sink_pct = 20;
      end
      ModeFast: ;
      default: begin
        aw_pct = 50;
        w_pct = 50;
        ar_pct = 50;
        r_pct = 50;
        stall_pct = 5;
        stall_max = 200;
        lat_max = 200;
        err_pct = 5;
        gap_pct = 30;
        sink_pct = 70;
        strict = 1'b0;
      end
    endcase
  endfunction

  // WRITE SOURCES
  // Each source makes its bursts ahead of time and offers them in order, beat 0 together with
  // the request, as the ring and the spill unit do.
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    logic [255:0] data[$];
    logic [31:0] strb[$];
  } burst_t;

  burst_t made[Sources][$];  // bursts made and not yet presented at the port
  int unsigned made_count[Sources];
  int unsigned req_next[Sources];  // index of the next burst to request, in made order
  burst_t req_list[Sources][$];  // bursts requested or to request
  int unsigned beat_burst[Sources];  // position in req_list of the beat offered
  int unsigned beat_index[Sources];
  int unsigned resp_count[Sources];
  logic [1:0] resp_expect[Sources][$];
  bit sources_on = 1'b0;

  function automatic burst_t make_burst(int unsigned s);
    burst_t b;
    b.len = (s == SourceSpillWrite) ? 15 : 0;
    if (s == SourceSpillWrite) begin
      b.addr = SpillBase + 64'd512 * 64'($urandom_range(0, 65535));
    end else begin
      b.addr = RingBase + 64'd32 * 64'($urandom_range(0, 4095));
    end
    for (int unsigned k = 0; k <= b.len; k++) begin
      b.data.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                        $urandom});
      b.strb.push_back(s == SourceSpillWrite ? '1 : 32'($urandom));
    end
    return b;
  endfunction

  function automatic void sources_reset();
    for (int unsigned s = 0; s < Sources; s++) begin
      made[s].delete();
      req_list[s].delete();
      resp_expect[s].delete();
      made_count[s] = 0;
      req_next[s] = 0;
      beat_burst[s] = 0;
      beat_index[s] = 0;
      resp_count[s] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !sources_on) begin
      wr_req_valid  <= '0;
      wr_data_valid <= '0;
      wr_resp_ready <= '0;
    end else begin
      for (int unsigned s = 0; s < Sources; s++) begin
        // handshakes of the cycle that ends
        if (wr_req_valid[s] && wr_req_ready[s]) begin
          req_next[s]++;
        end
        if (wr_data_valid[s] && wr_data_ready[s]) begin
          if (beat_index[s] == req_list[s][beat_burst[s]].len) begin
            beat_burst[s]++;
            beat_index[s] = 0;
          end else begin
            beat_index[s]++;
          end
        end
        if (wr_resp_valid[s] && wr_resp_ready[s]) begin
          if (resp_expect[s].size() == 0) begin
            check(1'b0, $sformatf("source %0d: response with no burst outstanding", s));
          end else begin
            logic [1:0] r;
            r = resp_expect[s].pop_front();
            check(wr_resp == r, $sformatf("source %0d: response %0d, the slave sent %0d", s,
                                          wr_resp, r));
          end
          resp_count[s]++;
        end

        // make the next burst
        if (made_count[s] < BurstsPerSource[s] && req_list[s].size() < req_next[s] + 3) begin
          burst_t b;
          b = make_burst(s);
          req_list[s].push_back(b);
          made[s].push_back(b);
          made_count[s]++;
        end

        // request, held until taken
        wr_req_valid[s] <= req_next[s] < req_list[s].size();
        if (req_next[s] < req_list[s].size()) begin
          wr_req[s] <= '{
              id: AxiIdWidth'(s),
              addr: req_list[s][req_next[s]].addr,
              len: AxiLenWidth'(req_list[s][req_next[s]].len)
          };
        end

        // data, the next beat in order
        if (beat_burst[s] < req_list[s].size() && $urandom_range(1, 100) > gap_pct) begin
          wr_data_valid[s] <= 1'b1;
          wr_data[s] <= '{
              data: req_list[s][beat_burst[s]].data[beat_index[s]],
              strb: req_list[s][beat_burst[s]].strb[beat_index[s]],
              last: beat_index[s] == req_list[s][beat_burst[s]].len
          };
        end else begin
          wr_data_valid[s] <= 1'b0;
        end
        wr_resp_ready[s] <= $urandom_range(1, 100) <= sink_pct;
      end
    end
  end

  // READ SOURCE AND SINK
  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int unsigned len;
  } read_t;

  read_t read_list[$];
  read_t read_open[16][$];  // per ID, in request order
  int unsigned read_next = 0;
  int unsigned read_beat[16];
  int unsigned reads_done = 0;

  function automatic logic [255:0] host_word(longint unsigned addr);
    return {8{32'(addr) ^ 32'(addr >> 32) ^ 32'h5A5A_0000}};
  endfunction

  function automatic void reads_reset();
    read_list.delete();
    read_next = 0;
    reads_done = 0;
    for (int unsigned i = 0; i < 16; i++) begin
      read_open[i].delete();
      read_beat[i] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !sources_on) begin
      rd_req_valid  <= 1'b0;
      rd_data_ready <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        read_open[read_list[read_next].id].push_back(read_list[read_next]);
        read_next++;
      end
      if (rd_data_valid && rd_data_ready) begin
        int unsigned i;
        i = 32'(rd_data.id);
        if (read_open[i].size() == 0) begin
          check(1'b0, $sformatf("read beat of ID %0d with no read open (cycle %0d, %0d requested, %0d done)", i, cycle, read_next, reads_done));
        end else begin
          read_t r;
          r = read_open[i][0];
          check(rd_data.data == host_word(r.addr + 64'd32 * 64'(read_beat[i])) &&
                rd_data.last == (read_beat[i] == r.len), $sformatf(
                "read ID %0d beat %0d at %h", i, read_beat[i], r.addr));
          if (read_beat[i] == r.len) begin
            void'(read_open[i].pop_front());
            read_beat[i] = 0;
            reads_done++;
          end else begin
            read_beat[i]++;
          end
        end
      end
      if (read_list.size() < Reads && read_list.size() < read_next + 2) begin
        read_t r;
        r.id = 4'($urandom_range(0, 15));
        r.addr = SpillBase + 64'd512 * 64'($urandom_range(0, 65535));
        r.len = 15;
        read_list.push_back(r);
      end
      rd_req_valid <= read_next < read_list.size();
      if (read_next < read_list.size()) begin
        rd_req <= '{
            id: read_list[read_next].id,
            addr: read_list[read_next].addr,
            len: AxiLenWidth'(read_list[read_next].len)
        };
      end
      rd_data_ready <= $urandom_range(1, 100) <= sink_pct;
    end
  end

  // HOST MEMORY SLAVE
  // Bursts are followed from the cycle their address is first presented. A beat must belong
  // to a burst presented in an earlier cycle, and its response waits for both the address
  // handshake and the last beat.
  typedef struct {
    logic [3:0] id;
    longint unsigned seq;
    longint unsigned shown_at;
    burst_t want;
    int unsigned beats;
  } shown_t;

  typedef struct {
    longint unsigned seq;
    longint unsigned ready_at;
    logic [1:0] resp;
  } bpend_t;

  typedef struct {
    read_t req;
    longint unsigned ready_at;
    longint unsigned order;
  } rpend_t;

  shown_t shown[$];  // presented and not all beats taken
  bpend_t bpend[16][$];
  rpend_t rpend[16][$];
  longint unsigned aw_presented = 0;
  longint unsigned aw_accepted = 0;
  longint unsigned w_bursts = 0;  // bursts whose last beat was taken
  bit aw_shown_q = 1'b0;
  bit w_seen[longint unsigned];  // WVALID seen for the burst of this presentation number
  longint unsigned stall_until = 0;
  int r_active = -1;
  int unsigned r_beat = 0;
  longint unsigned b_last_seq = 0;
  longint unsigned ar_count = 0;
  int unsigned early_beats = 0;
  int unsigned early_bursts = 0;
  int unsigned b_reorders = 0;
  int unsigned r_reorders = 0;
  int unsigned writes_done = 0;

  // handshake payloads held while waiting
  logic aw_wait_q = 1'b0;
  logic w_wait_q = 1'b0;
  logic ar_wait_q = 1'b0;
  logic [80:0] aw_held_q;
  logic [288:0] w_held_q;
  logic [80:0] ar_held_q;

  function automatic void slave_reset();
    shown.delete();
    w_seen.delete();
    for (int unsigned i = 0; i < 16; i++) begin
      bpend[i].delete();
      rpend[i].delete();
    end
    aw_presented = 0;
    aw_accepted = 0;
    w_bursts = 0;
    aw_shown_q = 1'b0;
    r_active = -1;
    r_beat = 0;
    writes_done = 0;
    b_last_seq = 0;
    ar_count = 0;
  endfunction

  function automatic bit ready_roll(int unsigned pct);
    return cycle >= stall_until && $urandom_range(1, 100) <= pct;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      // master outputs held while waiting, and idle until the init sweep ends
      if (aw_wait_q) check(awvalid && {awid, awaddr, awlen, awsize, awburst} == aw_held_q,
                           "AW changed before its handshake");
      if (w_wait_q) check(wvalid && {wdata, wstrb, wlast} == w_held_q,
                          "W changed before its handshake");
      if (ar_wait_q) check(arvalid && {arid, araddr, arlen, arsize, arburst} == ar_held_q,
                           "AR changed before its handshake");
      aw_wait_q <= awvalid && !awready;
      w_wait_q  <= wvalid && !wready;
      ar_wait_q <= arvalid && !arready;
      aw_held_q <= {awid, awaddr, awlen, awsize, awburst};
      w_held_q  <= {wdata, wstrb, wlast};
      ar_held_q <= {arid, araddr, arlen, arsize, arburst};
      if (!init_done) begin
        check(!awvalid && !wvalid && !arvalid, "master valid before the init sweep ends");
      end

      // data: the beat belongs to the oldest burst presented before this cycle
      if (wvalid) begin
        if (shown.size() == 0) begin
          check(1'b0, "WVALID before the address of its burst was presented");
        end else begin
          w_seen[shown[0].seq] = 1'b1;
        end
      end else if (strict && shown.size() != 0 && shown[0].shown_at + 2 <= cycle &&
                   init_done) begin
        check(1'b0, $sformatf("burst %0d presented at cycle %0d, no WVALID at cycle %0d",
                              shown[0].seq, shown[0].shown_at, cycle));
      end
      if (wvalid && wready && shown.size() != 0) begin
        shown_t b;
        b = shown[0];
        check(wdata == b.want.data[b.beats] && wstrb == b.want.strb[b.beats] &&
              wlast == (b.beats == b.want.len), $sformatf(
              "ID %0d beat %0d of the burst at %h", b.id, b.beats, b.want.addr));
        if (b.seq >= aw_accepted) begin
          early_beats++;
        end
        shown[0].beats++;
        if (wlast) begin
          bpend_t p;
          p.seq = b.seq;
          p.ready_at = cycle + 64'($urandom_range(0, lat_max));
          p.resp = ($urandom_range(1, 100) <= err_pct) ? 2'($urandom_range(2, 3)) : 2'b00;
          bpend[b.id].push_back(p);
          if (b.seq >= aw_accepted) begin
            early_bursts++;
          end
          void'(shown.pop_front());
          w_bursts++;
        end
      end

      // address, checked against its source when first presented
      if (awvalid && !aw_shown_q) begin
        shown_t b;
        int unsigned s;
        s = 32'(awid);
        check(awsize == 3'd5 && awburst == 2'b01, "32-byte beats in INCR bursts");
        if (s >= Sources || made[s].size() == 0) begin
          check(1'b0, $sformatf("address with ID %0d that no source made", s));
        end else begin
          b.want = made[s].pop_front();
          check(awaddr == b.want.addr && 32'(awlen) == b.want.len, $sformatf(
                "ID %0d address %h length %0d, expected %h length %0d", s, awaddr, awlen,
                b.want.addr, b.want.len));
          b.id = awid;
          b.seq = aw_presented;
          b.shown_at = cycle;
          b.beats = 0;
          shown.push_back(b);
        end
        aw_presented++;
      end
      aw_shown_q = awvalid && !awready;
      if (awvalid && awready) begin
        aw_accepted++;
      end

      // read addresses
      if (arvalid && arready) begin
        rpend_t p;
        check(arsize == 3'd5 && arburst == 2'b01, "32-byte read beats in INCR bursts");
        p.req = '{id: arid, addr: araddr, len: 32'(arlen)};
        p.ready_at = cycle + 64'($urandom_range(0, lat_max));
        p.order = ar_count++;
        rpend[arid].push_back(p);
      end

      // write responses, by ID in order, across IDs in any order
      if (bvalid && bready) begin
        writes_done++;
      end
      if (!bvalid || bready) begin
        automatic int unsigned due[$];
        for (int unsigned i = 0; i < 16; i++) begin
          if (bpend[i].size() != 0 && bpend[i][0].ready_at <= cycle &&
              bpend[i][0].seq < aw_accepted) begin
            due.push_back(i);
          end
        end
        if (due.size() != 0 && cycle >= stall_until) begin
          int unsigned i;
          bpend_t p;
          i = due[$urandom_range(0, due.size() - 1)];
          p = bpend[i].pop_front();
          if (p.seq < b_last_seq) begin
            b_reorders++;
          end
          b_last_seq = p.seq;
          bvalid <= 1'b1;
          bid <= 4'(i);
          bresp <= p.resp;
          resp_expect[i].push_back(p.resp);
        end else begin
          bvalid <= 1'b0;
        end
      end

      // read data, one burst at a time, bursts of different IDs in any order
      if (rvalid && rready) begin
        if (rlast) begin
          r_active = -1;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!rvalid || rready) begin
        if (r_active < 0) begin
          automatic int unsigned due[$];
          for (int unsigned i = 0; i < 16; i++) begin
            if (rpend[i].size() != 0 && rpend[i][0].ready_at <= cycle) due.push_back(i);
          end
          if (due.size() != 0 && ready_roll(r_pct)) begin
            r_active = int'(due[$urandom_range(0, due.size() - 1)]);
            foreach (due[k]) begin
              if (rpend[due[k]][0].order < rpend[r_active][0].order) begin
                r_reorders++;
                break;
              end
            end
          end
        end
        if (r_active >= 0 && ready_roll(r_pct)) begin
          rpend_t p;
          p = rpend[r_active][0];
          rvalid <= 1'b1;
          rid <= 4'(r_active);
          rdata <= host_word(p.req.addr + 64'd32 * 64'(r_beat));
          rresp <= 2'b00;
          rlast <= r_beat == p.req.len;
          if (r_beat == p.req.len) void'(rpend[r_active].pop_front());
        end else begin
          rvalid <= 1'b0;
        end
      end

      // readies of the mode
      if (stall_pct != 0 && cycle >= stall_until && $urandom_range(1, 1000) <= stall_pct) begin
        stall_until = cycle + 64'($urandom_range(1, stall_max));
      end
      arready <= ready_roll(ar_pct);
      case (mode)
        ModeAwAfterW: begin
          // AWREADY for the next address only once its beats were seen, WREADY only while
          // an address is presented for the beat
          awready <= (w_seen.exists(aw_accepted) || w_bursts > aw_accepted) && ready_roll(aw_pct);
          wready <= (aw_presented > w_bursts) && ready_roll(w_pct);
        end
        ModeWFirst: begin
          awready <= ready_roll(aw_pct);
          wready <= 1'b1;
        end
        default: begin
          awready <= ready_roll(aw_pct);
          wready <= ready_roll(w_pct);
        end
      endcase
    end
  end

  // STIMULUS
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // The models are cleared while the reset is seen by every process, so no handshake of the
  // cycle before lands in them.
  task automatic start(int unsigned init_cycles);
    sources_on = 1'b0;
    init_done <= 1'b0;
    rst_n <= 1'b0;
    wait_cycles(2);
    sources_reset();
    reads_reset();
    slave_reset();
    wait_cycles(1);
    rst_n <= 1'b1;
    sources_on = 1'b1;
    wait_cycles(init_cycles);
    init_done <= 1'b1;
  endtask

  function automatic bit all_done();
    for (int unsigned s = 0; s < Sources; s++) begin
      if (resp_count[s] != BurstsPerSource[s]) return 1'b0;
    end
    return reads_done == Reads;
  endfunction

  initial begin
    if ($value$plusargs("MODE=%s", mode_name)) begin
      case (mode_name)
        "aw_after_w": mode = ModeAwAfterW;
        "w_first": mode = ModeWFirst;
        "slow": mode = ModeSlow;
        "fast": mode = ModeFast;
        "random": mode = ModeRandom;
        default: begin
          check(1'b0, $sformatf("unknown mode %s", mode_name));
          report();
        end
      endcase
    end
    set_mode();
    $display("mode %s", mode.name());

    // traffic cut by a reset in the middle of a burst, whose bursts are then forgotten
    start(20);
    wait_cycles(1000);
    for (int unsigned c = 0; c < 200_000 && !(aw_presented >= 8 && wvalid && !wlast); c++) begin
      @(posedge clk);
    end
    check(aw_presented >= 8 && wvalid, $sformatf("%0d addresses before the reset",
                                                 aw_presented));
    start(64);

    // the full run
    while (!all_done()) begin
      @(posedge clk);
    end
    wait_cycles(lat_max + 100);
    check(!bvalid && !rvalid && shown.size() == 0, "nothing left in the slave");
    for (int unsigned s = 0; s < Sources; s++) begin
      check(resp_expect[s].size() == 0 && made[s].size() == 0, $sformatf(
            "source %0d: every burst presented and answered", s));
    end
    $display("%0d write bursts, %0d reads by cycle %0d", writes_done, reads_done, cycle);
    $display("%0d beats and %0d whole bursts taken before their address handshake",
             early_beats, early_bursts);
    $display("%0d write responses and %0d read bursts reordered across IDs", b_reorders,
             r_reorders);
    check(writes_done == BurstsPerSource[0] + BurstsPerSource[1], "every write answered");
    if (mode inside {ModeAwAfterW, ModeWFirst, ModeRandom}) begin
      check(early_bursts > 50, $sformatf("%0d bursts complete before their address handshake",
                                         early_bursts));
    end
    if (mode != ModeFast) begin
      check(b_reorders > 10 && r_reorders > 10, "responses reordered across IDs");
    end
    report();
  end

  initial begin
    wait (cycle == Watchdog);
    watchdog_expired("tb_atr_hmem", 32'(Watchdog));
  end

endmodule
