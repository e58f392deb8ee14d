// Control sequencer of the spill unit: table writes, evicts, installs, failures and commands.
`include "atr_assert.svh"

module atr_spill_ctl
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // fetch entries
    input logic [FetchEntries-1:0] fe_valid_i,
    input logic [ FlowIdWidth-1:0] fe_flow_i [FetchEntries],
    input logic [    GenWidth-1:0] fe_gen_i  [FetchEntries],
    input logic [FetchEntries-1:0] fe_held_i,
    input logic [    PosWidth-1:0] fe_count_i[FetchEntries],
    input logic [FetchEntries-1:0] fe_fail_i,                 // last try failed
    input logic [FetchEntries-1:0] fe_ready_i,                // record complete
    input logic [FetchEntries-1:0] fe_evict_i,                // occupant not yet evicted

    // write-back entries
    input logic [SpillWbEntries-1:0] wb_busy_i,
    input logic [SpillWbEntries-1:0] wb_unsettled_i,
    input logic [   FlowIdWidth-1:0] wb_flow_i      [SpillWbEntries],
    input logic                      wb_free_any_i,
    input logic [    WbIdxWidth-1:0] wb_free_index_i,
    input logic                      wb_fail_valid_i,
    input logic [    WbIdxWidth-1:0] wb_fail_index_i,
    input logic [   FlowIdWidth-1:0] wb_fail_flow_i,
    input logic [      GenWidth-1:0] wb_fail_gen_i,
    input logic [      PosWidth-1:0] wb_fail_count_i,

    // commands
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  spill_cmd_t cmd_i,
    output spill_cmd_e cmd_verdict_o,
    input  logic       cmd_hold_i,     // the command waits for a miss's turn

    // table reads and writes of the job's flow
    output logic                         read_o,
    output logic       [FlowIdWidth-1:0] job_flow_o,
    input  logic       [  IdRowBits-1:0] id_rdata_i,
    input  spill_res_t                   res_rdata_i,
    input  logic       [           31:0] wbc_rdata_i,
    input  logic       [   GenWidth-1:0] gen_rdata_i,  // generation of the slot's flow
    output logic                         id_we_o,
    output logic       [  IdRowBits-1:0] id_wdata_o,
    output logic                         res_we_o,
    output spill_res_t                   res_wdata_o,
    output logic                         wbc_we_o,
    output logic       [           31:0] wbc_wdata_o,
    output logic       [   GenWidth-1:0] gen_wdata_o,

    // streams and allocation
    output logic cmd_active_o,  // no other fetch entry is taken on the command's slot
    output logic [SlotWidth-1:0] cmd_slot_o,
    output logic hold_o,  // stream outputs drain ahead of an evict
    input logic outputs_empty_i,
    output logic fetch_req_o,  // a modify or destroy of a flow in host memory fetches it
    output logic reserve_o,  // no other fetch entry is taken until the command has its own
    input logic fetch_grant_i,
    output logic clear_req_o,  // bitmap bit of the job's flow
    input logic clear_grant_i,

    // evict
    output logic evict_valid_o,
    input logic evict_ready_i,
    output spill_evict_t evict_o,
    output logic [WbIdxWidth-1:0] wb_index_o,  // entry taken by the evict, or acknowledged
    output logic [31:0] wb_writebacks_o,
    output logic wb_fail_ack_o,

    // install
    output logic                                                 install_valid_o,
    input  logic                                                 install_ready_i,
    output spill_install_beat_t                                  install_o,
    output logic                                                 fbuf_re_o,
    output logic                [FetchIdxWidth+BeatIdxWidth-1:0] fbuf_raddr_o,
    input  logic                [              AxiDataWidth-1:0] fbuf_rdata_i,

    // fetch entry updates
    output logic                     fe_evicted_o,        // to the write-back wait
    output logic                     fe_install_o,        // install starts
    output logic [FetchIdxWidth-1:0] fe_install_index_o,
    output logic                     fe_installed_o,      // to the replay
    output logic                     fe_drop_o,           // parked events are dropped
    output logic [FetchIdxWidth-1:0] fe_drop_index_o,
    output logic [FetchIdxWidth-1:0] fe_index_o,          // entry of the job

    // failures
    output logic                      note_valid_o,
    input  logic                      note_ready_i,
    output note_t                     note_o,
    output logic                      failed_o,
    output logic  [AxilDataWidth-1:0] error_o,
    output logic  [    FlowIdWidth:0] live_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = 2;
  localparam logic [BeatIdxWidth-1:0] LastBeat = BeatIdxWidth'(RecordBeats - 1);

  // JOBS
  typedef enum logic [1:0] {
    JobWbFail    = 2'd0,
    JobFetchFail = 2'd1,
    JobInstall   = 2'd2,
    JobEvict     = 2'd3
  } job_e;

  typedef enum logic [3:0] {
    CtlIdle    = 4'd0,
    CtlRead    = 4'd1,
    CtlLatch   = 4'd2,
    CtlDrain   = 4'd3,
    CtlEvict   = 4'd4,
    CtlInstall = 4'd5,
    CtlNote    = 4'd6,
    CtlClear   = 4'd7,
    CtlWrite   = 4'd8,
    CtlFetch   = 4'd9,
    CtlDone    = 4'd10
  } ctl_state_e;

  ctl_state_e                     ctl_q;
  logic       [  FlowIdWidth-1:0] job_flow_q;
  logic                           ctl_read;
  logic                           ctl_cmd_active;
  logic                           hold_streams;
  logic                           ctl_clear_req;
  logic                           alloc_ctl_req;
  logic                           job_cmd_q;
  job_e                           job_q;
  cmd_op_e                        job_op_q;
  logic       [FetchIdxWidth-1:0] job_fetch_q;
  logic       [   WbIdxWidth-1:0] job_wb_q;
  logic       [     GenWidth-1:0] job_gen_q;
  logic       [     PosWidth-1:0] job_count_q;
  logic       [    IdRowBits-1:0] job_row_q;
  spill_res_t                     job_res_q;
  logic       [             31:0] job_writebacks_q;
  spill_cmd_e                     job_verdict_q;
  id_state_e                      job_state;
  logic       [  FlowIdWidth-1:0] occupant;
  logic                           job_on_chip;

  logic                           evict_done;

  logic                           pick_wb_fail;
  logic                           pick_fetch_fail;
  logic       [FetchIdxWidth-1:0] fail_index;
  logic                           pick_install;
  logic       [FetchIdxWidth-1:0] install_index;
  logic                           pick_evict;
  logic       [FetchIdxWidth-1:0] evict_index;
  logic                           pick_cmd;
  logic                           cmd_clear;
  logic                           cmd_reserve;
  logic                           fail_note;
  fe_match_t                      cancel_match;

  // JOB PICK
  // Failures go first, and a command that can go takes every other job.
  atr_spill_pick u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .idle_i           ((ctl_q == CtlIdle) && init_done_i),
      .fetch_i          (ctl_q == CtlFetch),
      .done_i           (ctl_q == CtlDone),
      .fetch_grant_i    (fetch_grant_i),
      .fe_valid_i       (fe_valid_i),
      .fe_flow_i        (fe_flow_i),
      .fe_fail_i        (fe_fail_i),
      .fe_ready_i       (fe_ready_i),
      .fe_evict_i       (fe_evict_i),
      .wb_busy_i        (wb_busy_i),
      .wb_unsettled_i   (wb_unsettled_i),
      .wb_flow_i        (wb_flow_i),
      .wb_free_any_i    (wb_free_any_i),
      .wb_fail_valid_i  (wb_fail_valid_i),
      .cmd_valid_i      (cmd_valid_i && !cmd_hold_i),
      .cmd_op_i         (cmd_i.op),
      .cmd_flow_i       (cmd_i.flow),
      .pick_wb_fail_o   (pick_wb_fail),
      .pick_fetch_fail_o(pick_fetch_fail),
      .fail_index_o     (fail_index),
      .pick_install_o   (pick_install),
      .install_index_o  (install_index),
      .pick_evict_o     (pick_evict),
      .evict_index_o    (evict_index),
      .pick_cmd_o       (pick_cmd),
      .cmd_clear_o      (cmd_clear),
      .reserve_o        (cmd_reserve)
  );

  assign job_state = id_field(job_row_q, job_flow_q);
  assign occupant = {job_res_q.tag, slot_of(job_flow_q)};
  assign job_on_chip = job_res_q.resident && job_res_q.tag == tag_of(job_flow_q);
  assign ctl_read = (ctl_q == CtlRead);
  assign ctl_cmd_active = cmd_valid_i;
  assign hold_streams = (ctl_q == CtlDrain) || (ctl_q == CtlEvict);
  assign evict_valid_o = (ctl_q == CtlEvict);
  assign evict_o = '{flow : occupant, entry: job_wb_q};
  assign evict_done = evict_valid_o && evict_ready_i;
  assign cancel_match = fe_match(job_flow_q, fe_valid_i, fe_flow_i);
  assign fail_note = (ctl_q == CtlNote);
  assign note_valid_o = fail_note;
  assign ctl_clear_req = (ctl_q == CtlClear);
  assign alloc_ctl_req = (ctl_q == CtlFetch) && !cancel_match.slot_other;
  assign cmd_ready_o = (ctl_q == CtlDone);
  assign cmd_verdict_o = job_verdict_q;

  always_comb begin
    note_o       = '0;
    note_o.kind  = RecFlowFailed;
    note_o.flow  = job_flow_q;
    note_o.gen   = job_gen_q;
    note_o.word4 = (job_q == JobWbFail) ? FailWriteBack : FailFetch;
    note_o.word5 = job_count_q;
  end

  // INSTALL STREAM
  logic                     inst_reading_q;
  logic [ BeatIdxWidth-1:0] inst_beat_q;
  logic                     inst_issued_q;
  logic [ BeatIdxWidth-1:0] inst_issued_beat_q;
  logic                     inst_read;
  logic                     inst_pop;
  logic                     inst_in_ready;
  logic [OutCountWidth-1:0] inst_count;
  logic                     inst_out_valid;
  logic [ BeatIdxWidth-1:0] inst_out_beat;
  logic [ AxiDataWidth-1:0] inst_out_data;

  assign inst_pop = install_valid_o && install_ready_i;
  assign inst_read = inst_reading_q &&
      ((inst_count + OutCountWidth'(inst_issued_q)) <
       (OutCountWidth'(OutDepth) + OutCountWidth'(inst_pop)));
  assign fbuf_re_o = inst_read;
  assign fbuf_raddr_o = {job_fetch_q, inst_beat_q};

  atr_fifo #(
      .DEPTH(OutDepth),
      .WIDTH(BeatIdxWidth + AxiDataWidth)
  ) u_install_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (inst_issued_q),
      .in_ready_o (inst_in_ready),
      .in_data_i  ({inst_issued_beat_q, fbuf_rdata_i}),
      .out_valid_o(inst_out_valid),
      .out_ready_i(install_ready_i),
      .out_data_o ({inst_out_beat, inst_out_data}),
      .count_o    (inst_count)
  );

  assign install_valid_o      = inst_out_valid;
  assign install_o.flow       = job_flow_q;
  assign install_o.held_valid = fe_held_i[job_fetch_q];
  assign install_o.held_count = fe_count_i[job_fetch_q];
  assign install_o.held_gen   = fe_gen_i[job_fetch_q];
  assign install_o.beat       = inst_out_beat;
  assign install_o.last       = inst_out_beat == LastBeat;
  assign install_o.data       = inst_out_data;

  // SEQUENCER STATE
  logic ctl_fail_write;
  logic ctl_fetch_fail_drop;
  logic wb_fail_ack;
  logic ctl_id_we;
  logic ctl_res_we;
  logic wbc_we;
  logic [31:0] wbc_wdata;
  logic [GenWidth-1:0] gen_wdata;
  spill_head_t inst_head;

  assign inst_head = spill_head_t'(fbuf_rdata_i[HeadBits-1:0]);

  always_comb begin
    ctl_id_we           = 1'b0;
    ctl_res_we          = 1'b0;
    wbc_we              = 1'b0;
    wbc_wdata           = '0;
    gen_wdata           = job_gen_q;
    wb_fail_ack         = 1'b0;
    ctl_fail_write      = 1'b0;
    ctl_fetch_fail_drop = 1'b0;

    case (ctl_q)
      CtlLatch: begin
        if (!job_cmd_q && job_q == JobInstall) begin
          ctl_res_we = 1'b1;
        end
        if (!job_cmd_q && job_q == JobWbFail && id_field(id_rdata_i, job_flow_q) != IdLive) begin
          wb_fail_ack = 1'b1;
        end
      end
      CtlEvict: begin
        ctl_res_we = evict_ready_i;
      end
      CtlInstall: begin
        if (inst_issued_q && inst_issued_beat_q == '0) begin
          wbc_we    = 1'b1;
          wbc_wdata = inst_head.writebacks;
          gen_wdata = inst_head.gen;
        end
      end
      CtlWrite: begin
        ctl_id_we = 1'b1;
        if (!job_cmd_q) begin
          ctl_fail_write = 1'b1;
          wb_fail_ack = (job_q == JobWbFail);
          ctl_fetch_fail_drop = 1'b1;
        end else if (job_op_q == CmdCreate) begin
          ctl_res_we = 1'b1;
          wbc_we = 1'b1;
        end else begin
          ctl_res_we = job_on_chip;
        end
      end
      default: begin
      end
    endcase
  end

  // TABLE WRITE DATA
  // The write data drives the macros of three table copies, so it leaves a register. It is
  // formed a cycle ahead from the job's registers, or from the row read in CtlLatch, and is 0
  // during the sweep. The ID state is written only in CtlWrite and the residency in CtlLatch
  // (install), CtlEvict and CtlWrite.
  logic       [IdRowBits-1:0] id_wdata_q;
  spill_res_t                 res_wdata_q;
  id_state_e                  id_write_state;
  logic       [IdRowBits-1:0] id_wdata_next;
  spill_res_t                 res_wdata_next;
  logic                       res_write_set;
  logic       [IdRowBits-1:0] id_write_expect;  // the data a write must carry, for the checks
  spill_res_t                 res_write_expect;

  assign id_write_state = !job_cmd_q ? IdFailed : (job_op_q == CmdCreate) ? IdLive : IdAbsent;
  assign res_write_set = (ctl_q == CtlRead) || (ctl_q != CtlDrain && !(ctl_q == CtlEvict &&
      !evict_ready_i) && job_cmd_q && job_op_q == CmdCreate);

  always_comb begin
    id_wdata_next = (ctl_q == CtlLatch) ? id_rdata_i : job_row_q;
    id_wdata_next[2*job_flow_q[IdColWidth-1:0]+:2] = id_write_state;
    if (res_write_set) begin
      res_wdata_next = '{resident: 1'b1, tag: tag_of(job_flow_q)};
    end else begin
      res_wdata_next = '{resident: 1'b0, tag: job_res_q.tag};
    end
    if (!init_done_i) begin
      id_wdata_next  = '0;
      res_wdata_next = '0;
    end
  end

  always_comb begin
    id_write_expect = job_row_q;
    id_write_expect[2*job_flow_q[IdColWidth-1:0]+:2] = id_write_state;
    res_write_expect = '{resident: 1'b0, tag: job_res_q.tag};
    if (ctl_q != CtlEvict && !(job_cmd_q && job_op_q != CmdCreate)) begin
      res_write_expect = '{resident: 1'b1, tag: tag_of(job_flow_q)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_wdata_q  <= '0;
      res_wdata_q <= '0;
    end else begin
      id_wdata_q  <= id_wdata_next;
      res_wdata_q <= res_wdata_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q              <= CtlIdle;
      job_cmd_q          <= 1'b0;
      job_q              <= JobEvict;
      job_op_q           <= CmdNone;
      job_flow_q         <= '0;
      job_fetch_q        <= '0;
      job_wb_q           <= '0;
      job_gen_q          <= '0;
      job_count_q        <= '0;
      job_row_q          <= '0;
      job_res_q          <= '0;
      job_writebacks_q   <= '0;
      job_verdict_q      <= SpillCmdGo;
      inst_reading_q     <= 1'b0;
      inst_beat_q        <= '0;
      inst_issued_q      <= 1'b0;
      inst_issued_beat_q <= '0;
    end else begin
      inst_issued_q      <= inst_read;
      inst_issued_beat_q <= inst_beat_q;
      if (inst_read) begin
        inst_beat_q <= inst_beat_q + 1'b1;
        if (inst_beat_q == LastBeat) begin
          inst_reading_q <= 1'b0;
        end
      end

      case (ctl_q)
        CtlIdle: begin
          if (!init_done_i) begin
            ctl_q <= CtlIdle;
          end else if (pick_wb_fail) begin
            ctl_q       <= CtlRead;
            job_cmd_q   <= 1'b0;
            job_q       <= JobWbFail;
            job_wb_q    <= wb_fail_index_i;
            job_flow_q  <= wb_fail_flow_i;
            job_gen_q   <= wb_fail_gen_i;
            job_count_q <= wb_fail_count_i;
          end else if (pick_fetch_fail) begin
            ctl_q       <= CtlRead;
            job_cmd_q   <= 1'b0;
            job_q       <= JobFetchFail;
            job_fetch_q <= fail_index;
            job_flow_q  <= fe_flow_i[fail_index];
            job_gen_q   <= fe_gen_i[fail_index];
            job_count_q <= fe_held_i[fail_index] ? fe_count_i[fail_index] : '0;
          end else if (pick_install) begin
            ctl_q       <= CtlRead;
            job_cmd_q   <= 1'b0;
            job_q       <= JobInstall;
            job_fetch_q <= install_index;
            job_flow_q  <= fe_flow_i[install_index];
          end else if (pick_evict) begin
            ctl_q       <= CtlRead;
            job_cmd_q   <= 1'b0;
            job_q       <= JobEvict;
            job_fetch_q <= evict_index;
            job_flow_q  <= fe_flow_i[evict_index];
          end else if (pick_cmd) begin
            ctl_q      <= CtlRead;
            job_cmd_q  <= 1'b1;
            job_op_q   <= cmd_i.op;
            job_flow_q <= cmd_i.flow;
            job_gen_q  <= cmd_i.gen;
          end
        end

        CtlRead: ctl_q <= CtlLatch;

        CtlLatch: begin
          job_row_q        <= id_rdata_i;
          job_res_q        <= res_rdata_i;
          job_writebacks_q <= wbc_rdata_i;
          ctl_q            <= CtlIdle;
          if (!job_cmd_q) begin
            case (job_q)
              JobEvict: begin
                if (res_rdata_i.resident) begin
                  ctl_q <= CtlDrain;
                end
              end
              JobInstall: begin
                ctl_q          <= CtlInstall;
                inst_reading_q <= 1'b1;
                inst_beat_q    <= '0;
              end
              default: begin
                if (id_field(id_rdata_i, job_flow_q) == IdLive) begin
                  ctl_q <= CtlNote;
                end
              end
            endcase
          end else if (!cmd_clear) begin
            // A fetch entry taken in the cycle the command was picked is seen only now, and
            // the command then waits for it like any other.
            ctl_q <= CtlIdle;
          end else begin
            ctl_q <= CtlDone;
            case (job_op_q)
              CmdCreate: begin
                if (id_field(id_rdata_i, job_flow_q) != IdAbsent) begin
                  job_verdict_q <= SpillCmdExists;
                end else if (res_rdata_i.resident) begin
                  ctl_q <= CtlDrain;
                end else begin
                  ctl_q <= CtlWrite;
                end
              end
              // A live flow in host memory is fetched first, and its generation is checked
              // once it is back on chip.
              default: begin
                if (id_field(id_rdata_i, job_flow_q) == IdFailed && job_op_q == CmdDestroy) begin
                  ctl_q <= CtlWrite;
                end else if (id_field(id_rdata_i, job_flow_q) != IdLive) begin
                  job_verdict_q <= SpillCmdNoFlow;
                end else if (!res_rdata_i.resident || res_rdata_i.tag != tag_of(job_flow_q)) begin
                  ctl_q <= CtlFetch;
                end else if (gen_rdata_i != job_gen_q) begin
                  job_verdict_q <= SpillCmdNoFlow;
                end else if (job_op_q == CmdDestroy) begin
                  ctl_q <= CtlClear;
                end else begin
                  job_verdict_q <= SpillCmdGo;
                end
              end
            endcase
          end
        end

        // The write-back entry is fixed here, as only this sequencer takes entries.
        CtlDrain: begin
          if (outputs_empty_i) begin
            ctl_q    <= CtlEvict;
            job_wb_q <= wb_free_index_i;
          end
        end

        CtlEvict: begin
          if (evict_ready_i) begin
            job_res_q.resident <= 1'b0;
            ctl_q <= job_cmd_q ? CtlWrite : CtlIdle;
          end
        end

        CtlInstall: begin
          if (inst_pop && install_o.last) begin
            ctl_q <= CtlIdle;
          end
        end

        CtlNote: begin
          if (note_ready_i) begin
            ctl_q <= CtlClear;
          end
        end

        CtlClear: begin
          if (clear_grant_i) begin
            ctl_q <= CtlWrite;
          end
        end

        CtlWrite: begin
          ctl_q <= job_cmd_q ? CtlDone : CtlIdle;
          if (job_cmd_q) begin
            if (job_op_q == CmdCreate) begin
              job_verdict_q <= SpillCmdGo;
            end else begin
              job_verdict_q <= job_on_chip ? SpillCmdGo : SpillCmdOffChip;
            end
          end
        end

        // The command is picked again once its fetch entry has installed and replayed.
        CtlFetch: ctl_q <= CtlIdle;

        CtlDone: ctl_q <= CtlIdle;

        default: ctl_q <= CtlIdle;
      endcase
    end
  end


  // FETCH ENTRY UPDATES
  assign fe_index_o = job_fetch_q;
  assign fe_evicted_o = !job_cmd_q && job_q == JobEvict &&
      ((ctl_q == CtlLatch && !res_rdata_i.resident) || evict_done);
  assign fe_install_o = pick_install;
  assign fe_install_index_o = install_index;
  assign fe_installed_o = ctl_q == CtlInstall && inst_pop && install_o.last;

  // A failure drops the flow's parked events, and so does a fetch failure found not live.
  always_comb begin
    fe_drop_o       = 1'b0;
    fe_drop_index_o = job_fetch_q;
    if (ctl_fetch_fail_drop) begin
      if (job_q == JobFetchFail) begin
        fe_drop_o = 1'b1;
      end else if (cancel_match.id_hit) begin
        fe_drop_o       = 1'b1;
        fe_drop_index_o = cancel_match.id_index;
      end
    end
    if (ctl_q == CtlLatch && !job_cmd_q && job_q == JobFetchFail && id_field(
            id_rdata_i, job_flow_q
        ) != IdLive) begin
      fe_drop_o = 1'b1;
    end
  end

  assign read_o          = ctl_read;
  assign job_flow_o      = job_flow_q;
  assign id_we_o         = ctl_id_we;
  assign id_wdata_o      = id_wdata_q;
  assign res_we_o        = ctl_res_we;
  assign res_wdata_o     = res_wdata_q;
  assign wbc_we_o        = wbc_we;
  assign wbc_wdata_o     = wbc_wdata;
  assign gen_wdata_o     = gen_wdata;
  assign cmd_slot_o      = slot_of(cmd_i.flow);
  assign reserve_o       = cmd_reserve;
  assign cmd_active_o    = ctl_cmd_active;
  assign hold_o          = hold_streams;
  assign fetch_req_o     = alloc_ctl_req;
  assign clear_req_o     = ctl_clear_req;
  assign wb_index_o      = job_wb_q;
  assign wb_writebacks_o = job_writebacks_q + 32'd1;
  assign wb_fail_ack_o   = wb_fail_ack;
  assign failed_o        = ctl_fail_write;

  // LIVE IDS AND ERROR REGISTER
  logic [    FlowIdWidth:0] live_q;
  logic [AxilDataWidth-1:0] error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      error_q <= '0;
    end else begin
      if (ctl_q == CtlWrite) begin
        if (job_cmd_q && job_op_q == CmdCreate) begin
          live_q <= live_q + 1'b1;
        end else if (job_state == IdLive) begin
          live_q <= live_q - 1'b1;
        end
      end
      if (ctl_fail_write) begin
        error_q <= {1'b1, 14'd0, job_q == JobWbFail, job_flow_q};
      end
    end
  end

  assign live_o  = live_q;
  assign error_o = error_q;

  logic unused_head;
  assign unused_head = ^{inst_head.granted, inst_head.count, inst_head.zero, inst_head.written,
                         inst_head.flow};

  // CHECKS
  `ATR_ASSUME(CmdHeld_A, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))
  `ATR_ASSERT(EvictHeld_A, evict_valid_o && !evict_ready_i |=> evict_valid_o && $stable(evict_o))
  `ATR_ASSERT(InstallHeld_A, install_valid_o && !install_ready_i |=> install_valid_o && $stable
                             (install_o))
  `ATR_ASSERT(NoteHeld_A, note_valid_o && !note_ready_i |=> note_valid_o && $stable(note_o))
  `ATR_ASSERT(InstallNoOverflow_A, inst_issued_q |-> inst_in_ready)
  `ATR_ASSERT(NoEvictOfFetching_A, evict_done |-> !fe_match(occupant, fe_valid_i, fe_flow_i).id_hit)
  `ATR_ASSERT(EvictNeedsEntry_A, evict_valid_o |-> !wb_busy_i[job_wb_q])
  `ATR_ASSERT(LiveBound_A, live_q <= (FlowIdWidth + 1)'(1 << FlowIdWidth))
  `ATR_ASSERT(FailedOnlyLive_A, ctl_fail_write |-> job_state == IdLive)
  `ATR_ASSERT(IdWriteData_A, ctl_id_we |-> id_wdata_q == id_write_expect)
  `ATR_ASSERT(ResWriteData_A, ctl_res_we |-> res_wdata_q == res_write_expect)
  `ATR_ASSERT(GoOnChip_A,
              cmd_ready_o && job_verdict_q == SpillCmdGo && job_op_q != CmdCreate |-> job_on_chip)
  `ATR_ASSERT(FetchGrantInFetch_A, fetch_grant_i |-> ctl_q == CtlFetch)
  `ATR_ASSERT(CommandInJob_A, (ctl_q != CtlIdle && job_cmd_q) |-> cmd_valid_i)

  // A turn begins only when a command completes, so it never holds a command already begun.
`ifndef SYNTHESIS
  logic cmd_begun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_begun_q <= 1'b0;
    end else if (cmd_ready_o) begin
      cmd_begun_q <= 1'b0;
    end else if (pick_cmd) begin
      cmd_begun_q <= 1'b1;
    end
  end
`endif

  `ATR_ASSERT(HoldNotBegun_A, cmd_valid_i && cmd_hold_i |-> !cmd_begun_q)

endmodule
