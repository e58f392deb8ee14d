// Spill records of the grant lane: evict beats out and install beats in.
`include "atr_assert.svh"

module atr_sched_record
  import atr_pkg::*;
  import atr_sched_pkg::*;
  import atr_spill_pkg::spill_record_t;
  import atr_spill_pkg::spill_evict_beat_t;
  import atr_spill_pkg::spill_install_beat_t;
  import atr_spill_pkg::RecordBeats;
  import atr_spill_pkg::RecordBits;
  import atr_spill_pkg::WbIdxWidth;
#(
    parameter int unsigned Paths = 1,
    parameter type op_t = logic,
    parameter type result_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    // issue of a spill op
    input logic take_evict_i,
    input logic take_install_i,
    // S5
    input logic s5_valid_i,
    // Only the spill fields of the op and the row of the result are recorded.
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t s5_op_i,
    input result_t s5_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic evict_busy_o,  // an evict is in the pipeline or its beats are leaving
    output logic restore_full_o,  // every beat of an install has arrived
    output logic published_o,  // the event lane has published the same install
    output sched_restore_t restore_o,
    // beats
    output logic evict_beat_valid_o,
    input logic evict_beat_ready_i,
    output spill_evict_beat_t evict_beat_o,
    input logic install_valid_i,
    output logic install_ready_o,
    // The flow and held count of an install are the doorbell path's.
    /* verilator lint_off UNUSEDSIGNAL */
    input spill_install_beat_t install_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic event_installed_i,
    output logic install_done_o
);

  // EVICT RECORD
  // An evict is followed by no other evict until its 16 beats have left. Only the grant lane's
  // fields are held, and the beats carry 0 in every other bit.
  localparam int unsigned BeatWidth = RecordBits / RecordBeats;
  localparam int unsigned BeatIdxWidth = $clog2(RecordBeats);

  logic                              evict_busy_q;
  logic                              evict_out_q;
  logic           [BeatIdxWidth-1:0] evict_beat_q;
  logic           [  WbIdxWidth-1:0] evict_entry_q;
  logic                              evict_work_q;
  logic           [    GenWidth-1:0] evict_gen_q;
  logic           [    PosWidth-1:0] evict_count_q;
  sched_restore_t                    evict_fields_q;
  sched_restore_t                    evict_fields_d;
  spill_record_t                     evict_record;
  logic           [  RecordBits-1:0] evict_flat;
  logic                              evict_retire;
  logic                              evict_last;

  assign evict_retire = s5_valid_i && s5_result_i.evict;
  assign evict_last   = evict_beat_valid_o && evict_beat_ready_i &&
                        32'(evict_beat_q) == RecordBeats - 1;

  always_comb begin
    evict_fields_d        = '0;
    evict_fields_d.pace   = s5_result_i.pace.flow;
    evict_fields_d.choice = s5_result_i.choice;
    for (int unsigned p = 0; p < Paths; p++) begin
      evict_fields_d.granted[p].granted  = s5_result_i.pace.granted[p];
      evict_fields_d.granted[p].start_ns = s5_result_i.pace.start_ns[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_busy_q <= 1'b0;
      evict_out_q  <= 1'b0;
      evict_beat_q <= '0;
    end else begin
      if (take_evict_i) begin
        evict_busy_q <= 1'b1;
      end else if (evict_last) begin
        evict_busy_q <= 1'b0;
      end
      if (evict_retire) begin
        evict_out_q  <= 1'b1;
        evict_beat_q <= '0;
      end else if (evict_beat_valid_o && evict_beat_ready_i) begin
        evict_out_q  <= !evict_last;
        evict_beat_q <= evict_beat_q + 1'b1;
      end
    end
  end

  assign evict_busy_o = evict_busy_q;

  // The lane's share of the work flag is the backlog, against the count the evict found in the
  // doorbell path.
  always_ff @(posedge clk_i) begin
    if (evict_retire) begin
      evict_fields_q <= evict_fields_d;
      evict_gen_q    <= s5_op_i.spill.gen;
      evict_count_q  <= s5_op_i.spill.count;
      evict_entry_q  <= s5_op_i.spill.entry;
      evict_work_q   <= s5_op_i.spill.count != s5_result_i.pace.flow.granted;
    end
  end

  always_comb begin
    evict_record                                 = '0;
    evict_record.head.gen                        = evict_gen_q;
    evict_record.head.count                      = evict_count_q;
    evict_record.head.granted                    = evict_fields_q.pace.granted;
    evict_record.body.pace                       = evict_fields_q.pace;
    evict_record.body.granted                    = evict_fields_q.granted;
    evict_record.pad[$bits(choice_record_t)-1:0] = evict_fields_q.choice;
  end

  assign evict_flat = evict_record;

  always_comb begin
    evict_beat_o       = '0;
    evict_beat_o.entry = evict_entry_q;
    evict_beat_o.beat  = evict_beat_q;
    evict_beat_o.work  = evict_work_q && 32'(evict_beat_q) == RecordBeats - 1;
    for (int unsigned k = 0; k < RecordBeats; k++) begin
      if (32'(evict_beat_q) == k) begin
        evict_beat_o.data = evict_flat[k*BeatWidth+:BeatWidth];
      end
    end
  end

  assign evict_beat_valid_o = evict_out_q;

  // INSTALL RECORD
  // The grant lane's fields are taken from the beats as they pass and held until the install
  // op has read them.
  logic           restore_full_q;
  logic           published_q;
  sched_restore_t restore_q;
  sched_restore_t restore_d;
  logic           install_take;

  assign install_ready_o = init_done_i && !restore_full_q;
  assign install_take    = install_valid_i && install_ready_o;

  always_comb begin
    spill_record_t                  held;
    logic          [RecordBits-1:0] flat;

    held                                 = '0;
    held.body.pace                       = restore_q.pace;
    held.body.granted                    = restore_q.granted;
    held.pad[$bits(choice_record_t)-1:0] = restore_q.choice;
    flat                                 = held;
    for (int unsigned k = 0; k < RecordBeats; k++) begin
      if (32'(install_i.beat) == k) begin
        flat[k*BeatWidth+:BeatWidth] = install_i.data;
      end
    end
    held              = flat;
    restore_d.pace    = held.body.pace;
    restore_d.granted = held.body.granted;
    restore_d.choice  = held.pad[$bits(choice_record_t)-1:0];
  end

  // The install op waits until the event lane has published PARAM_FLOW and PARAM_PATH from the
  // same record, because its attention may grant at once and a grant reads both tables. The
  // event lane holds the slot's other ops until install_done_o, so they read GRANTED restored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= 1'b0;
    end else if (event_installed_i) begin
      published_q <= 1'b1;
    end else if (take_install_i) begin
      published_q <= 1'b0;
    end
  end

  assign install_done_o = s5_valid_i && s5_op_i.kind == SchedInstall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_full_q <= 1'b0;
    end else if (install_take && install_i.last) begin
      restore_full_q <= 1'b1;
    end else if (s5_valid_i && s5_op_i.kind == SchedInstall) begin
      restore_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_take) begin
      restore_q <= restore_d;
    end
  end

  assign restore_full_o = restore_full_q;
  assign published_o    = published_q;
  assign restore_o      = restore_q;

  // ASSERTIONS
  `ATR_ASSERT(EvictBeatHeld_A,
              evict_beat_valid_o && !evict_beat_ready_i |=> evict_beat_valid_o && $stable
              (evict_beat_o))
  `ATR_ASSERT(OneEvictRecord_A, evict_retire |-> !evict_out_q)
  `ATR_ASSERT(InstallPublishedOnce_A, event_installed_i |-> !published_q)
  `ATR_ASSERT(InstallBeatsInOrder_A,
              install_take |-> install_i.last == (32'(install_i.beat) == RecordBeats - 1))

endmodule
