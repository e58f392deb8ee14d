// Event ring in host memory with its registers, batches, producer index and interrupt coalescing.
`include "atr_assert.svh"

module atr_evt
  import atr_pkg::*;
  import atr_host_pkg::*;
#(
    parameter int unsigned Flows = 4096
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] time_ns_i,
    input logic                 init_done_i,

    // notifications, one per clock, never held back
    input logic  note_valid_i,
    input note_t note_i,

    // registers 0x0340 to 0x036C
    input  logic                     reg_write_i,
    input  logic [AxilAddrWidth-1:0] reg_write_addr_i,
    input  logic [AxilDataWidth-1:0] reg_wdata_i,
    output logic                     reg_write_hit_o,
    input  logic [AxilAddrWidth-1:0] reg_read_addr_i,
    output logic                     reg_read_hit_o,
    output logic [AxilDataWidth-1:0] reg_rdata_o,

    // write source of the host memory master (AXI ID 1)
    output logic                           req_valid_o,
    input  logic                           req_ready_i,
    output host_req_t                      req_o,
    output logic                           data_valid_o,
    input  logic                           data_ready_i,
    output host_wbeat_t                    data_o,
    input  logic                           resp_valid_i,
    output logic                           resp_ready_o,
    input  logic        [AxiRespWidth-1:0] resp_i,

    output logic                   irq_ring_o,
    output logic                   irq_error_o,
    output logic [NumCounters-1:0] cnt_inc_o
);

  localparam int unsigned SizeWidth = 5;
  localparam int unsigned FreeWidth = RingSizeMax + 1;
  localparam int unsigned BaseWidth = AxiAddrWidth - RecordOffsetWidth;
  localparam int unsigned IndexWidth = AxiAddrWidth - 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned PendingWidth = 6;
  localparam logic [AxiIdWidth-1:0] RingId = AxiIdWidth'(SourceRing);

  // REGISTERS
  logic [ BaseWidth-1:0] base_q;
  logic [ SizeWidth-1:0] size_q;
  logic                  enable_q;
  logic                  error_q;
  logic                  restart_q;  // base or size written since the ring last started
  logic [  PosWidth-1:0] prod_q;
  logic [  PosWidth-1:0] cons_q;
  logic [IndexWidth-1:0] index_addr_q;
  logic [          15:0] coal_count_q;
  logic [          31:0] coal_time_q;
  logic [          31:0] coal_min_q;

  logic                  write_base_lo;
  logic                  write_base_hi;
  logic                  write_size;
  logic                  write_ctrl;
  logic                  write_cons;
  logic                  write_index_lo;
  logic                  write_index_hi;
  logic                  write_coal_count;
  logic                  write_coal_time;
  logic                  write_coal_min;
  logic                  start_ring;

  always_comb begin
    write_base_lo    = 1'b0;
    write_base_hi    = 1'b0;
    write_size       = 1'b0;
    write_ctrl       = 1'b0;
    write_cons       = 1'b0;
    write_index_lo   = 1'b0;
    write_index_hi   = 1'b0;
    write_coal_count = 1'b0;
    write_coal_time  = 1'b0;
    write_coal_min   = 1'b0;
    case (reg_write_addr_i)
      RegRingBaseLo:  write_base_lo = 1'b1;
      RegRingBaseHi:  write_base_hi = 1'b1;
      RegRingSize:    write_size = 1'b1;
      RegRingCtrl:    write_ctrl = 1'b1;
      RegRingCons:    write_cons = 1'b1;
      RegRingIndexLo: write_index_lo = 1'b1;
      RegRingIndexHi: write_index_hi = 1'b1;
      RegCoalCount:   write_coal_count = 1'b1;
      RegCoalTime:    write_coal_time = 1'b1;
      RegCoalMin:     write_coal_min = 1'b1;
      default:        ;
    endcase
  end

  assign reg_write_hit_o = write_base_lo || write_base_hi || write_size || write_ctrl ||
      write_cons || write_index_lo || write_index_hi || write_coal_count || write_coal_time ||
      write_coal_min;

  // Writing 1 to a disabled ring clears the error. After reset, or after a new base or size,
  // the ring starts again at index 0.
  assign start_ring = reg_write_i && write_ctrl && reg_wdata_i[0] && !enable_q;

  // SENDER STATE
  typedef enum logic [1:0] {
    SendIdle,
    SendRecords,
    SendIndex,
    SendIndexWait
  } send_e;

  send_e                     send_q;
  logic  [QueuePtrWidth-1:0] head_q;
  logic  [   BatchWidth-1:0] batch_len_q;
  logic  [   BatchWidth-1:0] read_count_q;
  logic  [   BatchWidth-1:0] resp_count_q;
  logic                      failed_q;
  logic                      resp_fire;
  logic                      resp_bad;
  logic                      deliver;
  logic                      batch_start;
  logic  [   BatchWidth-1:0] batch_len;

  // FREE SLOTS
  // The free count is registered and is not used in the cycle after a change of the
  // producer or consumer index or the size, when it is one cycle old.
  logic  [    SizeWidth-1:0] size_eff;
  logic  [    FreeWidth-1:0] ring_len;
  logic  [     PosWidth-1:0] occupancy;
  logic  [    FreeWidth-1:0] free_q;
  logic                      free_stale_q;
  logic                      ring_change;

  always_comb begin
    if (size_q < SizeWidth'(RingSizeMin)) begin
      size_eff = SizeWidth'(RingSizeMin);
    end else if (size_q > SizeWidth'(RingSizeMax)) begin
      size_eff = SizeWidth'(RingSizeMax);
    end else begin
      size_eff = size_q;
    end
  end

  assign ring_len = FreeWidth'(1'b1) << size_eff;
  assign occupancy = prod_q - cons_q;
  assign ring_change = deliver || start_ring || (reg_write_i && (write_cons || write_size));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '0;
      free_stale_q <= 1'b1;
    end else begin
      free_q <= (occupancy >= PosWidth'(ring_len)) ? '0 : ring_len - FreeWidth'(occupancy);
      free_stale_q <= ring_change;
    end
  end

  // REGISTER WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q       <= '0;
      size_q       <= SizeWidth'(RingSizeMin);
      enable_q     <= 1'b0;
      error_q      <= 1'b0;
      restart_q    <= 1'b1;
      prod_q       <= '0;
      cons_q       <= '0;
      index_addr_q <= '0;
      coal_count_q <= 16'd1;
      coal_time_q  <= 32'd10_000;
      coal_min_q   <= '0;
    end else begin
      if (reg_write_i) begin
        if (write_base_lo) begin
          base_q[31-RecordOffsetWidth:0] <= reg_wdata_i[31:RecordOffsetWidth];
        end
        if (write_base_hi) begin
          base_q[BaseWidth-1:32-RecordOffsetWidth] <= reg_wdata_i;
        end
        if (write_size) begin
          size_q <= reg_wdata_i[SizeWidth-1:0];
        end
        if (write_ctrl) begin
          enable_q <= reg_wdata_i[0];
        end
        if (write_cons) begin
          cons_q <= reg_wdata_i;
        end
        if (write_index_lo) begin
          index_addr_q[29:0] <= reg_wdata_i[31:2];
        end
        if (write_index_hi) begin
          index_addr_q[IndexWidth-1:30] <= reg_wdata_i;
        end
        if (write_coal_count) begin
          coal_count_q <= reg_wdata_i[15:0];
        end
        if (write_coal_time) begin
          coal_time_q <= reg_wdata_i;
        end
        if (write_coal_min) begin
          coal_min_q <= reg_wdata_i;
        end
        if (write_base_lo || write_base_hi || write_size) begin
          restart_q <= 1'b1;
        end
      end

      if (start_ring) begin
        error_q   <= 1'b0;
        restart_q <= 1'b0;
        if (restart_q) begin
          prod_q <= '0;
          cons_q <= '0;
        end
      end else if (deliver) begin
        prod_q <= prod_q + PosWidth'(batch_len_q);
      end

      // An error response wins over a write of the enable bit in the same cycle.
      if (resp_bad) begin
        enable_q <= 1'b0;
        error_q  <= 1'b1;
      end
    end
  end

  // REGISTER READS
  logic [QueuePtrWidth-1:0] alloc;
  logic [QueuePtrWidth-1:0] written;
  logic                     flag_any;

  always_comb begin
    reg_read_hit_o = 1'b1;
    reg_rdata_o    = '0;
    case (reg_read_addr_i)
      RegRingBaseLo:  reg_rdata_o = {base_q[31-RecordOffsetWidth:0], {RecordOffsetWidth{1'b0}}};
      RegRingBaseHi:  reg_rdata_o = base_q[BaseWidth-1:32-RecordOffsetWidth];
      RegRingSize:    reg_rdata_o[SizeWidth-1:0] = size_q;
      RegRingCtrl:    reg_rdata_o[0] = enable_q;
      RegRingProd:    reg_rdata_o = prod_q;
      RegRingCons:    reg_rdata_o = cons_q;
      RegRingIndexLo: reg_rdata_o = {index_addr_q[29:0], 2'b00};
      RegRingIndexHi: reg_rdata_o = index_addr_q[IndexWidth-1:30];
      RegCoalCount:   reg_rdata_o[15:0] = coal_count_q;
      RegCoalTime:    reg_rdata_o = coal_time_q;
      RegCoalMin:     reg_rdata_o = coal_min_q;
      RegRingStatus: begin
        reg_rdata_o[0]   = enable_q;
        reg_rdata_o[1]   = error_q;
        reg_rdata_o[8:2] = alloc - head_q;
        reg_rdata_o[9]   = flag_any;
        reg_rdata_o[10]  = (send_q != SendIdle);
      end
      default:        reg_read_hit_o = 1'b0;
    endcase
  end

  // INTAKE
  logic                             push;
  logic         [QueueIdxWidth-1:0] push_ptr;
  ring_record_t                     push_record;
  logic         [QueuePtrWidth-1:0] batch_end;
  logic                             cnt_overflow;
  logic                             cnt_flagged;
  logic                             cnt_trace_drop;

  assign batch_end = head_q + ((send_q == SendIdle) ? '0 : QueuePtrWidth'(batch_len_q));

  atr_evt_intake #(
      .Flows(Flows)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_ns_i       (time_ns_i),
      .note_valid_i    (note_valid_i),
      .note_i          (note_i),
      .head_i          (head_q),
      .batch_end_i     (batch_end),
      .ring_open_i     (enable_q && !error_q),
      .free_i          (free_q),
      .push_o          (push),
      .push_ptr_o      (push_ptr),
      .push_record_o   (push_record),
      .written_o       (written),
      .alloc_o         (alloc),
      .flag_any_o      (flag_any),
      .cnt_overflow_o  (cnt_overflow),
      .cnt_flagged_o   (cnt_flagged),
      .cnt_trace_drop_o(cnt_trace_drop)
  );

  // OVERFLOW QUEUE
  // Records stay in the queue until their batch is delivered, so a failed batch can be
  // written again from the queue.
  logic                             read_issue;
  logic         [QueuePtrWidth-1:0] read_ptr;
  ring_record_t                     read_record;

  atr_sram_1r1w #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(ring_record_t))
  ) u_queue (
      .clk_i  (clk_i),
      .re_i   (read_issue),
      .raddr_i(read_ptr[QueueIdxWidth-1:0]),
      .rdata_o(read_record),
      .we_i   (push),
      .waddr_i(push_ptr),
      .wdata_i(push_record)
  );

  // BATCH START
  logic [QueuePtrWidth-1:0] waiting;

  assign waiting = written - head_q;

  always_comb begin
    batch_len = BatchWidth'(BatchMax);
    if (QueuePtrWidth'(batch_len) > waiting) begin
      batch_len = BatchWidth'(waiting);
    end
    if (FreeWidth'(batch_len) > free_q) begin
      batch_len = BatchWidth'(free_q);
    end
  end

  assign batch_start = (send_q == SendIdle) && enable_q && !error_q && init_done_i &&
      !free_stale_q && !start_ring && waiting != '0 && free_q != '0;

  // OUTPUT BUFFER
  // A read is issued only while the buffer has room for it and for the read before it.
  typedef struct packed {
    host_req_t   req;
    host_wbeat_t beat;
  } out_entry_t;

  logic                           read_pending_q;
  logic       [ AxiAddrWidth-1:0] read_addr_q;
  logic       [    BaseWidth-1:0] slot_addr;
  logic       [  RingSizeMax-1:0] slot;
  logic                           out_push;
  out_entry_t                     out_in;
  logic                           out_in_ready;
  logic                           out_valid;
  out_entry_t                     out_head;
  logic       [OutCountWidth-1:0] out_count;
  logic                           out_pop;
  logic                           aw_taken_q;
  logic                           push_index;

  assign read_ptr = head_q + QueuePtrWidth'(read_count_q);
  assign read_issue = (send_q == SendRecords) && read_count_q != batch_len_q &&
      (32'(out_count) + 32'(read_pending_q)) < OutDepth - 1;
  assign slot = RingSizeMax'((prod_q + PosWidth'(read_count_q)) & (PosWidth'(ring_len) - 1'b1));
  assign slot_addr = base_q + BaseWidth'(slot);
  assign push_index = (send_q == SendIndex) && out_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      read_addr_q <= {slot_addr, {RecordOffsetWidth{1'b0}}};
    end
  end

  // The index is written with an aligned address and the strobes of its 32-bit lane.
  always_comb begin
    out_in = '0;
    out_in.req.id = RingId;
    out_in.beat.last = 1'b1;
    if (read_pending_q) begin
      out_in.req.addr  = read_addr_q;
      out_in.beat.data = record_beat(read_record);
      out_in.beat.strb = '1;
    end else begin
      out_in.req.addr  = {index_addr_q[IndexWidth-1:3], 5'd0};
      out_in.beat.data = {(AxiDataWidth / PosWidth) {PosWidth'(prod_q + PosWidth'(batch_len_q))}};
      out_in.beat.strb = AxiStrbWidth'(4'hF) << (4 * index_addr_q[2:0]);
    end
  end

  assign out_push = read_pending_q || push_index;

  atr_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(out_entry_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign req_valid_o  = out_valid && !aw_taken_q;
  assign req_o        = out_head.req;
  assign data_valid_o = out_valid;
  assign data_o       = out_head.beat;
  assign out_pop      = out_valid && data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q <= 1'b0;
    end else if (out_pop) begin
      aw_taken_q <= 1'b0;
    end else if (req_valid_o && req_ready_i) begin
      aw_taken_q <= 1'b1;
    end
  end

  // RESPONSES AND BATCH STATE
  // Responses of ID 1 come back in order. After an error the rest of the batch is still
  // awaited, so no response is taken for one of a later batch.
  assign resp_ready_o = 1'b1;
  assign resp_fire = resp_valid_i;
  assign resp_bad = resp_fire && resp_i != AxiRespOkay;
  assign deliver = (send_q == SendIndexWait) && resp_fire && !resp_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q       <= SendIdle;
      head_q       <= '0;
      batch_len_q  <= '0;
      read_count_q <= '0;
      resp_count_q <= '0;
      failed_q     <= 1'b0;
    end else begin
      case (send_q)
        SendIdle: begin
          if (batch_start) begin
            send_q       <= SendRecords;
            batch_len_q  <= batch_len;
            read_count_q <= '0;
            resp_count_q <= '0;
            failed_q     <= 1'b0;
          end
        end
        SendRecords: begin
          if (read_issue) begin
            read_count_q <= read_count_q + 1'b1;
          end
          if (resp_fire) begin
            resp_count_q <= resp_count_q + 1'b1;
            if (resp_bad) begin
              failed_q <= 1'b1;
            end
            if (resp_count_q + 1'b1 == batch_len_q) begin
              send_q <= (failed_q || resp_bad) ? SendIdle : SendIndex;
            end
          end
        end
        SendIndex: begin
          if (push_index) begin
            send_q <= SendIndexWait;
          end
        end
        default: begin
          if (resp_fire) begin
            send_q <= SendIdle;
            if (!resp_bad) begin
              head_q <= head_q + QueuePtrWidth'(batch_len_q);
            end
          end
        end
      endcase
    end
  end

  // INTERRUPT COALESCING
  // Deadlines are compared one cycle after they are computed, so a comparison is trusted
  // only two cycles after its deadline was written.
  logic [          31:0] unsignaled_q;
  logic [          31:0] unsignaled_sum;
  logic [ TimeWidth-1:0] deadline_q;
  logic [           1:0] deadline_age_q;
  logic                  timer_hit_q;
  logic [ TimeWidth-1:0] min_deadline_q;
  logic [           1:0] min_age_q;
  logic                  min_hit_q;
  logic                  set_once_q;
  logic [          15:0] count_limit;
  logic                  count_ok;
  logic                  timer_ok;
  logic                  min_ok;
  logic                  irq_fire;
  logic [BatchWidth-1:0] delivered;

  assign delivered   = deliver ? batch_len_q : '0;
  assign count_limit = (coal_count_q == '0) ? 16'd1 : coal_count_q;
  assign count_ok    = unsignaled_q >= 32'(count_limit);
  assign timer_ok    = deadline_age_q == 2'd2 && timer_hit_q;
  assign min_ok      = !set_once_q || coal_min_q == '0 || (min_age_q == 2'd2 && min_hit_q);
  assign irq_fire    = unsignaled_q != '0 && (count_ok || timer_ok) && min_ok;

  always_comb begin
    unsignaled_sum = irq_fire ? '0 : unsignaled_q;
    if (unsignaled_sum > ~32'(delivered)) begin
      unsignaled_sum = '1;
    end else begin
      unsignaled_sum = unsignaled_sum + 32'(delivered);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsignaled_q   <= '0;
      deadline_q     <= '0;
      deadline_age_q <= '0;
      timer_hit_q    <= 1'b0;
      min_deadline_q <= '0;
      min_age_q      <= '0;
      min_hit_q      <= 1'b0;
      set_once_q     <= 1'b0;
    end else begin
      unsignaled_q <= unsignaled_sum;
      timer_hit_q  <= time_ns_i >= deadline_q;
      min_hit_q    <= time_ns_i >= min_deadline_q;

      if (deliver && (irq_fire || unsignaled_q == '0)) begin
        deadline_q     <= time_ns_i + TimeWidth'(coal_time_q);
        deadline_age_q <= '0;
      end else if (deadline_age_q != 2'd2) begin
        deadline_age_q <= deadline_age_q + 1'b1;
      end

      if (irq_fire) begin
        min_deadline_q <= time_ns_i + TimeWidth'(coal_min_q);
        min_age_q      <= '0;
        set_once_q     <= 1'b1;
      end else if (min_age_q != 2'd2) begin
        min_age_q <= min_age_q + 1'b1;
      end
    end
  end

  assign irq_ring_o  = irq_fire;
  assign irq_error_o = resp_bad;

  // COUNTERS
  // A batch delivers up to 16 records in one cycle, and the counter takes one per cycle.
  logic [PendingWidth-1:0] delivered_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_pending_q <= '0;
    end else begin
      delivered_pending_q <= delivered_pending_q + PendingWidth'(delivered) -
          PendingWidth'(delivered_pending_q != '0);
    end
  end

  always_comb begin
    cnt_inc_o                  = '0;
    cnt_inc_o[CntRingRecords]  = delivered_pending_q != '0;
    cnt_inc_o[CntRingOverflow] = cnt_overflow;
    cnt_inc_o[CntRingFlagged]  = cnt_flagged;
    cnt_inc_o[CntRingErrors]   = resp_bad;
    cnt_inc_o[CntRingIrqs]     = irq_fire;
    cnt_inc_o[CntTraceDropped] = cnt_trace_drop;
  end

  // ASSERTIONS
  `ATR_ASSERT(BatchBound_A,
              send_q != SendIdle |-> batch_len_q != '0 && 32'(batch_len_q) <= BatchMax)
  `ATR_ASSERT(ReadsInBatch_A, read_count_q <= batch_len_q)
  `ATR_ASSERT(ReadWritten_A, read_issue |-> QueuePtrWidth'(read_ptr - head_q) < waiting)
  `ATR_ASSERT(OutRoom_A, out_push |-> out_in_ready)
  `ATR_ASSERT(NoResponseIdle_A, resp_valid_i |-> send_q == SendRecords || send_q == SendIndexWait)
  `ATR_ASSERT(IndexAfterRecords_A, push_index |-> !failed_q && resp_count_q == batch_len_q)
  `ATR_ASSERT(QueueBound_A, QueuePtrWidth'(alloc - head_q) <= QueuePtrWidth'(QueueDepth))
  `ATR_ASSERT(BatchFits_A, batch_start |-> FreeWidth'(batch_len) <= free_q)
  `ATR_ASSERT(PendingBound_A, delivered_pending_q < PendingWidth'(40))
  `ATR_ASSERT(ReqHeld_A, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `ATR_ASSERT(DataHeld_A, data_valid_o && !data_ready_i |=> data_valid_o && $stable(data_o))
  `ATR_ASSERT(NoSendBeforeInit_A, !init_done_i |-> !batch_start)
  `ATR_COVER(ErrorRetry_C, start_ring && error_q)
  `ATR_COVER(FullBatch_C, batch_start && 32'(batch_len) == BatchMax)

endmodule
