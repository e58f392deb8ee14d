// AXI4-Lite register block with the command and completion queues, profiles and counters.
`include "atr_assert.svh"

module atr_csr
  import atr_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned Paths = 1,
    parameter bit SpillEn = 0,
    parameter bit PathEn = 0,
    parameter bit TelEn = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       s_axil_awvalid_i,
    output logic                       s_axil_awready_o,
    input  logic     [           15:0] s_axil_awaddr_i,
    // verilator lint_off UNUSEDSIGNAL
    // The protection bits are ignored, as every register is open to every access.
    input  logic     [            2:0] s_axil_awprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       s_axil_wvalid_i,
    output logic                       s_axil_wready_o,
    input  logic     [           31:0] s_axil_wdata_i,
    input  logic     [            3:0] s_axil_wstrb_i,
    output logic                       s_axil_bvalid_o,
    input  logic                       s_axil_bready_i,
    output logic     [            1:0] s_axil_bresp_o,
    input  logic                       s_axil_arvalid_i,
    output logic                       s_axil_arready_o,
    input  logic     [           15:0] s_axil_araddr_i,
    // verilator lint_off UNUSEDSIGNAL
    // The protection bits are ignored, as every register is open to every access.
    input  logic     [            2:0] s_axil_arprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       s_axil_rvalid_o,
    input  logic                       s_axil_rready_i,
    output logic     [           31:0] s_axil_rdata_o,
    output logic     [            1:0] s_axil_rresp_o,
    input  logic                       init_done_i,
    output profile_t                   profile_o       [NumProfiles],
    output config_t                    config_o,
    output logic                       cmd_valid_o,
    input  logic                       cmd_ready_i,
    output cmd_t                       cmd_o,
    // beats at the stream ports and their decisions at the spill lookups (SpillEn)
    input  logic                       fb_beat_i,
    input  logic                       fb_decided_i,
    input  logic                       db_beat_i,
    input  logic                       db_decided_i,
    input  logic                       cpl_valid_i,
    output logic                       cpl_ready_o,
    input  cpl_t                       cpl_i,
    input  logic     [NumCounters-1:0] cnt_inc_i,
    input  logic     [BudgetWidth-1:0] grant_bytes_i,
    input  logic     [           15:0] nack_bytes_i,
    input  logic     [   PosWidth-1:0] timeout_bytes_i,
    input  logic     [            4:0] irq_set_i,
    output logic                       irq_o,
    // registers of the optional units at 0x0300 to 0x03FC
    output logic                       ext_write_o,
    output logic     [           15:0] ext_write_addr_o,
    output logic     [           31:0] ext_wdata_o,
    input  logic                       ext_write_hit_i,
    output logic     [           15:0] ext_read_addr_o,
    input  logic                       ext_read_hit_i,
    input  logic     [           31:0] ext_rdata_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned IrqBits = 5;
  localparam logic [7:0] ExtPage = 8'h03;  // address bits [15:8] of the optional units

  // writable bits
  localparam logic [31:0] Arg0Mask = 32'h7FFF_FFFF;
  localparam logic [31:0] Arg1Mask = 32'hFFFF_FF0F;

  localparam logic [31:0] BuildValue = {
    13'd0, TelEn, PathEn, SpillEn, 3'd0, 4'($clog2(Flows)), 5'(FlowSpaceLog2), 4'(Paths)
  };

  `ATR_STATIC_ASSERT(BuildFields_A, Paths >= 1 && Paths <= MaxPaths && FlowSpaceLog2 <= 16)

  // BUS STATE
  logic active_q;  // cleared by reset, set in the first cycle after it
  logic aw_full_q;
  logic [AxilAddrWidth-1:0] aw_addr_q;
  logic w_full_q;
  logic [AxilDataWidth-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_full_q;
  logic [AxilAddrWidth-1:0] ar_addr_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [AxilDataWidth-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic write_exec;
  logic read_exec;

  // REGISTERS
  config_t config_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [31:0] arg0_q;
  logic [31:0] arg1_q;
  logic [31:0] arg2_q;
  logic [31:0] counter_q[NumCounters];

  // WRITE DECODE
  logic write_hit;
  logic write_strobe_ok;
  logic write_apply;
  logic write_clock_scale;
  logic write_max_rtt;
  logic write_seq_ahead;
  logic write_quantum;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_arg0;
  logic write_arg1;
  logic write_arg2;
  logic write_push;
  logic write_commit;
  logic write_clear;
  logic write_shadow;
  logic write_ext;
  logic push_refused;

  // QUEUES
  logic cmd_push;
  logic cmd_push_ready;
  cmd_t cmd_push_data;
  logic cmd_head_valid;
  logic cmd_head_open;
  logic [QueueCountWidth-1:0] cmd_count;
  logic cpl_head_valid;
  cpl_t cpl_head;
  logic cpl_pop;
  logic [QueueCountWidth-1:0] cpl_count;
  logic cpl_push;

  // READ DECODE
  logic read_hit;
  logic [31:0] read_data;
  logic read_cpl_data;
  logic [31:0] shadow_rdata;
  logic [31:0] active_rdata;

  // EVENTS
  logic counter_clear;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  // CHANNEL CAPTURE
  assign s_axil_awready_o = active_q && !aw_full_q;
  assign s_axil_wready_o = active_q && !w_full_q;
  assign s_axil_arready_o = active_q && !ar_full_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  // A write goes first once its address is held, so a read that arrives with or after the
  // address waits for the data beat.
  assign write_exec = aw_full_q && w_full_q && !b_valid_q && !r_valid_q;
  assign read_exec = ar_full_q && !aw_full_q && !b_valid_q && !r_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      ar_full_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RespOkay;
    end else begin
      active_q <= 1'b1;

      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_full_q <= 1'b1;
      end else if (write_exec) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_full_q <= 1'b1;
      end else if (write_exec) begin
        w_full_q <= 1'b0;
      end

      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_full_q <= 1'b1;
      end else if (read_exec) begin
        ar_full_q <= 1'b0;
      end

      if (write_exec) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= (write_apply && !push_refused) ? RespOkay : RespSlverr;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end

      if (read_exec) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_hit ? read_data : '0;
        r_resp_q  <= read_hit ? RespOkay : RespSlverr;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid_i && s_axil_awready_o) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (s_axil_wvalid_i && s_axil_wready_o) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
    if (s_axil_arvalid_i && s_axil_arready_o) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  // WRITE DECODE
  always_comb begin
    write_clock_scale = 1'b0;
    write_max_rtt     = 1'b0;
    write_seq_ahead   = 1'b0;
    write_quantum     = 1'b0;
    write_irq_status  = 1'b0;
    write_irq_enable  = 1'b0;
    write_arg0        = 1'b0;
    write_arg1        = 1'b0;
    write_arg2        = 1'b0;
    write_push        = 1'b0;
    write_commit      = 1'b0;
    write_clear       = 1'b0;
    write_shadow      = 1'b0;
    write_ext         = 1'b0;

    if (aw_addr_q[1:0] == 2'b00) begin
      case (aw_addr_q)
        RegClockScale:    write_clock_scale = 1'b1;
        RegMaxRtt:        write_max_rtt = 1'b1;
        RegSeqAhead:      write_seq_ahead = 1'b1;
        RegIrqStatus:     write_irq_status = 1'b1;
        RegIrqEnable:     write_irq_enable = 1'b1;
        RegCmdArg0:       write_arg0 = 1'b1;
        RegCmdArg1:       write_arg1 = 1'b1;
        RegCmdArg2:       write_arg2 = 1'b1;
        RegCmdPush:       write_push = 1'b1;
        RegProfileCommit: write_commit = 1'b1;
        RegCounterClear:  write_clear = 1'b1;
        default: begin
          write_quantum = (aw_addr_q[15:5] == RegClassQuantum[15:5]);
          write_shadow  = (aw_addr_q[15:10] == RegShadowBase[15:10]) && (aw_addr_q[5:2] <= 4'(ProfileWords - 1));
          write_ext = (aw_addr_q[15:8] == ExtPage) && ext_write_hit_i;
        end
      endcase
    end
  end

  assign write_hit = write_clock_scale || write_max_rtt || write_seq_ahead || write_quantum ||
      write_irq_status || write_irq_enable || write_arg0 || write_arg1 || write_arg2 ||
      write_push || write_commit || write_clear || write_shadow || write_ext;
  assign write_strobe_ok = (w_strb_q == 4'hF);
  assign write_apply = write_exec && write_hit && write_strobe_ok;
  assign push_refused = write_push && !cmd_push_ready;

  // OPTIONAL UNITS
  // A unit claims only its own addresses, so the page of a unit left out of the build reads
  // as unmapped.
  assign ext_write_o = write_apply && write_ext;
  assign ext_write_addr_o = aw_addr_q;
  assign ext_wdata_o = w_data_q;
  assign ext_read_addr_o = ar_addr_q;

  // GLOBAL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q.clock_scale <= ClockScaleReset;
      config_q.max_rtt_ns  <= MaxRttReset;
      config_q.seq_ahead   <= SeqAheadReset;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        config_q.class_quantum[c] <= ClassQuantumReset;
      end
      irq_enable_q <= '0;
      arg0_q <= '0;
      arg1_q <= '0;
      arg2_q <= '0;
    end else if (write_apply) begin
      if (write_clock_scale) begin
        config_q.clock_scale <= w_data_q;
      end
      if (write_max_rtt) begin
        config_q.max_rtt_ns <= w_data_q[RttWidth-1:0];
      end
      if (write_seq_ahead) begin
        config_q.seq_ahead <= w_data_q[SeqWidth-1:0];
      end
      if (write_quantum) begin
        config_q.class_quantum[aw_addr_q[4:2]] <= w_data_q[QuantumWidth-1:0];
      end
      if (write_irq_enable) begin
        irq_enable_q <= w_data_q[IrqBits-1:0];
      end
      if (write_arg0) begin
        arg0_q <= w_data_q & Arg0Mask;
      end
      if (write_arg1) begin
        arg1_q <= w_data_q & Arg1Mask;
      end
      if (write_arg2) begin
        arg2_q <= w_data_q;
      end
    end
  end

  assign config_o = config_q;

  // INTERRUPT
  // A set wins over a clear of the same bit in one cycle.
  always_comb begin
    irq_set = irq_set_i;
    irq_set[IrqCompletion] = irq_set_i[IrqCompletion] || cpl_push;
    irq_set[IrqCmdOverflow] = irq_set_i[IrqCmdOverflow] ||
        (write_exec && write_strobe_ok && push_refused);
    irq_clear = (write_apply && write_irq_status) ? w_data_q[IrqBits-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // COMMAND QUEUE
  always_comb begin
    cmd_push_data          = '0;
    cmd_push_data.op       = cmd_op_e'(w_data_q[1:0]);
    cmd_push_data.flow     = arg0_q[15:0];
    cmd_push_data.gen      = arg0_q[23:16];
    cmd_push_data.profile  = arg0_q[27:24];
    cmd_push_data.class_id = arg0_q[30:28];
    cmd_push_data.npaths   = arg1_q[3:0];
    cmd_push_data.tag      = arg1_q[15:8];
    cmd_push_data.entropy  = arg1_q[31:16];
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      cmd_push_data.weight[p] = arg2_q[WeightWidth*p+:WeightWidth];
    end
  end

  assign cmd_push = write_apply && write_push && cmd_push_ready;

  atr_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(cmd_t))
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_push_ready),
      .in_data_i  (cmd_push_data),
      .out_valid_o(cmd_head_valid),
      .out_ready_i(cmd_valid_o && cmd_ready_i),
      .out_data_o (cmd_o),
      .count_o    (cmd_count)
  );

  assign cmd_valid_o = cmd_head_valid && cmd_head_open;

  // COMMANDS AFTER EARLIER BEATS
  // With the spill unit a command leaves the queue only once every feedback and doorbell beat
  // that transferred up to the address handshake of its push has been decided by the unit's
  // lookups. Each entry counts down the beats it still waits for. Beats are decided in port
  // order, so every entry counts down with each decision, and the count taken at the address
  // handshake is the number of beats then between the port and the decision.
  if (SpillEn) begin : gen_push_order
    localparam int unsigned OpenWidth = 3;  // at most 4 feedback and 2 doorbell beats open
    localparam int unsigned QueueIdxWidth = $clog2(QueueDepth);

    typedef struct packed {
      logic [OpenWidth-1:0] fb;
      logic [OpenWidth-1:0] db;
    } open_t;

    open_t open_q;  // beats transferred and not yet decided
    open_t open_next;
    open_t aw_open_q;  // the same at the pending write's address handshake
    open_t entry_open_q[QueueDepth];
    logic [QueueIdxWidth-1:0] head_q;
    logic [QueueIdxWidth-1:0] tail_q;
    logic aw_take;

    function automatic open_t decide(open_t open, logic fb, logic db);
      open_t left;
      left.fb = (fb && open.fb != '0) ? open.fb - 1'b1 : open.fb;
      left.db = (db && open.db != '0) ? open.db - 1'b1 : open.db;
      return left;
    endfunction

    assign aw_take      = s_axil_awvalid_i && s_axil_awready_o;
    assign open_next.fb = open_q.fb + OpenWidth'(fb_beat_i) - OpenWidth'(fb_decided_i);
    assign open_next.db = open_q.db + OpenWidth'(db_beat_i) - OpenWidth'(db_decided_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q    <= '0;
        aw_open_q <= '0;
        head_q    <= '0;
        tail_q    <= '0;
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          entry_open_q[i] <= '0;
        end
      end else begin
        open_q <= open_next;
        if (aw_take) begin
          aw_open_q <= open_next;
        end else begin
          aw_open_q <= decide(aw_open_q, fb_decided_i, db_decided_i);
        end
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          entry_open_q[i] <= decide(entry_open_q[i], fb_decided_i, db_decided_i);
        end
        if (cmd_push) begin
          entry_open_q[tail_q] <= decide(aw_open_q, fb_decided_i, db_decided_i);
          tail_q               <= tail_q + 1'b1;
        end
        if (cmd_valid_o && cmd_ready_i) begin
          head_q <= head_q + 1'b1;
        end
      end
    end

    assign cmd_head_open = entry_open_q[head_q] == '0;

    `ATR_ASSERT(FbOpenBound_A, open_q.fb <= OpenWidth'(4))
    `ATR_ASSERT(DbOpenBound_A, open_q.db <= OpenWidth'(2))
    `ATR_ASSERT(FbDecisionOpened_A, fb_decided_i |-> open_q.fb != '0)
    `ATR_ASSERT(DbDecisionOpened_A, db_decided_i |-> open_q.db != '0)
    logic [QueueIdxWidth-1:0] queued;  // entries by the pointers, 0 for a full queue

    assign queued = tail_q - head_q;

    `ATR_ASSERT(QueueAligned_A, cmd_count == QueueCountWidth'(queued) ||
                                (cmd_count == QueueCountWidth'(QueueDepth) && queued == '0))
  end else begin : gen_push_free
    assign cmd_head_open = 1'b1;

    logic unused_beats;
    assign unused_beats = ^{fb_beat_i, fb_decided_i, db_beat_i, db_decided_i};
  end

  // COMPLETION QUEUE
  assign cpl_push = cpl_valid_i && cpl_ready_o;
  assign cpl_pop  = read_exec && read_cpl_data && cpl_head_valid;

  atr_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(cpl_t))
  ) u_cpl_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_valid_i),
      .in_ready_o (cpl_ready_o),
      .in_data_i  (cpl_i),
      .out_valid_o(cpl_head_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head),
      .count_o    (cpl_count)
  );

  // PROFILES
  atr_csr_profiles u_profiles (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write_apply && write_shadow),
      .write_profile_i(aw_addr_q[9:6]),
      .write_word_i   (aw_addr_q[5:2]),
      .write_data_i   (w_data_q),
      .commit_i       ((write_apply && write_commit) ? w_data_q[NumProfiles-1:0] : '0),
      .read_profile_i (ar_addr_q[9:6]),
      .read_word_i    (ar_addr_q[5:2]),
      .shadow_rdata_o (shadow_rdata),
      .active_rdata_o (active_rdata),
      .profile_o      (profile_o)
  );

  // COUNTERS
  // A clear drops the increments of its own cycle.
  assign counter_clear = write_apply && write_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        counter_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        if (counter_clear) begin
          counter_q[i] <= '0;
        end else if (cnt_inc_i[i]) begin
          if (i == int'(CntGrantBytesLow)) begin
            counter_q[i] <= counter_q[i] + 32'(grant_bytes_i);
          end else if (i == int'(CntNackBytes)) begin
            counter_q[i] <= counter_q[i] + 32'(nack_bytes_i);
          end else if (i == int'(CntTimeoutBytes)) begin
            counter_q[i] <= counter_q[i] + timeout_bytes_i;
          end else if (counter_q[i] != '1) begin
            counter_q[i] <= counter_q[i] + 32'd1;
          end
        end
      end
    end
  end

  // READ DECODE
  always_comb begin
    read_hit      = 1'b1;
    read_data     = '0;
    read_cpl_data = 1'b0;

    if (ar_addr_q[1:0] != 2'b00) begin
      read_hit = 1'b0;
    end else begin
      case (ar_addr_q)
        RegId: read_data = IdValue;
        RegVersion: read_data = VersionValue;
        RegBuild: read_data = BuildValue;
        RegStatus: read_data[0] = init_done_i;
        RegClockScale: read_data = config_q.clock_scale;
        RegMaxRtt: read_data[RttWidth-1:0] = config_q.max_rtt_ns;
        RegSeqAhead: read_data[SeqWidth-1:0] = config_q.seq_ahead;
        RegIrqStatus: read_data[IrqBits-1:0] = irq_status_q;
        RegIrqEnable: read_data[IrqBits-1:0] = irq_enable_q;
        RegCmdArg0: read_data = arg0_q;
        RegCmdArg1: read_data = arg1_q;
        RegCmdArg2: read_data = arg2_q;
        RegCmdStatus: begin
          read_data[4:0] = 5'(cmd_count);
          read_data[8]   = !cmd_push_ready;
        end
        RegCplData: begin
          read_cpl_data = 1'b1;
          if (cpl_head_valid) begin
            read_data = {cpl_head.flow, cpl_head.tag, 2'b00, cpl_head.op, cpl_head.status, 1'b1};
          end
        end
        RegCplStatus: read_data[4:0] = 5'(cpl_count);
        // Write-only registers read as 0.
        RegCmdPush, RegProfileCommit, RegCounterClear: read_data = '0;
        default: begin
          if (ar_addr_q[15:5] == RegClassQuantum[15:5]) begin
            read_data[QuantumWidth-1:0] = config_q.class_quantum[ar_addr_q[4:2]];
          end else if (ar_addr_q[15:7] == RegCounterBase[15:7]) begin
            read_data = counter_q[{1'b0, ar_addr_q[6:2]}];
          end else if (ar_addr_q[15:7] == RegCounterBase2[15:7]) begin
            read_data = counter_q[{1'b1, ar_addr_q[6:2]}];
          end else if (ar_addr_q[15:10] == RegShadowBase[15:10] && ar_addr_q[5:2] <= 4'(ProfileWords - 1)) begin
            read_data = shadow_rdata;
          end else if (ar_addr_q[15:10] == RegActiveBase[15:10] && ar_addr_q[5:2] <= 4'(ProfileWords - 1)) begin
            read_data = active_rdata;
          end else if (ar_addr_q[15:8] == ExtPage && ext_read_hit_i) begin
            read_data = ext_rdata_i;
          end else begin
            read_hit = 1'b0;
          end
        end
      endcase
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(BValidHeld_A, b_valid_q && !s_axil_bready_i |=> b_valid_q && $stable(b_resp_q))
  `ATR_ASSERT(RValidHeld_A, r_valid_q && !s_axil_rready_i |=> r_valid_q && $stable(r_data_q)
                            && $stable(r_resp_q))
  `ATR_ASSERT(OneAccess_A, !(b_valid_q && r_valid_q))
  `ATR_ASSERT(OneExec_A, !(write_exec && read_exec))
  `ATR_ASSERT(ReadyAfterReset_A,
              !active_q |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)
  `ATR_ASSERT(CmdPushReady_A, cmd_push |-> cmd_push_ready)
  `ATR_ASSERT(CplPopValid_A, cpl_pop |-> cpl_head_valid)
  `ATR_ASSERT(OneDecode_A, $onehot0({write_clock_scale, write_max_rtt, write_seq_ahead,
                                     write_quantum, write_irq_status, write_irq_enable, write_arg0,
                                     write_arg1, write_arg2, write_push, write_commit, write_clear,
                                     write_shadow, write_ext}))
  `ATR_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `ATR_ASSUME(AwStable_M, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable
                          (s_axil_awaddr_i))
  `ATR_ASSUME(WStable_M, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i && $stable
                         (s_axil_wdata_i) && $stable(s_axil_wstrb_i))
  `ATR_ASSUME(ArStable_M, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable
                          (s_axil_araddr_i))

endmodule
